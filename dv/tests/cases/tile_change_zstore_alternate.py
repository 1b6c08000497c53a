"""Tile-change idle time at 1x in a final render with ZSTORE, with tiles of 1,088 and 136 quads alternating in walk order on 192x64."""

from tnref import arith, cases
from tnref.scene import Scene

PLUSARGS = "+sh_lat=20 +sh_fixed=1 +mem_lat=100 +mem_fixed=1"


def layers(scene, top, handle):
    """The tile_change_zstore layers with every odd tile in walk order short."""
    short = frozenset(range(1, scene.tiles_x * scene.tiles_y, 2))
    return cases.module("tile_change_zstore").layers(scene, top, handle, short)


def build(seed):
    scene = Scene("tile_change_zstore_alternate", 192, 64, clear_color=0xFF204060, zstore=1,
                  expect_overflow=False)
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LEQUAL)
    layers(scene, 0x800000, 0x78000)
    scene.end()
    return scene
