"""Binning rate on 1920x1080: strip mesh and one-by-four-tile triangles, 100-cycle memory."""

import random

from tnref import arith
from tnref.scene import Scene, strip_mesh

PLUSARGS = "+mem_lat=100 +max_cycles=4000000"


def build(seed):
    rng = random.Random(seed)
    scene = Scene("bin_rate_mesh", 1920, 1080, clear_color=0xFF000000)
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LESS)

    # 120 by 10 cells of 16 pixels, 2,400 triangles, each row crossing 60 tiles
    strip_mesh(scene, (0, 0), 120, 10, 16, rng, jitter=2.0)

    # 480 triangles four tiles wide and one tile high, inside 128 pixels of the anchor
    handle = 0x10000
    for row in range(8):
        for column in range(60):
            x = 32 * (column // 4 * 4) + rng.randint(0, 3)
            y = 192 + 32 * row + rng.randint(0, 8)
            z = rng.randint(0x100000, 0xF00000)
            if column % 2:
                vertices = [(x, y, z), (x + 124, y + 6, z), (x + 10, y + 20, z)]
            else:
                vertices = [(x + 124, y + 20, z), (x + 2, y + 14, z), (x + 120, y, z)]
            scene.tri(vertices, handle)
            handle += 1
    scene.end()
    return scene
