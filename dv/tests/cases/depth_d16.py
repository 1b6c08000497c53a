"""D16 depth: compare on z >> 8, clear from bits 23:8, stencil state that changes nothing."""

from tnref import arith
from tnref.scene import Scene, face


def build(seed):
    scene = Scene("depth_d16", 96, 64, depth_format=arith.ZFMT_D16, clear_color=0xFF000000,
                  clear_depth=0x9000FF, clear_stencil=0x33)
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LESS)
    scene.tri([(2, 2, 0x200000), (94, 8, 0xE00000), (6, 62, 0xE00000)], 0x4000)
    scene.tri([(94, 62, 0x2000FF), (3, 50, 0xF00000), (80, 1, 0xF00000)], 0x4001)

    # Depths that differ only below bit 8 are equal in D16
    scene.tri([(0, 0, 0x8FFF00), (96, 0, 0x8FFF00), (0, 64, 0x8FFF00)], 0x4002)
    scene.state(depth_test=1, depth_write=0, depth_func=arith.CMP_EQUAL)
    scene.tri([(0, 0, 0x8FFFFF), (96, 0, 0x8FFFFF), (96, 64, 0x8FFFFF)], 0x4003)
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_GREATER)
    scene.tri([(40, 10, 0x8FFF80), (90, 20, 0x8FFF80), (50, 60, 0x8FFF80)], 0x4004)

    # Stencil test that would fail everywhere with a stencil buffer
    never = face(func=arith.CMP_NEVER, sfail=arith.SOP_INVERT, ref=0x33)
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LEQUAL, stencil_test=1,
                front=never, back=never, early=0)
    scene.tri([(10, 30, 0x100000), (70, 25, 0x180000), (30, 63, 0x100000)], 0x4005)
    scene.state(depth_test=1, depth_write=0, depth_func=arith.CMP_NOTEQUAL, stencil_test=1,
                front=face(func=arith.CMP_EQUAL, ref=0x00, zpass=arith.SOP_ZERO))
    scene.tri([(0, 0, 0x100000), (96, 64, 0x900000), (0, 64, 0x100000)], 0x4006)
    scene.end()
    return scene
