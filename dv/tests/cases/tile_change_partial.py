"""Tile-change idle time at 1x in a first partial render, which saves color and depth: the tile_change_zstore layers, then two triangles over the target that overflow the pool."""

from tnref import arith, cases
from tnref.passes import RESERVE
from tnref.scene import Scene

PLUSARGS = "+sh_lat=20 +sh_fixed=1 +mem_lat=100 +mem_fixed=1"

# The first pass must hold the 64 layer triangles and nothing more. On seed 1
# the block took them all with 68 to 74 granules above the reserve, and the
# first triangle over the target as well with 75, so 71 leaves room both ways.
ROOM = 71


def build(seed):
    scene = Scene("tile_change_partial", 128, 64, clear_color=0xFF203010, expect_overflow=True)
    scene.pb_size = scene.table_bytes + 64 * (RESERVE + ROOM)
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LEQUAL)
    cases.module("tile_change_zstore").layers(scene, 0x800000, 0x72000)
    overflow(scene, 0x72800)
    scene.end()
    return scene


def overflow(scene, handle):
    """Two triangles over the whole target, behind the layers, that the pool cannot hold."""
    z = 0x700000
    width, height = scene.width, scene.height
    scene.tri([(0, 0, z), (width, 0, z), (0, height, z)], handle)
    scene.tri([(width, 0, z), (width, height, z), (0, height, z)], handle + 1)
