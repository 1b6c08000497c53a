"""Error responses on every list-unit write; the walker's bounds checks keep the frame finite."""

from tnref.cases import derive

PLUSARGS = "+err_id=0 +err_lo=10000000 +err_hi=103fffff"


def build(seed):
    return derive("mesh_256x128", "axi_error_writes", seed)
