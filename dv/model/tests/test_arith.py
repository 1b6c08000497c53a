"""Hand-computed checks of the reference arithmetic (pytest or plain python3)."""

import os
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


def test_seed_table():
    assert len(arith.SEED) == 128
    assert arith.SEED[0] == 130562
    assert arith.SEED[127] == 65664
    assert all(value < 1 << 17 for value in arith.SEED)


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
    # Anchor is tile (1, 1), so E at (32, 32) pixels
    assert rec["E1"] == rec["A1"] * (32 * 256 - 40 * 256) + rec["B1"] * (32 * 256 - 50 * 256)


def test_depth_plane():
    # Depth grows by 1000 per pixel in x, so the centre of pixel (3, 2) is at 3500
    rec = arith.setup_triangle(make_tri([(0, 0, 0), (16, 0, 16000), (0, 16, 0)]), 64, 64, 0)
    assert rec["GX"] in (125 << 18, (125 << 18) - 1)
    assert rec["GY"] == 0
    assert arith.sample_depth(rec, 3 * 256 + 128, 2 * 256 + 128, 0) == 3500


def test_gradient_precision():
    rng = np.random.default_rng(3)
    for _ in range(2000):
        area = int(rng.integers(1, 1 << 43))
        numerator = int(rng.integers(-(1 << 45), 1 << 45))
        exact = Fraction(numerator << 23, area)
        if abs(exact) >= arith.GRAD_MAX:
            continue
        error = abs(arith.gradient(numerator, area) - exact)
        assert error <= 2 + abs(exact) * Fraction(1, 1 << 28)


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
