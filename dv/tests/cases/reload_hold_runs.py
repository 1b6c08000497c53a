"""Tile-change idle time at 1x in reloading renders where a held tile passes its hold along a run of full tiles: tiles 1 to 8 have 1,088, 136, four times 1,088, 136 and 1,088 quads in each of the last three passes."""

from fractions import Fraction

from tnref import arith
from tnref.passes import pool_size
from tnref.scene import Scene

PLUSARGS = "+sh_lat=20 +sh_fixed=1 +mem_lat=100 +mem_fixed=1"

# Walk order from tile 1 on: F is a full tile, S a short one, "." an empty one.
# Tile (0, 0) takes only the one-quad spacers, so the pass boundaries, which
# the block places a few granules later than the admission rule alone, always
# fall among spacers and never split a copy of the pattern. With 175 granules
# above the reserve a pass holds about 170 triangles, so the frame renders in
# four passes and each of the last three has one copy.
PATTERN = "FSFFFFSF"
FULL_LAYERS = 4
ROOM = 175
LEAD = 223
SPACERS = 142
COPIES = 3
COPY_STEP = 0x40000
LAYER_STEP = 0x10000
SPACER_DEPTH = 0x900000


def spacers(scene, count, handle):
    """Small triangles in tile (0, 0), each over the top-left pixel of one quad, in quad order."""
    quads = scene.tile // 2
    side = Fraction(3, 2)
    for index in range(count):
        qy, qx = divmod(index % (quads * quads), quads)
        x, y = 2 * qx, 2 * qy
        z = SPACER_DEPTH
        scene.tri([(x, y, z), (x + side, y, z), (x, y + side, z)], handle)
        handle += 1
    return handle


def pattern(scene, kinds, top, handle, layers=FULL_LAYERS):
    """One copy of the pattern from tile 1 on, each layer nearer than the one before.

    A full tile gets layers of two triangles that meet on its anti-diagonal
    (1,088 quads at 1x with four layers), a short tile the first triangle of
    the top layer (136 quads at 1x).
    """
    tile = scene.tile
    for offset, kind in enumerate(kinds):
        ty, tx = divmod(offset + 1, scene.tiles_x)
        x, y = tile * tx, tile * ty
        if kind == "S":
            scene.tri([(x, y, top), (x + tile, y, top), (x, y + tile, top)], handle)
            handle += 1
        elif kind == "F":
            for layer in range(layers):
                z = top - LAYER_STEP * layer
                scene.tri([(x, y, z), (x + tile, y, z), (x, y + tile, z)], handle)
                scene.tri([(x + tile, y, z), (x + tile, y + tile, z), (x, y + tile, z)],
                          handle + 1)
                handle += 2
    return handle


def frame(scene, kinds, room, lead, count, copies, layers=FULL_LAYERS, step=COPY_STEP):
    """A pool of room granules above the reserve, lead spacers, then the copies with count spacers between them."""
    scene.pb_size = pool_size(scene, room)
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LEQUAL)
    handle = spacers(scene, lead, 0x7A000)
    for copy in range(copies):
        handle = pattern(scene, kinds, 0x800000 - step * copy, handle, layers)
        if copy + 1 < copies:
            handle = spacers(scene, count, handle)
    scene.end()


def build(seed):
    scene = Scene("reload_hold_runs", 32 * (len(PATTERN) + 1), 32, clear_color=0xFF405030,
                  expect_overflow=True)
    frame(scene, PATTERN, ROOM, LEAD, SPACERS, COPIES)
    return scene
