"""Tile-change idle time at 1x in a final render with ZSTORE, where tiles 1 and 5 in walk order have 486 quads and the rest 1,088, so that the save after a medium tile waits only briefly for a writeback."""

from tnref import arith, cases
from tnref.scene import Scene

PLUSARGS = "+sh_lat=20 +sh_fixed=1 +mem_lat=100 +mem_fixed=1"
MEDIUM = frozenset((1, 5))
CORNERS = (32, 24)


def build(seed):
    scene = Scene("tile_change_zstore_medium", 128, 64, clear_color=0xFF203010, zstore=1,
                  expect_overflow=False)
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LEQUAL)
    full = cases.module("tile_change_zstore")
    tile = scene.tile
    handle = 0x78000
    for number in range(scene.tiles_x * scene.tiles_y):
        ty, tx = divmod(number, scene.tiles_x)
        x, y = tile * tx, tile * ty
        layers = 1 if number in MEDIUM else full.LAYERS
        for layer in range(layers):
            z = 0x800000 - full.LAYER_STEP * layer
            scene.tri([(x, y, z), (x + tile, y, z), (x, y + tile, z)], handle)
            scene.tri([(x + tile, y, z), (x + tile, y + tile, z), (x, y + tile, z)], handle + 1)
            handle += 2
        if number in MEDIUM:
            # corner triangles, each nearer than the layer before it
            for step, size in enumerate(CORNERS, 1):
                z = 0x800000 - full.LAYER_STEP * step
                scene.tri([(x, y, z), (x + size, y, z), (x, y + size, z)], handle)
                handle += 1
    scene.end()
    return scene
