"""Interpenetrating triangles under a LESS depth test with depth writes."""

from tnref import arith
from tnref.scene import Scene


def build(seed):
    scene = Scene("depth_overlap", 128, 128, clear_color=0xFF000000, clear_depth=0xFFFFFF)
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LESS)
    scene.tri([(4, 4, 0x200000), (120, 10, 0xE00000), (10, 120, 0xE00000)], 0x10)
    scene.tri([(124, 124, 0x200000), (8, 100, 0xF00000), (100, 8, 0xF00000)], 0x11)
    scene.tri([(64, 2, 0x000100), (126, 126, 0xFFFF00), (2, 126, 0x7FFFFF)], 0x12)
    scene.tri([(20.5, 30.25, 0x600000), (110.75, 60.5, 0x600000), (40.125, 110.5, 0x600000)],
              0x13)
    scene.tri([(0, 64, 0x500000), (127.99609375, 40, 0x300000), (127.99609375, 90, 0x900000)],
              0x14)
    scene.state(depth_test=1, depth_write=0, depth_func=arith.CMP_GEQUAL)
    scene.tri([(30, 30, 0x800000), (90, 35, 0x800000), (60, 90, 0x800000)], 0x15)
    scene.end()
    return scene
