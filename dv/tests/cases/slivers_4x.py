"""Slivers at 4x whose sample boxes meet many quads while covering few samples or none."""

import random

from tnref import arith, cases
from tnref.scene import Scene


def build(seed):
    rng = random.Random(seed + 67)
    scene = Scene("slivers_4x", 96, 64, msaa=arith.MSAA_4X, clear_color=0x00000000)
    scene.state(blend=1, rgb_src=arith.BF_ONE, rgb_dst=arith.BF_ONE,
                a_src=arith.BF_ONE, a_dst=arith.BF_ONE)
    samples = arith.SAMPLE_OFFSETS[arith.MSAA_4X]
    cases.module("slivers_1x").slivers(scene, rng, 0x6000, [y for _, y in samples],
                                       [x for x, _ in samples])
    scene.end()
    return scene
