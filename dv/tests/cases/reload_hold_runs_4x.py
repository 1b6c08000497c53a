"""Tile-change idle time at 4x in reloading renders where a held tile passes its hold along a run of full tiles: the reload_hold_runs frame on 16-pixel tiles, where a full tile has 288 quads and a short one 36."""

from tnref import arith, cases
from tnref.scene import Scene

PLUSARGS = "+sh_lat=20 +sh_fixed=1 +mem_lat=100 +mem_fixed=1"


def build(seed):
    runs = cases.module("reload_hold_runs")
    scene = Scene("reload_hold_runs_4x", 16 * (len(runs.PATTERN) + 1), 16, msaa=arith.MSAA_4X,
                  clear_color=0xFF503040, expect_overflow=True)
    runs.frame(scene, runs.PATTERN, runs.ROOM, runs.LEAD, runs.SPACERS, runs.COPIES)
    return scene
