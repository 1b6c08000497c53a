"""Overflow in the middle of a draw: one long blended draw over a pool that holds about a third of it."""

import random

from tnref import arith
from tnref.scene import Scene
from tnref.passes import RESERVE

# 128x64 at 1x is 8 tiles, one table granule; the pool holds 36 granules
# above the reserve
PB_SIZE = (1 + RESERVE + 36) * 64


def build(seed):
    rng = random.Random(seed)
    scene = Scene("overflow_mid_draw", 128, 64, clear_color=0xFF102030,
                  pb_size=PB_SIZE, expect_overflow=True)
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LEQUAL, blend=1,
                rgb_src=arith.BF_SRC_ALPHA, rgb_dst=arith.BF_INV_SRC_ALPHA)
    for handle in range(90):
        x = rng.randint(0, 112 * 256)
        y = rng.randint(0, 48 * 256)
        vertices = [(x + rng.randint(0, 24 * 256), y + rng.randint(0, 20 * 256),
                     rng.randint(0x100000, 0xF00000)) for _ in range(3)]
        scene.tri_raw(vertices, 0x4000 + handle, facing=rng.getrandbits(1))
    scene.end()
    return scene
