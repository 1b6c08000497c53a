"""4x, D16, depth stored: the last late test of an early-depth triangle waits in tn_tile on a pending block while a sliver whose shader discards every pixel fills the word buffer with empty words."""

from tnref import arith
from tnref.scene import Scene

# Every pixel of the sliver (one per quad, on the diagonal x - y = 17 of tile
# 1) is discarded by the shader model under this handle.
SLIVER_HANDLE = 0xE6BCC2F4


def build(seed):
    scene = Scene("zstore_4x_pending_discard", 84, 99, msaa=arith.MSAA_4X,
                  color_format=arith.CFMT_RGB565, depth_format=arith.ZFMT_D16,
                  clear_color=0xFF336699, clear_depth=0xFFFFFF, clear_stencil=0xFF, zstore=1)

    # Four quads around the centre of tile 1, one on each of its depth quadrants
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LESS)
    scene.tri([(22.2, 6.2, 0x400000), (25.8, 6.2, 0x400000), (22.2, 9.8, 0x400000)], 0x100)

    # Late draw without depth test, whose quads all come back empty
    scene.state(depth_test=0, depth_write=0, early=0)
    scene.tri([(17.0, 0.25, 0x300000), (31.8, 15.05, 0x300000), (17.1, 0.15, 0x300000)],
              SLIVER_HANDLE)
    scene.end()
    return scene
