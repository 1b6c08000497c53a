"""Error responses on every chunk read after the tile table; each list ends there, the frame completes and flags the error."""

from tnref.cases import derive

# depth_overlap's 16-entry table fills the first 128 bytes of the parameter buffer
PLUSARGS = "+err_id=1 +err_lo=10000080 +err_hi=1fffffff"


def build(seed):
    return derive("depth_overlap", "axi_error_chunks", seed)
