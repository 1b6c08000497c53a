"""Reset in a partial render that skips a long run of empty tiles, then the whole scene again; the first APB access after the reset is checked by the testbench."""

import random

from tnref import arith
from tnref.passes import RESERVE
from tnref.patterns import cover_layers, tiles_interior
from tnref.scene import Scene

# Render 1 visits tiles 0, 1, 30 and 31 of 32 and skips the 28 between. The
# reset comes 800 clocks after that render starts, after tile (0, 0) is
# reloaded and while tile 1 renders, with the walker past the empty run.
PLUSARGS = "+reset_render=1 +reset_at=800"

# 512x64 is 16 by 2 tiles and four table granules. The run over tiles 1 and
# 30 spans two passes or more, so render 1 holds only that run.
PB_SIZE = (4 + RESERVE + 100) * 64
RUN = 200


def build(seed):
    rng = random.Random(seed + 179)
    scene = Scene("reset_skipped_tiles", 512, 64, clear_color=0xFF102040, pb_size=PB_SIZE,
                  expect_overflow=True)
    scene.reset_render = 1
    scene.reset_needs = ("reset_bursts_open",)
    scene.expect_skipped = 28
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LEQUAL)
    handle = cover_layers(scene, 2, 0x65000)
    handle = tiles_interior(scene, rng, RUN, [1, 30], handle)
    scene.state(depth_test=1, depth_func=arith.CMP_LEQUAL, blend=1,
                rgb_src=arith.BF_SRC_ALPHA, rgb_dst=arith.BF_INV_SRC_ALPHA)
    cover_layers(scene, 1, handle, z_far=0x100000)
    scene.end()
    return scene
