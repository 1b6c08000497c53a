"""4x: overlapping depth-tested triangles on 16x16 tiles, partial pixels and resolve."""

import random

from tnref import arith
from tnref.scene import Scene


def build(seed):
    rng = random.Random(seed)
    scene = Scene("msaa_4x_depth", 128, 96, msaa=arith.MSAA_4X, clear_color=0xFF204060)
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LESS)

    # Interpenetrating planes across many tiles
    scene.tri([(3, 2, 0x200000), (125, 9, 0xE00000), (8, 93, 0xE00000)], 0x2000)
    scene.tri([(126, 94, 0x200000), (4, 70, 0xF00000), (110, 3, 0xF00000)], 0x2001)
    scene.tri([(64, 1, 0x000100), (127, 95, 0xFFFF00), (1, 95, 0x7FFFFF)], 0x2002)

    # Edges on 16-pixel tile boundaries and through sample rows
    scene.tri([(16, 16, 0x100000), (48, 16, 0x100000), (48, 48, 0x100000)], 0x2003)
    scene.tri([(16, 16, 0x100000), (48, 48, 0x100000), (16, 48, 0x100000)], 0x2004)
    scene.tri([(64, 32.125, 0x080000), (96, 32.125, 0x080000), (80, 47.625, 0x080000)], 0x2005)

    # Slivers thinner than a pixel, so only some samples of a pixel are covered
    scene.tri([(0, 60.3, 0x050000), (127.5, 60.3, 0x050000), (127.5, 60.9, 0x050000)], 0x2006)
    scene.tri([(100.2, 0, 0x050000), (100.7, 0, 0x050000), (100.7, 95.5, 0x050000)], 0x2007)

    # Random small triangles, some blended
    for index in range(60):
        x = rng.randint(0, 120 * 256)
        y = rng.randint(0, 88 * 256)
        vertices = [(x + rng.randint(0, 8 * 256), y + rng.randint(0, 8 * 256),
                     rng.randint(0, 0xFFFFFF)) for _ in range(3)]
        if index == 30:
            scene.state(depth_test=1, depth_write=0, depth_func=arith.CMP_LEQUAL, blend=1,
                        rgb_src=arith.BF_SRC_ALPHA, rgb_dst=arith.BF_INV_SRC_ALPHA)
        scene.tri_raw(vertices, 0x2100 + index, facing=rng.getrandbits(1))
    scene.end()
    return scene
