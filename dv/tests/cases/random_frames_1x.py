"""Random 1x frames on a fixed seed, one for every color format and depth format, on larger targets with more draws, backpressure on every port and small parameter buffers in half of them."""

import random

from tnref import arith
from tnref.patterns import random_frame
from tnref.scene import Scene
from tnref.passes import RESERVE

PLUSARGS = "+bp=1"

SMALL_POOL = RESERVE + 6 + 40


def build(seed):
    rng = random.Random(seed * 104729 + 11)
    combos = [(color, depth) for color in (arith.CFMT_RGBA8, arith.CFMT_RGB10A2, arith.CFMT_RGB565)
              for depth in (arith.ZFMT_D24S8, arith.ZFMT_D16)]
    rng.shuffle(combos)
    scene = None
    for number, (color, depth) in enumerate(combos):
        width = rng.choice([72, 100, 128])
        height = rng.choice([64, 80, 96])
        tiles = ((width + 31) // 32) * ((height + 31) // 32)
        table = (8 * tiles + 63) // 64
        settings = dict(width=width, height=height, color_format=color, depth_format=depth,
                        clear_color=rng.getrandbits(32), clear_depth=rng.getrandbits(24),
                        clear_stencil=rng.getrandbits(8),
                        pb_size=64 * (table + (SMALL_POOL if number % 2 else 4096)),
                        expect_overflow=None)
        if scene is None:
            frame = scene = Scene("random_frames_1x", **settings)
        else:
            frame = scene.add_frame(**settings)
        random_frame(frame, rng, 0x10000 * (number + 1), draws=rng.randint(10, 16))
        frame.end()
    return scene
