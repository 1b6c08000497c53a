"""Target-size changes between frames over one parameter buffer, from five tiles per row to four and to seven, so pairs change their tiles."""

import random

from tnref import arith
from tnref.patterns import small_triangle
from tnref.scene import Scene

PLUSARGS = "+mem_lat=100"

SIZES = ((160, 64), (128, 64), (224, 96))


def fill(frame, rng, handle):
    frame.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LESS)
    for _ in range(2):
        for tile in range(frame.tiles_x * frame.tiles_y):
            x = 32 * (tile % frame.tiles_x) + rng.randint(2, 18)
            y = 32 * (tile // frame.tiles_x) + rng.randint(2, 18)
            frame.tri_raw(small_triangle(rng, x, y, rng.randint(4, 12)), handle)
            handle += 1
    frame.end()
    return handle


def build(seed):
    rng = random.Random(seed + 211)
    width, height = SIZES[0]
    scene = Scene("pair_target_change", width, height, clear_color=0xFF000000)
    handle = fill(scene, rng, 0x6B000)
    for width, height in SIZES[1:]:
        frame = scene.add_frame(width=width, height=height, clear_color=rng.getrandbits(32))
        handle = fill(frame, rng, handle)
    return scene
