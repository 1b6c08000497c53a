"""Tail-cache pairs on a target of three tiles per row and nine tiles, where a pair joins a row's last tile to the next row's first and the last tile pairs with no tile."""

import random

from tnref import arith
from tnref.patterns import small_triangle
from tnref.scene import Scene

PLUSARGS = "+mem_lat=100"

ROUNDS = 12


def build(seed):
    rng = random.Random(seed + 197)
    scene = Scene("pair_odd_row", 96, 96, clear_color=0xFF000000)
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LESS)
    handle = 0x69000
    # tiles 2 and 3, 4 and 5, and 8 alone, with a triangle across the
    # right edge of tile 5 and the bottom edge of tile 2 now and then
    for index in range(ROUNDS):
        for tile in (2, 3, 8, 5, 4):
            x = 32 * (tile % 3) + rng.randint(2, 18)
            y = 32 * (tile // 3) + rng.randint(2, 18)
            scene.tri_raw(small_triangle(rng, x, y, rng.randint(4, 12)), handle)
            handle += 1
        if index % 3 == 0:
            scene.tri_raw(small_triangle(rng, 84, 26, 10), handle)
            handle += 1
    scene.end()
    return scene
