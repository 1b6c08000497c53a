"""Appends to both tiles of a tail-cache pair while the pair's fill is in flight: a triangle across the pair, one in each tile, then one across again, back to back."""

import random

from tnref import arith
from tnref.patterns import small_triangle
from tnref.scene import Scene

PLUSARGS = "+mem_lat=100"

# 1024x64 at 1x is 32 by 2 tiles, so every pair lies in one row
SWEEPS = 2


def build(seed):
    rng = random.Random(seed + 191)
    scene = Scene("pair_appends_in_fill", 1024, 64, clear_color=0xFF000000)
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LESS)
    handle = 0x67000
    pairs = [(column, row) for column in range(0, 32, 2) for row in range(2)]
    for _ in range(SWEEPS):
        rng.shuffle(pairs)
        for column, row in pairs:
            left, top = 32 * column, 32 * row
            seam = left + 32
            boxes = [(seam - 6, 12), (left + 4, 10), (seam + 4, 10), (seam - 5, 10)]
            for x, size in boxes:
                y = top + rng.randint(2, 31 - size)
                scene.tri_raw(small_triangle(rng, x, y, size), handle)
                handle += 1
    scene.end()
    return scene
