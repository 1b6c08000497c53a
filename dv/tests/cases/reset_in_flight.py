"""A reset with quads at the shaders and AXI bursts open; the models reset with the block and the frame runs again from the start."""

from tnref.cases import derive

PLUSARGS = "+reset_at=1500"


def build(seed):
    scene = derive("depth_overlap", "reset_in_flight", seed)
    scene.reset_needs = ("reset_quads_out", "reset_bursts_open")
    return scene
