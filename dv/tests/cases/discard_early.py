"""Discards in early-depth draws keep their depth and stencil updates but write no color."""

from tnref.patterns import discard_layers
from tnref.scene import Scene


def build(seed):
    scene = Scene("discard_early", 96, 96, clear_color=0xFF302010, clear_stencil=0x10)
    discard_layers(scene, early=1, handle=0x6000)
    scene.end()
    return scene
