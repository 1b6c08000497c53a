"""Slivers whose planes cancel huge gradient terms at covered samples, checked by stored depth."""

from tnref import arith
from tnref.scene import Scene

Z_FAR = (1 << 24) - 2


def slivers(scene):
    # The sample (93.5, 31.5) sits on the left edge of the first sliver at depth 0, while
    # the plane climbs to Z_FAR over 3/256 pixel across it.
    scene.tri_raw([(128, 128, 0), (96 * 256 + 128, 32 * 256 + 128, 0),
                   (48 * 256 + 128 + 3, 16 * 256 + 128, Z_FAR)], 0x5100)

    # long edges through sample centres, far vertices off the target
    scene.tri_raw([(128, 64 * 256 + 128, 0), (6000 * 256 + 128, 2064 * 256 + 128, 0x000400),
                   (3000 * 256 + 128 + 3, 1064 * 256 + 128, Z_FAR)], 0x5101)
    scene.tri_raw([(40 * 256 + 128, 128, 0xFFFFFF), (2040 * 256 + 128, 6000 * 256 + 128, 0x000002),
                   (1040 * 256 + 128 + 3, 3000 * 256 + 128, 0x400000)], 0x5102)
    scene.tri_raw([(100 * 256 + 128, 128, 0x000800), (6190 * 256 + 128, 2436 * 256 + 128, 0x000800),
                   (3145 * 256 + 128 + 2, 1218 * 256 + 128, 0xFFF000)], 0x5103)

    # doubled area of one, Fibonacci deltas from a vertex on a sample position
    x0, y0 = 10 * 256 + 128, 60 * 256 + 128
    scene.tri_raw([(x0, y0, 0x123456), (x0 + 17711, y0 + 10946, 0x000001),
                   (x0 + 28657, y0 + 17711, 0xFEDCBA)], 0x5104)

    # horizontal and vertical slivers along 1x and 4x sample rows and columns
    for row in (128, 96):
        scene.tri_raw([(2 * 256, 90 * 256 + row, 0x000000), (126 * 256, 90 * 256 + row, 0xFFFFFF),
                       (64 * 256, 90 * 256 + row + 1, 0x7FFFFF)], 0x5105)
        scene.tri_raw([(110 * 256 + row, 4 * 256, 0xFFFFFF), (110 * 256 + row, 124 * 256, 0),
                       (110 * 256 + row + 1, 64 * 256, 0x000000)], 0x5106)

    # steep but not thin, the full depth range over three pixels
    scene.tri([(70, 70, 0), (73, 70, 0xFFFFFF), (70, 73, 0x800000)], 0x5107)
    scene.tri([(80, 70, 0xFFFFFF), (80.00390625, 76, 0), (86, 70.5, 0x000100)], 0x5108)


def build(seed):
    scene = Scene("sliver_planes", 128, 128, clear_color=0xFF101010, clear_depth=0xFFFFFF,
                  zstore=1)
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LESS)
    slivers(scene)
    scene.end()
    return scene
