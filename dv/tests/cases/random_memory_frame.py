"""A normal frame at odd buffer addresses and target size, over random initial memory."""

import random

from tnref import arith
from tnref.scene import Scene


def build(seed):
    rng = random.Random(seed + 101)
    scene = Scene("random_memory_frame", 200, 136, clear_color=0xFF405060,
                  pb_base=0x1830_0040, pb_size=0x0010_0000, fb_base=0x2470_0010,
                  fb_pitch=200 * 4 + 48, save_base=0x3120_0000)
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LESS)
    scene.tri([(0, 0, 0x900000), (200, 0, 0x900000), (0, 136, 0x900000)], 0x7C00)
    for index in range(150):
        x = rng.randint(0, 196 * 256)
        y = rng.randint(0, 132 * 256)
        size = rng.choice([4, 8, 16, 40])
        half = size * 128
        vertices = [(x + rng.randint(-half, half), y + rng.randint(-half, half),
                     rng.randint(0, 0xFFFFFF)) for _ in range(3)]
        scene.tri_raw([(max(0, vx), max(0, vy), z) for vx, vy, z in vertices], 0x7C01 + index,
                      facing=rng.getrandbits(1))
    scene.end()
    return scene
