"""Shader returns of each 64 requests come back newest first."""

from tnref.cases import derive

PLUSARGS = "+sh_reverse=1 +mem_lat=100"


def build(seed):
    return derive("quad_rate_small", "returns_reversed", seed)
