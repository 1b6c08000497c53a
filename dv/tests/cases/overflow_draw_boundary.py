"""Overflow at draw boundaries: every draw is one or two screen-wide triangles with its own state."""

from tnref import arith
from tnref.scene import Scene
from tnref.passes import RESERVE

# 128x64 at 1x is 8 tiles; the pool holds 20 granules above the reserve, a
# few draws a pass
PB_SIZE = (1 + RESERVE + 20) * 64

BLENDS = [
    (arith.BF_SRC_ALPHA, arith.BF_INV_SRC_ALPHA, arith.BOP_ADD),
    (arith.BF_ONE, arith.BF_ONE, arith.BOP_ADD),
    (arith.BF_DST_COLOR, arith.BF_ZERO, arith.BOP_ADD),
    (arith.BF_ONE, arith.BF_ONE, arith.BOP_REV_SUB),
    (arith.BF_CONST_COLOR, arith.BF_INV_CONST_COLOR, arith.BOP_ADD),
]


def build(seed):
    scene = Scene("overflow_draw_boundary", 128, 64, clear_color=0x80808080,
                  pb_size=PB_SIZE, expect_overflow=True)
    handle = 0x6000
    for draw in range(24):
        src, dst, op = BLENDS[draw % len(BLENDS)]
        scene.state(depth_test=1, depth_write=draw % 2, depth_func=arith.CMP_LEQUAL, blend=1,
                    rgb_src=src, rgb_dst=dst, rgb_op=op, a_src=arith.BF_ONE,
                    a_dst=arith.BF_ZERO, const=(37 * draw & 0x3FF, 300, 700, 512))
        depth = 0x800000 - 0x10000 * draw
        scene.tri([(0, 0, depth), (128, 0, depth), (0, 64, depth + 0x40000)], handle)
        handle += 1
        if draw % 3 == 1:
            scene.tri([(128, 64, depth), (0, 64, depth), (128, 0, depth)], handle)
            handle += 1
    scene.end()
    scene.expect_draw_split = True
    return scene
