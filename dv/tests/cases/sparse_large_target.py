"""A sparse frame on a large target that overflows at least twice, so later partial renders skip most tiles; render clocks per pass are reported."""

import random

from tnref import arith
from tnref.passes import RESERVE
from tnref.patterns import small_triangle
from tnref.scene import Scene

PLUSARGS = "+mem_lat=100"

# 1024x512 at 1x is 512 tiles and a 64-granule table. A bigger target costs
# minutes of simulation, because the first partial render saves every tile
# and the final render reloads and writes back every tile. The 300 triangles
# take about 700 granules, so 300 above the reserve give three passes, and
# the middle one visits about 190 tiles.
WIDTH, HEIGHT = 1024, 512
TRIANGLES = 300
PB_SIZE = (64 + RESERVE + 300) * 64


def build(seed):
    rng = random.Random(seed + 173)
    scene = Scene("sparse_large_target", WIDTH, HEIGHT, clear_color=0xFF000020,
                  pb_size=PB_SIZE, expect_overflow=True)
    scene.expect_skipped = 250
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LESS)
    for index in range(TRIANGLES):
        box = rng.randint(4, 24)
        x = rng.randint(0, WIDTH - box - 1)
        y = rng.randint(0, HEIGHT - box - 1)
        scene.tri_raw(small_triangle(rng, x, y, box), 0x64000 + index, rng.getrandbits(1))
    scene.end()
    return scene
