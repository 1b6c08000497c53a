"""Tile-change idle time at 1x with about 1,000 quads per tile, longer than a writeback."""

import random

from tnref import arith
from tnref.scene import Scene

PLUSARGS = "+mem_lat=100"
LAYERS = 4


def build(seed):
    rng = random.Random(seed + 61)
    scene = Scene("tile_change", 128, 128, clear_color=0xFF000000)
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LEQUAL)
    tile = scene.tile
    handle = 0x50000

    # Each layer covers every tile exactly once with two triangles that stay
    # inside the tile, nearer than the layer before
    for layer in range(LAYERS):
        z = 0xC00000 - 0x200000 * layer
        for ty in range(scene.tiles_y):
            for tx in range(scene.tiles_x):
                x, y = tile * tx, tile * ty
                near = z - rng.randint(0, 0x80000)
                scene.tri([(x, y, z), (x + tile, y, near), (x + tile, y + tile, z)], handle)
                scene.tri([(x, y, z), (x + tile, y + tile, z), (x, y + tile, near)], handle + 1)
                handle += 2
    scene.end()
    return scene
