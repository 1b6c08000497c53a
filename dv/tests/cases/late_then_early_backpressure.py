"""A late discard draw, then an early-depth draw on the same pixels, with backpressure."""

from tnref import arith
from tnref.scene import Scene

PLUSARGS = "+bp=1"


def build(seed):
    scene = Scene("late_then_early_backpressure", 64, 64, clear_color=0xFF000000)
    size = 64
    for round_index in range(12):
        z = 0xE00000 - 0x100000 * round_index
        shift = round_index % 4

        # Late: discards keep the older depth under LESS
        scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LESS, early=0)
        scene.tri([(shift, 0, z), (size, shift, z), (0, size, z)],
                  0x80000000 | (0x7000 + 2 * round_index))
        scene.tri([(size, size, z), (0, size - shift, z), (size - shift, 0, z)],
                  0x80000000 | (0x7000 + 2 * round_index + 1))

        # Early: slightly behind the late draw, so it shows only through discarded pixels
        scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LESS, early=1)
        scene.tri([(0, 0, z + 0x8000), (size, 0, z + 0x8000), (0, size, z + 0x8000)],
                  0x7100 + 2 * round_index)
        scene.tri([(size, size, z + 0x8000), (0, size, z + 0x8000), (size, 0, z + 0x8000)],
                  0x7100 + 2 * round_index + 1)
    scene.end()
    return scene
