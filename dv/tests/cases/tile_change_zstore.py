"""Tile-change idle time at 1x in a final render with ZSTORE: four full layers per tile, fixed shader and memory latencies."""

from tnref import arith
from tnref.scene import Scene

PLUSARGS = "+sh_lat=20 +sh_fixed=1 +mem_lat=100 +mem_fixed=1"
LAYERS = 4
LAYER_STEP = 0x10000


def layers(scene, top, handle, short=frozenset()):
    """Four layers of two triangles over each tile in walk order, each layer nearer than the one before.

    The two triangles of a layer share the tile's anti-diagonal, so a layer
    has 272 quads and the four have 1,088. A tile whose walk number is in
    short gets the top layer's first triangle alone, which is 136 quads.
    """
    tile = scene.tile
    for number in range(scene.tiles_x * scene.tiles_y):
        ty, tx = divmod(number, scene.tiles_x)
        x, y = tile * tx, tile * ty
        if number in short:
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
    scene = Scene("tile_change_zstore", 128, 64, clear_color=0xFF102030, zstore=1,
                  expect_overflow=False)
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LEQUAL)
    layers(scene, 0x800000, 0x70000)
    scene.end()
    return scene
