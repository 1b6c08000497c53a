"""Every tile ends with late, blending, depth-writing quads at its first and last quads."""

from tnref import arith
from tnref.scene import Scene


def build(seed):
    scene = Scene("last_quad_late_blend", 128, 96, clear_color=0xFF000040)
    tile = scene.tile

    # Early opaque floor over the whole target
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LESS)
    scene.tri([(0, 0, 0x800000), (256, 0, 0x800000), (0, 256, 0x800000)], 0x7800)

    # Late blends at the first and last quad of every tile, last in submission order
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LESS, early=0, blend=1,
                rgb_src=arith.BF_SRC_ALPHA, rgb_dst=arith.BF_INV_SRC_ALPHA,
                a_src=arith.BF_ONE, a_dst=arith.BF_INV_SRC_ALPHA)
    handle = 0x7900
    for ty in range(scene.tiles_y):
        for tx in range(scene.tiles_x):
            x, y = tile * tx, tile * ty
            scene.tri([(x, y, 0x400000), (x + 4, y, 0x400000), (x, y + 4, 0x400000)], handle)
            right, bottom = x + tile, y + tile
            scene.tri([(right, bottom - 2, 0x300000), (right - 2, bottom, 0x300000),
                       (right, bottom, 0x300000)], handle + 1)
            scene.tri([(right - 2, bottom - 2, 0x200000), (right, bottom - 2, 0x200000),
                       (right - 2, bottom, 0x200000)], handle + 2)
            handle += 3

    # A second round on the same words, so a lost depth write changes the result
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LESS, early=0, blend=1,
                rgb_src=arith.BF_ONE, rgb_dst=arith.BF_ONE)
    for ty in range(scene.tiles_y):
        for tx in range(scene.tiles_x):
            right, bottom = tile * (tx + 1), tile * (ty + 1)
            scene.tri([(right - 2, bottom - 2, 0x280000), (right, bottom - 2, 0x180000),
                       (right - 2, bottom, 0x180000)], handle)
            handle += 1
    scene.end()
    return scene
