"""Tile-change idle time in resumed renders: heavy tiles over a small pool, each pass starting in the bottom-right corner."""

import random

from tnref import arith
from tnref.scene import Scene
from tnref.passes import RESERVE

PLUSARGS = "+mem_lat=100"

# 128x64 at 1x is 8 tiles and one table granule. A round costs 24 records
# and one list entry per tile, so 114 granules above the reserve hold about
# four rounds and the 16 rounds take four passes.
PB_SIZE = (1 + RESERVE + 114) * 64
ROUNDS = 16
STEP = 0x0C0000


def build(seed):
    rng = random.Random(seed + 83)
    scene = Scene("overflow_tile_change", 128, 64, clear_color=0xFF203040,
                  pb_size=PB_SIZE, expect_overflow=True)
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LEQUAL)
    tile = scene.tile
    handle = 0x60000

    # Every round gives each tile a small triangle in its bottom-right 8x8
    # block, then a layer of two triangles over the whole tile. Each round
    # lies nearer than the one before, so every quad passes and is issued.
    for index in range(ROUNDS):
        z = 0xF00000 - STEP * (index + 1)
        for ty in range(scene.tiles_y):
            for tx in range(scene.tiles_x):
                x, y = tile * tx, tile * ty
                near = z - rng.randint(0, STEP // 4)
                corner = z + STEP // 2
                right, bottom = x + tile, y + tile
                scene.tri([(right - 7, bottom, corner), (right, bottom - 7, corner),
                           (right, bottom, corner)], handle)
                scene.tri([(x, y, z), (right, y, near), (right, bottom, z)], handle + 1)
                scene.tri([(x, y, z), (right, bottom, z), (x, bottom, near)], handle + 2)
                handle += 3
    scene.end()
    return scene
