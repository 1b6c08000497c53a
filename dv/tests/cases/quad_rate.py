"""Quad rate: overlapping triangles with 8 to 16-pixel boxes at 1x under a depth test that every covered sample passes."""

import random

from tnref import arith
from tnref.patterns import small_triangle
from tnref.scene import Scene

PLUSARGS = "+sh_lat=20 +mem_lat=100"


def build(seed):
    rng = random.Random(seed + 47)
    scene = Scene("quad_rate", 128, 128, clear_color=0xFF000000)
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LESS)
    handle = 0x30000

    # Bursts of eight per tile, so the lists carry runs as real geometry would
    for _ in range(12):
        for ty in range(scene.tiles_y):
            for tx in range(scene.tiles_x):
                for _ in range(8):
                    box = rng.randint(8, 16)
                    x = min(32 * tx + rng.randint(0, 31), 127 - box)
                    y = min(32 * ty + rng.randint(0, 31), 127 - box)
                    # each triangle nearer than every earlier one, so the
                    # depth test keeps every covered quad in flight
                    near = 0xF00000 - 16 * (handle - 0x30000)
                    vertices = small_triangle(rng, x, y, box, z_range=(near - 8, near))
                    scene.tri_raw(vertices, handle, rng.getrandbits(1))
                    handle += 1
    scene.end()
    return scene
