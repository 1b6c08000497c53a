"""A slow memory at 4x with the depth stored: awready on 60%, wready on 19% and arready on 62% of clocks, long read and response latencies, two small triangles, one pass."""

from tnref import arith
from tnref.scene import Scene

PLUSARGS = ("+aw_ready=60 +w_ready=19 +ar_ready=62 +read_lat=234 +read_lat_id0=110 "
            "+write_lat=261 +b_idle=44")


def build(seed):
    scene = Scene("slow_memory_4x", 96, 80, msaa=arith.MSAA_4X, color_format=arith.CFMT_RGB10A2,
                  clear_color=0xFF336699, zstore=1)
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LESS)

    # Tiles (3, 2) and (5, 4), so each waits behind the writebacks and depth
    # stores of the tiles ahead of it
    scene.tri([(50.5, 40.25, 0x400000), (61.75, 42.5, 0x500000), (54.125, 52.0, 0x600000)],
              0x5100)
    scene.tri([(80.5, 66.25, 0x400000), (91.75, 68.5, 0x500000), (84.125, 78.0, 0x600000)],
              0x5101)
    scene.end()
    return scene
