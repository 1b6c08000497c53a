"""Error responses on every tile-table read; every list ends, the frame completes and flags the error."""

from tnref.cases import derive

PLUSARGS = "+err_id=1 +err_lo=10000000 +err_hi=10000fff"


def build(seed):
    return derive("depth_overlap", "axi_error_table", seed)
