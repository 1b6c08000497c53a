"""Binning rate on 1920x1080: small triangles at random places, 100-cycle memory."""

import random

from tnref import arith
from tnref.patterns import small_triangle
from tnref.scene import Scene

PLUSARGS = "+mem_lat=100 +max_cycles=4000000"
COUNT = 2880


def build(seed):
    rng = random.Random(seed + 31)
    scene = Scene("bin_rate_scattered", 1920, 1080, clear_color=0xFF000000)
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LESS)
    for index in range(COUNT):
        box = rng.choice([6, 10, 16, 24])
        x = rng.randint(0, 1920 - box - 1)
        y = rng.randint(0, 1080 - box - 1)
        scene.tri_raw(small_triangle(rng, x, y, box), 0x20000 + index, rng.getrandbits(1))
    scene.end()
    return scene
