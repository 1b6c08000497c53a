"""A frame with one overflow, then a frame without, at 1x and again at 4x, two tiles each: the frame after the overflow leaves pixels of both tiles uncovered, which must show its own clear color."""

import random

from tnref import arith
from tnref.scene import PB_SIZE, Scene

# Both targets are 2x1 tiles and one table granule. With 60 granules above the
# reserve the first pass ends after 55 to 85 of the 100 triangles, so the rest
# always fit in the final pass.
ROOM = 60
SMALL = 98
FRAMES = [
    (arith.MSAA_1X, 64, 32, True, 0xFF3060A0),
    (arith.MSAA_1X, 64, 32, False, 0xFFA06030),
    (arith.MSAA_4X, 32, 16, True, 0x80205070),
    (arith.MSAA_4X, 32, 16, False, 0x40705020),
]


def overflowing(frame, rng, handle):
    """Two triangles over the target, then small ones over both tiles until the pool runs short."""
    z = 0x800000
    width, height = frame.width, frame.height
    frame.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LEQUAL)
    frame.tri([(0, 0, z), (width, 0, z), (0, height, z)], handle)
    frame.tri([(width, 0, z), (width, height, z), (0, height, z)], handle + 1)
    for number in range(SMALL):
        x = rng.randint(0, (width - 8) * 256)
        y = rng.randint(0, (height - 8) * 256)
        vertices = [(x + rng.randint(0, 8 * 256), y + rng.randint(0, 8 * 256),
                     rng.randint(0x600000, 0x900000)) for _ in range(3)]
        frame.tri_raw(vertices, handle + 2 + number, facing=rng.getrandbits(1))


def plain(frame, handle):
    """One triangle in the top left corner of each tile, so most pixels keep the clear color."""
    z = 0x400000
    tile = frame.tile
    frame.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LESS)
    for tx in range(frame.tiles_x):
        left = tile * tx
        frame.tri([(left + 1, 1, z), (left + tile // 2, 1, z), (left + 1, tile // 2, z)],
                  handle + tx)


def build(seed):
    rng = random.Random(seed + 31)
    scene = None
    for number, (msaa, width, height, overflow, clear) in enumerate(FRAMES):
        settings = dict(msaa=msaa, clear_color=clear, expect_overflow=overflow)
        if scene is None:
            frame = scene = Scene("overflow_then_plain", width, height, **settings)
        else:
            frame = scene.add_frame(width=width, height=height, **settings)
        frame.pb_size = frame.table_bytes + 64 * (200 + ROOM) if overflow else PB_SIZE
        handle = 0x6000 + 0x100 * number
        if overflow:
            overflowing(frame, rng, handle)
        else:
            plain(frame, handle)
        frame.end()
    return scene
