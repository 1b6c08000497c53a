"""Two 160x32 frames with ZSTORE of five tiles each, full and short in turn, so the render ends on a full tile right after a short one and the next frame starts behind it."""

from tnref import arith, cases
from tnref.scene import Scene

PLUSARGS = "+sh_lat=20 +sh_fixed=1 +mem_lat=100 +mem_fixed=1"


def build(seed):
    layers = cases.module("tile_change_zstore_alternate").layers
    scene = Scene("zstore_alternate_frames", 160, 32, clear_color=0xFF602040, zstore=1,
                  expect_overflow=False)
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LEQUAL)
    layers(scene, 0x800000, 0x79800)
    scene.end()

    frame = scene.add_frame(clear_color=0xFF406020)
    frame.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LEQUAL)
    layers(frame, 0x700000, 0x79C00)
    frame.end()
    return scene
