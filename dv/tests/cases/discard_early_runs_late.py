"""Discarding quads of early-depth draws that run late, behind a pending late quad at the same position and across tile changes, at 1x and 4x."""

import numpy as np

from tnref import arith
from tnref.patterns import readout_stencil
from tnref.scene import Scene, face

PLUSARGS = "+sh_lat=60"
CELL = 16


def discard_handles(width, height, first, count):
    """Discarding handles with the most wholly discarded quads on the target."""
    py, px = np.mgrid[0:height, 0:width].astype(np.int64)
    ranked = []
    for low in range(first, first + 64 * count):
        handle = 0x80000000 | low
        _, discard = arith.shader_color_array(handle, px, py)
        whole = discard.reshape(height // 2, 2, width // 2, 2).all(axis=(1, 3)).sum()
        ranked.append((-int(whole), handle))
    return [handle for _, handle in sorted(ranked)[:count]]


def square(frame, x, y, size, z, handle):
    frame.tri([(x, y, z), (x + size, y, z), (x, y + size, z)], handle)
    frame.tri([(x + size, y + size, z), (x, y + size, z), (x + size, y, z)], handle + 1)


def draw_frame(frame, handle):
    width, height = frame.width, frame.height
    count = face(func=arith.CMP_ALWAYS, zpass=arith.SOP_INCR_WRAP, zfail=arith.SOP_INVERT)
    early_discard = dict(depth_test=1, depth_write=1, depth_func=arith.CMP_LESS, early=1,
                         stencil_test=1, front=count)
    handles = discard_handles(width, height, handle, 4)

    # Every tile starts with an early discarding draw, while the tile before
    # still drains the late draw that ends every list.
    frame.state(**early_discard)
    square(frame, 0, 0, max(width, height), 0xE00000, handles[0])

    # Per cell: late quads, then early discarding quads at the same positions
    # while the late ones are still at the shaders, then a probe that shows
    # where the discarded pixels wrote depth.
    for layer in range(3):
        z_late = 0xC00000 - 0x200000 * layer
        z_early = z_late - 0x080000
        for y in range(0, height, CELL):
            for x in range(0, width, CELL):
                frame.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LESS, early=0)
                square(frame, x, y, CELL, z_late, handle + 0x100 + 2 * (x + y))
                frame.state(**early_discard)
                square(frame, x, y, CELL, z_early, handles[1 + layer])
                frame.state(depth_test=1, depth_write=0, depth_func=arith.CMP_EQUAL, early=1,
                            blend=1, rgb_src=arith.BF_ONE, rgb_dst=arith.BF_INV_SRC_ALPHA)
                square(frame, x, y, CELL, z_early, handle + 0x400 + 2 * (x + y) + layer)

    readout_stencil(frame, handle + 0x800)

    frame.state(depth_test=1, depth_write=0, depth_func=arith.CMP_ALWAYS, early=0, blend=1,
                rgb_src=arith.BF_CONST_ALPHA, rgb_dst=arith.BF_ONE, const=(0, 0, 0, 0x080))
    square(frame, 0, 0, max(width, height), 0x100000, handle + 0x900)
    frame.end()


def build(seed):
    scene = Scene("discard_early_runs_late", 128, 64, clear_color=0xFF102030,
                  clear_stencil=0x40)
    draw_frame(scene, 0x9000)
    scene.expect_counts = {"late_discard_quads": 100, "late_whole_discard_quads": 4}
    frame = scene.add_frame(width=64, height=32, msaa=arith.MSAA_4X, clear_color=0xFF302010)
    draw_frame(frame, 0xA000)
    frame.expect_counts = {"late_discard_quads": 100, "late_whole_discard_quads": 4}
    return scene
