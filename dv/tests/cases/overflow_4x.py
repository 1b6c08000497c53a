"""4x with partial renders: 32 tiles of 16x16, depth-tested and blended triangles over a small pool."""

import random

from tnref import arith
from tnref.scene import Scene
from tnref.passes import RESERVE

# 128x64 at 4x is 32 tiles, four table granules; the pool holds 46 granules
# above the reserve
PB_SIZE = (4 + RESERVE + 46) * 64


def build(seed):
    rng = random.Random(seed)
    scene = Scene("overflow_4x", 128, 64, msaa=arith.MSAA_4X, clear_color=0xFF406080,
                  pb_size=PB_SIZE, expect_overflow=True)
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LESS)
    scene.tri([(0, 0, 0x800000), (128, 0, 0x800000), (0, 64, 0x800000)], 0x8000)
    for index in range(100):
        if index == 50:
            scene.state(depth_test=1, depth_write=0, depth_func=arith.CMP_LEQUAL, blend=1,
                        rgb_src=arith.BF_SRC_ALPHA, rgb_dst=arith.BF_INV_SRC_ALPHA)
        x = rng.randint(0, 116 * 256)
        y = rng.randint(0, 52 * 256)
        vertices = [(x + rng.randint(0, 12 * 256), y + rng.randint(0, 12 * 256),
                     rng.randint(0x200000, 0xFFFFFF)) for _ in range(3)]
        scene.tri_raw(vertices, 0x8100 + index, facing=rng.getrandbits(1))
    scene.end()
    return scene
