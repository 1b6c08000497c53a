"""Tile-change idle time at 1x in a final render with ZSTORE where all 16 tiles have 136 quads, so the write traffic of 512 beats a tile outgrows the quads."""

from tnref import arith, cases
from tnref.scene import Scene

PLUSARGS = "+sh_lat=20 +sh_fixed=1 +mem_lat=100 +mem_fixed=1"


def build(seed):
    scene = Scene("tile_change_zstore_runs", 256, 64, clear_color=0xFF206040, zstore=1,
                  expect_overflow=False)
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LEQUAL)
    short = frozenset(range(scene.tiles_x * scene.tiles_y))
    cases.module("tile_change_zstore").layers(scene, 0x800000, 0x79400, short)
    scene.end()
    return scene
