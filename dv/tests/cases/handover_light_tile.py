"""Light tiles between heavy ones in resumed renders, so a handover waits while the previous reload runs; the next tile's first quads meet four depth blocks, at 1x and at 4x."""

import random

from tnref import arith
from tnref.passes import RESERVE
from tnref.patterns import small_triangle
from tnref.scene import Scene

PLUSARGS = "+mem_lat=100"

# Four tiles in a row and one table granule in both frames. A round costs
# eight records, so 36 granules above the reserve hold about four rounds and
# the ten rounds take two or three passes.
ROUNDS = 10
ROOM = 36
STEP = 0x0C0000


def rounds(frame, rng, handle):
    tile = frame.tile
    for index in range(ROUNDS):
        z = 0xF00000 - STEP * (index + 1)
        for number in range(frame.tiles_x):
            x = tile * number
            if number % 2:
                # a light tile: one small triangle, a quad or two
                frame.tri_raw(small_triangle(rng, x + rng.randint(2, tile - 6), rng.randint(2, 8),
                                             3, z_range=(z, z + 0x100)), handle)
                handle += 1
                continue
            # a heavy tile: first a triangle around the tile centre that
            # touches four depth blocks, then a layer over the whole tile
            centre = tile // 2
            frame.tri([(x + centre - 5, centre - 5, z), (x + centre + 5, centre - 4, z),
                       (x + centre - 4, centre + 5, z)], handle)
            right = x + tile
            frame.tri([(x, 0, z), (right, 0, z), (right, tile, z)], handle + 1)
            frame.tri([(x, 0, z), (right, tile, z), (x, tile, z)], handle + 2)
            handle += 3
    frame.end()
    return handle


def build(seed):
    rng = random.Random(seed + 167)
    scene = Scene("handover_light_tile", 128, 32, clear_color=0xFF204060,
                  pb_size=(1 + RESERVE + ROOM) * 64, expect_overflow=True)
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LEQUAL)
    handle = rounds(scene, rng, 0x62000)

    frame = scene.add_frame(width=64, height=16, msaa=arith.MSAA_4X, clear_color=0xFF604020,
                            expect_overflow=True)
    frame.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LEQUAL)
    rounds(frame, rng, handle)
    return scene
