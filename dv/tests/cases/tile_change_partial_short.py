"""Tile-change idle time at 1x in a first partial render, which saves color and depth: the tile_change_zstore_short tiles, then two triangles over the target that overflow the pool."""

from tnref import arith, cases
from tnref.passes import RESERVE
from tnref.scene import Scene

PLUSARGS = "+sh_lat=20 +sh_fixed=1 +mem_lat=100 +mem_fixed=1"

# The first pass must hold the 43 layer triangles and nothing more. On seed 1
# the block took them all with 46 to 53 granules above the reserve, and the
# first triangle over the target as well with 54, so 50 leaves room both ways.
ROOM = 50


def build(seed):
    scene = Scene("tile_change_partial_short", 128, 64, clear_color=0xFF301020,
                  expect_overflow=True)
    scene.pb_size = scene.table_bytes + 64 * (RESERVE + ROOM)
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LEQUAL)
    cases.module("tile_change_zstore_short").layers(scene, 0x800000, 0x76000)
    cases.module("tile_change_partial").overflow(scene, 0x76800)
    scene.end()
    return scene
