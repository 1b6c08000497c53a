"""Tile-change idle time at 1x in reloading renders where a held tile is followed by empty tiles: tiles 1 to 10 are full, short, full, two empty, two full, short, full and empty in each of the last three passes, with ZSTORE."""

from tnref import cases
from tnref.scene import Scene

PLUSARGS = "+sh_lat=20 +sh_fixed=1 +mem_lat=100 +mem_fixed=1"

# A later partial render skips tiles 4 and 5, so held tile 3 hands over to
# tile 6, and it visits the empty last tile right after held tile 9. ZSTORE
# gives the final render a depth save as well, so it holds tile 3 in the same
# way and then visits tiles 4 and 5 without quads. The spacers in tile (0, 0)
# are placed as in reload_hold_runs.
PATTERN = "FSF..FFSF."
ROOM = 175
LEAD = 235
SPACERS = 150
COPIES = 3


def build(seed):
    scene = Scene("reload_hold_empty", 32 * (len(PATTERN) + 1), 32, clear_color=0xFF305040,
                  zstore=1, expect_overflow=True)
    scene.expect_skipped = 2 * (COPIES - 1)
    cases.module("reload_hold_runs").frame(scene, PATTERN, ROOM, LEAD, SPACERS, COPIES)
    return scene
