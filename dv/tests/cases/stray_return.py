"""Stray shader returns right after reset and in mid-frame are dropped and counted."""

from tnref.cases import derive

PLUSARGS = "+stray=1"


def build(seed):
    return derive("many_small", "stray_return", seed)
