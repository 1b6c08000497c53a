"""Error responses on every tile-unit access of a frame that overflows, so save writes and reload reads fail; the frame completes and flags the errors."""

from tnref.cases import derive

PLUSARGS = "+err_id=3"


def build(seed):
    return derive("overflow_mid_draw", "axi_error_reload", seed)
