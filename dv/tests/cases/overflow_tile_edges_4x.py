"""The tile-edge layers of overflow_tile_edges at 4x on 16x16 tiles, where edges also pass through the rotated-grid samples next to the boundaries."""

from tnref import arith
from tnref.cases import module
from tnref.scene import Scene


def build(seed):
    pattern = module("overflow_tile_edges")
    scene = Scene("overflow_tile_edges_4x", 64, 48, msaa=arith.MSAA_4X, clear_color=0x00000000,
                  pb_size=pattern.PB_SIZE, expect_overflow=True)
    pattern.layers(scene, 0xC000)
    return scene
