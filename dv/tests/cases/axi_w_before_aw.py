"""Write data taken ahead of its address: awready on 10% of clocks, wready on every clock, two small triangles at 64x64."""

from tnref.scene import Scene

PLUSARGS = "+w_ahead=1 +aw_ready=10"


def build(seed):
    scene = Scene("axi_w_before_aw", 64, 64, clear_color=0xFF102030)
    scene.state()
    scene.tri([(4.5, 3.25, 0x300000), (20.75, 6.5, 0x300000), (9.125, 18.0, 0x300000)], 0x3100)
    scene.tri([(40.25, 36.5, 0x500000), (58.0, 44.75, 0x500000), (44.5, 60.125, 0x500000)],
              0x3101)
    scene.end()
    return scene
