"""The slivers of sliver_planes at 4x, where sample rows sit closer to their edges."""

from tnref import arith, cases
from tnref.scene import Scene


def build(seed):
    scene = Scene("sliver_planes_4x", 128, 128, msaa=arith.MSAA_4X, clear_color=0xFF101010,
                  clear_depth=0xFFFFFF, zstore=1)
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LESS)
    cases.module("sliver_planes").slivers(scene)
    scene.end()
    return scene
