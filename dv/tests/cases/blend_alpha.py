"""Source-over alpha blending of overlapping triangles on an opaque background."""

from tnref import arith
from tnref.scene import Scene


def build(seed):
    scene = Scene("blend_alpha", 128, 64, clear_color=0xFF336699)
    scene.state()
    scene.tri([(0, 0, 0), (64, 0, 0), (0, 64, 0)], 0x400)
    scene.state(blend=1, rgb_src=arith.BF_SRC_ALPHA, rgb_dst=arith.BF_INV_SRC_ALPHA,
                a_src=arith.BF_ONE, a_dst=arith.BF_INV_SRC_ALPHA)
    scene.tri([(10, 5, 0), (120, 20, 0), (30, 60, 0)], 0x401)
    scene.tri([(100, 2, 0), (126, 62, 0), (50, 50, 0)], 0x402)
    scene.tri([(5, 40, 0), (90, 10, 0), (110, 63, 0)], 0x403)
    scene.end()
    return scene
