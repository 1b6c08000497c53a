"""The link of a multi-chunk list rewritten to name record 0's granule: the pointer check ends the list and sets POINTER."""

from tnref.cases import module

LOOP = module("chain_loop")

PLUSARGS = "+overwrite_addr=%08x +overwrite_data=%08x" % (LOOP.LINK_ADDRESS, LOOP.LINK_VALID)


def build(seed):
    return LOOP.build(seed, "chain_pointer")
