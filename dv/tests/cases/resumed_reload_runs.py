"""Tile-change idle time at 1x in reloading renders: the tile_change_zstore layers three times over a pool of 232 granules, seven passes."""

from tnref import arith, cases
from tnref.scene import Scene

PLUSARGS = "+sh_lat=20 +sh_fixed=1 +mem_lat=100 +mem_fixed=1"

# 128x64 at 1x has one table granule. With 32 granules above the reserve a
# pass holds about 27 triangles, so the 192 take seven passes, and the
# middle ones skip the tiles that their triangles miss.
GRANULES = 232
COPIES = 3
COPY_STEP = 0x40000


def build(seed):
    scene = Scene("resumed_reload_runs", 128, 64, clear_color=0xFF304050, expect_overflow=True)
    scene.pb_size = scene.table_bytes + 64 * GRANULES
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LEQUAL)
    layers = cases.module("tile_change_zstore").layers
    handle = 0x71000
    for copy in range(COPIES):
        handle = layers(scene, 0x800000 - COPY_STEP * copy, handle)
    scene.end()
    return scene
