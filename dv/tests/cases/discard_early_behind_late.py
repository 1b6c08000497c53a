"""Short case: an early-depth draw whose discarded pixels must keep their depth and stencil updates when it runs behind a late draw on one 16x16 square."""

from tnref import arith
from tnref.patterns import readout_stencil
from tnref.scene import Scene, face

PLUSARGS = "+sh_lat=60"


def build(seed):
    scene = Scene("discard_early_behind_late", 32, 32, clear_color=0xFF000000)
    count = face(func=arith.CMP_ALWAYS, zpass=arith.SOP_INCR_WRAP)

    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LESS, early=0)
    scene.tri([(0, 0, 0xC00000), (16, 0, 0xC00000), (0, 16, 0xC00000)], 0x9100)
    scene.tri([(16, 16, 0xC00000), (0, 16, 0xC00000), (16, 0, 0xC00000)], 0x9101)

    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LESS, early=1,
                stencil_test=1, front=count)
    scene.tri([(0, 0, 0xB80000), (16, 0, 0xB80000), (0, 16, 0xB80000)], 0x80009005)
    scene.tri([(16, 16, 0xB80000), (0, 16, 0xB80000), (16, 0, 0xB80000)], 0x80009005)

    # Passes only where the discarded pixels wrote their depth
    scene.state(depth_test=1, depth_write=0, depth_func=arith.CMP_EQUAL, early=1)
    scene.tri([(0, 0, 0xB80000), (16, 0, 0xB80000), (0, 16, 0xB80000)], 0x9400)
    scene.tri([(16, 16, 0xB80000), (0, 16, 0xB80000), (16, 0, 0xB80000)], 0x9401)

    readout_stencil(scene, 0x9800)
    scene.end()
    scene.expect_counts = {"late_discard_quads": 10}
    return scene
