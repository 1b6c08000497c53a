"""RGB10A2: every blend factor and operation, constant color, write masks, 2-bit alpha."""

from tnref import arith
from tnref.patterns import blend_matrix
from tnref.scene import Scene


def build(seed):
    clear = 0x155 | 0x2AA << 10 | 0x0F0 << 20 | 2 << 30
    scene = Scene("blend_rgb10a2", 128, 128, color_format=arith.CFMT_RGB10A2,
                  clear_color=clear)
    blend_matrix(scene, handle=0x3000)
    scene.end()
    return scene
