"""Quad rate with early depth off: the quad_rate scene with every draw state sending its quads to the late path."""

from tnref import arith, cases

PLUSARGS = "+sh_lat=20 +mem_lat=100"

EARLY_BIT = 1 << 10


def build(seed):
    scene = cases.derive("quad_rate", "quad_rate_late", seed)
    scene.packets = [packet & ~EARLY_BIT if packet & 0xF == arith.PKT_DRAW_STATE else packet
                     for packet in scene.packets]
    return scene
