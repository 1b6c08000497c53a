"""Setup-register writes and START during a frame are ignored and flag REG_BUSY; the next frame keeps the old values until software writes them again."""

import random

from tnref import arith
from tnref.patterns import mixed_frame
from tnref.scene import ERR_REG_BUSY, Scene

STATUS_BINNING = 1 << 1
STATUS_RENDERING = 1 << 2
NEW_TARGET = (64 - 1) | (64 - 1) << 16
NEW_FORMAT = arith.MSAA_4X | arith.CFMT_RGB565 << 4 | arith.ZFMT_D16 << 8
NEW_PB_BASE = 0x1100_0000


def build(seed):
    rng = random.Random(seed + 17)
    scene = Scene("register_write_busy", 96, 64, clear_color=0xFF204060,
                  expect_error=ERR_REG_BUSY)
    mixed_frame(scene, rng, 0x5000)
    scene.end()

    # In binning: target, format and buffer base; in rendering: clear values and START
    scene.wait_status(STATUS_BINNING, STATUS_BINNING)
    scene.write_register("TARGET", NEW_TARGET)
    scene.write_register("FORMAT", NEW_FORMAT)
    scene.write_register("PB_BASE", NEW_PB_BASE)
    scene.wait_status(STATUS_RENDERING, STATUS_RENDERING)
    scene.write_register("CLEAR_COLOR", 0x12345678)
    scene.write_register("CLEAR_DEPTH", 0x00000000)
    scene.write_register("CONTROL", 1)

    # Only START: the ignored values must not have landed. INT_ENABLE and
    # ZSTORE may be written at any time, so this frame flags nothing, and it
    # stores no depth because ZSTORE is sampled at frame start.
    frame = scene.add_frame(program=())
    frame.wait_status(STATUS_BINNING, STATUS_BINNING)
    frame.write_register("INT_ENABLE", 0x3)
    frame.write_register("CONTROL", 0x2)
    mixed_frame(frame, rng, 0x5200)
    frame.end()

    # Written again while idle, the new values hold
    frame = scene.add_frame(width=64, height=64, msaa=arith.MSAA_4X,
                            color_format=arith.CFMT_RGB565, depth_format=arith.ZFMT_D16,
                            pb_base=NEW_PB_BASE, clear_color=0x12345678)
    mixed_frame(frame, rng, 0x5400)
    frame.end()
    return scene
