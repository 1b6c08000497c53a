"""Thin, long, steep and far-vertex slivers, each probed by flat triangles at its exact depth."""

import math
from fractions import Fraction

from tnref import arith
from tnref.scene import Scene

WIDTH = 256
HEIGHT = 128
LIMIT = (1 << 21) - 1
PROBED_SAMPLES = 6


def exact_depth(vertices, x, y):
    """Plane through the vertices at (x, y), rounded to nearest."""
    (x0, y0, z0), (x1, y1, z1), (x2, y2, z2) = vertices
    area2 = (x1 - x0) * (y2 - y0) - (x2 - x0) * (y1 - y0)
    nx = (z1 - z0) * (y2 - y0) - (z2 - z0) * (y1 - y0)
    ny = (x1 - x0) * (z2 - z0) - (x2 - x0) * (z1 - z0)
    value = z0 + Fraction(nx * (x - x0) + ny * (y - y0), area2)
    return math.floor(value + Fraction(1, 2))


def covered_samples(vertices, msaa):
    tri = {"x": [v[0] for v in vertices], "y": [v[1] for v in vertices],
           "z": [v[2] for v in vertices]}
    rec = arith.setup_triangle(tri, WIDTH, HEIGHT, msaa)
    if rec is None:
        return []
    samples = []
    for py in range(rec["ymin"], rec["ymax"] + 1):
        for px in range(rec["xmin"], rec["xmax"] + 1):
            for ox, oy in arith.sample_offsets(msaa):
                x, y = 256 * px + ox, 256 * py + oy
                if arith.covered(rec, x, y, msaa):
                    samples.append((x, y))
    return samples


def clamp(value):
    return min(max(value, 0), LIMIT)


def probe_band(samples):
    """Two triangles around the covered samples, 2 pixels wide on each side."""
    first, last = min(samples), max(samples)
    dx, dy = last[0] - first[0], last[1] - first[1]
    if abs(dx) >= abs(dy):
        along, across = (256, 0), (0, 512)
    else:
        first, last = min(samples, key=lambda s: s[1]), max(samples, key=lambda s: s[1])
        along, across = (0, 256), (512, 0)
    start = (first[0] - along[0], first[1] - along[1])
    end = (last[0] + along[0], last[1] + along[1])
    corners = [(clamp(start[0] - across[0]), clamp(start[1] - across[1])),
               (clamp(end[0] - across[0]), clamp(end[1] - across[1])),
               (clamp(end[0] + across[0]), clamp(end[1] + across[1])),
               (clamp(start[0] + across[0]), clamp(start[1] + across[1]))]
    return [corners[0], corners[1], corners[2]], [corners[0], corners[2], corners[3]]


def add_sliver(scene, vertices, handle):
    """Draw a sliver, then flat probes at its exact depth and one below, at a few samples.

    The probes run in rising depth under LESS without depth writes, so each
    probed sample ends with the color of the last probe below its stored depth.
    A depth one LSB off changes that color.
    """
    samples = covered_samples(vertices, scene.msaa)
    assert samples, vertices
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LESS)
    scene.tri_raw(vertices, handle)

    step = max(1, len(samples) // PROBED_SAMPLES)
    probed = samples[::step][:PROBED_SAMPLES]
    levels = set()
    for x, y in probed:
        exact = exact_depth(vertices, x, y)
        levels.update(level for level in (exact - 1, exact) if 0 <= level <= arith.Z_MAX)

    bands = probe_band(samples)
    reached = set()
    for corners in bands:
        reached.update(covered_samples([(x, y, 0) for x, y in corners], scene.msaa))
    assert reached.issuperset(samples), vertices

    scene.state(depth_test=1, depth_write=0, depth_func=arith.CMP_LESS)
    for index, level in enumerate(sorted(levels)):
        for part, corners in enumerate(bands):
            scene.tri_raw([(x, y, level) for x, y in corners], handle + 2 * index + part + 1)


def thin(msaa, start, end, middle, offset, depths):
    """Sliver with an edge from start to end and a third vertex just beside it.

    The side of the third vertex decides whether samples on the edge count, so
    we take the side whose triangle covers something.
    """
    for sign in (1, -1):
        third = (middle[0] + sign * offset[0], middle[1] + sign * offset[1])
        vertices = [start + (depths[0],), end + (depths[1],), third + (depths[2],)]
        if covered_samples(vertices, msaa):
            return vertices
    raise AssertionError("sliver %s covers nothing" % (vertices,))


def far_sliver(msaa, sample, origin, depths):
    """Sliver from origin through one sample to a vertex near the coordinate limit.

    The edge direction is primitive, so the sample is the only one on the edge
    and |D| is one more than the number of steps. The plane terms reach 2**55
    LSB and more.
    """
    step = (sample[0] - origin[0], sample[1] - origin[1])
    while math.gcd(*step) != 1:
        origin = (origin[0], origin[1] + 1)
        step = (sample[0] - origin[0], sample[1] - origin[1])
    count = min((LIMIT - sample[0]) // step[0], (LIMIT - sample[1]) // step[1])
    far = (sample[0] + count * step[0], sample[1] + count * step[1])

    # Third vertex one lattice step off the edge: step[0]*ey - step[1]*ex = 1
    ey = pow(step[0], -1, step[1])
    ex = (step[0] * ey - 1) // step[1]
    for sign in (1, -1):
        for shift in range(count + 1):
            third = (far[0] - shift * step[0] + sign * ex, far[1] - shift * step[1] + sign * ey)
            if 0 <= third[0] <= LIMIT and 0 <= third[1] <= LIMIT:
                break
        vertices = [far + (depths[0],), origin + (depths[1],), third + (depths[2],)]
        if covered_samples(vertices, msaa):
            return vertices
    raise AssertionError("far sliver through %s covers nothing" % (sample,))


def build(seed, msaa=arith.MSAA_1X, name="sliver_depth"):
    scene = Scene(name, WIDTH, HEIGHT, msaa=msaa, clear_color=0xFF302010)
    ox, oy = arith.sample_offsets(msaa)[0]

    def at(px, py):
        return (256 * px + ox, 256 * py + oy)

    z_max = arith.Z_MAX
    handle = 0x5100

    # Thin and steep across, z = 0 on the long edge
    start = at(0, 0)
    handle += 0x40
    add_sliver(scene, [start + (0,), at(96, 32) + (0,),
                       (start[0] + 48 * 256 + 3, start[1] + 16 * 256, z_max - 1)], handle)

    # Long, depth rising along the edge through 32 samples
    handle += 0x40
    middle = at(64, 55)
    add_sliver(scene, thin(msaa, at(2, 40), at(126, 71), (middle[0], middle[1] + 128), (0, 1),
                           (0, z_max, 0x800000)), handle)

    # Half a pixel wide, depth falling across it
    handle += 0x40
    add_sliver(scene, [(2 * 256 + 64, 80 * 256 + 100, 0x100000),
                       (126 * 256 + 192, 81 * 256 + 20, 0x100000),
                       (64 * 256 + 51, 80 * 256 + 230, 0xF00000)], handle)

    # Steep in y, depth from the top to the bottom of the range
    handle += 0x40
    add_sliver(scene, thin(msaa, at(130, 1), at(137, 57), at(133, 25), (1, 0),
                           (0xFFFFF0, 0x000010, 0x7FFFFF)), handle)

    # Far vertex near x = 8141, so most of the edge is off the target
    handle += 0x40
    start = at(141, 2)
    add_sliver(scene, thin(msaa, start, (start[0] + 8000 * 256, start[1] + 4000 * 256),
                           at(241, 52), (1, 0), (0x200000, z_max, 0x200000)), handle)

    # One sample on an edge of about 2**21 units, where float64 is LSBs off
    handle += 0x40
    add_sliver(scene, far_sliver(msaa, at(250, 124), (51, 104 * 256 + 17), (z_max, 0, 0x123456)),
               handle)
    handle += 0x40
    add_sliver(scene, far_sliver(msaa, at(180, 100), (9000, 96 * 256 + 3), (0, z_max, z_max)),
               handle)

    scene.end()
    return scene
