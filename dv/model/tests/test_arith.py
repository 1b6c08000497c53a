"""Hand-computed checks of the reference arithmetic (pytest or plain python3)."""

import math
import os
import random
import sys
from fractions import Fraction

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), ".."))

from tnref import arith  # noqa: E402
from tnref.scene import fixed  # noqa: E402


def make_tri(vertices, facing=1, handle=0):
    return {"x": [fixed(v[0]) for v in vertices],
            "y": [fixed(v[1]) for v in vertices],
            "z": [v[2] for v in vertices],
            "facing": facing, "handle": handle}


def coverage_count(rec, width, height, msaa=arith.MSAA_1X):
    count = 0
    for py in range(height):
        for px in range(width):
            for ox, oy in arith.sample_offsets(msaa):
                if arith.covered(rec, 256 * px + ox, 256 * py + oy, msaa):
                    count += 1
    return count


def test_right_triangle_coverage():
    # Hypotenuse x + y = 8 passes through 8 pixel centres and is a bottom-right edge
    rec = arith.setup_triangle(make_tri([(0, 0, 0), (8, 0, 0), (0, 8, 0)]), 64, 64, 0)
    assert coverage_count(rec, 16, 16) == 28

    # Vertices on pixel centres: left and top edges count, the hypotenuse does not
    rec = arith.setup_triangle(make_tri([(0.5, 0.5, 0), (8.5, 0.5, 0), (0.5, 8.5, 0)]),
                               64, 64, 0)
    assert coverage_count(rec, 16, 16) == 36

    # Reversed winding covers the same samples
    rec = arith.setup_triangle(make_tri([(0.5, 0.5, 0), (0.5, 8.5, 0), (8.5, 0.5, 0)]),
                               64, 64, 0)
    assert coverage_count(rec, 16, 16) == 36


def test_shared_edge_covered_once():
    corners = [(0.5, 0.5, 0), (8.5, 0.5, 0), (8.5, 8.5, 0), (0.5, 8.5, 0)]
    first = arith.setup_triangle(make_tri([corners[0], corners[1], corners[2]]), 32, 32, 0)
    second = arith.setup_triangle(make_tri([corners[0], corners[2], corners[3]]), 32, 32, 0)
    for py in range(12):
        for px in range(12):
            x, y = 256 * px + 128, 256 * py + 128
            hits = arith.covered(first, x, y, 0) + arith.covered(second, x, y, 0)
            assert hits == (1 if px < 8 and py < 8 else 0), (px, py, hits)


def test_fan_centre_covered_once():
    centre = (4.5, 4.5, 0)
    ring = [(0.5, 0.5, 0), (8.5, 0.5, 0), (8.5, 8.5, 0), (0.5, 8.5, 0)]
    recs = [arith.setup_triangle(make_tri([centre, ring[i], ring[(i + 1) % 4]]), 32, 32, 0)
            for i in range(4)]
    for py in range(10):
        for px in range(10):
            hits = sum(arith.covered(rec, 256 * px + 128, 256 * py + 128, 0) for rec in recs)
            assert hits == (1 if px < 8 and py < 8 else 0), (px, py, hits)


def test_culls():
    base = [(1, 1, 0), (9, 1, 0), (1, 9, 0)]
    assert arith.setup_triangle_reason(make_tri([(1, 1, 0), (5, 5, 0), (9, 9, 0)]),
                                       64, 64, 0)[1] == "zero_area"
    assert arith.setup_triangle_reason(make_tri(base, facing=0), 64, 64, 0,
                                       arith.CULL_BACK)[1] == "cull_back"
    assert arith.setup_triangle_reason(make_tri(base, facing=1), 64, 64, 0,
                                       arith.CULL_FRONT)[1] == "cull_front"
    assert arith.setup_triangle_reason(make_tri(base, facing=1), 64, 64, 0,
                                       arith.CULL_BACK)[1] is None
    assert arith.setup_triangle_reason(make_tri([(70, 1, 0), (90, 1, 0), (70, 9, 0)]),
                                       64, 64, 0)[1] == "off_target"
    assert arith.setup_triangle_reason(make_tri([(1, 1, 0), (8192, 1, 0), (1, 9, 0)]),
                                       64, 64, 0)[1] == "coord"
    assert arith.setup_triangle(make_tri([(1, 1, 0), (8191.99609375, 1, 0), (1, 9, 0)]),
                                64, 64, 0)["xmax"] == 63


def test_record_layout():
    rec = arith.setup_triangle(make_tri([(40, 40, 10), (50, 40, 20), (40, 50, 30)],
                                        handle=0xDEADBEEF), 128, 128, 0)
    value = arith.record_to_int(rec)
    assert value >> 484 == 0
    assert (value >> 451) & 0xFFFFFFFF == 0xDEADBEEF
    assert (value >> 403) & 0xFFF == 40
    assert (value >> 483) & 1 == 1
    assert arith.int_to_record(value) == rec
    mask = (1 << 43) - 1
    assert rec["GX"] != 0 and rec["GY"] != 0
    assert (value >> 267) & mask == rec["ZA"] & mask
    assert (value >> 310) & mask == rec["GX"] & mask
    assert (value >> 353) & mask == rec["GY"] & mask
    assert (value >> 396) & 0x7F == 0
    # Anchor is tile (1, 1), so E at (32, 32) pixels
    assert rec["E1"] == rec["A1"] * (32 * 256 - 40 * 256) + rec["B1"] * (32 * 256 - 50 * 256)


def exact_gradient(numerator, area2):
    quotient = Fraction(32 * numerator * (1 << 18), area2)
    magnitude = math.floor(abs(quotient) + Fraction(1, 2))
    return magnitude if quotient >= 0 else -magnitude


def plane_terms(tri):
    xs, ys, zs = tri["x"], tri["y"], tri["z"]
    dx1, dy1 = xs[1] - xs[0], ys[1] - ys[0]
    dx2, dy2 = xs[2] - xs[0], ys[2] - ys[0]
    area2 = dx1 * dy2 - dx2 * dy1
    nx = (zs[1] - zs[0]) * dy2 - (zs[2] - zs[0]) * dy1
    ny = dx1 * (zs[2] - zs[0]) - dx2 * (zs[1] - zs[0])
    return area2, nx, ny


def test_depth_plane():
    # Depth grows by 1000 per pixel in x, so the centre of pixel (3, 2) is at 3500
    rec = arith.setup_triangle(make_tri([(0, 0, 0), (16, 0, 16000), (0, 16, 0)]), 64, 64, 0)
    assert rec["GX"] == 125 << 18
    assert rec["GY"] == 0
    assert arith.sample_depth(rec, 3 * 256 + 128, 2 * 256 + 128, 0) == 3500


def test_sliver_example():
    tri = make_tri([(0.5, 0.5, 0), (96.5, 32.5, 0),
                    (48.5 + Fraction(3, 256), 16.5, (1 << 24) - 2)])
    area2, nx, _ = plane_terms(tri)
    assert area2 == -24576
    assert nx == -((1 << 24) - 2) * 8192
    assert arith.gradient(nx, area2) == 46912490526037
    assert arith.wrap(46912490526037) == 2932025414997

    rec = arith.setup_triangle(tri, 128, 64, 0)
    assert rec["GX"] == 2932025414997
    assert arith.int_to_record(arith.record_to_int(rec))["GX"] == 2932025414997
    x, y = 93 * 256 + 128, 31 * 256 + 128
    assert arith.covered(rec, x, y, 0)
    assert arith.sample_depth(rec, x, y, 0) == 0


def test_gradient_rounding():
    # Ties go away from zero: 32 * 1 / 2**24 is half a unit of 2**-18
    assert arith.gradient(1, 1 << 24) == 1
    assert arith.gradient(-1, 1 << 24) == -1
    assert arith.gradient(1, -(1 << 24)) == -1
    assert arith.gradient(1, (1 << 24) + 1) == 0
    assert arith.gradient(0, -5) == 0

    rng = random.Random(3)
    for _ in range(5000):
        area2 = rng.choice([1, -1]) * rng.randint(1, 1 << rng.randint(1, 44))
        numerator = rng.randint(-(1 << 46) + 1, (1 << 46) - 1)
        assert arith.gradient(numerator, area2) == exact_gradient(numerator, area2)


def test_wrap():
    assert arith.wrap((1 << 42) - 1) == (1 << 42) - 1
    assert arith.wrap(1 << 42) == -(1 << 42)
    assert arith.wrap(-(1 << 42) - 1) == (1 << 42) - 1
    values = np.array([-(1 << 50) - 7, -1, 0, 5 << 42], dtype=np.int64)
    assert list(arith.wrap(values)) == [arith.wrap(int(v)) for v in values]


def test_anchor_depth_uses_low_48_bits():
    # D = -1, so the gradients need about 70 bits
    tri = {"x": [0, (1 << 21) - 1, (1 << 21) - 2], "y": [0, (1 << 21) - 2, (1 << 21) - 3],
           "z": [0, (1 << 24) - 1, 0]}
    area2, nx, ny = plane_terms(tri)
    assert area2 == -1
    gx, gy = exact_gradient(nx, area2), exact_gradient(ny, area2)
    assert max(abs(gx), abs(gy)) >= 1 << 66
    rec = arith.setup_triangle(tri, 4096, 4096, 0)
    ax, ay = arith.record_anchor(rec, 0)
    mask = (1 << 48) - 1
    low = ((gx & mask) * (ax - tri["x"][0]) + (gy & mask) * (ay - tri["y"][0])) >> 5
    assert rec["ZA"] == arith.wrap((tri["z"][0] << 18) + low)
    assert (rec["GX"], rec["GY"]) == (arith.wrap(gx), arith.wrap(gy))


def random_triangle(rng, kind):
    limit = (1 << 21) - 1
    if kind == "sliver":
        x0, y0 = rng.randint(0, 1 << 20), rng.randint(0, 1 << 20)
        length = 1 << rng.randint(8, 20)
        x1 = min(x0 + rng.randint(-length, length), limit)
        y1 = min(y0 + rng.randint(-length, length), limit)
        t = Fraction(rng.randint(1, 255), 256)
        x2 = min(max(round(x0 + t * (x1 - x0)) + rng.randint(-3, 3), 0), limit)
        y2 = min(max(round(y0 + t * (y1 - y0)) + rng.randint(-3, 3), 0), limit)
        xs, ys = [max(x0, 0), max(x1, 0), x2], [max(y0, 0), max(y1, 0), y2]
    else:
        scale = 1 << (12 if kind == "small" else 21)
        x0, y0 = rng.randint(0, 1 << 20), rng.randint(0, 1 << 20)
        xs = [min(max(x0 + rng.randint(-scale, scale), 0), limit) for _ in range(3)]
        ys = [min(max(y0 + rng.randint(-scale, scale), 0), limit) for _ in range(3)]
    zs = [rng.choice([0, arith.Z_MAX, rng.randint(0, arith.Z_MAX)]) for _ in range(3)]
    return {"x": xs, "y": ys, "z": zs}


def candidate_samples(rng, tri, rec, msaa):
    """Random samples of the box and samples next to points on every edge."""
    offsets = arith.sample_offsets(msaa)
    pixels = [(rng.randint(rec["xmin"], rec["xmax"]), rng.randint(rec["ymin"], rec["ymax"]))
              for _ in range(40)]
    for a, b in ((0, 1), (1, 2), (2, 0)):
        for _ in range(40):
            t = rng.random()
            x = int(tri["x"][a] + t * (tri["x"][b] - tri["x"][a])) >> 8
            y = int(tri["y"][a] + t * (tri["y"][b] - tri["y"][a])) >> 8
            pixels += [(x + i, y + j) for i in (-1, 0, 1) for j in (-1, 0, 1)]
    samples = set()
    for px, py in pixels:
        if rec["xmin"] <= px <= rec["xmax"] and rec["ymin"] <= py <= rec["ymax"]:
            samples.update((256 * px + ox, 256 * py + oy) for ox, oy in offsets)
    return sorted(samples)


def test_plane_at_covered_samples():
    rng = random.Random(11)
    width = height = 4096
    counted = {"sliver": 0, "small": 0, "large": 0}
    for index in range(600):
        kind = ("sliver", "small", "large")[index % 3]
        msaa = index % 2
        tri = random_triangle(rng, kind)
        rec = arith.setup_triangle(tri, width, height, msaa)
        if rec is None:
            continue
        area2, nx, ny = plane_terms(tri)
        gx, gy = exact_gradient(nx, area2), exact_gradient(ny, area2)
        ax, ay = arith.record_anchor(rec, msaa)
        x0, y0, z0 = tri["x"][0], tri["y"][0], tri["z"][0]
        anchor_depth = (z0 << 18) + (gx * (ax - x0) + gy * (ay - y0)) // 32

        for x, y in candidate_samples(rng, tri, rec, msaa):
            if not arith.covered(rec, x, y, msaa):
                continue
            counted[kind] += 1
            exact = z0 + Fraction(nx * (x - x0) + ny * (y - y0), area2)
            assert min(tri["z"]) <= exact <= max(tri["z"])
            assert (x - ax) % 32 == 0 and (y - ay) % 32 == 0
            plane = anchor_depth + gx * (x - ax) // 32 + gy * (y - ay) // 32
            assert -(1 << 42) <= plane < 1 << 42, (tri, x, y)
            assert arith.plane_value(rec, x, y, msaa) == plane, (tri, x, y)
            assert abs(Fraction(plane, 1 << 18) - exact) <= Fraction(1, 4) + Fraction(1, 1 << 18)
            nearest = math.floor(exact + Fraction(1, 2))
            assert abs(int(arith.sample_depth(rec, x, y, msaa)) - nearest) <= 1, (tri, x, y)
    assert min(counted.values()) >= 200, counted


def test_tile_overlap_boundaries():
    rec = arith.setup_triangle(make_tri([(64, 0, 0), (96, 0, 0), (64, 32, 0)]), 128, 128, 0)
    assert arith.tile_range(rec, 0) == (2, 0, 3, 1)
    assert arith.tile_overlap(rec, 2, 0, 0)
    assert not arith.tile_overlap(rec, 3, 0, 0)
    assert not arith.tile_overlap(rec, 2, 1, 0)
    assert not arith.tile_overlap(rec, 3, 1, 0)


def test_blend_by_hand():
    state = {"blend": 1, "write_mask": 0xF, "const": [0, 0, 0, 0],
             "rgb_src": arith.BF_SRC_ALPHA, "rgb_dst": arith.BF_INV_SRC_ALPHA,
             "rgb_op": arith.BOP_ADD, "a_src": arith.BF_ONE, "a_dst": arith.BF_ZERO,
             "a_op": arith.BOP_ADD}
    # s = 200, sa = 128, d = 100: 200*128/255 -> 100 and 100*127/255 -> 50
    dst = 100 | 100 << 8 | 100 << 16 | 7 << 24
    out = arith.blend_color([800, 800, 800, 512], dst, state, arith.CFMT_RGBA8)
    assert out == 150 | 150 << 8 | 150 << 16 | 128 << 24

    # Write mask keeps G and A
    state["write_mask"] = 0x5
    out = arith.blend_color([800, 800, 800, 512], dst, state, arith.CFMT_RGBA8)
    assert out == 150 | 100 << 8 | 150 << 16 | 7 << 24

    # RGB565 has no alpha, so DST_ALPHA is one and the blend adds the full destination
    state.update(write_mask=0xF, rgb_src=arith.BF_ONE, rgb_dst=arith.BF_DST_ALPHA)
    out = arith.blend_color([320, 320, 320, 0], 3 << 11 | 5 << 5 | 7, state,
                            arith.CFMT_RGB565)
    assert out == 13 << 11 | 25 << 5 | 17

    # RGB10A2 destination alpha 1 of 3 reads as 341 for a 10-bit channel
    state.update(rgb_src=arith.BF_ZERO, rgb_dst=arith.BF_DST_ALPHA,
                 a_src=arith.BF_ZERO, a_dst=arith.BF_ONE)
    out = arith.blend_color([0, 0, 0, 0], 1023 | 1 << 30, state, arith.CFMT_RGB10A2)
    assert out == 341 | 1 << 30


def test_blend_mul_rounds_to_nearest():
    for bits in (2, 5, 6, 8, 10):
        one = (1 << bits) - 1
        x, f = np.meshgrid(np.arange(one + 1), np.arange(one + 1))
        want = (2 * x * f + one) // (2 * one)
        assert (arith.blend_mul(x, f, bits) == want).all(), bits


def test_stencil_and_depth():
    face = {"func": arith.CMP_LESS, "sfail": arith.SOP_KEEP, "zfail": arith.SOP_INCR_SAT,
            "zpass": arith.SOP_REPLACE, "ref": 0x3C, "rmask": 0xFF, "wmask": 0x0F}
    assert int(arith.stencil_update(0xA5, arith.SOP_REPLACE, face)) == 0xAC
    face["wmask"] = 0xFF
    assert int(arith.stencil_update(255, arith.SOP_INCR_SAT, face)) == 255
    assert int(arith.stencil_update(0, arith.SOP_DECR_WRAP, face)) == 255
    assert int(arith.stencil_update(0, arith.SOP_DECR_SAT, face)) == 0
    assert int(arith.stencil_update(0x0F, arith.SOP_INVERT, face)) == 0xF0

    state = {"stencil_test": 1, "depth_test": 1, "depth_write": 1,
             "depth_func": arith.CMP_LESS, "front": face, "back": face}
    # ref 0x3C < stored 0x40 passes stencil, depth 10 < 20 passes: zpass replaces
    passed, z, s = arith.depth_stencil(state, 1, 10, 20, 0x40)
    assert bool(passed) and int(z) == 10 and int(s) == 0x3C
    # depth fails: zfail increments, depth kept
    passed, z, s = arith.depth_stencil(state, 1, 30, 20, 0x40)
    assert not bool(passed) and int(z) == 20 and int(s) == 0x41
    # stencil fails (0x3C < 0x10 is false): sfail keeps
    passed, z, s = arith.depth_stencil(state, 1, 10, 20, 0x10)
    assert not bool(passed) and int(z) == 20 and int(s) == 0x10


def test_resolve_and_colors():
    slots = [10, 11, 12, 13]
    assert arith.resolve(slots, arith.CFMT_RGBA8) == 12
    assert arith.pack_color(arith.color_from_shader([1023, 512, 0, 1023], arith.CFMT_RGB10A2),
                            arith.CFMT_RGB10A2) == 1023 | 512 << 10 | 3 << 30
    assert arith.pack_color(arith.color_from_shader([1023, 1023, 1023, 0], arith.CFMT_RGB565),
                            arith.CFMT_RGB565) == 0xFFFF


def test_shader_model():
    colors, discard = arith.shader_color_array(0x80000001, np.array([3, 4]), np.array([5, 6]))
    for index, (px, py) in enumerate([(3, 5), (4, 6)]):
        assert [int(c[index]) for c in colors] == arith.shader_color(0x80000001, px, py)
        assert bool(discard[index]) == arith.shader_discard(0x80000001, px, py)
    value = ((7 ^ 0x85EBCA77 ^ 0 ^ 0) * 0x9E3779B1) & 0xFFFFFFFF
    assert arith.shader_color(7, 1, 0)[0] == value >> 22


if __name__ == "__main__":
    for name, function in sorted(globals().items()):
        if name.startswith("test_"):
            function()
            print("ok", name)
