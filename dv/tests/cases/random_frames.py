"""Random frames on a fixed seed, one for every sample mode, color format and depth format, with backpressure on every port and small parameter buffers in half of them."""

import random

from tnref import arith
from tnref.patterns import random_frame
from tnref.scene import Scene
from tnref.passes import RESERVE

PLUSARGS = "+bp=1"

# Table, reserve and six granules, then a little room, so these frames split
SMALL_POOL = RESERVE + 6 + 24


def build(seed):
    rng = random.Random(seed * 7919 + 3)
    combos = [(msaa, color, depth) for msaa in (arith.MSAA_1X, arith.MSAA_4X)
              for color in (arith.CFMT_RGBA8, arith.CFMT_RGB10A2, arith.CFMT_RGB565)
              for depth in (arith.ZFMT_D24S8, arith.ZFMT_D16)]
    rng.shuffle(combos)
    scene = None
    for number, (msaa, color, depth) in enumerate(combos):
        width = rng.choice([40, 64, 72, 96])
        height = rng.choice([24, 48, 64])
        tile = arith.tile_size(msaa)
        tiles = ((width + tile - 1) // tile) * ((height + tile - 1) // tile)
        table = (8 * tiles + 63) // 64
        # Every 4x frame and one 1x frame in three get the small pool
        small = msaa == arith.MSAA_4X or number % 3 == 0
        settings = dict(width=width, height=height, msaa=msaa, color_format=color,
                        depth_format=depth, clear_color=rng.getrandbits(32),
                        clear_depth=rng.choice([0xFFFFFF, rng.getrandbits(24)]),
                        clear_stencil=rng.getrandbits(8),
                        pb_size=64 * (table + (SMALL_POOL if small else 4096)),
                        expect_overflow=None)
        if scene is None:
            frame = scene = Scene("random_frames", **settings)
        else:
            frame = scene.add_frame(**settings)
        random_frame(frame, rng, 0x10000 * (number + 1), draws=rng.randint(4, 9))
        frame.end()
    return scene
