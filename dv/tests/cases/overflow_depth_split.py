"""Depth and stencil written before a split and tested after it, so reloaded depth decides."""

from tnref import arith
from tnref.scene import Scene, face
from tnref.passes import RESERVE

# 128x64 at 1x is 8 tiles; the pool holds 20 granules above the reserve
PB_SIZE = (1 + RESERVE + 20) * 64


def build(seed):
    scene = Scene("overflow_depth_split", 128, 64, clear_color=0xFF000000,
                  clear_depth=0xFFFFFF, clear_stencil=0x10, pb_size=PB_SIZE,
                  expect_overflow=True, zstore=1)

    # sloped depth and a stencil mark before the split
    mark = face(func=arith.CMP_ALWAYS, zpass=arith.SOP_INCR_SAT)
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LESS, stencil_test=1,
                front=mark)
    scene.tri([(0, 0, 0x200000), (128, 0, 0xA00000), (0, 64, 0x600000)], 0x7000)
    scene.tri([(128, 64, 0x300000), (0, 64, 0x900000), (128, 0, 0x500000)], 0x7001)

    # filler draws that use up the pool without touching depth
    scene.state(depth_test=0, depth_write=0, blend=1, rgb_src=arith.BF_ONE,
                rgb_dst=arith.BF_ONE)
    for index in range(40):
        x = 3 * index % 120
        scene.tri([(x, 1, 0), (x + 8, 1, 0), (x, 9, 0)], 0x7100 + index)

    # tests against the reloaded depth and stencil
    for func, depth, handle in ((arith.CMP_LESS, 0x500000, 0x7200),
                                (arith.CMP_GREATER, 0x500000, 0x7201),
                                (arith.CMP_EQUAL, 0x200000, 0x7202)):
        scene.state(depth_test=1, depth_write=0, depth_func=func, blend=1,
                    rgb_src=arith.BF_ONE, rgb_dst=arith.BF_ONE)
        scene.tri([(0, 0, depth), (128, 0, depth), (0, 64, depth)], handle)
        scene.tri([(128, 64, depth), (0, 64, depth), (128, 0, depth)], handle + 0x10)
    keep = face(func=arith.CMP_EQUAL, ref=0x11, rmask=0xFF)
    scene.state(depth_test=0, stencil_test=1, front=keep, back=keep, blend=0,
                write_mask=0x3)
    scene.tri([(0, 0, 0), (128, 0, 0), (0, 64, 0)], 0x7300)
    scene.tri([(128, 64, 0), (0, 64, 0), (128, 0, 0)], 0x7301)
    scene.end()
    return scene
