"""One triangle across four tiles of a 64x64 target."""

from tnref.scene import Scene


def build(seed):
    scene = Scene("one_triangle", 64, 64, clear_color=0xFF202020)
    scene.state()
    scene.tri([(5.25, 3.75, 0x400000), (60.125, 20.25, 0x800000), (20.5, 58.875, 0xC00000)],
              0x00001234)
    scene.end()
    return scene
