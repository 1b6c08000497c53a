"""Random backpressure on every port under a mesh."""

from tnref.cases import derive

PLUSARGS = "+bp=1 +mem_lat=100"


def build(seed):
    return derive("mesh_256x128", "backpressure_mesh", seed)
