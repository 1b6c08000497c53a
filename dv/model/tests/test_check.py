"""Checker self-test against a behavioral stand-in for the block's memory writes."""

import os
import sys
import tempfile

sys.path.insert(0, os.path.join(os.path.dirname(__file__), ".."))

from tnref import binning, cases, check, passes, render  # noqa: E402
from tnref.scene import ERR_PB_RANGE, ERR_POOL_SMALL, Scene  # noqa: E402


class FakeMemory:
    def __init__(self):
        self.bytes = {}

    def write(self, address, data):
        for offset, value in enumerate(data):
            self.bytes[address + offset] = value

    def dump(self, path, mode="w"):
        beats = {}
        for address, value in self.bytes.items():
            data, strobe = beats.get(address & ~15, (0, 0))
            lane = address & 15
            beats[address & ~15] = (data | value << (8 * lane), strobe | 1 << lane)
        with open(path, mode) as handle:
            for address in sorted(beats):
                data, strobe = beats[address]
                handle.write("%08X %032X %04X\n" % (address, data, strobe))


def encode_lists(scene, binned, memory, split_runs):
    """Write table, chunks, records and draw states the way a block might."""
    granules = passes.granules(scene)
    pool = scene.pb_base + scene.table_bytes
    top = granules
    memory.write(scene.pb_base, bytes(scene.table_bytes))

    for index, value in enumerate(binned.record_values):
        memory.write(pool + 64 * index, value.to_bytes(64, "little"))

    state_granule = {}
    for tile in range(scene.tiles_x * scene.tiles_y):
        entries = []
        current = None
        run = None
        for record, state in binned.tile_lists.get(tile, []):
            if state != current:
                if state not in state_granule:
                    top -= 1
                    state_granule[state] = top
                    memory.write(pool + 64 * top, state.to_bytes(32, "little"))
                entries.append(1 << 30 | state_granule[state])
                current = state
                run = None
            if (run is not None and record == run[0] + run[1] and run[1] < 64
                    and not (split_runs and run[1] == 2)):
                run[1] += 1
                entries[-1] = (run[1] - 1) << 24 | run[0]
            else:
                run = [record, 1]
                entries.append(record)
        if not entries:
            continue
        chunks = []
        for start in range(0, len(entries), 15):
            top -= 1
            chunks.append((top, entries[start:start + 15]))
        for position, (granule, words) in enumerate(chunks):
            link = 0
            if position + 1 < len(chunks):
                link = 1 << 31 | chunks[position + 1][0]
            padded = words + [0] * (15 - len(words)) + [link]
            memory.write(pool + 64 * granule,
                         b"".join(word.to_bytes(4, "little") for word in padded))
        entry = chunks[0][0] | 1 << 31 | chunks[-1][0] << 32 | len(chunks[-1][1]) << 56
        memory.write(scene.pb_base + 8 * tile, entry.to_bytes(8, "little"))


def write_depth_store(scene, rendered, memory):
    """Depth words of every tile in the save area, as ZSTORE asks."""
    size = scene.tile
    for tile in range(scene.tiles_x * scene.tiles_y):
        tx, ty = tile % scene.tiles_x, tile // scene.tiles_x
        for sample in range(rendered.samples):
            for qy in range(size // 2):
                for qx in range(size // 2):
                    word = 16 * qy + qx if rendered.samples == 1 else 64 * sample + 8 * qy + qx
                    for lane in range(4):
                        x = tx * size + 2 * qx + (lane & 1)
                        y = ty * size + 2 * qy + (lane >> 1)
                        if x >= scene.width or y >= scene.height:
                            continue
                        value = int(rendered.depth[sample, y, x])
                        value |= int(rendered.stencil[sample, y, x]) << 24
                        address = scene.save_base + 8192 * tile + 4096 + 16 * word + 4 * lane
                        memory.write(address, value.to_bytes(4, "little"))


def fake_run(name, outdir, corrupt=None, split_runs=False):
    """Stand-in writes of every frame of a scene, then the checker."""
    scene = cases.load(name, 0)
    scene.write(outdir, 0)
    with open(os.path.join(outdir, "writes.hex"), "w"), open(
            os.path.join(outdir, "result.txt"), "w"), open(
            os.path.join(outdir, "tiles.txt"), "w"):
        pass
    store_error = check.store_error_of(cases.plusargs(name).split())
    for frame in scene.frames:
        binned = binning.bin_scene(frame)
        rendered = render.render(frame, binned)
        memory = FakeMemory()
        if not binned.start_failed:
            encode_lists(frame, binned, memory, split_runs)
            for address, data in render.framebuffer_rows(frame, rendered.pixels):
                memory.write(address, data)

        # depth stores in the write error range are dropped, as the memory model does
        lost = set()
        if store_error is not None:
            lost = check.store_error_tiles(frame, store_error, check.Report())
        with open(os.path.join(outdir, "tiles.txt"), "a") as handle:
            handle.write("# frame %d\n" % frame.index)
            if frame.zstore and not binned.start_failed:
                write_depth_store(frame, rendered, memory)
                for tile in lost:
                    start = frame.save_base + 8192 * tile + 4096
                    for address in range(start, start + 4096):
                        memory.bytes.pop(address, None)
                for tile in sorted(set(range(frame.tiles_x * frame.tiles_y)) - lost):
                    for part in range(8, 16):
                        handle.write("0 W %06x 32\n" % (frame.save_base // 512 + 16 * tile + part))
        if corrupt:
            corrupt(frame, binned, memory)
        with open(os.path.join(outdir, "writes.hex"), "a") as handle:
            handle.write("# frame %d\n" % frame.index)
        memory.dump(os.path.join(outdir, "writes.hex"), "a")
        errors = binned.errors | frame.expect_error | check.stray_read_error(frame.expect_counts)
        if lost:
            errors |= check.ERROR_AXI_WRITE
        with open(os.path.join(outdir, "result.txt"), "a") as handle:
            handle.write("frame %d\n" % frame.index)
            handle.write("STATUS 00000000\nINT_STATUS 00000001\nERROR %08X\n" % errors)
            handle.write("CNT_TRI_IN %08X\nCNT_CULLED %08X\nCNT_BINNED %08X\n"
                         % (binned.triangles_in, binned.culled, len(binned.records)))
            handle.write("CNT_PARTIAL 00000000\nCNT_STRAY 00000000\n")
            issued = 0 if binned.start_failed else 0x10
            handle.write("CNT_ISSUED %08X\nCNT_RELEASED %08X\ncycles 1234\n" % (issued, issued))
            for register, value in frame.register_values().items():
                handle.write("%s %08X\n" % (register, value))
            # testbench counts that a scene asks for, as a testbench run would show them
            for count, least in frame.expect_counts.items():
                handle.write("%s %d\n" % (count, least))
            if lost:
                handle.write("error_responses %d\n" % (16 * len(lost)))
    reset_file = os.path.join(outdir, "reset.txt")
    if scene.reset_needs:
        with open(reset_file, "w") as handle:
            handle.write("".join("%s 1\n" % key for key in scene.reset_needs))
    elif os.path.exists(reset_file):
        os.remove(reset_file)
    return check.run(name, outdir)


def flip_pixel(scene, binned, memory):
    address = scene.fb_base + 5 * scene.fb_pitch + 4 * 7
    memory.bytes[address] ^= 1


def stray_write(scene, binned, memory):
    memory.bytes[scene.fb_base + scene.width * scene.bytes_per_pixel] = 0


def drop_last_entry(scene, binned, memory):
    tile = max(binned.tile_lists)
    entry = int.from_bytes(bytes(memory.bytes[scene.pb_base + 8 * tile + i] for i in range(8)),
                           "little")
    used = entry >> 56 & 0xF
    if used > 1:
        entry = entry & ~(0xF << 56) | (used - 1) << 56
    else:
        entry = 0
    memory.write(scene.pb_base + 8 * tile, entry.to_bytes(8, "little"))


def flip_record(scene, binned, memory):
    memory.bytes[scene.pb_base + scene.table_bytes + 40] ^= 0x10


def flip_stored_depth(scene, binned, memory):
    if scene.zstore:
        memory.bytes[scene.save_base + 4096 + 16 * 3 + 4] ^= 0x20


def test_checker():
    with tempfile.TemporaryDirectory() as outdir:
        for name in ("one_triangle", "tile_edges", "blend_modes", "big_triangle", "cull_and_drop"):
            assert fake_run(name, outdir)
            assert fake_run(name, outdir, split_runs=True)
        assert not fake_run("tile_edges", outdir, flip_pixel)
        assert not fake_run("tile_edges", outdir, stray_write)
        assert not fake_run("tile_edges", outdir, drop_last_entry)
        assert not fake_run("tile_edges", outdir, flip_record)
        assert fake_run("frame_formats", outdir)
        assert not fake_run("frame_formats", outdir, flip_stored_depth)

        # lost depth stores leave the framebuffer and the other stores checked
        assert fake_run("zstore_depth_write_error", outdir)
        assert not fake_run("zstore_depth_write_error", outdir, flip_pixel)
        assert not fake_run("zstore_depth_write_error", outdir, flip_stored_depth)


def write_past_pool(scene, binned, memory):
    memory.write(scene.pb_base + scene.table_bytes + 64 * passes.granules(scene), b"\0")


def write_below_top(scene, binned, memory):
    pool = scene.pb_base + scene.table_bytes
    lowest = min((address - pool) // 64 for address in memory.bytes
                 if address >= pool + 64 * len(binned.records))
    memory.write(pool + 64 * (lowest - 2), b"\0")


def test_pool_clamp():
    scene = cases.load("pool_clamped", 0)
    assert [passes.granules(frame) for frame in scene.frames] == [(1 << 24) - 1] * 3
    assert [(frame.pb_size - frame.table_bytes) // 64 for frame in scene.frames][1:] == [
        1 << 24, (1 << 24) - 1]
    with tempfile.TemporaryDirectory() as outdir:
        assert fake_run("pool_clamped", outdir)
        assert not fake_run("pool_clamped", outdir, write_past_pool)
        assert not fake_run("pool_clamped", outdir, write_below_top)


def test_render_plan():
    plan = passes.plan_frame(6, [{1, 2}, {2}, set(), {4}])
    assert [visit.save for visit in plan] == [set(range(6)), {0, 2, 5}, {0, 5}, set()]
    assert [visit.reload for visit in plan] == [set(), {0, 2, 5}, {0, 5}, set(range(6))]
    assert [visit.writeback for visit in plan] == [set(), set(), set(), set(range(6))]
    single = passes.plan_frame(6, [{3}])
    assert single[0].reload == set() and single[0].save == set()
    assert single[0].writeback == set(range(6))


def traffic_of(scene, plan):
    """Tile-unit beats that a block following a plan would make."""
    traffic = {}
    for number, visit in enumerate(plan):
        for kind, tiles in (("R", visit.reload), ("W", visit.save)):
            for tile in tiles:
                for part in range(16):
                    traffic[number, kind, scene.save_base // 512 + 16 * tile + part] = 32
    return traffic


def test_tile_traffic_follows_the_plan():
    scene = Scene("plan", 96, 64)
    busy = [{1}, {4}, {2}]
    plan = passes.plan_frame(6, busy)
    good = traffic_of(scene, plan)
    report = check.Report()
    check.check_tile_traffic(scene, good, busy, report)
    assert not report.failures

    # a skipped tile saved, tile 0 skipped, a short reload, a read outside the save area
    bad_plans = []
    extra = dict(good)
    extra[1, "W", scene.save_base // 512 + 16 * 3] = 32
    bad_plans.append(extra)
    missing = {key: value for key, value in good.items()
               if not (key[0] == 1 and (key[2] - scene.save_base // 512) // 16 == 0)}
    bad_plans.append(missing)
    short = dict(good)
    short[2, "R", scene.save_base // 512 + 16 * 4 + 3] = 31
    bad_plans.append(short)
    twice = dict(good)
    twice[1, "R", scene.save_base // 512 + 16 * 5 + 9] = 64
    bad_plans.append(twice)
    outside = dict(good)
    outside[1, "R", scene.save_base // 512 - 1] = 16
    bad_plans.append(outside)
    for traffic in bad_plans:
        report = check.Report()
        check.check_tile_traffic(scene, traffic, busy, report)
        assert "tile visits" in report.failures


def test_reserve_rules():
    scene = Scene("pool", 128, 64, pb_size=64 * (1 + passes.RESERVE + 6))
    assert not passes.pool_too_small(scene)
    scene.pb_size -= 64
    assert passes.pool_too_small(scene)
    binned = binning.bin_scene(scene)
    assert binned.start_failed and binned.errors == ERR_POOL_SMALL

    pool = 300
    small = {"xmin": 0, "ymin": 0, "xmax": 40, "ymax": 20}    # two tiles, W = 4
    large = {"xmin": 0, "ymin": 0, "xmax": 4095, "ymax": 1023}
    assert passes.worst_case(small, 0) == 4 and not passes.is_large(small, 0, pool)
    assert passes.is_large(large, 0, pool)
    reserve = passes.RESERVE
    assert passes.refused(reserve + 3, small, 0, pool)
    assert not passes.refused(reserve + 4, small, 0, pool)
    assert passes.refused(reserve + 2, large, 0, pool)
    assert not passes.refused(reserve + 3, large, 0, pool)


def test_large_triangle_append_rule():
    # one image on a big pool, judged as if the pool were 36 or 400 granules above the reserve
    scene = cases.load("overflow_large_triangle", 0)
    scene.pb_size = passes.pool_size(scene, 400)
    binned = binning.bin_scene(scene)
    memory = FakeMemory()
    encode_lists(scene, binned, memory, False)
    image = check.Memory()
    for address, value in memory.bytes.items():
        image.merge(address & ~15, value << (8 * (address & 15)), 1 << (address & 15))
    lists = check.decode_lists(scene, image, binned, check.Report())
    for room, flagged in ((36, True), (400, False)):
        scene.pb_size = passes.pool_size(scene, room)
        report = check.Report()
        check.check_large_appends(scene, image, lists, "", report)
        assert ("reserve" in report.failures) == flagged, report.failures


def test_pool_small_frame_writes_nothing():
    scene = Scene("pool", 128, 64, pb_size=64 * 100)
    scene.state()
    scene.tri([(0, 0, 0), (20, 0, 0), (0, 20, 0)], 1)
    scene.end()
    binned = binning.bin_scene(scene)
    results = {"ERROR": ERR_POOL_SMALL, "INT_STATUS": 1, "STATUS": 0, "CNT_TRI_IN": 0,
               "CNT_CULLED": 0, "CNT_BINNED": 0, "CNT_PARTIAL": 0, "CNT_STRAY": 0}
    results.update({name: value & check.READ_MASKS[name]
                    for name, value in scene.register_values().items()})
    for written in (False, True):
        memory = check.Memory()
        if written:
            memory.merge(scene.fb_base, 1, 1)
        report = check.Report()
        check.check_frame(scene, scene, None, results, memory, {}, 0, report)
        assert bool(report.failures) == written, report.failures
    assert binned.triangles_in == 0


def test_buffer_range_rule():
    scene = Scene("range", 128, 64, pb_base=(1 << 32) - 0x10000, pb_size=0x10000)
    assert not scene.start_fails()
    scene.pb_base += 64
    binned = binning.bin_scene(scene)
    assert binned.start_failed and binned.errors == ERR_PB_RANGE
    scene.pb_base, scene.pb_size = 0xFFFF_FFC0, 128
    binned = binning.bin_scene(scene)
    assert binned.errors == ERR_PB_RANGE | ERR_POOL_SMALL


if __name__ == "__main__":
    test_checker()
    test_render_plan()
    test_tile_traffic_follows_the_plan()
    test_reserve_rules()
    test_large_triangle_append_rule()
    test_pool_small_frame_writes_nothing()
    test_buffer_range_rule()
    test_pool_clamp()
    print("ok test_checker")
