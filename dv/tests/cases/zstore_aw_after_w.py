"""The tile_change_zstore_alternate frame with every write address taken only after its burst's first data beat, wready on 60% of clocks and write responses up to 200 clocks late."""

from tnref.cases import derive

PLUSARGS = "+aw_after_w=1 +w_ready=60 +write_lat=200 +sh_lat=20 +mem_lat=100"


def build(seed):
    return derive("tile_change_zstore_alternate", "zstore_aw_after_w", seed)
