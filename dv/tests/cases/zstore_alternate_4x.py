"""4x with ZSTORE: tiles of four full layers and tiles of one half-tile triangle alternating in walk order, so depth saves of 256 beats meet resolved writebacks of 64."""

from tnref import arith, cases
from tnref.scene import Scene

PLUSARGS = "+sh_lat=20 +sh_fixed=1 +mem_lat=100 +mem_fixed=1"


def build(seed):
    scene = Scene("zstore_alternate_4x", 96, 64, msaa=arith.MSAA_4X, clear_color=0xFF604020,
                  zstore=1, expect_overflow=False)
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LEQUAL)
    cases.module("tile_change_zstore_alternate").layers(scene, 0x800000, 0x78400)
    scene.end()
    return scene
