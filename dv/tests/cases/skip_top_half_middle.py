"""Three passes whose middle one holds triangles only in top-row tiles other than tile (0, 0), so it skips the bottom row but still visits tile (0, 0) and the last tile."""

import random

from tnref import arith
from tnref.passes import RESERVE
from tnref.patterns import cover_layers, tiles_interior
from tnref.scene import Scene

# 128x64 is 4 by 2 tiles and one table granule. The whole-target layers take
# a sixth of a pass and the top-row run about two passes, so both overflows
# fall inside that run, even if the block admits 30 granules more per pass
# than passes.estimate_passes.
PB_SIZE = (1 + RESERVE + 100) * 64
TOP_ROW = 220


def build(seed):
    rng = random.Random(seed + 151)
    scene = Scene("skip_top_half_middle", 128, 64, clear_color=0xFF101010, pb_size=PB_SIZE,
                  expect_overflow=True)
    scene.expect_skipped = 3
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LEQUAL)
    handle = cover_layers(scene, 3, 0x7000)
    handle = tiles_interior(scene, rng, TOP_ROW, [1, 2, 3], handle)
    scene.state(depth_test=1, depth_func=arith.CMP_LEQUAL, blend=1,
                rgb_src=arith.BF_SRC_ALPHA, rgb_dst=arith.BF_INV_SRC_ALPHA)
    cover_layers(scene, 1, handle, z_far=0x100000)
    scene.end()
    return scene
