"""Tile-change idle time at 1x in a final render with ZSTORE, with tiles of 1,088, 136 and 1,088 quads repeating in walk order, so that full tiles follow short ones."""

from tnref import arith
from tnref.scene import Scene

PLUSARGS = "+sh_lat=20 +sh_fixed=1 +mem_lat=100 +mem_fixed=1"
LAYERS = 4
LAYER_STEP = 0x10000


def layers(scene, top, handle):
    """The tile_change_zstore layers over each tile in walk order, except that
    every third tile from the second on gets one triangle of the top layer
    alone.

    A full tile has four layers of 272 quads. The short tile's triangle covers
    the tile's upper left half with its diagonal, which is 136 quads.
    """
    tile = scene.tile
    for number in range(scene.tiles_x * scene.tiles_y):
        ty, tx = divmod(number, scene.tiles_x)
        x, y = tile * tx, tile * ty
        if number % 3 == 1:
            scene.tri([(x, y, top), (x + tile, y, top), (x, y + tile, top)], handle)
            handle += 1
            continue
        for layer in range(LAYERS):
            z = top - LAYER_STEP * layer
            scene.tri([(x, y, z), (x + tile, y, z), (x, y + tile, z)], handle)
            scene.tri([(x + tile, y, z), (x + tile, y + tile, z), (x, y + tile, z)], handle + 1)
            handle += 2
    return handle


def build(seed):
    scene = Scene("tile_change_zstore_short", 128, 64, clear_color=0xFF103020, zstore=1,
                  expect_overflow=False)
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LEQUAL)
    layers(scene, 0x800000, 0x74000)
    scene.end()
    return scene
