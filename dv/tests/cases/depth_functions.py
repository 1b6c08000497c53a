"""Each of the 8 depth functions, with and without depth write, including exact equality."""

from tnref import arith
from tnref.scene import Scene

CELL = 32
BASE = 0x800000


def build(seed):
    scene = Scene("depth_functions", 128, 128, clear_color=0xFF101010)
    for func in range(8):
        for write in (0, 1):
            slot = 2 * func + write
            x = CELL * (slot % 4)
            y = CELL * (slot // 4)
            handle = 0x4400 + 8 * slot

            # Flat base at exactly BASE
            scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_ALWAYS)
            scene.tri([(x, y, BASE), (x + CELL, y, BASE), (x, y + CELL, BASE)], handle)
            scene.tri([(x + CELL, y + CELL, BASE), (x, y + CELL, BASE), (x + CELL, y, BASE)],
                      handle + 1)

            # Slope crossing the base, then a flat triangle exactly on it
            scene.state(depth_test=1, depth_write=write, depth_func=func)
            scene.tri([(x + 1, y + 1, BASE - 0x100000), (x + CELL - 1, y + 2, BASE + 0x100000),
                       (x + 3, y + CELL - 1, BASE)], handle + 2)
            scene.tri([(x + CELL, y + 8, BASE), (x + 8, y + CELL, BASE),
                       (x + CELL, y + CELL, BASE)], handle + 3)

            # Reveal where the base depth is still stored
            scene.state(depth_test=1, depth_write=0, depth_func=arith.CMP_EQUAL, blend=1,
                        rgb_src=arith.BF_ONE, rgb_dst=arith.BF_ONE,
                        a_src=arith.BF_ONE, a_dst=arith.BF_ZERO)
            scene.tri([(x, y, BASE), (x + CELL, y + CELL, BASE), (x, y + CELL, BASE)],
                      handle + 4)
    scene.end()
    return scene
