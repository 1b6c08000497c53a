"""Two triangles covering exactly the whole target, with a depth test."""

from tnref import arith
from tnref.scene import Scene


def build(seed):
    scene = Scene("full_screen", 128, 128, clear_color=0xFFFF00FF)
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LESS)
    scene.tri([(0, 0, 0x100000), (128, 0, 0x200000), (128, 128, 0x300000)], 0x200)
    scene.tri([(0, 0, 0x100000), (128, 128, 0x300000), (0, 128, 0x200000)], 0x201)
    scene.end()
    return scene
