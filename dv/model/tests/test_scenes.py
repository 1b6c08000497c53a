"""Every scene builds, declares its plusargs, and exercises what its docstring claims."""

import os
import subprocess
import sys
import tempfile

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), ".."))
sys.path.insert(0, os.path.dirname(__file__))

from tnref import arith, binning, cases, check, passes, render  # noqa: E402
from tnref.scene import Scene  # noqa: E402
from test_check import fake_run  # noqa: E402
from test_render import compare  # noqa: E402

MODEL_DIR = os.path.normpath(os.path.join(os.path.dirname(__file__), ".."))

# The stand-in memory keeps one dictionary entry per byte, which takes minutes
# and gigabytes at 1920x1080, so the two bin-rate scenes and pool_small_start
# (4096x4096 frames) are left out.
STAND_IN_LIMIT = 640 * 480

PLANNED = [
    "msaa_4x_depth", "blend_rgb10a2", "blend_rgb565", "depth_d16", "depth_functions",
    "stencil_ops", "cull_modes", "discard_late", "discard_early",
    "late_then_early_backpressure", "last_quad_late_blend", "random_memory_frame",
    "tail_refill_race", "bin_rate_mesh", "bin_rate_scattered", "quad_rate",
    "quad_rate_small", "tile_change",
]


class Trace:
    """Per-sample outcomes of a serial render, for checking a scene's intent."""

    def __init__(self):
        self.depth = {}         # depth function -> [passed samples, failed samples]
        self.stencil = set()    # (facing, slot, op) applied with a visible change
        self.stencil_funcs = set()
        self.discarded = {0: 0, 1: 0}   # early flag -> discarded covered samples
        self.partial_pixels = 0
        self.late_then_early = 0
        self.d16_low_bits_equal = 0
        self.quads = {}         # tile -> covered quads over all primitives


def trace(scene):
    binned = binning.bin_scene(scene)
    offsets = arith.sample_offsets(scene.msaa)
    shape = (len(offsets), scene.height, scene.width)
    depth = np.full(shape, render.clear_depth_value(scene), dtype=np.int64)
    stencil = np.full(shape, scene.clear_stencil & 0xFF, dtype=np.int64)
    late_pending = np.zeros(shape[1:], dtype=bool)
    d16 = scene.depth_format == arith.ZFMT_D16
    result = Trace()

    for rec, packet in zip(binned.records, binned.states):
        state = arith.decode_draw_state(packet)
        face = state["front"] if rec["facing"] else state["back"]
        x0, x1, y0, y1 = rec["xmin"], rec["xmax"] + 1, rec["ymin"], rec["ymax"] + 1
        py, px = np.mgrid[y0:y1, x0:x1].astype(np.int64)
        _, discard = arith.shader_color_array(rec["handle"], px, py)
        covered_pixels = np.zeros(px.shape, dtype=np.int64)

        for sample, (ox, oy) in enumerate(offsets):
            sx, sy = 256 * px + ox, 256 * py + oy
            inside = np.ones(px.shape, dtype=bool)
            for k in range(3):
                inside &= arith.edge_value(rec, k, sx, sy, scene.msaa) >= 0
            covered_pixels += inside
            if not inside.any():
                continue
            z24 = arith.depth_from_plane(arith.plane_value(rec, sx, sy, scene.msaa))
            z = z24 >> 8 if d16 else z24
            zbuf = depth[sample, y0:y1, x0:x1]
            sbuf = stencil[sample, y0:y1, x0:x1]
            tested = inside if state["early"] else inside & ~discard
            result.discarded[state["early"]] += int((inside & discard).sum())

            if state["depth_test"]:
                outcome = arith.compare(state["depth_func"], z, zbuf)
                counts = result.depth.setdefault(state["depth_func"], [0, 0])
                counts[0] += int((tested & outcome).sum())
                counts[1] += int((tested & ~outcome).sum())
                if d16 and state["depth_func"] == arith.CMP_EQUAL:
                    result.d16_low_bits_equal += int((tested & outcome & (z24 & 0xFF != 0)).sum())

            if state["stencil_test"] and not d16:
                result.stencil_funcs.add(face["func"])
                ref = face["ref"] & face["rmask"]
                stencil_pass = arith.compare(face["func"], ref, sbuf & face["rmask"])
                depth_pass = (arith.compare(state["depth_func"], z, zbuf)
                              if state["depth_test"] else stencil_pass | True)
                for slot, where in (("sfail", ~stencil_pass),
                                    ("zfail", stencil_pass & ~depth_pass),
                                    ("zpass", stencil_pass & depth_pass)):
                    changed = arith.stencil_update(sbuf, face[slot], face) != sbuf
                    if (tested & where & (changed | (face[slot] == arith.SOP_KEEP))).any():
                        result.stencil.add((rec["facing"], slot, face[slot]))

            passed, new_z, new_s = arith.depth_stencil(state, rec["facing"], z, zbuf, sbuf)
            zbuf[...] = np.where(tested, new_z, zbuf)
            if not d16:
                sbuf[...] = np.where(tested, new_s, sbuf)

        hit = covered_pixels > 0
        if state["early"]:
            result.late_then_early += int((hit & late_pending[y0:y1, x0:x1]).sum())
            late_pending[y0:y1, x0:x1] &= ~hit
        else:
            late_pending[y0:y1, x0:x1] |= hit
        result.partial_pixels += int(((covered_pixels > 0)
                                      & (covered_pixels < len(offsets))).sum())

        quad_hit = np.zeros(((y1 + 1) // 2 - y0 // 2, (x1 + 1) // 2 - x0 // 2), dtype=bool)
        ys, xs = np.nonzero(hit)
        quad_hit[(ys + y0) // 2 - y0 // 2, (xs + x0) // 2 - x0 // 2] = True
        qys, qxs = np.nonzero(quad_hit)
        for qy, qx in zip(qys + y0 // 2, qxs + x0 // 2):
            tile = (2 * qy // scene.tile) * scene.tiles_x + 2 * qx // scene.tile
            result.quads[tile] = result.quads.get(tile, 0) + 1
    return result


def load(name):
    return cases.load(name, 0)


# Scene files

def test_every_scene_builds_with_docstring_and_plusargs():
    names = cases.names()
    assert set(PLANNED) <= set(names), set(PLANNED) - set(names)
    for name in names:
        module = cases.module(name)
        doc = (module.__doc__ or "").strip()
        assert doc, name
        if name in PLANNED:
            assert "\n" not in doc, name
        scene = module.build(0)
        assert isinstance(scene, Scene) and scene.name == name, name
        taken = 0
        for frame in scene.frames:
            packets, start = frame.taken()
            assert start == taken, name
            taken += len(packets)
            if frame.start_fails():
                assert not packets, name
            else:
                assert packets[-1] & 0xF == arith.PKT_END_FRAME, name
            assert frame.width <= 4096 and frame.height <= 4096, name
        assert taken == len(scene.all_packets()), name
        line = cases.plusargs(name)
        assert all(word.startswith("+") and "=" in word for word in line.split()), name


def test_gen_writes_plusargs_and_lists_scenes():
    env = dict(os.environ, PYTHONPATH=MODEL_DIR)
    listing = subprocess.run([sys.executable, "-m", "tnref.gen", "--list"], env=env,
                             capture_output=True, text=True, check=True).stdout
    listed = {line.split()[0]: line.split()[1:] for line in listing.splitlines()}
    assert sorted(listed) == cases.names()
    assert listed["late_then_early_backpressure"] == ["+bp=1"]
    assert listed["one_triangle"] == []
    with tempfile.TemporaryDirectory() as outdir:
        for name, words in (("quad_rate", ["+sh_lat=20", "+mem_lat=100"]), ("one_triangle", [])):
            subprocess.run([sys.executable, "-m", "tnref.gen", name, outdir], env=env,
                           capture_output=True, check=True)
            with open(os.path.join(outdir, "plusargs.txt")) as handle:
                text = handle.read()
            assert text.split() == words and text.count("\n") == (1 if words else 0)


def test_stand_in_passes_every_scene():
    """The stand-in writes one pass, so scenes that must overflow are left out too.
    It renders the reference lists, so scenes whose memory model writes over a
    list word are left out as well."""
    skipped = []
    with tempfile.TemporaryDirectory() as outdir:
        for name in cases.names():
            frames = load(name).frames
            if any(frame.width * frame.height > STAND_IN_LIMIT for frame in frames):
                skipped.append(name)
                continue
            if any(frame.expect_overflow for frame in frames):
                continue
            if "+overwrite_addr=" in cases.plusargs(name):
                continue
            assert fake_run(name, outdir), name
    assert skipped == ["bin_rate_mesh", "bin_rate_scattered", "list_queue_full_line",
                       "pool_small_start"], skipped


def test_small_mode_scenes_match_loop_render():
    for name in ("depth_d16", "cull_modes", "msaa_4x_depth", "discard_late", "discard_early",
                 "blend_rgb565"):
        compare(load(name))


# What each scene claims

def test_depth_functions_pass_and_fail():
    depth = trace(load("depth_functions")).depth
    for func in range(8):
        passed, failed = depth[func]
        if func == arith.CMP_NEVER:
            assert passed == 0 and failed > 0
        elif func == arith.CMP_ALWAYS:
            assert passed > 0 and failed == 0
        else:
            assert passed > 0 and failed > 0, func


def test_stencil_every_op_slot_and_face():
    seen = trace(load("stencil_ops"))
    for facing in (0, 1):
        for slot in ("sfail", "zfail", "zpass"):
            for op in range(8):
                assert (facing, slot, op) in seen.stencil, (facing, slot, op)
    assert seen.stencil_funcs == set(range(8))


def test_d16_compares_high_bits():
    assert trace(load("depth_d16")).d16_low_bits_equal > 0


def test_discards_late_and_early():
    late = trace(load("discard_late"))
    early = trace(load("discard_early"))
    assert late.discarded[0] > 100 and late.discarded[1] == 0
    assert early.discarded[1] > 100 and early.discarded[0] == 0
    assert late.late_then_early > 0
    pictures = []
    for name in ("discard_late", "discard_early"):
        scene = load(name)
        pictures.append(render.render(scene, binning.bin_scene(scene)).pixels)
    assert (pictures[0] != pictures[1]).any()


def test_late_then_early_overlap():
    seen = trace(load("late_then_early_backpressure"))
    assert seen.discarded[0] > 0 and seen.late_then_early > 1000


def test_msaa_partial_coverage():
    seen = trace(load("msaa_4x_depth"))
    assert seen.partial_pixels > 100


def test_cull_modes_counts():
    binned = binning.bin_scene(load("cull_modes"))
    reasons = sorted(reason for _, reason in binned.reasons)
    assert reasons == ["cull_back"] * 2 + ["cull_front"] * 2


def test_blend_scenes_cover_every_code():
    for name in ("blend_rgb10a2", "blend_rgb565"):
        states = [arith.decode_draw_state(p) for p in load(name).packets
                  if p & 0xF == arith.PKT_DRAW_STATE]
        blended = [s for s in states if s["blend"]]
        for key in ("rgb_src", "rgb_dst", "a_src", "a_dst"):
            assert {s[key] for s in blended} == set(range(16)), (name, key)
        for key in ("rgb_op", "a_op"):
            assert {s[key] for s in blended} == set(range(8)), (name, key)
        assert len({s["write_mask"] for s in blended}) >= 5


def test_last_quad_of_every_tile_is_late_blend():
    scene = load("last_quad_late_blend")
    binned = binning.bin_scene(scene)
    seen = trace(scene)
    for tile in range(scene.tiles_x * scene.tiles_y):
        record, packet = binned.tile_lists[tile][-1]
        state = arith.decode_draw_state(packet)
        assert not state["early"] and state["blend"], tile
        rec = binned.records[record]
        tx, ty = tile % scene.tiles_x, tile // scene.tiles_x
        assert rec["xmin"] // scene.tile == tx and rec["ymin"] // scene.tile == ty, tile
    assert len(seen.quads) == scene.tiles_x * scene.tiles_y


def tail_cache_misses(scene, lines=32):
    """Appends that find their tile's tail evicted from an LRU cache of the given size."""
    binned = binning.bin_scene(scene)
    order = []
    for index, rec in enumerate(binned.records):
        tx0, ty0, tx1, ty1 = arith.tile_range(rec, scene.msaa)
        for ty in range(ty0, ty1 + 1):
            for tx in range(tx0, tx1 + 1):
                if arith.tile_overlap(rec, tx, ty, scene.msaa):
                    order.append(ty * scene.tiles_x + tx)
    cache = []
    refills = 0
    seen = set()
    for tile in order:
        if tile in cache:
            cache.remove(tile)
        elif tile in seen:
            refills += 1
        cache.append(tile)
        seen.add(tile)
        del cache[:-lines]
    return refills


def test_tail_refill_race_evicts_and_revisits():
    scene = load("tail_refill_race")
    assert scene.tiles_x * scene.tiles_y == 256
    assert tail_cache_misses(scene) > 600


def small_class(rec, msaa):
    ax, ay = arith.record_anchor(rec, msaa)
    return (256 * (rec["xmax"] + 1) - ax <= 128 * 256
            and 256 * (rec["ymax"] + 1) - ay <= 128 * 256)


def test_bin_rate_scenes():
    for name in ("bin_rate_mesh", "bin_rate_scattered"):
        scene = load(name)
        binned = binning.bin_scene(scene)
        assert (scene.width, scene.height) == (1920, 1080)
        assert binned.triangles_in == 2880, name
        assert all(small_class(rec, scene.msaa) for rec in binned.records), name
        spans = [arith.tile_range(rec, scene.msaa) for rec in binned.records]
        assert max((x1 - x0 + 1) * (y1 - y0 + 1) for x0, y0, x1, y1 in spans) <= 4, name
        if name == "bin_rate_mesh":
            assert sum(1 for x0, y0, x1, y1 in spans if x1 - x0 == 3 and y0 == y1) >= 400
        assert tail_cache_misses(scene) > 0, name


def test_quad_rate_boxes():
    for name, low, high in (("quad_rate", 8, 16), ("quad_rate_small", 2, 6)):
        scene = load(name)
        binned = binning.bin_scene(scene)
        for rec in binned.records:
            width = rec["xmax"] - rec["xmin"] + 1
            height = rec["ymax"] - rec["ymin"] + 1
            assert low <= max(width, height) <= high + 1, (name, width, height)
        seen = trace(scene)
        assert sum(seen.quads.values()) / len(seen.quads) > 100, name


def test_tile_change_tiles_outlast_writeback():
    seen = trace(load("tile_change"))
    assert len(seen.quads) == 16 and min(seen.quads.values()) > 256


# Scenes of several frames

def combos(scene):
    return {(frame.msaa, frame.color_format, frame.depth_format) for frame in scene.frames}


def test_frame_formats_switch_every_frame():
    scene = load("frame_formats")
    assert len(combos(scene)) == 12
    for before, after in zip(scene.frames, scene.frames[1:]):
        assert before.msaa != after.msaa
        assert before.tiles_x * before.tiles_y != after.tiles_x * after.tiles_y


def test_target_size_change_meets_stale_entries():
    """Some tile-table entry of every later frame lies where an earlier frame
    left a valid entry, while that tile of the later frame is empty."""
    scene = load("target_size_change")
    valid = set()
    for number, frame in enumerate(scene.frames):
        lists = binning.bin_scene(frame).tile_lists
        entries = {frame.pb_base + 8 * tile for tile in range(frame.tiles_x * frame.tiles_y)}
        if number:
            stale = [address for address in entries & valid
                     if (address - frame.pb_base) // 8 not in lists]
            assert stale, number
            before = scene.frames[number - 1]
            assert (frame.width, frame.height, frame.msaa, frame.pb_base) != (
                before.width, before.height, before.msaa, before.pb_base)
        valid = (valid - entries) | {frame.pb_base + 8 * tile for tile in lists}


def test_register_write_busy_sequence():
    scene = load("register_write_busy")
    first, second, third = scene.frames
    assert any(command.startswith("wait_status") for command in first.commands)
    assert any(command.startswith("20 ") for command in first.commands)
    assert any(command.startswith("04 ") for command in first.commands)
    assert second.program == () and second.settings() == first.settings()
    assert third.register_values()["TARGET"] != first.register_values()["TARGET"]
    assert third.msaa == arith.MSAA_4X and third.pb_base != first.pb_base


def early_discards_behind_late(scene):
    """Covered quads of early discarding draws with an older late quad at the
    same position in the same tile, and how many of those are wholly discarded."""
    behind = whole = 0
    for frame in scene.frames:
        binned = binning.bin_scene(frame)
        for tile, entries in binned.tile_lists.items():
            late = set()
            for index, packet in entries:
                rec = binned.records[index]
                state = arith.decode_draw_state(packet)
                quads = set()
                for y in range(rec["ymin"], rec["ymax"] + 1):
                    for x in range(rec["xmin"], rec["xmax"] + 1):
                        if (y // frame.tile) * frame.tiles_x + x // frame.tile != tile:
                            continue
                        if any(arith.covered(rec, 256 * x + ox, 256 * y + oy, frame.msaa)
                               for ox, oy in arith.sample_offsets(frame.msaa)):
                            quads.add((x // 2, y // 2))
                if not state["early"]:
                    late |= quads
                elif rec["handle"] >> 31:
                    for qx, qy in quads & late:
                        behind += 1
                        whole += all(arith.shader_discard(rec["handle"], 2 * qx + p % 2,
                                                          2 * qy + p // 2) for p in range(4))
    return behind, whole


def test_discard_early_runs_late_behind_late_quads():
    behind, whole = early_discards_behind_late(load("discard_early_runs_late"))
    assert behind > 1000 and whole >= 20, (behind, whole)
    behind, whole = early_discards_behind_late(load("discard_early_behind_late"))
    assert behind >= 64


def test_overflow_tile_edges_on_boundaries():
    """Edge values of zero at samples show edges through samples; both frames must overflow."""
    frames = load("overflow_tile_edges").frames + load("overflow_tile_edges_4x").frames
    assert [frame.msaa for frame in frames] == [arith.MSAA_1X, arith.MSAA_4X]
    for frame in frames:
        assert frame.expect_overflow
        binned = binning.bin_scene(frame)
        on_sample = 0
        for rec in binned.records[:10]:
            for k in range(3):
                bias = 0 if rec["A%d" % k] > 0 or (rec["A%d" % k] == 0 and rec["B%d" % k] > 0) \
                    else 1
                for y in range(rec["ymin"], rec["ymax"] + 1):
                    for x in range(rec["xmin"], rec["xmax"] + 1):
                        for ox, oy in arith.sample_offsets(frame.msaa):
                            value = arith.edge_value(rec, k, 256 * x + ox, 256 * y + oy,
                                                     frame.msaa)
                            on_sample += value + bias == 0
        assert on_sample > 20, (frame.index, on_sample)
        seen = trace(frame)
        assert seen.quads


def test_random_frames_cover_the_modes():
    scene = load("random_frames")
    assert len(combos(scene)) == 12
    small = [frame for frame in scene.frames
             if (frame.pb_size - frame.table_bytes) // 64 < passes.RESERVE + 100]
    assert any(frame.msaa == arith.MSAA_4X for frame in small)
    functions, culls, early, blends = set(), set(), set(), 0
    for frame in scene.frames:
        for packet in frame.packets:
            if packet & 0xF == arith.PKT_DRAW_STATE:
                state = arith.decode_draw_state(packet)
                functions.add(state["depth_func"])
                culls.add(state["cull"])
                early.add(state["early"])
                blends += state["blend"]
    assert functions == set(range(8)) and culls == set(range(4)) and early == {0, 1}
    assert blends > 10


def test_reset_scenes_ask_for_traffic():
    for name in ("reset_in_flight", "reset_in_binning", "reset_second_frame"):
        assert load(name).reset_needs, name
        words = cases.plusargs(name)
        assert "+reset_at=" in words or "+reset_when=" in words, name

def estimated(name, reserves=range(passes.RESERVE - 30, passes.RESERVE + 1, 5)):
    """Pass estimates of every frame of a scene, for a block that admits up to
    30 granules a pass more than the rule alone."""
    scene = load(name)
    return [[passes.estimate_passes(frame, binning.bin_scene(frame), reserve)
             for reserve in reserves] for frame in scene.frames]


def test_skip_scenes_place_their_overflows():
    for busy in estimated("skip_top_half_middle")[0]:
        assert len(busy) == 3 and busy[1] and busy[1] <= {1, 2, 3}, busy
    for busy in estimated("skip_no_tile_middle")[0]:
        assert len(busy) == 3 and not busy[1], busy
    for busy in estimated("reset_skipped_tiles")[0]:
        assert len(busy) >= 3 and busy[1] == {1, 30}, busy
    for busy in estimated("sparse_large_target")[0]:
        assert len(busy) >= 3 and len(busy[1]) < 128, busy
    for busy in estimated("resumed_empty_tiles")[0]:
        assert len(busy) >= 3 and all(tiles == set(range(0, 16, 2)) for tiles in busy)
    for frame in estimated("handover_light_tile"):
        assert all(len(busy) >= 2 for busy in frame)
    assert all(len(busy) >= 3 for busy in estimated("overflow_pair_fills")[0])


def test_full_screen_mix_stops_on_full_chunks():
    module = cases.module("overflow_full_screen_mix")
    scene = module.build(0)
    binned = binning.bin_scene(scene)
    assert passes.granules(scene) - passes.RESERVE == 286
    small = module.SMALL_TILE[1] * scene.tiles_x + module.SMALL_TILE[0]
    assert all(len(binned.tile_lists[tile]) == module.FULL for tile in range(128) if tile != small)
    assert len(binned.tile_lists[small]) == 2 * module.FULL
    # the 15th full-screen triangle is the first one refused
    scene.packets = scene.packets[:1 + 2 * 15] + [scene.packets[-1]]
    assert len(passes.estimate_passes(scene, binning.bin_scene(scene))) == 2
    scene.packets = scene.packets[:1 + 2 * 14] + [scene.packets[-1]]
    assert len(passes.estimate_passes(scene, binning.bin_scene(scene))) == 1


def test_pair_scenes_reach_both_tiles_of_pairs():
    binned = binning.bin_scene(load("pair_odd_row"))
    assert set(binned.tile_lists) == {2, 3, 4, 5, 8}
    binned = binning.bin_scene(load("pair_appends_in_fill"))
    assert len(binned.tile_lists) == 64
    scene = load("pair_evict_one_dirty")
    assert len(binning.bin_scene(scene).tile_lists) == 256
    widths = [frame.tiles_x for frame in load("pair_target_change").frames]
    assert widths == [5, 4, 7]


def test_queue_scene_queues_on_the_last_pair():
    # every triangle appends to both tiles of the last pair, 80 appends in all
    scene = load("list_queue_full_line")
    last = scene.tiles_x * scene.tiles_y - 1
    binned = binning.bin_scene(scene)
    assert set(binned.tile_lists) == {last - 1, last}
    assert all(len(entries) == 40 for entries in binned.tile_lists.values())


def test_large_triangles_outgrow_the_tail_cache():
    scene = load("overflow_large_triangle")
    binned = binning.bin_scene(scene)
    pool = passes.granules(scene)
    reached = {}
    for tile, entries in binned.tile_lists.items():
        for index, _ in entries:
            reached[index] = reached.get(index, 0) + 1
    large = [index for index, rec in enumerate(binned.records)
             if passes.is_large(rec, scene.msaa, pool)]
    # 64 lines of two tiles keep 128 runs open
    assert len(large) == 2 and all(reached[index] > 128 for index in large)
    assert len(passes.estimate_passes(scene, binned)) > 2


def split_at(frame, binned, first):
    """Per-pass lists and busy tiles of a frame whose second pass starts with record first."""
    images = [({}, None), ({}, None)]
    for tile, entries in binned.tile_lists.items():
        for index, state in entries:
            images[index >= first][0].setdefault(tile, []).append((index, state))
    return images, [set(lists) for lists, _ in images]


def first_overflow(frame, reserve):
    """The first record of the second pass by the admission estimate."""
    whole = frame.packets
    for count in range(1, len(whole)):
        frame.packets = whole[:count] + [whole[-1]]
        binned = binning.bin_scene(frame)
        if len(passes.estimate_passes(frame, binned, reserve)) > 1:
            frame.packets = whole
            return len(binned.records) - 1
    frame.packets = whole
    return None


def tile_area(frame, tile):
    ty, tx = divmod(tile, frame.tiles_x)
    size = frame.tile
    return slice(ty * size, (ty + 1) * size), slice(tx * size, (tx + 1) * size)


def test_color_reload_error_fails_one_color_half():
    """Each frame overflows once, its read errors cover exactly the color half
    of the named tile, and wherever the final pass may start, that tile has
    pixels that no triangle of the final pass covers. There the failed reload
    must show the clear color, which differs from the tile's own saved color
    and, for tile 2, from the color of tile 0 that its buffer held before."""
    module = cases.module("color_reload_error")
    error = check.reload_error_of(cases.plusargs("color_reload_error").split())
    scene = load("color_reload_error")
    assert [frame.msaa for frame in scene.frames] == [arith.MSAA_1X] * 2
    for frame, tile in zip(scene.frames, module.TILES.values()):
        report = check.Report()
        assert check.reload_error_halves(frame, error, report) == {(tile, 0)}
        assert not report.failures
        binned = binning.bin_scene(frame)
        for busy in estimated("color_reload_error")[frame.index]:
            assert len(busy) == 2, busy
        plain = render.render(frame, binned)
        rows, columns = tile_area(frame, tile)
        for reserve in (passes.RESERVE - 30, passes.RESERVE):
            first = first_overflow(frame, reserve)
            assert first is not None and first > 2, first
            images, busy = split_at(frame, binned, first)
            resets, beats = check.reload_resets(frame, busy, images, {(tile, 0)})
            assert resets == {tile: {len(images[0][0][tile]): (True, False)}} and beats == 256
            failed = render.render(frame, binned, resets=resets)
            covered = np.zeros((frame.height, frame.width), dtype=bool)
            for index in range(first, len(binned.records)):
                rec = binned.records[index]
                for y in range(rec["ymin"], rec["ymax"] + 1):
                    for x in range(rec["xmin"], rec["xmax"] + 1):
                        covered[y, x] |= any(
                            arith.covered(rec, 256 * x + ox, 256 * y + oy, frame.msaa)
                            for ox, oy in arith.sample_offsets(frame.msaa))
            open_pixels = ~covered[rows, columns]
            assert open_pixels.sum() >= 512, open_pixels.sum()
            shown = failed.pixels[rows, columns][open_pixels]
            assert (shown == frame.clear_color).all()
            assert (plain.pixels[rows, columns][open_pixels] != frame.clear_color).all()
            if tile:
                older = plain.pixels[tile_area(frame, tile - 2)]
                assert (older[open_pixels] != frame.clear_color).all()
            outside = np.ones((frame.height, frame.width), dtype=bool)
            outside[rows, columns] = False
            assert (failed.pixels[outside] == plain.pixels[outside]).all()


def test_overflow_then_plain_shows_stale_buffers():
    """An overflowing frame and a plain frame at 1x, then at 4x, two tiles each
    and a clear color each. Every plain frame leaves pixels of both tiles at its
    clear color, and the frame before has no sample of that color there."""
    scene = load("overflow_then_plain")
    frames = scene.frames
    assert [frame.expect_overflow for frame in frames] == [True, False, True, False]
    assert [frame.msaa for frame in frames] == [arith.MSAA_1X] * 2 + [arith.MSAA_4X] * 2
    assert all(frame.tiles_x * frame.tiles_y == 2 and not frame.zstore for frame in frames)
    assert len({frame.clear_color for frame in frames}) == len(frames)
    estimates = estimated("overflow_then_plain")
    for number in (0, 2):
        assert all(len(busy) == 2 for busy in estimates[number])
        assert all(len(busy) == 1 for busy in estimates[number + 1])
        before, after = frames[number], frames[number + 1]
        old = render.render(before, binning.bin_scene(before))
        new = render.render(after, binning.bin_scene(after))
        for tile in range(2):
            area = tile_area(after, tile)
            open_pixels = new.pixels[area] == after.clear_color
            assert open_pixels.sum() >= after.tile ** 2 // 2, (number, tile)
            stale = old.color[(slice(None),) + area][:, open_pixels]
            assert (stale != after.clear_color).all(), (number, tile)


def test_short_tile_scenes_put_short_tiles_between_full_ones():
    """Tiles in walk order have 1,088, 136 and 1,088 quads, repeated, in the
    ZSTORE render and in the first pass of the partial scene, whose last two
    triangles cover the target."""
    full, short = 1088, 136
    scene = load("tile_change_zstore_short")
    assert scene.zstore and scene.msaa == arith.MSAA_1X and not scene.expect_overflow
    counts = [trace(scene).quads.get(tile, 0) for tile in range(scene.tiles_x * scene.tiles_y)]
    assert counts == [short if tile % 3 == 1 else full for tile in range(len(counts))], counts
    assert counts.count(short) >= 2
    for tile, count in enumerate(counts):
        if count == short:
            assert counts[tile - 1] == full
            assert tile + 1 == len(counts) or counts[tile + 1] == full

    partial = load("tile_change_partial_short")
    assert partial.expect_overflow and not partial.zstore
    binned = binning.bin_scene(partial)
    layers = len(binning.bin_scene(scene).records)
    assert len(binned.records) == layers + 2
    for index in (layers, layers + 1):
        assert passes.worst_case(binned.records[index], partial.msaa) == 2 + len(counts)
    partial.packets = partial.packets[:-3] + partial.packets[-1:]
    assert [trace(partial).quads.get(tile, 0) for tile in range(len(counts))] == counts
    for name in ("tile_change_zstore_short", "tile_change_partial_short"):
        assert cases.plusargs(name) == cases.plusargs("tile_change_zstore")



def test_medium_tile_scene_puts_medium_tiles_between_full_ones():
    """Tiles 1 and 5 in walk order have 486 quads and the others 1,088."""
    scene = load("tile_change_zstore_medium")
    assert scene.zstore and scene.msaa == arith.MSAA_1X and not scene.expect_overflow
    counts = [trace(scene).quads.get(tile, 0) for tile in range(scene.tiles_x * scene.tiles_y)]
    assert counts == [486 if tile in (1, 5) else 1088 for tile in range(len(counts))], counts
    assert cases.plusargs("tile_change_zstore_medium") == cases.plusargs("tile_change_zstore")


def test_alternate_tile_scenes_put_short_and_full_tiles_in_turn():
    """Short and full tiles alternate in walk order in the alternate scenes and
    in the first pass of the partial one, the frames scene ends each render on
    a full tile after a short one, every tile of tile_change_zstore_runs
    is short, and the depth-store errors fall on tiles 1 to 3."""
    for name, msaa, full, short in (("tile_change_zstore_alternate", arith.MSAA_1X, 1088, 136),
                                    ("zstore_alternate_rgb565_d16", arith.MSAA_1X, 1088, 136),
                                    ("zstore_alternate_4x", arith.MSAA_4X, 288, 36)):
        scene = load(name)
        assert scene.zstore and scene.msaa == msaa and not scene.expect_overflow, name
        counts = [trace(scene).quads.get(tile, 0) for tile in range(scene.tiles_x * scene.tiles_y)]
        assert counts == [short if tile % 2 else full for tile in range(len(counts))], (name, counts)
    scene = load("zstore_alternate_rgb565_d16")
    assert (scene.color_format, scene.depth_format) == (arith.CFMT_RGB565, arith.ZFMT_D16)
    frames = load("zstore_alternate_frames").frames
    assert len(frames) == 2
    for frame in frames:
        assert frame.zstore and not frame.expect_overflow
        assert [trace(frame).quads.get(tile, 0) for tile in range(5)] == [1088, 136] * 2 + [1088]
    for name in ("zstore_slow_writes", "zstore_aw_after_w", "zstore_depth_write_error"):
        assert load(name).packets == load("tile_change_zstore_alternate").packets, name

    partial = load("tile_change_partial_alternate")
    assert partial.expect_overflow and partial.zstore
    partial.packets = partial.packets[:-3] + partial.packets[-1:]
    counts = [trace(partial).quads.get(tile, 0) for tile in range(12)]
    assert counts == [136 if tile % 2 else 1088 for tile in range(12)], counts

    runs = load("tile_change_zstore_runs")
    assert runs.zstore and runs.tiles_x * runs.tiles_y == 16
    assert [trace(runs).quads.get(tile, 0) for tile in range(16)] == [136] * 16

    name = "zstore_depth_write_error"
    error = check.store_error_of(cases.plusargs(name).split())
    report = check.Report()
    assert check.store_error_tiles(load(name), error, report) == {1, 2, 3}
    assert not report.failures, report.failures


def pass_of_triangle(scene, count, reserve):
    """Pass of the count-th triangle of a one-state scene, from the estimate on the stream up to it."""
    prefix = load(scene.name)
    prefix.packets = scene.packets[:1 + count] + scene.packets[-1:]
    return len(passes.estimate_passes(prefix, binning.bin_scene(prefix), reserve))


def test_hold_scenes_keep_one_copy_a_pass():
    """Every copy of the pattern gives tiles 1 on their full, short and empty
    tiles, tile (0, 0) has only one-quad spacers, and each of the last three
    passes holds exactly one whole copy, for a block that admits up to 30
    granules a pass more than the rule alone."""
    runs = cases.module("reload_hold_runs")
    for name, full, short in (("reload_hold_runs", 1088, 136), ("reload_hold_empty", 1088, 136),
                              ("reload_hold_runs_4x", 288, 36)):
        module = cases.module(name)
        pattern = getattr(module, "PATTERN", runs.PATTERN)
        copies = getattr(module, "COPIES", runs.COPIES)
        scene = load(name)
        assert scene.expect_overflow and scene.tiles_y == 1, name
        assert scene.tiles_x == len(pattern) + 1, name
        assert cases.plusargs(name) == cases.plusargs("resumed_reload_runs"), name
        # record n is triangle packet n + 1, behind the one draw state
        binned = binning.bin_scene(scene)
        tiles_of = {}
        for tile, entries in binned.tile_lists.items():
            for index, _ in entries:
                tiles_of.setdefault(index, set()).add(tile)
        spacer = [tiles_of[record] == {0} for record in range(len(binned.records))]
        spans = []
        for record, alone in enumerate(spacer):
            if alone:
                continue
            if record and not spacer[record - 1]:
                spans[-1][1] = record
            else:
                spans.append([record, record])
        assert len(spans) == copies, (name, spans)

        wanted = [0] + [{"F": full, "S": short, ".": 0}[kind] for kind in pattern]
        for first, last in spans:
            copy = load(name)
            copy.packets = scene.packets[:1] + scene.packets[1 + first:2 + last] + scene.packets[-1:]
            counts = [trace(copy).quads.get(tile, 0) for tile in range(scene.tiles_x)]
            assert counts == wanted, (name, counts)
        assert trace(scene).quads[0] == spacer.count(True), name

        for reserve in range(passes.RESERVE - 30, passes.RESERVE + 1, 5):
            assert len(passes.estimate_passes(scene, binned, reserve)) == copies + 1, name
            for number, (first, last) in enumerate(spans):
                assert pass_of_triangle(scene, first + 1, reserve) == number + 2, (name, reserve)
                assert pass_of_triangle(scene, last + 1, reserve) == number + 2, (name, reserve)


if __name__ == "__main__":
    for test_name, function in sorted(globals().items()):
        if test_name.startswith("test_") and callable(function):
            function()
            print("ok " + test_name)
