"""Three passes whose middle one holds only triangles that reach no tile, so that render visits tile (0, 0) and the last tile alone."""

import random

from tnref import arith
from tnref.passes import RESERVE
from tnref.patterns import cover_layers, outside_corner
from tnref.scene import Scene

# 128x64 is 4 by 2 tiles and one table granule. A triangle outside the
# corner costs only its record, and the run of them spans about two passes,
# so both overflows fall inside it, even if the block admits 30 granules more
# per pass than passes.estimate_passes.
PB_SIZE = (1 + RESERVE + 100) * 64
OUTSIDE = 250


def build(seed):
    rng = random.Random(seed + 157)
    scene = Scene("skip_no_tile_middle", 128, 64, clear_color=0xFF303030, pb_size=PB_SIZE,
                  expect_overflow=True)
    scene.expect_skipped = 6
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LEQUAL)
    handle = cover_layers(scene, 3, 0x7400)
    handle = outside_corner(scene, rng, OUTSIDE, handle)
    scene.state(depth_test=1, depth_func=arith.CMP_LEQUAL, blend=1,
                rgb_src=arith.BF_SRC_ALPHA, rgb_dst=arith.BF_INV_SRC_ALPHA)
    cover_layers(scene, 1, handle, z_far=0x100000)
    scene.end()
    return scene
