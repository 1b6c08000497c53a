"""Vectorized render against a plain per-sample loop, in every mode and format."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), ".."))

from tnref import arith, binning, cases, render  # noqa: E402
from tnref.scene import Scene, face  # noqa: E402


def loop_render(scene, binned):
    offsets = arith.sample_offsets(scene.msaa)
    d16 = scene.depth_format == arith.ZFMT_D16
    color = {}
    depth = {}
    stencil = {}
    for y in range(scene.height):
        for x in range(scene.width):
            for s in range(len(offsets)):
                color[x, y, s] = scene.clear_color & (0xFFFF if scene.color_format == 2
                                                      else 0xFFFFFFFF)
                depth[x, y, s] = scene.clear_depth >> 8 if d16 else scene.clear_depth
                stencil[x, y, s] = scene.clear_stencil

    for rec, packet in zip(binned.records, binned.states):
        state = arith.decode_draw_state(packet)
        for y in range(rec["ymin"], rec["ymax"] + 1):
            for x in range(rec["xmin"], rec["xmax"] + 1):
                shaded = arith.shader_color(rec["handle"], x, y)
                discard = arith.shader_discard(rec["handle"], x, y)
                for s, (ox, oy) in enumerate(offsets):
                    sx, sy = 256 * x + ox, 256 * y + oy
                    if not arith.covered(rec, sx, sy, scene.msaa):
                        continue
                    if discard and not state["early"]:
                        continue
                    z = arith.sample_depth(rec, sx, sy, scene.msaa)
                    if d16:
                        z >>= 8
                    key = x, y, s
                    zs_state = dict(state, stencil_test=0) if d16 else state
                    passed, new_z, new_s = arith.depth_stencil(
                        zs_state, rec["facing"], z, depth[key], stencil[key])
                    depth[key] = int(new_z)
                    if not d16:
                        stencil[key] = int(new_s)
                    if bool(passed) and not discard:
                        color[key] = int(arith.blend_color(shaded, color[key], state,
                                                           scene.color_format))
    pixels = {}
    for y in range(scene.height):
        for x in range(scene.width):
            slots = [color[x, y, s] for s in range(len(offsets))]
            pixels[x, y] = slots[0] if len(slots) == 1 else arith.resolve(slots,
                                                                         scene.color_format)
    return pixels


def compare(scene):
    binned = binning.bin_scene(scene)
    fast = render.render(scene, binned)
    slow = loop_render(scene, binned)
    bad = [(x, y) for (x, y), value in slow.items() if int(fast.pixels[y, x]) != value]
    assert not bad, (scene.name, bad[:4])


def stencil_scene(msaa, color_format, depth_format):
    scene = Scene("stencil", 40, 36, msaa=msaa, color_format=color_format,
                  depth_format=depth_format, clear_color=0x12345678, clear_depth=0x800000,
                  clear_stencil=3)
    mark = face(func=arith.CMP_ALWAYS, zpass=arith.SOP_INCR_WRAP, zfail=arith.SOP_INVERT,
                ref=1)
    scene.state(depth_test=1, depth_write=1, depth_func=arith.CMP_LEQUAL, stencil_test=1,
                front=mark, back=face(func=arith.CMP_ALWAYS, zpass=arith.SOP_DECR_SAT))
    scene.tri([(1, 1, 0x100000), (39, 3, 0xF00000), (5, 35, 0x900000)], 0x80000011, 1)
    scene.tri([(39, 35, 0x200000), (2, 30, 0x700000), (30, 2, 0xA00000)], 0x12, 0)
    test = face(func=arith.CMP_LESS, sfail=arith.SOP_REPLACE, zpass=arith.SOP_ZERO, ref=4,
                rmask=0x0F, wmask=0x3C)
    scene.state(depth_test=1, depth_write=0, depth_func=arith.CMP_ALWAYS, stencil_test=1,
                early=0, front=test, blend=1, rgb_src=arith.BF_SRC_ALPHA_SAT,
                rgb_dst=arith.BF_INV_DST_COLOR, a_src=arith.BF_DST_ALPHA,
                a_dst=arith.BF_ONE, rgb_op=arith.BOP_REV_SUB)
    scene.tri([(0, 0, 0x300000), (40, 0, 0x300000), (20, 36, 0x300000)], 0x80000013, 1)
    scene.end()
    return scene


def test_scenes_match_loop():
    for name in ("one_triangle", "tile_edges", "depth_overlap", "blend_alpha"):
        compare(cases.load(name, 0))


def test_modes_and_formats():
    for msaa in (arith.MSAA_1X, arith.MSAA_4X):
        for color_format in (arith.CFMT_RGBA8, arith.CFMT_RGB10A2, arith.CFMT_RGB565):
            for depth_format in (arith.ZFMT_D24S8, arith.ZFMT_D16):
                compare(stencil_scene(msaa, color_format, depth_format))


def coverage_counts(scene):
    binned = binning.bin_scene(scene)
    counts = {}
    for rec in binned.records:
        for y in range(rec["ymin"], rec["ymax"] + 1):
            for x in range(rec["xmin"], rec["xmax"] + 1):
                if arith.covered(rec, 256 * x + 128, 256 * y + 128, scene.msaa):
                    counts[x, y] = counts.get((x, y), 0) + 1
    return counts


def test_shared_edges_in_scenes():
    counts = coverage_counts(cases.load("full_screen", 0))
    assert len(counts) == 128 * 128 and set(counts.values()) == {1}
    assert set(coverage_counts(cases.load("tile_edges", 0)).values()) == {1}
    counts = coverage_counts(cases.load("mesh_256x128", 0))
    assert len(counts) == 256 * 128 and set(counts.values()) == {1}
    counts = coverage_counts(cases.load("mesh_640x480", 0))
    assert len(counts) == 640 * 480 and set(counts.values()) == {1}


if __name__ == "__main__":
    test_shared_edges_in_scenes()
    print("ok test_shared_edges_in_scenes")
    test_scenes_match_loop()
    print("ok test_scenes_match_loop")
    test_modes_and_formats()
    print("ok test_modes_and_formats")
