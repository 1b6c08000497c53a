"""Every stencil operation in every slot, both faces, all functions, masks, saturation, wrap."""

from tnref import arith
from tnref.patterns import readout_stencil
from tnref.scene import Scene, face

CELL = 16
BASE = 0x800000
CLEAR_STENCIL = 0x5A

# (slot, facing, read mask, write mask) per column
COLUMNS = [
    ("sfail", 1, 0xFF, 0xFF),
    ("sfail", 0, 0x0F, 0xF3),
    ("zfail", 1, 0xFF, 0xFF),
    ("zfail", 0, 0xF0, 0x3D),
    ("zpass", 1, 0xFF, 0xFF),
    ("zpass", 0, 0x3C, 0xC3),
]

# Stencil function and reference that fail, or pass, on the cleared value
FAILING = [(arith.CMP_LESS, 0xFF), (arith.CMP_GREATER, 0x00), (arith.CMP_NEVER, 0x3C),
           (arith.CMP_NOTEQUAL, CLEAR_STENCIL)]
PASSING = [(arith.CMP_ALWAYS, 0x3C), (arith.CMP_EQUAL, CLEAR_STENCIL), (arith.CMP_LEQUAL, 0x00),
           (arith.CMP_GEQUAL, 0xFF)]


def tested_face(slot, op, func, ref, rmask, wmask):
    ops = dict(sfail=arith.SOP_KEEP, zfail=arith.SOP_KEEP, zpass=arith.SOP_KEEP)
    ops[slot] = op
    return face(func=func, ref=ref, rmask=rmask, wmask=wmask, **ops)


def build(seed):
    scene = Scene("stencil_ops", 128, 128, clear_color=0xFF000000, clear_depth=0xFFFFFF,
                  clear_stencil=CLEAR_STENCIL)

    # Flat depth everywhere, so a sloped triangle splits each cell into
    # depth-fail and depth-pass parts
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_ALWAYS)
    scene.tri([(0, 0, BASE), (256, 0, BASE), (0, 256, BASE)], 0x5000)

    # The other face turns every outcome into INVERT, so a wrong face shows
    wrong = face(func=arith.CMP_ALWAYS, sfail=arith.SOP_INVERT, zfail=arith.SOP_INVERT,
                 zpass=arith.SOP_INVERT)

    handle = 0x5100
    for op in range(8):
        early = op & 1
        y = CELL * op
        for column, (slot, facing, rmask, wmask) in enumerate(COLUMNS):
            x = CELL * column
            if slot == "sfail":
                func, ref = FAILING[op % 4]
            else:
                func, ref = PASSING[op % 4]
            tested = tested_face(slot, op, func, ref, rmask, wmask)
            front, back = (tested, wrong) if facing else (wrong, tested)
            scene.state(depth_test=1, depth_write=0, depth_func=arith.CMP_LESS, stencil_test=1,
                        early=early, front=front, back=back)

            # Two overlapping triangles, the second one sees the first one's result
            scene.tri([(x, y, BASE - 0x80000), (x + CELL, y, BASE + 0x80000),
                       (x, y + CELL, BASE - 0x80000)], handle, facing)
            scene.tri([(x + CELL, y + CELL, BASE - 0x40000), (x + 2, y + 4, BASE + 0x40000),
                       (x + CELL, y, BASE - 0x40000)], handle + 1, facing)
            handle += 2

        # Saturation and wrap: force the stencil near 0xFF or 0x00, then apply op twice
        for column, start in ((6, 0xFE), (7, 0x01)):
            x = CELL * column
            preset = face(func=arith.CMP_ALWAYS, zpass=arith.SOP_REPLACE, ref=start)
            scene.state(stencil_test=1, front=preset, back=preset)
            scene.tri([(x, y, 0), (x + CELL, y, 0), (x, y + CELL, 0)], handle)
            step = face(func=arith.CMP_ALWAYS, zpass=op, ref=0xA5)
            scene.state(stencil_test=1, front=step, back=wrong, early=early)
            scene.tri([(x, y, 0), (x + CELL, y, 0), (x, y + CELL, 0)], handle + 1)
            scene.tri([(x, y, 0), (x + CELL, y, 0), (x + CELL, y + CELL, 0)], handle + 2)
            handle += 3

    readout_stencil(scene, 0x5F00)
    scene.end()
    return scene
