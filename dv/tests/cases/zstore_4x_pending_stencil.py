"""4x with the depth stored: as the second tile starts, a late test waits in tn_tile on a pending block while early quads fill the word buffer behind it."""

from tnref import arith
from tnref.scene import Scene, face


def build(seed):
    scene = Scene("zstore_4x_pending_stencil", 89, 109, msaa=arith.MSAA_4X,
                  color_format=arith.CFMT_RGB565, clear_color=0xFF336699,
                  clear_depth=0xFFFFFF, clear_stencil=0xFF, zstore=1)

    # Quadrant (0, 0) of tile 1, whose blocks are saved first
    scene.state(stencil_test=1, front=face(func=arith.CMP_ALWAYS, zpass=arith.SOP_INCR_SAT))
    scene.tri([(16, 0, 0x400000), (26, 0, 0x400000), (16, 10, 0x400000)], 0x100)

    # Late quads on blocks still pending, then early ones on the saved blocks
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LEQUAL)
    scene.tri([(26, 0, 0x300000), (34, 0, 0x300000), (26, 10, 0x300000)], 0x101)
    scene.tri([(16, 0, 0x200000), (26, 0, 0x200000), (16, 10, 0x200000)], 0x102)
    scene.end()
    return scene
