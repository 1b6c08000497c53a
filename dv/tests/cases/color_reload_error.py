"""Error responses on the color reload of one tile in the final render after one overflow, in two 1x frames: tile 2, whose buffer last held tile 0, then tile (0, 0); the color must restart from the clear value."""

import random

from tnref import arith
from tnref.scene import Scene

# The error range is the color half of one save area. Frame 0 places tile 2
# there and frame 1 tile 0, so the same plusargs hit a different tile.
ERROR_BASE = 0x3000_0000
PLUSARGS = "+err_id=3 +err_lo=30000000 +err_hi=30000fff +err_reads_only=1"
TILES = {0: 2, 1: 0}

# 96x64 at 1x is six tiles and one table granule. With 80 granules above the
# reserve the first pass ends after 70 to 95 of the 112 triangles, so the rest
# always fit in the final pass.
ROOM = 80
SMALL = 110


def frame_triangles(frame, rng, handle):
    """Two triangles over the whole target, then small blended triangles in
    the left half of every tile, so that the final pass leaves the right halves
    uncovered."""
    z = 0x800000
    width, height = frame.width, frame.height
    frame.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LEQUAL)
    frame.tri([(0, 0, z), (width, 0, z), (0, height, z)], handle)
    frame.tri([(width, 0, z), (width, height, z), (0, height, z)], handle + 1)

    frame.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LEQUAL, blend=1,
                rgb_src=arith.BF_SRC_ALPHA, rgb_dst=arith.BF_INV_SRC_ALPHA)
    tiles = frame.tiles_x * frame.tiles_y
    tile = frame.tile
    for number in range(SMALL):
        ty, tx = divmod(number % tiles, frame.tiles_x)
        left, top = tx * tile, ty * tile
        vertices = [(256 * left + rng.randint(0, 15 * 256), 256 * top + rng.randint(0, 31 * 256),
                     rng.randint(0x700000, 0x900000)) for _ in range(3)]
        frame.tri_raw(vertices, handle + 2 + number, facing=rng.getrandbits(1))
    frame.end()


def build(seed):
    rng = random.Random(seed + 29)
    scene = None
    for number, tile in TILES.items():
        settings = dict(save_base=ERROR_BASE - 8192 * tile,
                        clear_color=(0xFF2040C0, 0x80C06010)[number], expect_overflow=True)
        if scene is None:
            frame = scene = Scene("color_reload_error", 96, 64, **settings)
        else:
            frame = scene.add_frame(**settings)
        frame.pb_size = frame.table_bytes + 64 * (200 + ROOM)
        frame_triangles(frame, rng, 0x5000 + 0x100 * number)
    return scene
