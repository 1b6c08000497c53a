"""Culled and dropped triangles mixed with kept ones, and a packet of unknown type."""

from tnref import arith
from tnref.scene import Scene, triangle_raw


def build(seed):
    scene = Scene("cull_and_drop", 64, 64, clear_color=0xFF808080)
    body = [(2, 2, 0x100000), (40, 6, 0x100000), (8, 44, 0x100000)]

    # No draw state yet, so this one is dropped
    scene.tri(body, 0x700)
    scene.raw(0x5 | 0xABCD << 8)

    scene.state(cull=arith.CULL_BACK)
    scene.tri(body, 0x701, facing=0)
    scene.tri(body, 0x702, facing=1)
    scene.state(cull=arith.CULL_FRONT)
    scene.tri([(60, 60, 0), (20, 50, 0), (50, 20, 0)], 0x703, facing=1)
    scene.tri([(60, 60, 0), (20, 50, 0), (50, 20, 0)], 0x704, facing=0)

    scene.state()
    scene.tri([(10, 10, 0), (20, 20, 0), (30, 30, 0)], 0x705)
    scene.tri([(64, 10, 0), (90, 10, 0), (64, 40, 0)], 0x706)
    scene.tri([(10, 64, 0), (90, 70, 0), (30, 90, 0)], 0x707)
    scene.raw(triangle_raw([(1 << 21, 256, 0), (256, 256, 0), (256, 4096, 0)], 0x708))
    scene.tri([(63.5, 0, 0), (100, 0, 0), (63.5, 100, 0)], 0x709)
    scene.end()
    return scene
