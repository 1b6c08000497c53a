"""Twelve frames in one run, one for every sample mode, color format and depth format, the mode flipping every frame, depth stored in every other frame."""

import random

from tnref import arith
from tnref.patterns import mixed_frame
from tnref.scene import Scene

MODES = [
    (arith.MSAA_1X, arith.CFMT_RGBA8, arith.ZFMT_D24S8),
    (arith.MSAA_4X, arith.CFMT_RGB565, arith.ZFMT_D16),
    (arith.MSAA_1X, arith.CFMT_RGB10A2, arith.ZFMT_D16),
    (arith.MSAA_4X, arith.CFMT_RGBA8, arith.ZFMT_D24S8),
    (arith.MSAA_1X, arith.CFMT_RGB565, arith.ZFMT_D24S8),
    (arith.MSAA_4X, arith.CFMT_RGB10A2, arith.ZFMT_D24S8),
    (arith.MSAA_1X, arith.CFMT_RGBA8, arith.ZFMT_D16),
    (arith.MSAA_4X, arith.CFMT_RGBA8, arith.ZFMT_D16),
    (arith.MSAA_1X, arith.CFMT_RGB565, arith.ZFMT_D16),
    (arith.MSAA_4X, arith.CFMT_RGB565, arith.ZFMT_D24S8),
    (arith.MSAA_1X, arith.CFMT_RGB10A2, arith.ZFMT_D24S8),
    (arith.MSAA_4X, arith.CFMT_RGB10A2, arith.ZFMT_D16),
]
CLEARS = [0xFF203040, 0x8F3A5C21, 0x4FC0F00F, 0x00000000]


def build(seed):
    rng = random.Random(seed + 11)
    scene = None
    for number, (msaa, color, depth) in enumerate(MODES):
        settings = dict(msaa=msaa, color_format=color, depth_format=depth,
                        clear_color=CLEARS[number % len(CLEARS)],
                        clear_depth=0xFFFFFF - 0x111111 * (number % 3),
                        clear_stencil=0x21 * number & 0xFF, zstore=1 - number % 2)
        if scene is None:
            frame = scene = Scene("frame_formats", 64, 48, **settings)
        else:
            frame = scene.add_frame(**settings)
        mixed_frame(frame, rng, 0x3000 + 0x200 * number)
        frame.end()
    return scene
