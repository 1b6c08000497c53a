"""Discards in draws without early depth change nothing, with early probes on the same pixels."""

from tnref.patterns import discard_layers
from tnref.scene import Scene


def build(seed):
    scene = Scene("discard_late", 96, 96, clear_color=0xFF302010, clear_stencil=0x10)
    discard_layers(scene, early=0, handle=0x6000)
    scene.end()
    return scene
