"""Error responses on every record and draw-state read; primitives are dropped, the frame completes and flags the error."""

from tnref.cases import derive

PLUSARGS = "+err_id=2 +err_lo=10000000 +err_hi=103fffff"


def build(seed):
    return derive("many_small", "axi_error_records", seed)
