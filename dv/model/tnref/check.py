"""Check a run against the reference: python3 -m tnref.check CASE OUTDIR [--seed N]."""

import argparse
import os
import sys

import numpy as np

from . import arith, binning, cases, render
from .scene import INT_FRAME_DONE, INT_OVERFLOW, REGISTER_NAMES

SHOW = 8


class Memory:
    """Last value written to every byte, from writes.hex."""

    def __init__(self):
        self.beats = {}

    def load(self, path):
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                words = line.split()
                if not words or words[0].startswith(("#", "//")):
                    continue
                if len(words) != 3:
                    raise ValueError("%s:%d: expected ADDR DATA STROBE" % (path, number))
                address, data, strobe = (int(word, 16) for word in words)
                if address & 15:
                    raise ValueError("%s:%d: beat address %08X not 16-byte aligned"
                                     % (path, number, address))
                self.merge(address, data, strobe)

    def merge(self, address, data, strobe):
        old_data, old_strobe = self.beats.get(address, (0, 0))
        byte_mask = 0
        for lane in range(16):
            if strobe >> lane & 1:
                byte_mask |= 0xFF << (8 * lane)
        self.beats[address] = ((old_data & ~byte_mask) | (data & byte_mask),
                               old_strobe | strobe)

    def read(self, address, length):
        """Bytes at address, or None when any of them was never written."""
        out = bytearray()
        for offset in range(length):
            byte = address + offset
            data, strobe = self.beats.get(byte & ~15, (0, 0))
            lane = byte & 15
            if not strobe >> lane & 1:
                return None
            out.append(data >> (8 * lane) & 0xFF)
        return bytes(out)

    def read_int(self, address, length):
        raw = self.read(address, length)
        return None if raw is None else int.from_bytes(raw, "little")

    def written_bytes(self):
        for address, (_, strobe) in self.beats.items():
            for lane in range(16):
                if strobe >> lane & 1:
                    yield address + lane


class Report:
    def __init__(self):
        self.failures = {}
        self.notes = []

    def fail(self, group, text):
        self.failures.setdefault(group, []).append(text)

    def note(self, text):
        self.notes.append(text)

    def print(self, name):
        for text in self.notes:
            print("note: " + text)
        for group, texts in self.failures.items():
            print("FAIL %s: %d mismatches" % (group, len(texts)))
            for text in texts[:SHOW]:
                print("  " + text)
        total = sum(len(texts) for texts in self.failures.values())
        print("%s %s" % ("FAIL" if total else "PASS", name))
        return total == 0


TESTBENCH_COUNTS = ("stray_returns", "error_responses", "quads_requested")


def read_results(path):
    values = {}
    with open(path) as handle:
        for line in handle:
            words = line.replace("=", " ").replace(":", " ").split()
            if len(words) < 2:
                continue
            try:
                if words[0].upper() in REGISTER_NAMES:
                    values[words[0].upper()] = int(words[1], 16)
                elif words[0] in TESTBENCH_COUNTS:
                    values[words[0]] = int(words[1], 10)
            except ValueError:
                continue
    return values


# Parameter buffer

def decode_lists(scene, memory, binned, report):
    granules = (scene.pb_size - scene.table_bytes) // 64
    pool = scene.pb_base + scene.table_bytes
    lists = {}
    for tile in range(scene.tiles_x * scene.tiles_y):
        tx, ty = tile % scene.tiles_x, tile // scene.tiles_x
        where = "tile (%d, %d)" % (tx, ty)
        entry = memory.read_int(scene.pb_base + 8 * tile, 8)
        if entry is None:
            report.fail("tile table", "%s: entry at %08X not written"
                        % (where, scene.pb_base + 8 * tile))
            continue
        if not entry >> 31 & 1:
            lists[tile] = []
            continue
        head = entry & 0xFFFFFF
        tail = entry >> 32 & 0xFFFFFF
        used = entry >> 56 & 0xF
        if not 1 <= used <= 15:
            report.fail("tile table", "%s: tail count %d" % (where, used))
            continue
        lists[tile] = _walk_chain(memory, pool, granules, head, tail, used, where, report)
    return lists


def _walk_chain(memory, pool, granules, head, tail, used, where, report):
    decoded = []
    state = None
    granule = head
    for _ in range(granules + 1):
        if granule >= granules:
            report.fail("lists", "%s: chunk granule %d outside the pool" % (where, granule))
            return decoded
        # only the entries in use and a non-tail chunk's link must have been written
        count = used if granule == tail else 15
        needed = list(range(count)) + ([] if granule == tail else [15])
        words = [0] * 16
        for index in needed:
            word = memory.read_int(pool + 64 * granule + 4 * index, 4)
            if word is None:
                report.fail("lists", "%s: chunk %d word %d not written" % (where, granule, index))
                return decoded
            words[index] = word
        for word in words[:count]:
            kind = word >> 30
            if kind == 1:
                state_granule = word & 0xFFFFFF
                state = memory.read_int(pool + 64 * state_granule, 32)
                if state is None:
                    report.fail("lists", "%s: draw-state record %d not written"
                                % (where, state_granule))
                    return decoded
            elif kind == 0:
                if state is None:
                    report.fail("lists", "%s: run before any draw-state entry" % where)
                    return decoded
                first = word & 0xFFFFFF
                for index in range(first, first + (word >> 24 & 0x3F) + 1):
                    decoded.append((index, state))
            else:
                report.fail("lists", "%s: invalid entry %08X in chunk %d"
                            % (where, word, granule))
                return decoded
        if granule == tail:
            return decoded
        link = words[15]
        if not link >> 31 & 1:
            report.fail("lists", "%s: chain ends at chunk %d before tail %d"
                        % (where, granule, tail))
            return decoded
        granule = link & 0xFFFFFF
    report.fail("lists", "%s: chunk chain longer than the pool" % where)
    return decoded


def check_lists(scene, binned, lists):
    report_lines = []
    for tile in range(scene.tiles_x * scene.tiles_y):
        if tile not in lists:
            continue
        expected = binned.tile_lists.get(tile, [])
        seen = lists[tile]
        if seen == expected:
            continue
        tx, ty = tile % scene.tiles_x, tile // scene.tiles_x
        position = next((i for i, (a, b) in enumerate(zip(expected, seen)) if a != b),
                        min(len(expected), len(seen)))
        text = "tile (%d, %d): %d entries expected, %d seen, first difference at %d" % (
            tx, ty, len(expected), len(seen), position)
        if position < len(expected) and position < len(seen):
            (want_rec, want_state), (got_rec, got_state) = expected[position], seen[position]
            text += ": record %d/%d" % (want_rec, got_rec)
            if want_state != got_state:
                text += ", draw state %064X/%064X" % (want_state, got_state)
        elif position < len(expected):
            text += ": missing record %d" % expected[position][0]
        else:
            text += ": extra record %d" % seen[position][0]
        report_lines.append(text)
    return report_lines


def check_records(scene, memory, binned, report):
    pool = scene.pb_base + scene.table_bytes
    for index, want in enumerate(binned.record_values):
        got = memory.read_int(pool + 64 * index, 64)
        if got is None:
            report.fail("records", "record %d (packet %d) not fully written"
                        % (index, binned.packet_index[index]))
            continue
        if got == want:
            continue
        want_fields = arith.int_to_record(want)
        got_fields = arith.int_to_record(got)
        differing = ["%s %d/%d" % (name, want_fields[name], got_fields[name])
                     for name, _, _, _ in arith.RECORD_FIELDS
                     if want_fields[name] != got_fields[name]]
        if got >> arith.RECORD_FIELDS[-1][1] + 1:
            differing.append("upper bits %X" % (got >> 484))
        report.fail("records", "record %d (packet %d): %s"
                    % (index, binned.packet_index[index], ", ".join(differing)))


def check_passes(scene, outdir, binned, partial, report):
    """Per tile, the lists of every pass joined in pass order must equal the reference list.

    Records are compared by value, because a triangle gets a new record index
    in every pass that holds it.
    """
    pool = scene.pb_base + scene.table_bytes
    joined = {}
    for number in range(partial + 1):
        path = os.path.join(outdir, "writes_pass%d.hex" % number)
        if not os.path.isfile(path):
            report.fail("lists", "no %s for render %d" % (os.path.basename(path), number))
            return
        memory = Memory()
        memory.load(path)
        for tile, entries in decode_lists(scene, memory, binned, report).items():
            for index, state in entries:
                record = memory.read_int(pool + 64 * index, 64)
                if record is None:
                    report.fail("records", "pass %d: record %d not written" % (number, index))
                    return
                joined.setdefault(tile, []).append((record, state))
    expected = {tile: [(binned.record_values[index], state) for index, state in entries]
                for tile, entries in binned.tile_lists.items()}
    by_value = {value: index for index, value in enumerate(binned.record_values)}
    for tile in range(scene.tiles_x * scene.tiles_y):
        want = expected.get(tile, [])
        seen = joined.get(tile, [])
        if want == seen:
            continue
        position = next((i for i, (a, b) in enumerate(zip(want, seen)) if a != b),
                        min(len(want), len(seen)))
        text = "tile (%d, %d) over %d passes: %d entries expected, %d seen, first difference at %d" % (
            tile % scene.tiles_x, tile // scene.tiles_x, partial + 1, len(want), len(seen),
            position)
        if position < len(seen):
            text += ", seen record of triangle %s" % by_value.get(seen[position][0], "unknown")
        report.fail("lists", text)


# Framebuffer and stray writes

def check_framebuffer(scene, memory, rendered, report, values=True):
    width_bytes = scene.width * scene.bytes_per_pixel
    bpp = scene.bytes_per_pixel
    for y, (address, want) in enumerate(render.framebuffer_rows(scene, rendered.pixels)):
        seen = bytearray(width_bytes)
        valid = np.zeros(width_bytes, dtype=bool)
        for beat in range(address, address + width_bytes, 16):
            data, strobe = memory.beats.get(beat, (0, 0))
            for lane in range(min(16, address + width_bytes - beat)):
                offset = beat - address + lane
                seen[offset] = data >> (8 * lane) & 0xFF
                valid[offset] = bool(strobe >> lane & 1)
        want_pixels = np.frombuffer(want, dtype="<u%d" % bpp)
        seen_pixels = np.frombuffer(bytes(seen), dtype="<u%d" % bpp)
        pixel_valid = valid.reshape(-1, bpp).all(axis=1)
        for x in np.nonzero(~pixel_valid)[0]:
            report.fail("framebuffer", "pixel (%d, %d) not written, expected %0*X"
                        % (x, y, 2 * bpp, want_pixels[x]))
        if not values:
            continue
        for x in np.nonzero(pixel_valid & (want_pixels != seen_pixels))[0]:
            report.fail("framebuffer", "pixel (%d, %d): expected %0*X, seen %0*X"
                        % (x, y, 2 * bpp, want_pixels[x], 2 * bpp, seen_pixels[x]))


def check_regions(scene, memory, save_allowed, report):
    width_bytes = scene.width * scene.bytes_per_pixel
    tiles = scene.tiles_x * scene.tiles_y
    for byte in sorted(memory.written_bytes()):
        if scene.pb_base <= byte < scene.pb_base + scene.pb_size:
            continue
        if save_allowed and scene.save_base <= byte < scene.save_base + 8192 * tiles:
            continue
        offset = byte - scene.fb_base
        if 0 <= offset < scene.height * scene.fb_pitch and offset % scene.fb_pitch < width_bytes:
            continue
        report.fail("stray writes", "byte %08X written outside every buffer" % byte)


ERROR_AXI_READ = 1 << 0
ERROR_AXI_WRITE = 1 << 1
ERROR_STRAY = 1 << 7


def check_registers(scene, binned, results, report):
    strays = results.get("stray_returns", 0)
    expected = {
        "CNT_TRI_IN": binned.triangles_in,
        "CNT_CULLED": binned.culled,
        "CNT_STRAY": strays,
        "ERROR": binned.errors | scene.expect_error | (ERROR_STRAY if strays else 0),
    }
    if results.get("error_responses", 0):
        # injected AXI errors: the frame must still end, flagged; its contents are not defined
        del expected["ERROR"]
        if not results.get("ERROR", 0) & (ERROR_AXI_READ | ERROR_AXI_WRITE):
            report.fail("registers", "AXI error responses sent but ERROR shows none")
    if not scene.expect_overflow:
        expected["CNT_BINNED"] = len(binned.records)
        expected["CNT_PARTIAL"] = 0
    elif not results.get("CNT_PARTIAL", 0):
        report.fail("registers", "overflow expected but CNT_PARTIAL is 0")
    elif not results.get("INT_STATUS", 0) & INT_OVERFLOW:
        report.fail("registers", "partial renders but INT_STATUS.OVERFLOW not set")
    elif results.get("CNT_BINNED", 0) < len(binned.records):
        report.fail("registers", "CNT_BINNED: expected at least %X, seen %X"
                    % (len(binned.records), results.get("CNT_BINNED", 0)))
    for name, value in expected.items():
        if name not in results:
            report.fail("registers", "%s missing from result.txt" % name)
        elif results[name] != value:
            report.fail("registers", "%s: expected %X, seen %X" % (name, value, results[name]))
    if "INT_STATUS" not in results or not results["INT_STATUS"] & INT_FRAME_DONE:
        report.fail("registers", "INT_STATUS.FRAME_DONE not set")
    if "STATUS" in results and results["STATUS"] & 1:
        report.fail("registers", "STATUS.BUSY still set")
    issued, released = results.get("CNT_ISSUED"), results.get("CNT_RELEASED")
    if issued is not None and issued != released:
        report.fail("registers", "CNT_ISSUED %d but CNT_RELEASED %s" % (issued, released))


def run(name, outdir, seed=None):
    report = Report()
    if seed is None:
        seed = 0
        case_file = os.path.join(outdir, "case.txt")
        if os.path.isfile(case_file):
            with open(case_file) as handle:
                words = handle.read().split()
            if len(words) >= 2:
                seed = int(words[1])

    scene = cases.load(name, seed)
    binned = binning.bin_scene(scene)
    rendered = render.render(scene, binned)

    packet_file = os.path.join(outdir, "packets.hex")
    if os.path.isfile(packet_file):
        with open(packet_file) as handle:
            stimulus = [int(line, 16) for line in handle if line.strip()]
        if stimulus != scene.packets:
            report.fail("stimulus", "packets.hex differs from scene %s seed %d" % (name, seed))

    results = {}
    result_file = os.path.join(outdir, "result.txt")
    if os.path.isfile(result_file):
        results = read_results(result_file)
    else:
        report.fail("registers", "no result.txt in %s" % outdir)

    memory = Memory()
    write_file = os.path.join(outdir, "writes.hex")
    if not os.path.isfile(write_file):
        report.fail("memory", "no writes.hex in %s" % outdir)
        return report.print(name)
    memory.load(write_file)

    partial = results.get("CNT_PARTIAL", 0)
    check_registers(scene, binned, results, report)
    check_regions(scene, memory, partial > 0 or scene.zstore, report)
    injected = results.get("error_responses", 0)
    # a write answered with an error may be lost, so then no pixel has to have landed
    if not results.get("ERROR", 0) & ERROR_AXI_WRITE:
        check_framebuffer(scene, memory, rendered, report, values=not injected)
    if injected:
        report.note("%d AXI error responses injected, lists, records and pixel values not checked"
                    % injected)
    elif partial and scene.expect_overflow:
        check_passes(scene, outdir, binned, partial, report)
    else:
        lists = decode_lists(scene, memory, binned, report)
        for text in check_lists(scene, binned, lists):
            report.fail("lists", text)
        check_records(scene, memory, binned, report)
    return report.print(name)


def main():
    parser = argparse.ArgumentParser(description="check a run against the reference model")
    parser.add_argument("case")
    parser.add_argument("outdir")
    parser.add_argument("--seed", type=int, default=None)
    args = parser.parse_args()
    sys.exit(0 if run(args.case, args.outdir, args.seed) else 1)


if __name__ == "__main__":
    main()
