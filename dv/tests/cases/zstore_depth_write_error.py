"""The tile_change_zstore_alternate frame with error responses on the depth stores of tiles 1 to 3, whose saves meet the writebacks of the tiles before them. Those depth halves may be lost, and the rest of the frame must land."""

from tnref.cases import derive

# Tile 2's color half lies inside the range too, but a frame of one render
# never writes color to the save area.
PLUSARGS = "+err_id=3 +err_lo=30003000 +err_hi=30007fff +sh_lat=20 +mem_lat=100"


def build(seed):
    return derive("tile_change_zstore_alternate", "zstore_depth_write_error", seed)
