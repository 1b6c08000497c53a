"""Triangles far larger than a target that is not a whole number of tiles."""

from tnref import arith
from tnref.scene import Scene


def build(seed):
    scene = Scene("big_triangle", 99, 70, clear_color=0x80402010)
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LEQUAL)
    scene.tri([(0, 0, 0x700000), (4000, 0, 0x700000), (0, 4000, 0x700000)], 0x300)
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LESS, blend=1,
                rgb_src=arith.BF_SRC_ALPHA, rgb_dst=arith.BF_INV_SRC_ALPHA)
    scene.tri([(8191, 3, 0x000000), (40.5, 8000, 0xFFFFFF), (3.25, 2.5, 0x600000)], 0x301)
    scene.end()
    return scene
