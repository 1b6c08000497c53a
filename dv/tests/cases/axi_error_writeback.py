"""Error responses on every framebuffer write; the frame completes and flags the error."""

from tnref.cases import derive

PLUSARGS = "+err_id=3"


def build(seed):
    return derive("one_triangle", "axi_error_writeback", seed)
