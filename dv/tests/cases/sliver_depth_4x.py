"""The slivers of sliver_depth at 4x, placed on sample 0 of the rotated grid."""

from tnref import arith
from tnref.cases import module


def build(seed):
    return module("sliver_depth").build(seed, arith.MSAA_4X, "sliver_depth_4x")
