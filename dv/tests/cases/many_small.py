"""Hundreds of small random triangles under a LESS depth test."""

import random

from tnref import arith
from tnref.scene import Scene


def build(seed):
    rng = random.Random(seed)
    scene = Scene("many_small", 128, 128, clear_color=0xFF000000)
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LESS)
    for handle in range(400):
        size = rng.choice([2, 4, 8, 16])
        x = rng.randint(0, 128 * 256 - 1)
        y = rng.randint(0, 128 * 256 - 1)
        vertices = []
        for _ in range(3):
            vx = max(0, x + rng.randint(-size * 128, size * 128))
            vy = max(0, y + rng.randint(-size * 128, size * 128))
            vertices.append((vx, vy, rng.randint(0, 0xFFFFFF)))
        scene.tri_raw(vertices, rng.getrandbits(31), facing=rng.getrandbits(1))
    scene.end()
    return scene
