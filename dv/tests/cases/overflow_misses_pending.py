"""Overflow while many tiles have tail-cache misses pending: 64 tiles, scattered triangles, slow memory."""

import random

from tnref import arith
from tnref.scene import Scene
from tnref.passes import RESERVE

PLUSARGS = "+mem_lat=100"

# 1024x64 at 1x is 64 tiles, twice the tail cache; the table takes 8 granules
PB_SIZE = (8 + RESERVE + 46) * 64


def build(seed):
    rng = random.Random(seed)
    scene = Scene("overflow_misses_pending", 1024, 64, clear_color=0xFF000000,
                  pb_size=PB_SIZE, expect_overflow=True)
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LESS)
    for handle in range(160):
        # each triangle lands in a new tile so that most appends miss
        tx = (handle * 37) % 32
        ty = rng.randint(0, 1)
        x = (tx * 32 + rng.randint(0, 20)) * 256
        y = (ty * 32 + rng.randint(0, 20)) * 256
        vertices = [(x + rng.randint(0, 40 * 256), y + rng.randint(0, 30 * 256),
                     rng.randint(0, 0xFFFFFF)) for _ in range(3)]
        scene.tri_raw(vertices, 0x5000 + handle, facing=1)
    scene.end()
    return scene
