"""Tiles that end on a late quad, each followed by an empty tile and a tile with early depth."""

from tnref import arith
from tnref.scene import Scene


def build(seed):
    scene = Scene("handover_empty_tile", 256, 64, clear_color=0xFF102030)
    tile = scene.tile
    handle = 0x7A00

    # Every other tile is empty, so two tile changes follow a pending late quad
    for ty in range(scene.tiles_y):
        for tx in range(0, scene.tiles_x, 2):
            x, y = tile * tx, tile * ty
            right, bottom = x + tile, y + tile

            # Early floor, then an early cover behind it that only a lost depth shows
            scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LESS, early=1)
            scene.tri([(x, y, 0x800000), (right, y, 0x800000), (x, bottom, 0x800000)], handle)
            scene.tri([(right, bottom, 0x700000), (x, bottom, 0x700000), (right, y, 0x700000)],
                      handle + 1)
            scene.tri([(x, y, 0x900000), (right, y, 0x900000), (x, bottom, 0x900000)],
                      handle + 2)

            # Late blends at the tile's last quads, last in submission order
            scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LESS, early=0, blend=1,
                        rgb_src=arith.BF_SRC_ALPHA, rgb_dst=arith.BF_INV_SRC_ALPHA,
                        a_src=arith.BF_ONE, a_dst=arith.BF_INV_SRC_ALPHA)
            scene.tri([(right - 6, bottom - 6, 0x300000), (right, bottom - 6, 0x300000),
                       (right - 6, bottom, 0x300000)], handle + 3)
            scene.tri([(right, bottom - 4, 0x200000), (right - 4, bottom, 0x200000),
                       (right, bottom, 0x200000)], handle + 4)
            handle += 5
    scene.end()
    return scene
