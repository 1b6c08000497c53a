"""Tile-change idle time at 1x in a final render with ZSTORE, with tiles of 1,088, 136 and 1,088 quads repeating in walk order, so that full tiles follow short ones."""

from tnref import arith, cases
from tnref.scene import Scene

PLUSARGS = "+sh_lat=20 +sh_fixed=1 +mem_lat=100 +mem_fixed=1"


def layers(scene, top, handle):
    """The tile_change_zstore layers with every third tile from the second on short."""
    short = frozenset(range(1, scene.tiles_x * scene.tiles_y, 3))
    return cases.module("tile_change_zstore").layers(scene, top, handle, short)


def build(seed):
    scene = Scene("tile_change_zstore_short", 128, 64, clear_color=0xFF103020, zstore=1,
                  expect_overflow=False)
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LEQUAL)
    layers(scene, 0x800000, 0x74000)
    scene.end()
    return scene
