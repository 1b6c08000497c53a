"""Frames on different target sizes and parameter-buffer bases over one memory region, so a stale tile-table entry would lead into this frame's pool."""

import random

from tnref import arith
from tnref.patterns import mixed_frame
from tnref.scene import PB_BASE, Scene

# The first frame fills a 32-entry table at PB_BASE. The second frame's table
# lies on entries 8 to 15 of it and its pool on the rest, the third frame's
# 64-entry table covers the first frame's table and the start of its pool, and
# the last frame's table starts 8 entries below PB_BASE.
SECOND_BASE = PB_BASE + 0x40
SMALL_POOL = 0x4000


def corner_triangles(frame, handle):
    """Two small triangles in the top-left tile only, so every other tile is empty."""
    frame.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LESS)
    frame.tri([(1, 1, 0x400000), (12, 2, 0x300000), (3, 11, 0x500000)], handle)
    frame.tri([(13.5, 12.5, 0x200000), (4, 14, 0x200000), (14, 3, 0x600000)], handle + 1)


def build(seed):
    rng = random.Random(seed + 5)
    scene = Scene("target_size_change", 256, 128, clear_color=0xFF102030)
    mixed_frame(scene, rng, 0x4000, count=60)
    scene.end()

    frame = scene.add_frame(width=96, height=64, pb_base=SECOND_BASE, pb_size=SMALL_POOL,
                            clear_color=0xFF605040)
    corner_triangles(frame, 0x4200)
    frame.end()

    frame = scene.add_frame(width=128, height=128, msaa=arith.MSAA_4X, pb_base=PB_BASE,
                            pb_size=SMALL_POOL, clear_color=0x80FF00FF)
    corner_triangles(frame, 0x4300)
    frame.end()

    # Tile 8 of this table holds the third frame's one valid entry
    frame = scene.add_frame(width=200, height=72, msaa=arith.MSAA_1X, pb_base=PB_BASE - 0x40,
                            pb_size=0x0010_0000, clear_color=0xFF000000)
    corner_triangles(frame, 0x4400)
    frame.end()
    return scene
