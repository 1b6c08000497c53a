"""1x RGB565 and D16 with ZSTORE: the tile_change_zstore_alternate tiles, whose writebacks are 128 beats against 256 for each depth save."""

from tnref import arith, cases
from tnref.scene import Scene

PLUSARGS = "+sh_lat=20 +sh_fixed=1 +mem_lat=100 +mem_fixed=1"


def build(seed):
    clear = 0x06 << 11 | 0x2A << 5 | 0x11
    scene = Scene("zstore_alternate_rgb565_d16", 192, 64, color_format=arith.CFMT_RGB565,
                  depth_format=arith.ZFMT_D16, clear_color=clear, clear_depth=0xFFFFFF,
                  zstore=1, expect_overflow=False)
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LEQUAL)
    cases.module("tile_change_zstore_alternate").layers(scene, 0x800000, 0x78800)
    scene.end()
    return scene
