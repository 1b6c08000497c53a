"""Write address taken only after the burst's first data beat, over the axi_w_before_aw frame."""

from tnref.cases import derive

PLUSARGS = "+aw_after_w=1"


def build(seed):
    return derive("axi_w_before_aw", "axi_aw_after_w", seed)
