"""Overflow while paired tail fills are in flight: small triangles across the seam of two pairs at random places, at 100-clock memory latency, over a small pool."""

import random

from tnref import arith
from tnref.passes import RESERVE
from tnref.patterns import small_triangle
from tnref.scene import Scene

PLUSARGS = "+mem_lat=100"

# 1024x64 at 1x is 64 tiles and 8 table granules. Each triangle crosses from
# an odd tile into the next even one, so it needs two lines, and most of them
# miss. About 400 granules of lists and records over 60 above the reserve
# give several passes.
PB_SIZE = (8 + RESERVE + 60) * 64
TRIANGLES = 140


def build(seed):
    rng = random.Random(seed + 199)
    scene = Scene("overflow_pair_fills", 1024, 64, clear_color=0xFF000000, pb_size=PB_SIZE,
                  expect_overflow=True)
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LESS)
    for index in range(TRIANGLES):
        seam = 32 * (2 * rng.randint(0, 14) + 2)
        y = 32 * rng.randint(0, 1) + rng.randint(2, 18)
        scene.tri_raw(small_triangle(rng, seam - 6, y, 12), 0x6A000 + index)
    scene.end()
    return scene
