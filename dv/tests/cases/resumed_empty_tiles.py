"""Tile-change idle time in resumed renders that skip empty tiles: heavy and empty tiles alternate in raster order over three passes."""

import random

from tnref import arith
from tnref.passes import RESERVE
from tnref.scene import Scene

PLUSARGS = "+mem_lat=100"

# 256x64 at 1x is 16 tiles and one table granule, the even ones heavy. A round
# costs 24 records and one list entry per heavy tile, so 114 granules above
# the reserve hold about four rounds and the 12 rounds take three passes.
PB_SIZE = (1 + RESERVE + 114) * 64
ROUNDS = 12
STEP = 0x100000


def build(seed):
    rng = random.Random(seed + 163)
    scene = Scene("resumed_empty_tiles", 256, 64, clear_color=0xFF402010, pb_size=PB_SIZE,
                  expect_overflow=True)
    scene.expect_skipped = 7
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LEQUAL)
    tile = scene.tile
    handle = 0x61000

    # As in overflow_tile_change, each round gives every heavy tile a small
    # triangle in its bottom-right block and a layer over the whole tile,
    # nearer than the round before.
    for index in range(ROUNDS):
        z = 0xF00000 - STEP * (index + 1)
        for number in range(0, scene.tiles_x * scene.tiles_y, 2):
            x, y = tile * (number % scene.tiles_x), tile * (number // scene.tiles_x)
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
