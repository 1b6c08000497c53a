"""Cull modes none, back, front and the unused code 3, for both facing bits and both windings."""

from tnref.scene import Scene

CELL = 16


def build(seed):
    scene = Scene("cull_modes", 64, 64, clear_color=0xFF404040)
    handle = 0x5800
    for mode in range(4):
        scene.state(cull=mode)
        y = CELL * mode
        for column in range(4):
            facing = column & 1
            x = CELL * column
            vertices = [(x + 1, y + 1, 0), (x + 15, y + 2, 0), (x + 3, y + 15, 0)]
            if column >= 2:
                vertices.reverse()
            scene.tri(vertices, handle, facing)
            handle += 1
    scene.end()
    return scene
