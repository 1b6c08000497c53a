"""Writes to read-only registers during a frame (ID and a counter); they change nothing."""

from tnref.scene import Scene


def build(seed):
    scene = Scene("register_readonly", 64, 64, clear_color=0xFF202020)
    scene.state()
    scene.tri([(5.25, 3.75, 0x400000), (60.125, 20.25, 0x800000), (20.5, 58.875, 0xC00000)],
              0x00001234)
    scene.end()
    scene.write_register("ID", 0xFFFFFFFF)
    scene.write_register("CNT_TRI_IN", 0x12345678)
    return scene
