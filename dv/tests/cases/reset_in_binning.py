"""A reset in the middle of binning, with packets half taken and list writes open; the models reset with the block and the frame runs again from the start."""

from tnref.cases import derive

PLUSARGS = "+reset_at=2500 +mem_lat=60"


def build(seed):
    scene = derive("mesh_256x128", "reset_in_binning", seed)
    scene.reset_needs = ("reset_packets_taken", "reset_bursts_open")
    return scene
