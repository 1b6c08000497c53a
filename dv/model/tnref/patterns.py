"""Geometry and state patterns shared by several scenes."""

from . import arith
from .scene import face

BLEND_CONST = (0x155, 0x2AA, 0x3FF, 0x1C0)
WRITE_MASKS = (0x1, 0x6, 0x8, 0x0, 0xB)


def blend_draws():
    """One blend setup per cell: every factor on both sides, every op code, write masks."""
    draws = []
    for factor in range(16):
        draws.append(dict(rgb_src=factor, rgb_dst=arith.BF_INV_SRC_ALPHA,
                          a_src=factor, a_dst=arith.BF_ONE))
        draws.append(dict(rgb_src=arith.BF_SRC_ALPHA, rgb_dst=factor,
                          a_src=arith.BF_INV_DST_ALPHA, a_dst=factor))
    for op in range(8):
        draws.append(dict(rgb_src=arith.BF_ONE, rgb_dst=arith.BF_ONE, rgb_op=op,
                          a_src=arith.BF_SRC_ALPHA, a_dst=arith.BF_DST_ALPHA, a_op=op))
        draws.append(dict(rgb_src=arith.BF_DST_COLOR, rgb_dst=arith.BF_CONST_COLOR,
                          rgb_op=op, a_src=arith.BF_CONST_ALPHA,
                          a_dst=arith.BF_INV_CONST_ALPHA, a_op=(op + 3) % 8))
    for mask in WRITE_MASKS:
        draws.append(dict(rgb_src=arith.BF_CONST_COLOR, rgb_dst=arith.BF_INV_CONST_ALPHA,
                          a_src=arith.BF_SRC_ALPHA_SAT, a_dst=arith.BF_ZERO,
                          write_mask=mask))
    return draws


def blend_matrix(scene, handle=0x800, cell=16, depth_test=0):
    """Blend cells over a partly opaque underlayer, so destination alpha varies.

    The underlayer is written without blending over the lower-left half of each
    cell. Two overlapping blended triangles follow, the second one over the
    result of the first.
    """
    columns = scene.width // cell
    for index, draw in enumerate(blend_draws()):
        x = cell * (index % columns)
        y = cell * (index // columns)
        scene.state(blend=0, depth_test=depth_test, depth_write=depth_test,
                    depth_func=arith.CMP_LEQUAL)
        scene.tri([(x, y, 0x400000), (x + cell, y + cell, 0x400000), (x, y + cell, 0x400000)],
                  handle + 3 * index)
        scene.state(blend=1, const=BLEND_CONST, depth_test=depth_test,
                    depth_func=arith.CMP_LEQUAL, **draw)
        scene.tri([(x, y, 0x300000), (x + cell, y, 0x300000), (x, y + cell, 0x300000)],
                  handle + 3 * index + 1)
        scene.tri([(x + cell, y + cell, 0x200000), (x + 1, y + 3, 0x200000),
                   (x + cell, y, 0x200000)], handle + 3 * index + 2)
    return len(blend_draws())


def discard_layers(scene, early, rounds=6, handle=0x1000):
    """Overlapping discard draws under LESS, each followed by an early-depth probe.

    The probe is flat at the layer's depth under LEQUAL, so it passes where a
    discarded pixel left an older, farther depth. Odd layers also count in the
    front-face stencil, which the readout at the end makes visible.
    """
    size = min(scene.width, scene.height)
    count = face(func=arith.CMP_ALWAYS, zpass=arith.SOP_INCR_WRAP, zfail=arith.SOP_INVERT,
                 wmask=0x7F)
    for layer in range(rounds):
        z = 0xC00000 - 0x100000 * layer
        inset = 2 * layer
        scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LESS, early=early,
                    stencil_test=layer & 1, front=count, blend=layer & 1,
                    rgb_src=arith.BF_SRC_ALPHA, rgb_dst=arith.BF_INV_SRC_ALPHA)
        scene.tri([(inset, inset, z), (size - 1, inset + 3, z + 0x40000),
                   (inset + 5, size - 1, z - 0x40000)], 0x80000000 | (handle + 4 * layer), 1)
        scene.tri([(size, size, z - 0x20000), (inset + 3, size - 2, z),
                   (size - 4, inset + 1, z)], 0x80000000 | (handle + 4 * layer + 1), 0)

        scene.state(depth_test=1, depth_write=0, depth_func=arith.CMP_LEQUAL, early=1)
        scene.tri([(0, 0, z), (size, 0, z), (0, size, z)], handle + 4 * layer + 2)

    readout_stencil(scene, handle + 0x100)


def readout_stencil(scene, handle):
    """Make every stored stencil bit visible in color, one additive pass per bit."""
    width, height = scene.width, scene.height
    for bit in range(8):
        probe = face(func=arith.CMP_EQUAL, ref=1 << bit, rmask=1 << bit, wmask=0)
        scene.state(stencil_test=1, front=probe, back=probe, blend=1,
                    rgb_src=arith.BF_CONST_COLOR, rgb_dst=arith.BF_ONE,
                    a_src=arith.BF_CONST_ALPHA, a_dst=arith.BF_ONE,
                    const=(0x07F, 0x07F, 0x07F, 0x07F))
        scene.tri([(0, 0, 0), (2 * width, 0, 0), (0, 2 * height, 0)], handle + bit)


def small_triangle(rng, cx, cy, box, z_range=(0x080000, 0xF80000)):
    """Raw vertices of a random triangle with a bounding box of about box pixels.

    (cx, cy) is the box's top-left pixel. Two vertices sit on opposite corners
    of the box and the third lies inside it.
    """
    span = box * 256 - 1
    x0, y0 = cx * 256 + rng.randint(0, 63), cy * 256 + rng.randint(0, 63)
    corners = [(x0, y0), (x0 + span, y0 + span)]
    if rng.getrandbits(1):
        corners = [(x0 + span, y0), (x0, y0 + span)]
    third = (x0 + rng.randint(0, span), y0 + rng.randint(0, span))
    vertices = [corners[0], third, corners[1]]
    if rng.getrandbits(1):
        vertices.reverse()
    return [(max(0, x), max(0, y), rng.randint(*z_range)) for x, y in vertices]


def mixed_frame(scene, rng, handle, count=24):
    """A frame of mixed work that scales to the target: a depth floor, then
    depth-tested, stencilled, blended, late and discarding draws. Only late
    draws discard, as the Interface specification asks of software.

    Stencil state is the same in every depth format, so a D16 frame shows that
    it changes nothing there.
    """
    width, height = scene.width, scene.height
    count_up = face(func=arith.CMP_ALWAYS, zpass=arith.SOP_INCR_SAT, zfail=arith.SOP_INVERT)
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_ALWAYS)
    scene.tri([(0, 0, 0xA00000), (2 * width, 0, 0xA00000), (0, 2 * height, 0xA00000)], handle)

    draws = [
        dict(depth_test=1, depth_write=1, depth_func=arith.CMP_LESS, stencil_test=1,
             front=count_up),
        dict(depth_test=1, depth_write=1, depth_func=arith.CMP_LEQUAL, early=0, blend=1,
             rgb_src=arith.BF_SRC_ALPHA, rgb_dst=arith.BF_INV_SRC_ALPHA),
        dict(depth_test=1, depth_write=0, depth_func=arith.CMP_GREATER, blend=1,
             rgb_src=arith.BF_ONE, rgb_dst=arith.BF_ONE, a_src=arith.BF_ZERO,
             a_dst=arith.BF_ONE),
        dict(depth_test=1, depth_write=1, depth_func=arith.CMP_LESS, early=0),
    ]
    for index in range(count):
        draw = draws[(index // 6) % len(draws)]
        if index % 6 == 0:
            scene.state(**draw)
        box_x = max(4, width // 3)
        box_y = max(4, height // 3)
        x = rng.randint(0, (width - 2) * 256)
        y = rng.randint(0, (height - 2) * 256)
        vertices = [(min(x + rng.randint(-box_x * 128, box_x * 256), (width + 8) * 256),
                     min(y + rng.randint(-box_y * 128, box_y * 256), (height + 8) * 256),
                     rng.randint(0x100000, 0xF00000)) for _ in range(3)]
        vertices = [(max(0, vx), max(0, vy), z) for vx, vy, z in vertices]
        # Discards only in late draws, as software keeps them
        discard = 0x80000000 if index % 5 == 4 and draw.get("early", 1) == 0 else 0
        scene.tri_raw(vertices, discard | (handle + 1 + index), facing=rng.getrandbits(1))

    # Stencil readout, so a wrong stencil value shows in color
    probe = face(func=arith.CMP_LESS, ref=0, rmask=0xFF, wmask=0)
    scene.state(stencil_test=1, front=probe, back=probe, blend=1,
                rgb_src=arith.BF_CONST_COLOR, rgb_dst=arith.BF_ONE,
                a_src=arith.BF_CONST_ALPHA, a_dst=arith.BF_ONE, const=(0x0C0, 0x040, 0, 0x100))
    scene.tri([(0, 0, 0), (2 * width, 0, 0), (0, 2 * height, 0)], handle + 0x100)


def random_face(rng):
    return face(func=rng.randrange(8), sfail=rng.randrange(8), zfail=rng.randrange(8),
                zpass=rng.randrange(8), ref=rng.randrange(256),
                rmask=rng.choice([0xFF, 0x0F, rng.randrange(256)]),
                wmask=rng.choice([0xFF, 0xF0, rng.randrange(256)]))


def random_draw(rng):
    """Draw state with every field drawn at random. Discards are left to the
    caller, which keeps them out of early draws."""
    blend = rng.random() < 0.5
    return dict(depth_test=int(rng.random() < 0.8), depth_write=rng.getrandbits(1),
                depth_func=rng.randrange(8), stencil_test=int(rng.random() < 0.4),
                early=rng.getrandbits(1), cull=rng.randrange(4), blend=int(blend),
                write_mask=rng.choice([0xF, 0xF, 0xF, rng.randrange(16)]),
                front=random_face(rng), back=random_face(rng),
                rgb_src=rng.randrange(16), rgb_dst=rng.randrange(16), rgb_op=rng.randrange(8),
                a_src=rng.randrange(16), a_dst=rng.randrange(16), a_op=rng.randrange(8),
                const=tuple(rng.randrange(1024) for _ in range(4)))


def random_frame(scene, rng, handle, draws=8, full_screen=True):
    """Random draws of random triangles, from slivers to triangles far larger
    than the target, with random facing. Late draws discard one pixel in four."""
    width, height = scene.width, scene.height
    if full_screen:
        scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_ALWAYS,
                    stencil_test=1, front=face(zpass=arith.SOP_REPLACE, ref=0x5A),
                    back=face(zpass=arith.SOP_REPLACE, ref=0xA5))
        scene.tri([(0, 0, 0x800000), (2 * width, 0, 0x800000), (0, 2 * height, 0x800000)],
                  handle, facing=rng.getrandbits(1))
    for draw in range(draws):
        state = random_draw(rng)
        scene.state(**state)
        discard = 0x80000000 if not state["early"] and rng.random() < 0.6 else 0
        for index in range(rng.randint(1, 10)):
            size = rng.choice([1, 3, 8, 8, 16, 16, 32, 2 * max(width, height)])
            x = rng.randint(-size // 2 * 256, width * 256)
            y = rng.randint(-size // 2 * 256, height * 256)
            vertices = [(max(0, x + rng.randint(0, size * 256)),
                         max(0, y + rng.randint(0, size * 256)),
                         rng.randrange(1 << 24)) for _ in range(3)]
            scene.tri_raw(vertices, discard | (handle + 0x40 * (draw + 1) + index),
                          facing=rng.getrandbits(1))


def cover_layers(scene, layers, handle, z_far=0xE00000, step=0x100000):
    """Whole-target layers of two triangles, each nearer than the last."""
    w, h = scene.width, scene.height
    for layer in range(layers):
        z = z_far - step * layer
        scene.tri([(0, 0, z), (w, 0, z), (w, h, z)], handle)
        scene.tri([(0, 0, z), (w, h, z), (0, h, z)], handle + 1)
        handle += 2
    return handle


def tiles_interior(scene, rng, count, tiles, handle, z=0x400000):
    """Small triangles, each inside one of the given tiles, taken in turn."""
    size = scene.tile
    for index in range(count):
        tile = tiles[index % len(tiles)]
        tx, ty = tile % scene.tiles_x, tile // scene.tiles_x
        box = rng.randint(4, size // 2)
        x = size * tx + rng.randint(0, size - box - 1)
        y = size * ty + rng.randint(0, size - box - 1)
        scene.tri_raw(small_triangle(rng, x, y, box, z_range=(z, z + 0x1000)), handle + index)
    return handle + count


def outside_corner(scene, rng, count, handle):
    """Triangles below and right of the target's bottom-right corner.

    Each box clamps onto the last tile, but the body lies beyond the line
    x + y = width + height + 2, so it reaches no tile and covers no sample.
    """
    w, h = scene.width, scene.height
    for index in range(count):
        reach = rng.randint(8, 24)
        line = w + h + 2 + rng.randint(0, 4)
        corners = [(line - h - reach, h + reach), (w + reach, line - w - reach),
                   (w + reach, h + reach)]
        scene.tri([(x, y, 0x200000) for x, y in corners], handle + index)
    return handle + count
