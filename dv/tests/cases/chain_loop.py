"""The link of a multi-chunk list rewritten to point at its own chunk: the chain bound ends the list and sets CHAIN."""

from tnref import arith
from tnref.scene import PB_BASE, PB_SIZE, Scene, face

WIDTH, HEIGHT = 64, 32
PAIRS = 40

# Granules from the top: the draw-state record and tile 0's head chunk (either
# order) at the first triangle, then tile 1's head chunk at the second
TABLE_BYTES = 64
GRANULES = (PB_SIZE - TABLE_BYTES) // 64
HEAD_TILE1 = GRANULES - 3
LINK_ADDRESS = PB_BASE + TABLE_BYTES + 64 * HEAD_TILE1 + 4 * 15
LINK_VALID = 1 << 31

PLUSARGS = "+overwrite_addr=%08x +overwrite_data=%08x" % (LINK_ADDRESS, LINK_VALID | HEAD_TILE1)


def build(seed, name="chain_loop"):
    scene = Scene(name, WIDTH, HEIGHT, clear_color=0xFF102030, clear_stencil=0, zstore=1)
    assert scene.table_bytes == TABLE_BYTES

    # Small additive blend and a wrapping stencil count, so every repeat of a chunk shows
    count = face(func=arith.CMP_ALWAYS, zpass=arith.SOP_INCR_WRAP)
    scene.state(stencil_test=1, front=count, back=count, blend=1,
                rgb_src=arith.BF_CONST_COLOR, rgb_dst=arith.BF_ONE,
                a_src=arith.BF_CONST_ALPHA, a_dst=arith.BF_ONE,
                const=(0x00C, 0x008, 0x006, 0x004))

    # Alternate tiles, so that every triangle is a run of its own in its list
    for pair in range(PAIRS):
        shift = pair % 8
        scene.tri([(1 + shift, 1, 0x100000), (31, 1 + shift, 0x100000), (1, 31, 0x100000)],
                  0x00400000 + 2 * pair)
        if pair % 2:
            corners = [(32, 0, 0x200000), (64, 0, 0x200000), (32, 32, 0x200000)]
        else:
            corners = [(64, 0, 0x200000), (64, 32, 0x200000), (32, 32, 0x200000)]
        scene.tri(corners, 0x00400001 + 2 * pair)
    scene.end()
    return scene
