"""Strip mesh of small triangles over the whole 256x128 target."""

import random

from tnref import arith
from tnref.scene import Scene, strip_mesh


def build(seed):
    rng = random.Random(seed)
    scene = Scene("mesh_256x128", 256, 128, clear_color=0x00000000)
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LESS, blend=1,
                rgb_src=arith.BF_ONE, rgb_dst=arith.BF_ONE,
                a_src=arith.BF_ONE, a_dst=arith.BF_ONE)
    strip_mesh(scene, (0, 0), 32, 16, 8, rng, jitter=1.5)
    scene.end()
    return scene
