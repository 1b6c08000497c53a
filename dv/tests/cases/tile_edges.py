"""Edges on tile boundaries and shared edges through sample positions.

Every draw blends additively over a black target, so a sample covered twice
shows up as a brighter pixel.
"""

from tnref import arith
from tnref.scene import Scene


def build(seed):
    scene = Scene("tile_edges", 128, 128, clear_color=0x00000000)
    scene.state(blend=1, rgb_src=arith.BF_ONE, rgb_dst=arith.BF_ONE,
                a_src=arith.BF_ONE, a_dst=arith.BF_ONE)

    # Square on tile boundaries, split along a diagonal through tile corners
    scene.tri([(32, 32, 0), (96, 32, 0), (96, 96, 0)], 0x100)
    scene.tri([(32, 32, 0), (96, 96, 0), (32, 96, 0)], 0x101)

    # Right triangle touching its left neighbour tile only at x = 64.0
    scene.tri([(64, 0, 0), (96, 0, 0), (64, 32, 0)], 0x102)

    # Fan of four around a pixel centre, edges through pixel centres
    center = (112.5, 16.5, 0)
    corners = [(100.5, 4.5, 0), (124.5, 4.5, 0), (124.5, 28.5, 0), (100.5, 28.5, 0)]
    for index in range(4):
        scene.tri([center, corners[index], corners[(index + 1) % 4]], 0x110 + index)

    # Horizontal shared edge on a row of pixel centres
    scene.tri([(2.5, 100.5, 0), (28.5, 100.5, 0), (15.5, 90.5, 0)], 0x120)
    scene.tri([(28.5, 100.5, 0), (2.5, 100.5, 0), (15.5, 120.5, 0)], 0x121)

    # Vertical shared edge on a column of pixel centres, on both sides of y = 64
    scene.tri([(112.5, 40.5, 0), (112.5, 90.5, 0), (100.5, 64, 0)], 0x130)
    scene.tri([(112.5, 90.5, 0), (112.5, 40.5, 0), (124.5, 70, 0)], 0x131)

    # Thin sliver along the tile boundary y = 64
    scene.tri([(0, 64, 0), (30, 64, 0), (30, 64.5, 0)], 0x140)
    scene.end()
    return scene
