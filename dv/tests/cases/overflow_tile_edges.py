"""Edges on tile boundaries in a 1x frame that overflows: shared vertical and horizontal edges on and next to the boundaries, diagonals through tile corners and slivers, layered additively so a sample covered twice or missed shows."""

from fractions import Fraction

from tnref import arith
from tnref.scene import Scene
from tnref.passes import RESERVE

# 4 by 3 tiles in both modes, two table granules and 44 pool granules above
# the reserve
POOL = RESERVE + 44
PB_SIZE = (2 + POOL) * 64
LAYERS = 8


def boundary_set(tile, sample_x, sample_y):
    """Triangles whose edges lie on the tile boundaries x = 2T and y = T, or pass
    through the samples at (sample_x, sample_y) inside the tile right of or below them."""
    t = tile
    on_x, on_y = 2 * t, t
    near_x, near_y = on_x + sample_x, on_y + sample_y
    return [
        # square on tile boundaries, diagonal through tile corners
        [(t, 0, 0), (3 * t, 0, 0), (3 * t, 2 * t, 0)],
        [(t, 0, 0), (3 * t, 2 * t, 0), (t, 2 * t, 0)],
        # shared vertical edge on x = 2T and one through the first sample column right of it
        [(on_x, 2 * t, 0), (on_x, 3 * t, 0), (t + 3, Fraction(5 * t, 2), 0)],
        [(on_x, 3 * t, 0), (on_x, 2 * t, 0), (near_x, Fraction(5 * t, 2), 0)],
        [(near_x, 3 * t, 0), (near_x, 2 * t, 0), (3 * t + 5, Fraction(5 * t, 2) + 1, 0)],
        # shared horizontal edge on y = T, and one through the first sample row below it
        [(0, on_y, 0), (t, on_y, 0), (Fraction(t, 2), 2, 0)],
        [(t, on_y, 0), (0, on_y, 0), (Fraction(t, 2), near_y, 0)],
        [(t, near_y, 0), (0, near_y, 0), (Fraction(t, 2) + 1, 2 * t - 1, 0)],
        # sliver on y = 2T reaching into the last tile column
        [(2 * t, 2 * t, 0), (4 * t, 2 * t, 0), (4 * t, 2 * t + Fraction(1, 2), 0)],
        # right triangle that meets its left neighbour tile only at x = 3T
        [(3 * t, 0, 0), (4 * t, 0, 0), (3 * t, t, 0)],
    ]


def layers(frame, handle):
    """Every layer adds a quarter of the shader color, with its own state."""
    sample = arith.sample_offsets(frame.msaa)[0]
    triangles = boundary_set(frame.tile, Fraction(sample[0], 256), Fraction(sample[1], 256))
    for layer in range(LAYERS):
        frame.state(blend=1, rgb_src=arith.BF_CONST_COLOR, rgb_dst=arith.BF_ONE,
                    a_src=arith.BF_CONST_ALPHA, a_dst=arith.BF_ONE,
                    const=(0x040 + layer, 0x030, 0x020 + 2 * layer, 0x030),
                    early=layer % 3 != 2)
        for index, vertices in enumerate(triangles):
            frame.tri(vertices, handle + 0x20 * layer + index)
    frame.end()


def build(seed):
    scene = Scene("overflow_tile_edges", 128, 96, clear_color=0x00000000, pb_size=PB_SIZE,
                  expect_overflow=True)
    layers(scene, 0xB000)
    return scene
