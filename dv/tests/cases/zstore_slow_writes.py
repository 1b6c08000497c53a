"""The tile_change_zstore_alternate frame on a slow write channel: awready on 25% and wready on 45% of clocks, write responses up to 300 clocks late and the B channel idle on 40% of clocks."""

from tnref.cases import derive

PLUSARGS = "+aw_ready=25 +w_ready=45 +write_lat=300 +b_idle=40 +sh_lat=20 +mem_lat=100"


def build(seed):
    return derive("tile_change_zstore_alternate", "zstore_slow_writes", seed)
