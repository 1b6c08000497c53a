"""Triangles larger than what the pool holds after the reserve, split between tiles over several passes."""

from tnref import arith
from tnref.scene import Scene
from tnref.passes import RESERVE

# 1024x256 at 1x is 256 tiles, twice what the 64 paired tail lines keep open,
# so a screen-wide triangle evicts runs and takes chunks while it bins. The
# table is 32 granules and the pool holds 20 above the reserve.
PB_SIZE = (32 + RESERVE + 20) * 64


def build(seed):
    scene = Scene("overflow_large_triangle", 1024, 256, clear_color=0xFF202020,
                  pb_size=PB_SIZE, expect_overflow=True)
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LEQUAL)
    scene.tri([(10, 10, 0x400000), (60, 12, 0x400000), (20, 50, 0x400000)], 0x9000)

    # blending makes a tile that gets a triangle twice visible
    scene.state(depth_test=1, depth_write=0, depth_func=arith.CMP_LEQUAL, blend=1,
                rgb_src=arith.BF_ONE, rgb_dst=arith.BF_ONE)
    scene.tri([(0, 0, 0x500000), (2000, 0, 0x500000), (0, 1200, 0x500000)], 0x9001)
    scene.tri([(1023, 255, 0x300000), (0, 255, 0x300000), (1023, 0, 0x300000)], 0x9002)
    scene.tri([(700, 100, 0x200000), (740, 100, 0x200000), (700, 140, 0x200000)], 0x9003)
    scene.end()
    return scene
