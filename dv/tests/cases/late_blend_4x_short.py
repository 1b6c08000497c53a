"""Short case: five blended triangles at 4x, the last three late, two of them sharing the vertical edge x = 32 on a tile boundary."""

from tnref import arith
from tnref.scene import Scene


def build(seed):
    scene = Scene("late_blend_4x_short", 64, 48, msaa=arith.MSAA_4X)
    scene.state(blend=1, rgb_src=arith.BF_CONST_COLOR, rgb_dst=arith.BF_ONE,
                a_src=arith.BF_CONST_ALPHA, a_dst=arith.BF_ONE, const=(0x041, 0x030, 0x022, 0x030))
    scene.tri([(16, 0, 0), (48, 32, 0), (16, 32, 0)], 0xC021)
    scene.tri([(32, 32, 0), (32, 48, 0), (19, 40, 0)], 0xC022)
    scene.state(blend=1, rgb_src=arith.BF_CONST_COLOR, rgb_dst=arith.BF_ONE,
                a_src=arith.BF_CONST_ALPHA, a_dst=arith.BF_ONE, const=(0x042, 0x030, 0x024, 0x030),
                early=0)
    scene.tri([(32, 32, 0), (32, 48, 0), (19, 40, 0)], 0xC042)
    scene.tri([(32, 32, 0), (64, 32, 0), (64, 32.5, 0)], 0xC048)
    scene.tri([(48, 0, 0), (64, 0, 0), (48, 16, 0)], 0xC049)
    scene.end()
    return scene
