"""RGB565: every blend factor and operation, constant color, write masks, alpha read as one."""

from tnref import arith
from tnref.patterns import blend_matrix
from tnref.scene import Scene


def build(seed):
    clear = 0x0A << 11 | 0x15 << 5 | 0x1B
    scene = Scene("blend_rgb565", 128, 136, color_format=arith.CFMT_RGB565,
                  clear_color=clear)
    blend_matrix(scene, handle=0x3400, depth_test=1)
    scene.end()
    return scene
