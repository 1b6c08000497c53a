"""Tile tails evicted from the 32-line cache by sweeps over 256 tiles, then appended again."""

import random

from tnref import arith
from tnref.scene import Scene

PLUSARGS = "+mem_lat=100"


def build(seed):
    rng = random.Random(seed + 7)
    scene = Scene("tail_refill_race", 1024, 256, clear_color=0xFF000000)
    tile = scene.tile
    order = [(tx, ty) for ty in range(scene.tiles_y) for tx in range(scene.tiles_x)]
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LEQUAL, blend=1,
                rgb_src=arith.BF_SRC_ALPHA, rgb_dst=arith.BF_INV_SRC_ALPHA)
    handle = 0x8000

    # Raster, column-major and shuffled sweeps, with a state change in between
    sweeps = [order, sorted(order), list(order)]
    rng.shuffle(sweeps[2])
    for sweep_index, sweep in enumerate(sweeps + [list(reversed(order))]):
        if sweep_index == 2:
            scene.state(depth_test=1, depth_write=0, depth_func=arith.CMP_LEQUAL, blend=1,
                        rgb_src=arith.BF_ONE, rgb_dst=arith.BF_INV_SRC_COLOR)
        for tx, ty in sweep:
            x = tile * tx + rng.randint(0, tile - 12)
            y = tile * ty + rng.randint(0, tile - 12)
            z = rng.randint(0x100000, 0xF00000)
            scene.tri([(x, y, z), (x + 11, y + 1, z), (x + 2, y + 10, z)], handle)
            handle += 1

    # Long triangles that append to a whole tile row in one go
    for ty in range(scene.tiles_y):
        y = tile * ty + 8
        scene.tri([(0, y, 0x080000), (1023.5, y + 3, 0x080000), (0, y + 9, 0x080000)], handle)
        handle += 1
    scene.end()
    return scene
