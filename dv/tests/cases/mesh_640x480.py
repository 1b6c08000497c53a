"""Strip mesh over a 640x480 target, the one large case."""

import random

from tnref import arith
from tnref.scene import Scene, strip_mesh


def build(seed):
    rng = random.Random(seed)
    scene = Scene("mesh_640x480", 640, 480, clear_color=0xFF000000)
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LESS)
    strip_mesh(scene, (0, 0), 40, 30, 16, rng, jitter=3.0)
    scene.end()
    return scene
