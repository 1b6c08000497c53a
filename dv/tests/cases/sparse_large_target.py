"""A sparse frame on a large target that overflows at least twice, so later partial renders skip most tiles; render clocks per pass are reported."""

import random

from tnref import arith
from tnref.passes import RESERVE
from tnref.patterns import small_triangle
from tnref.scene import Scene

PLUSARGS = "+mem_lat=100"

# 1024x256 at 1x is 256 tiles and a table of 32 granules. The first partial
# render saves every tile and the final render reloads and writes back every
# tile, which costs about 1,300 clocks a tile, so a bigger target costs
# minutes of simulation. The tail cache keeps up to 128 runs open without a
# chunk, so a pass of these triangles takes few granules; 60 above the
# reserve give four passes, and each middle one visits few of the tiles.
WIDTH, HEIGHT = 1024, 256
TRIANGLES = 150
PB_SIZE = (32 + RESERVE + 60) * 64


def build(seed):
    rng = random.Random(seed + 173)
    scene = Scene("sparse_large_target", WIDTH, HEIGHT, clear_color=0xFF000020,
                  pb_size=PB_SIZE, expect_overflow=True)
    scene.expect_skipped = 120
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LESS)
    for index in range(TRIANGLES):
        box = rng.randint(4, 24)
        x = rng.randint(0, WIDTH - box - 1)
        y = rng.randint(0, HEIGHT - box - 1)
        scene.tri_raw(small_triangle(rng, x, y, box), 0x64000 + index, rng.getrandbits(1))
    scene.end()
    return scene
