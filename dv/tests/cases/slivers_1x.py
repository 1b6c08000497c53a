"""Slivers at 1x whose sample boxes meet many quads while covering few samples or none.

Every draw blends additively over black, so a sample covered twice or missed
shows in the framebuffer.
"""

import random

from tnref import arith
from tnref.scene import Scene


def slivers(scene, rng, handle, samples_y, samples_x):
    """Long thin triangles between sample rows and columns, and tilted ones across them.

    samples_y and samples_x are the sample offsets within a pixel in 1/256.
    """
    width, height = scene.width, scene.height
    low_y, high_y = min(samples_y), max(samples_y)
    low_x, high_x = min(samples_x), max(samples_x)

    # Horizontal, in the gap between two sample rows of one pixel row or of
    # two neighbouring pixel rows, so the conservative mask passes every quad
    # along them and none is covered
    for row in range(2, height - 2, 6):
        x0 = rng.randint(0, 40)
        x1 = rng.randint(x0 + 24, width - 1)
        top = 256 * row + high_y + 4
        bottom = 256 * (row + 1) + low_y - 4
        scene.tri_raw([(256 * x0, top, 0), (256 * x1, top, 0), (256 * x1, bottom, 0)], handle)
        handle += 1

    # Vertical, between sample columns
    for column in range(3, width - 2, 7):
        y0 = rng.randint(0, 30)
        y1 = rng.randint(y0 + 20, height - 1)
        left = 256 * column + high_x + 3
        right = 256 * (column + 1) + low_x - 3
        scene.tri_raw([(left, 256 * y0, 0), (right, 256 * y1, 0), (left, 256 * y1, 0)], handle)
        handle += 1

    # Tilted, crossing a sample row now and then
    for _ in range(24):
        x0, y0 = rng.randint(0, width // 2), rng.randint(0, height - 1)
        x1 = rng.randint(x0 + 30, width - 1)
        y1 = max(0, min(height - 1, y0 + rng.randint(-6, 6)))
        thick = rng.randint(20, 90)
        scene.tri_raw([(256 * x0, 256 * y0 + 64, 0), (256 * x1, 256 * y1 + 64, 0),
                       (256 * x1, 256 * y1 + 64 + thick, 0)], handle)
        handle += 1

    # Diagonal, through quad corners
    for _ in range(12):
        x0, y0 = rng.randint(0, width - 40), rng.randint(0, height - 40)
        span = rng.randint(20, 39)
        thick = rng.randint(16, 60)
        scene.tri_raw([(256 * x0, 256 * y0, 0), (256 * (x0 + span), 256 * (y0 + span), 0),
                       (256 * (x0 + span) + thick, 256 * (y0 + span), 0)], handle)
        handle += 1
    return handle


def build(seed):
    rng = random.Random(seed + 61)
    scene = Scene("slivers_1x", 128, 96, clear_color=0x00000000)
    scene.state(blend=1, rgb_src=arith.BF_ONE, rgb_dst=arith.BF_ONE,
                a_src=arith.BF_ONE, a_dst=arith.BF_ONE)
    samples = arith.SAMPLE_OFFSETS[arith.MSAA_1X]
    slivers(scene, rng, 0x5000, [y for _, y in samples], [x for x, _ in samples])
    scene.end()
    return scene
