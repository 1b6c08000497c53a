"""Tile-change idle time at 1x in a first partial render of the tile_change_zstore_alternate tiles, then two triangles over the target that overflow the pool. With ZSTORE the final render reloads, writes back and stores depth."""

from tnref import arith, cases
from tnref.passes import RESERVE
from tnref.scene import Scene

PLUSARGS = "+sh_lat=20 +sh_fixed=1 +mem_lat=100 +mem_fixed=1"

# The first pass must hold the 54 layer triangles and nothing more. On seed 1
# the block took exactly those with 58 to 78 granules above the reserve, fewer
# with 56 and every triangle with 80, so 68 leaves room both ways.
ROOM = 68


def build(seed):
    scene = Scene("tile_change_partial_alternate", 192, 64, clear_color=0xFF402060, zstore=1,
                  expect_overflow=True)
    scene.pb_size = scene.table_bytes + 64 * (RESERVE + ROOM)
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LEQUAL)
    cases.module("tile_change_zstore_alternate").layers(scene, 0x800000, 0x78C00)
    cases.module("tile_change_partial").overflow(scene, 0x79000)
    scene.end()
    return scene
