"""Tail-cache pairs evicted with one tile dirty: sweeps over the even tiles, then the odd tiles, then the even tiles again, on a target of twice as many pairs as lines."""

import random

from tnref import arith
from tnref.patterns import small_triangle
from tnref.scene import Scene

PLUSARGS = "+mem_lat=100"

# 1024x256 at 1x is 256 tiles, 128 pairs for 64 lines, so every sweep evicts
SWEEPS = (0, 1, 0)


def build(seed):
    rng = random.Random(seed + 193)
    scene = Scene("pair_evict_one_dirty", 1024, 256, clear_color=0xFF000000)
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LESS)
    handle = 0x68000
    for parity in SWEEPS:
        for tile in range(parity, scene.tiles_x * scene.tiles_y, 2):
            x = 32 * (tile % scene.tiles_x) + rng.randint(2, 16)
            y = 32 * (tile // scene.tiles_x) + rng.randint(2, 16)
            scene.tri_raw(small_triangle(rng, x, y, rng.randint(4, 12)), handle)
            handle += 1
    scene.end()
    return scene
