"""Every blend factor, operation and a few write masks, one draw each.

Each draw covers one 16x16 cell of the grid twice with overlapping triangles,
so the second triangle blends over the first one.
"""

from tnref import arith
from tnref.scene import Scene

CONST = (0x155, 0x2AA, 0x3FF, 0x1C0)


def build(seed):
    scene = Scene("blend_modes", 128, 128, clear_color=0x80C08040)
    draws = []
    for factor in range(16):
        draws.append(dict(rgb_src=factor, rgb_dst=arith.BF_INV_SRC_ALPHA,
                          a_src=factor, a_dst=arith.BF_ONE))
        draws.append(dict(rgb_src=arith.BF_SRC_ALPHA, rgb_dst=factor,
                          a_src=arith.BF_ONE, a_dst=factor))
    for op in range(8):
        draws.append(dict(rgb_src=arith.BF_ONE, rgb_dst=arith.BF_ONE, rgb_op=op,
                          a_src=arith.BF_SRC_ALPHA, a_dst=arith.BF_DST_ALPHA, a_op=op))
    for mask in (0x1, 0x6, 0x8, 0x0, 0xB):
        draws.append(dict(rgb_src=arith.BF_CONST_COLOR, rgb_dst=arith.BF_INV_CONST_ALPHA,
                          a_src=arith.BF_SRC_ALPHA_SAT, a_dst=arith.BF_ZERO, write_mask=mask))

    for index, draw in enumerate(draws):
        x = 16 * (index % 8)
        y = 16 * (index // 8)
        scene.state(blend=1, const=CONST, **draw)
        scene.tri([(x, y, 0), (x + 16, y, 0), (x, y + 16, 0)], 0x500 + 2 * index)
        scene.tri([(x + 16, y + 16, 0), (x + 1, y + 3, 0), (x + 16, y, 0)], 0x501 + 2 * index)
    scene.state(blend=0, write_mask=0x5)
    scene.tri([(0, 120, 0), (127, 112, 0), (64, 127, 0)], 0x600)
    scene.end()
    return scene
