"""Check a run against the reference: python3 -m tnref.check CASE OUTDIR [--seed N]."""

import argparse
import os
import sys

import numpy as np

from . import arith, binning, cases, passes, render
from .scene import ERR_CHAIN, ERR_ENTRY, ERR_POINTER, INT_FRAME_DONE, INT_OVERFLOW, REGISTER_NAMES

SHOW = 8


class Memory:
    """Last value written to every byte, from writes.hex."""

    def __init__(self):
        self.beats = {}

    def load(self, path):
        with open(path) as handle:
            self.load_lines(handle, path)

    def load_lines(self, lines, where):
        for number, line in enumerate(lines, 1):
            words = line.split()
            if not words or words[0].startswith(("#", "//")):
                continue
            if len(words) != 3:
                raise ValueError("%s:%d: expected ADDR DATA STROBE" % (where, number))
            address, data, strobe = (int(word, 16) for word in words)
            if address & 15:
                raise ValueError("%s:%d: beat address %08X not 16-byte aligned"
                                 % (where, number, address))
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


TESTBENCH_COUNTS = ("stray_returns", "error_responses", "quads_requested", "late_discard_quads",
                    "late_whole_discard_quads", "stray_read_beats", "hold_stretches",
                    "hold_tile_reads")


def split_sections(path, marker):
    """Lines of a file per frame. A line starting with marker opens the next frame;
    a file without markers is one frame."""
    head = []
    sections = []
    with open(path) as handle:
        for line in handle:
            if line.startswith(marker):
                sections.append([])
            elif sections:
                sections[-1].append(line)
            else:
                head.append(line)
    return sections if sections else [head]


def parse_results(lines):
    values = {}
    for line in lines:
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


def read_results(path):
    return [parse_results(lines) for lines in split_sections(path, "frame ")]


def read_writes(path):
    memories = []
    for number, lines in enumerate(split_sections(path, "# frame ")):
        memory = Memory()
        memory.load_lines(lines, "%s frame %d" % (path, number))
        memories.append(memory)
    return memories


# Parameter buffer

def decode_lists(scene, memory, binned, report):
    granules = passes.granules(scene)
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


def overwrite_of(words):
    """The word that the memory model writes over after the block writes it,
    from +overwrite_addr and +overwrite_data, as (address, value) or None."""
    values = dict(word[1:].split("=", 1) for word in words if "=" in word)
    if "overwrite_addr" not in values:
        return None
    return int(values["overwrite_addr"], 16), int(values.get("overwrite_data", "0"), 16)


def walk_lists(scene, memory, binned, overwrite, report):
    """Every tile's list as the render reads it, by the bound checks of the
    Interface specification (List walk), with the overwrite word in place.

    Returns the lists as (record, state) sequences and the ERROR bits the walk
    sets. T, the lowest granule taken from the top, is the lowest granule above
    the records that the frame wrote, because the list encoding is free.
    """
    granules = passes.granules(scene)
    pool = scene.pb_base + scene.table_bytes
    records = len(binned.records)
    written = {(byte - pool) // 64 for byte in memory.written_bytes()
               if pool <= byte < pool + 64 * granules}
    top = min((granule for granule in written if granule >= records), default=granules)
    limit = granules - top
    errors = 0

    hits = []

    def word(address):
        if overwrite is not None and address == overwrite[0] and memory.read_int(address, 4) is not None:
            hits.append(address)
            return overwrite[1]
        return memory.read_int(address, 4)

    lists = {}
    for tile in range(scene.tiles_x * scene.tiles_y):
        where = "tile (%d, %d)" % (tile % scene.tiles_x, tile // scene.tiles_x)
        low, high = word(scene.pb_base + 8 * tile), word(scene.pb_base + 8 * tile + 4)
        if low is None or high is None or not low >> 31 & 1:
            lists[tile] = []
            continue
        head, tail, used = low & 0xFFFFFF, high & 0xFFFFFF, high >> 24 & 0xF
        decoded, state, granule, chunks = [], None, head, 0
        while True:
            if not top <= granule < granules:
                errors |= ERR_POINTER
                break
            chunks += 1
            base = pool + 64 * granule
            entries = [word(base + 4 * index)
                       for index in range(used if granule == tail else 15)]
            if None in entries:
                report.fail("list walk", "%s: chunk %d read but not written" % (where, granule))
                break
            ended = False
            for entry in entries:
                kind, low24 = entry >> 30, entry & 0xFFFFFF
                if kind == 1 and top <= low24 < granules:
                    state = memory.read_int(pool + 64 * low24, 32)
                elif kind == 0 and state is not None and low24 + (entry >> 24 & 0x3F) < records:
                    decoded += [(index, state)
                                for index in range(low24, low24 + (entry >> 24 & 0x3F) + 1)]
                elif kind >= 2:
                    errors |= ERR_ENTRY
                    ended = True
                    break
                else:
                    report.fail("list walk", "%s: entry %08X in chunk %d is outside what the "
                                "model predicts" % (where, entry, granule))
                    ended = True
                    break
            if ended or granule == tail:
                break
            link = word(base + 60)
            if link is None or not link >> 31 & 1:
                report.fail("list walk", "%s: link of chunk %d not written or not valid, which "
                            "the model does not predict" % (where, granule))
                break
            if not top <= link & 0xFFFFFF < granules:
                errors |= ERR_POINTER
                break
            if chunks == limit:
                errors |= ERR_CHAIN
                break
            granule = link & 0xFFFFFF
        lists[tile] = decoded
    report.note("list walk: %d granules taken from the top, so at most %d chunks a list"
                % (limit, limit))
    if not hits:
        report.fail("scene purpose", "the overwritten word %08X is not read by any list walk"
                    % overwrite[0])
    return lists, errors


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
    in every pass that holds it. Returns, per pass, the decoded lists (as
    reference record indices and states) and the packets the block had taken
    when that render started, or None when a pass cannot be read.
    """
    pool = scene.pb_base + scene.table_bytes
    by_value = {value: index for index, value in enumerate(binned.record_values)}
    joined = {}
    images = []
    occupancy = []
    for number in range(partial + 1):
        path = os.path.join(outdir, "writes_f%d_pass%d.hex" % (scene.index, number))
        if not os.path.isfile(path):
            report.fail("lists", "no %s for render %d" % (os.path.basename(path), number))
            return None
        memory = Memory()
        memory.load(path)
        accepted = None
        with open(path) as handle:
            words = handle.readline().split()
        if words[:2] == ["#", "accepted"]:
            accepted = int(words[2])
        lists = {}
        local = decode_lists(scene, memory, binned, report)
        check_large_appends(scene, memory, local, "pass %d: " % number, report)
        for tile, entries in local.items():
            for index, state in entries:
                record = memory.read_int(pool + 64 * index, 64)
                if record is None:
                    report.fail("records", "pass %d: record %d not written" % (number, index))
                    return None
                joined.setdefault(tile, []).append((record, state))
                lists.setdefault(tile, []).append((by_value.get(record), state))
        busy = {tile for tile, entries in lists.items() if entries}
        first = memory.read_int(pool, 64)
        images.append((lists, accepted))
        occupancy.append((busy, granule_count(scene, memory), first))
    check_reserve(scene, occupancy, report)
    expected = {tile: [(binned.record_values[index], state) for index, state in entries]
                for tile, entries in binned.tile_lists.items()}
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
    return images, [busy for busy, _, _ in occupancy]


def check_large_appends(scene, memory, lists, where, report):
    """A large triangle takes each append only while F >= LARGE_APPEND (202).

    When k's last append is taken, k + 1 records and some of the head chunks
    of the tiles that start with k are already out of the pool. The other
    heads are still owed, either to a queued append or to a run held open in
    the tail cache, and there are at most OWED_CHUNKS of those. So at most
    G - LARGE_APPEND - (k + 1) + OWED_CHUNKS tiles can start with k.
    """
    pool = passes.granules(scene)
    heads = {}
    for entries in lists.values():
        if entries:
            heads[entries[0][0]] = heads.get(entries[0][0], 0) + 1
    for index, count in sorted(heads.items()):
        value = memory.read_int(scene.pb_base + scene.table_bytes + 64 * index, 64)
        if value is None:
            continue
        rec = arith.int_to_record(value)
        if not passes.is_large(rec, scene.msaa, pool):
            continue
        limit = pool - passes.LARGE_APPEND - (index + 1) + passes.OWED_CHUNKS
        if count > limit:
            report.fail("reserve", "%slarge triangle in record %d opens %d tile lists, but "
                        "the append rule allows at most %d" % (where, index, count, limit))


def granule_count(scene, memory):
    """Pool granules that hold a written byte, which in a pass's own image are
    its records, chunks and draw-state records."""
    pool = scene.pb_base + scene.table_bytes
    end = pool + 64 * passes.granules(scene)
    return len({(byte - pool) // 64 for byte in memory.written_bytes() if pool <= byte < end})


def check_reserve(scene, occupancy, report):
    """Every overflow leaves the triangle that waits refused by the admission rule.

    The free count at the end of a pass is at most the count that refused the
    waiting triangle, which is the first record of the next pass.
    """
    pool = passes.granules(scene)
    for number in range(len(occupancy) - 1):
        free = pool - occupancy[number][1]
        waiting = occupancy[number + 1][2]
        if waiting is None:
            report.fail("reserve", "pass %d holds no record 0" % (number + 1))
            continue
        rec = arith.int_to_record(waiting)
        need = passes.worst_case(rec, scene.msaa)
        large = passes.is_large(rec, scene.msaa, pool)
        report.note("overflow %d: %d of %d granules free, next triangle needs %d%s"
                    % (number, free, pool, need, " (large)" if large else ""))
        if not passes.refused(free, rec, scene.msaa, pool):
            report.fail("reserve", "overflow %d with %d granules free, but a triangle needing "
                        "%d%s is admitted down to %d" % (
                            number, free, need, " (large)" if large else "",
                            passes.LARGE_ADMIT if large else passes.RESERVE + need))


def read_tile_traffic(path):
    """Tile-unit beats of every frame as {(render, 'R' or 'W', unit): beats}."""
    frames = []
    for lines in split_sections(path, "# frame "):
        traffic = {}
        for line in lines:
            words = line.split()
            if not words:
                continue
            if len(words) != 4 or words[1] not in ("R", "W"):
                raise ValueError("%s: unparsed line %r" % (path, line))
            key = (int(words[0]), words[1], int(words[2], 16))
            traffic[key] = traffic.get(key, 0) + int(words[3])
        frames.append(traffic)
    return frames


def check_tile_traffic(scene, traffic, busy_per_pass, report, failed=frozenset()):
    """Save-area reads and writes of every render against the render plan.

    A saved tile has every byte of its 8 KiB written in that render, a reloaded
    tile every byte read, exactly once in a later partial render, and any
    other tile none. With ZSTORE the final
    render writes the depth half of every tile. The memory model does not count
    beats answered with an error, so the halves in failed, as (tile, half),
    are left out of the reads, and their depth halves out of the final
    render's writes.
    """
    tiles = scene.tiles_x * scene.tiles_y
    if scene.save_base % 512:
        report.fail("tile visits", "SAVE_BASE %08X is not 512-byte aligned, so the visits "
                    "cannot be told apart" % scene.save_base)
        return
    plan = passes.plan_frame(tiles, busy_per_pass)
    first_unit = scene.save_base // 512
    beats = {}
    for (number, kind, unit), count in traffic.items():
        tile, part = divmod(unit - first_unit, 16)
        if not 0 <= tile < tiles:
            if kind == "R":
                report.fail("tile visits", "render %d reads %d beats at %08X, outside the save "
                            "area" % (number, count, unit * 512))
            continue
        if number >= len(plan):
            report.fail("tile visits", "save-area traffic in render %d of %d"
                        % (number, len(plan)))
            continue
        beats[number, kind, tile, part] = count

    skipped = sum(tiles - len(visit.save) for visit in plan[1:-1])
    if skipped < scene.expect_skipped:
        report.fail("scene purpose", "later partial renders skip %d tiles, at least %d expected"
                    % (skipped, scene.expect_skipped))
    for number, visit in enumerate(plan):
        final = number == len(plan) - 1
        for tile in range(tiles):
            where = "render %d, tile (%d, %d)" % (number, tile % scene.tiles_x,
                                                  tile // scene.tiles_x)
            for kind, wanted, text in (("R", tile in visit.reload, "reload"),
                                       ("W", tile in visit.save, "save")):
                counts = [beats.get((number, kind, tile, part), 0) for part in range(16)]
                if kind == "R":
                    counts = [count for part, count in enumerate(counts)
                              if (tile, part // 8) not in failed]
                    if not counts:
                        continue
                if kind == "W" and final and scene.zstore:
                    if (tile, 1) in failed:
                        continue
                    if min(counts[8:]) < 32 or any(counts[:8]):
                        report.fail("tile visits", "%s: depth store writes %s beats per 512 "
                                    "bytes" % (where, counts))
                    continue
                # a later partial render moves exactly 8 KiB each way
                exact = 0 < number < len(plan) - 1
                if wanted and (min(counts) < 32 or exact and max(counts) > 32):
                    report.fail("tile visits", "%s: %s expected, %d beats over 512 bytes "
                                "each: %s" % (where, text, sum(counts), counts))
                elif not wanted and any(counts):
                    report.fail("tile visits", "%s: no %s expected, %d beats seen"
                                % (where, text, sum(counts)))


def check_draw_split(scene, binned, images, packet_offset, report):
    """Some overflow must fall between two draws while the later draw's state was
    already taken, and the resumed pass must start with another draw than the one
    the previous pass ended with.

    From the per-pass lists: L is the last triangle of pass p and W the first of
    pass p + 1. The split is at a draw boundary when W follows L directly and a
    DRAW_STATE packet lies between them. That packet was taken before the partial
    render when the block's packet count at the render start is past it.
    """
    found = []
    for number in range(len(images) - 1):
        lists, accepted = images[number]
        next_lists, _ = images[number + 1]
        here = [index for entries in lists.values() for index, _ in entries if index is not None]
        after = [index for entries in next_lists.values() for index, _ in entries
                 if index is not None]
        if not here or not after:
            report.note("split %d: an empty pass" % number)
            continue
        last, first = max(here), min(after)
        last_packet = binned.packet_index[last]
        first_packet = binned.packet_index[first]
        states = [position for position in range(last_packet + 1, first_packet)
                  if binned.packets[position] & 0xF == arith.PKT_DRAW_STATE]
        boundary = first == last + 1 and bool(states)
        taken = (boundary and accepted is not None
                 and accepted - packet_offset > states[-1])
        tail_tile = max(tile for tile, entries in lists.items() if entries)
        head_tile = min(tile for tile, entries in next_lists.items() if entries)
        differs = lists[tail_tile][-1][1] != next_lists[head_tile][0][1]
        report.note("split %d: last triangle %d (packet %d), first of the next pass %d "
                    "(packet %d), draw boundary %s, next state taken before the render %s "
                    "(%s packets taken), first tile starts with another draw %s"
                    % (number, last, last_packet, first, first_packet, boundary, taken,
                       "?" if accepted is None else accepted - packet_offset, differs))
        if boundary and taken and differs:
            found.append(number)
    if not found:
        report.fail("draw split", "no overflow fell at a draw boundary with the next draw "
                    "taken and a new draw at the start of the resumed pass")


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


def check_pool_ends(scene, memory, report):
    """Nothing of the parameter buffer past granule G - 1 is written, which
    matters when the pool is clamped to 2**24 - 1 granules."""
    end = scene.pb_base + scene.table_bytes + 64 * passes.granules(scene)
    past = [byte for byte in memory.written_bytes()
            if end <= byte < scene.pb_base + scene.pb_size]
    if past:
        report.fail("pool", "%d bytes written past granule %d, the first at %08X"
                    % (len(past), passes.granules(scene) - 1, min(past)))


def check_pool_top(scene, memory, binned, report):
    """In a frame of one pass, the granules above the records that hold a
    written byte are exactly T to G - 1, because chunks and draw-state records
    are taken downward from G - 1 and each is written. This pins the list
    words' granule numbers to the top of the pool, which the decoded lists
    alone do not."""
    granules = passes.granules(scene)
    pool = scene.pb_base + scene.table_bytes
    records = len(binned.records)
    taken = sorted({(byte - pool) // 64 for byte in memory.written_bytes()
                    if pool + 64 * records <= byte < pool + 64 * granules})
    if not taken:
        if records:
            report.fail("pool", "no granule taken from the top")
        return
    report.note("pool of %d granules, records 0 to %d, granules %d to %d taken from the top"
                % (granules, records - 1, taken[0], granules - 1))
    if taken[-1] != granules - 1:
        report.fail("pool", "the highest granule written is %d, not G - 1 = %d"
                    % (taken[-1], granules - 1))
    elif len(taken) != granules - taken[0]:
        missing = sorted(set(range(taken[0], granules)) - set(taken))
        report.fail("pool", "granules %d to %d taken from the top, but %d of them are not "
                    "written, the first %d" % (taken[0], granules - 1, len(missing), missing[0]))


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


# Setup registers as they read back: fields not listed and low address bits read zero
READ_MASKS = {
    "TARGET": 0x0FFF0FFF,
    "FORMAT": 0x00000131,
    "PB_BASE": 0xFFFFFFC0,
    "PB_SIZE": 0xFFFFFFC0,
    "FB_BASE": 0xFFFFFFF0,
    "FB_PITCH": 0xFFFFFFF0,
    "SAVE_BASE": 0xFFFFFFC0,
    "CLEAR_COLOR": 0xFFFFFFFF,
    "CLEAR_DEPTH": 0xFFFFFFFF,
}

def check_depth_store(scene, memory, rendered, report, lost=frozenset()):
    """With ZSTORE, the depth words of every tile in the save area hold the final
    depth and stencil of every sample inside the target. A D16 lane is compared
    on its bits 15:0 only, the depth field the Interface specification gives it.
    The tiles in lost had their stores answered with errors and are left out."""
    d16 = scene.depth_format == arith.ZFMT_D16
    size = scene.tile
    for tile in range(scene.tiles_x * scene.tiles_y):
        if tile in lost:
            continue
        tx, ty = tile % scene.tiles_x, tile // scene.tiles_x
        base = scene.save_base + 8192 * tile + 4096
        for sample in range(rendered.samples):
            for qy in range(size // 2):
                for qx in range(size // 2):
                    if rendered.samples == 1:
                        word = 16 * qy + qx
                    else:
                        word = 64 * sample + 8 * qy + qx
                    for lane in range(4):
                        x = tx * size + 2 * qx + (lane & 1)
                        y = ty * size + 2 * qy + (lane >> 1)
                        if x >= scene.width or y >= scene.height:
                            continue
                        address = base + 16 * word + 4 * lane
                        seen = memory.read_int(address, 4)
                        depth = int(rendered.depth[sample, y, x])
                        if d16:
                            want, mask = depth, 0xFFFF
                        else:
                            want = depth | int(rendered.stencil[sample, y, x]) << 24
                            mask = 0xFFFFFFFF
                        if seen is None:
                            report.fail("depth store", "tile (%d, %d) sample %d of pixel (%d, %d) "
                                        "not written at %08X" % (tx, ty, sample, x, y, address))
                        elif seen & mask != want:
                            report.fail("depth store", "sample %d of pixel (%d, %d): expected "
                                        "%08X, seen %08X" % (sample, x, y, want, seen & mask))


ERROR_AXI_READ = 1 << 0
ERROR_AXI_WRITE = 1 << 1
ERROR_STRAY = 1 << 7


def reload_error_of(words):
    """The address range whose reads alone get error responses on the tile
    unit's ID, from +err_id=3, +err_lo, +err_hi and +err_reads_only=1, as
    (low, high) or None."""
    values = dict(word[1:].split("=", 1) for word in words if "=" in word)
    if values.get("err_id") != "3" or values.get("err_reads_only", "0") == "0":
        return None
    return int(values.get("err_lo", "0"), 16), int(values.get("err_hi", "ffffffff"), 16)


def store_error_of(words):
    """The address range of +err_lo and +err_hi whose tile-unit writes get error
    responses (+err_id=3 without +err_reads_only), as (low, high) or None.
    Without both bounds the errors cover every address, so there is none."""
    values = dict(word[1:].split("=", 1) for word in words if "=" in word)
    if (values.get("err_id") != "3" or values.get("err_reads_only", "0") != "0"
            or "err_lo" not in values or "err_hi" not in values):
        return None
    return int(values["err_lo"], 16), int(values["err_hi"], 16)


def store_error_tiles(scene, error, report):
    """Tiles whose depth store falls in the write error range.

    In a frame of one render with ZSTORE the tile unit writes only the
    framebuffer and the depth halves of the save area, and reads nothing of
    it. When the range holds whole depth halves and no framebuffer byte,
    only those stores may be lost and the rest of the frame stays defined.
    """
    low, high = error
    if not scene.zstore or scene.expect_overflow is not False:
        report.fail("scene purpose", "a depth-store error range needs ZSTORE and a frame that "
                    "must not overflow")
    if low <= scene.fb_base + scene.height * scene.fb_pitch - 1 and high >= scene.fb_base:
        report.fail("scene purpose", "the write error range %08X to %08X meets the framebuffer"
                    % (low, high))
    tiles = set()
    for tile in range(scene.tiles_x * scene.tiles_y):
        start = scene.save_base + 8192 * tile + 4096
        if start > high or start + 4095 < low:
            continue
        if start < low or start + 4095 > high:
            report.fail("scene purpose", "the write error range %08X to %08X covers part of "
                        "tile %d's depth store" % (low, high, tile))
        tiles.add(tile)
    return tiles


def reload_error_halves(scene, error, report):
    """Halves of the save area that the read error range covers, as (tile, 0)
    for color and (tile, 1) for depth.

    Every beat of a burst that meets the range gets an error response, and a
    burst never crosses 4 KiB. So the failed words are known only when the
    range is made of whole halves on 4 KiB boundaries.
    """
    low, high = error
    halves = set()
    for tile in range(scene.tiles_x * scene.tiles_y):
        for half in (0, 1):
            start = scene.save_base + 8192 * tile + 4096 * half
            if start > high or start + 4095 < low:
                continue
            if start < low or start + 4095 > high or start % 4096:
                report.fail("scene purpose", "the read error range %08X to %08X covers part "
                            "of a 4 KiB half of tile %d's save area" % (low, high, tile))
            halves.add((tile, half))
    return halves


def reload_resets(scene, busy_per_pass, images, halves):
    """List positions at which a failed reload leaves a tile's color or depth at
    the clear value, for render.render, and the error beats this takes.

    Every render that reloads the tile fails on the halves in the range, so
    the tile restarts from the clear value after the entries of the passes
    before that render. A half is 256 beats.
    """
    plan = passes.plan_frame(scene.tiles_x * scene.tiles_y, busy_per_pass)
    resets = {}
    beats = 0
    for tile, half in sorted(halves):
        done = 0
        for number, visit in enumerate(plan):
            if tile in visit.reload:
                color, depth = resets.setdefault(tile, {}).get(done, (False, False))
                resets[tile][done] = (color or half == 0, depth or half == 1)
                beats += 256
            done += len(images[number][0].get(tile, []))
    return resets, beats


def stray_read_error(results):
    """AXI_READ when the memory sent a read beat with nothing outstanding on its ID.

    The block drops such a beat, which carries an OKAY response, so nothing
    else of the frame may change.
    """
    return ERROR_AXI_READ if results.get("stray_read_beats", 0) else 0


def check_registers(scene, binned, results, report, walk_errors=0, predicted=0):
    strays = results.get("stray_returns", 0)
    expected = {
        "CNT_TRI_IN": binned.triangles_in,
        "CNT_CULLED": binned.culled,
        "CNT_STRAY": strays,
        "ERROR": (binned.errors | scene.expect_error | walk_errors
                  | (ERROR_STRAY if strays else 0) | stray_read_error(results)),
    }
    if results.get("error_responses", 0) and predicted:
        expected["ERROR"] |= predicted
    elif results.get("error_responses", 0):
        # injected AXI errors: the frame must still end, flagged; its contents are not defined
        del expected["ERROR"]
        if not results.get("ERROR", 0) & (ERROR_AXI_READ | ERROR_AXI_WRITE):
            report.fail("registers", "AXI error responses sent but ERROR shows none")
    for name, value in scene.register_values().items():
        expected[name] = value & READ_MASKS[name]
    overflowed = results.get("CNT_PARTIAL", 0) != 0
    if scene.expect_overflow is False or (scene.expect_overflow is None and not overflowed):
        expected["CNT_BINNED"] = len(binned.records)
        expected["CNT_PARTIAL"] = 0
    elif not overflowed:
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


def check_frame(scene, frame, outdir, results, memory, traffic, packet_offset, report,
                overwrite=None, reload_error=None, store_error=None):
    binned = binning.bin_scene(frame)
    partial = results.get("CNT_PARTIAL", 0)
    injected = results.get("error_responses", 0)
    halves = set()
    if reload_error is not None:
        halves = reload_error_halves(frame, reload_error, report)
    lost = set()
    if store_error is not None:
        lost = store_error_tiles(frame, store_error, report)
    # failed reloads or lost depth stores alone leave the frame's outcome defined
    defined = not injected or reload_error is not None or store_error is not None
    walk_errors = 0
    if overwrite is None:
        rendered = render.render(frame, binned)
    elif partial:
        report.fail("list walk", "a frame with an overwritten word must not overflow")
        rendered = render.render(frame, binned)
    else:
        walked, walk_errors = walk_lists(frame, memory, binned, overwrite, report)
        rendered = render.render(frame, binned, walked)
    for name, least in frame.expect_counts.items():
        if results.get(name, 0) < least:
            report.fail("scene purpose", "%s: at least %d expected, seen %d"
                        % (name, least, results.get(name, 0)))
    predicted = ((ERROR_AXI_READ if reload_error is not None else 0)
                 | (ERROR_AXI_WRITE if store_error is not None else 0))
    check_registers(frame, binned, results, report, walk_errors, predicted)
    if binned.start_failed:
        written = sum(1 for _ in memory.written_bytes())
        if written:
            report.fail("pool check", "the frame-start check failed, yet %d bytes were written"
                        % written)
        if results.get("INT_STATUS", 0) & INT_OVERFLOW:
            report.fail("pool check", "the frame-start check failed, yet INT_STATUS.OVERFLOW is set")
        for name in ("CNT_ISSUED", "CNT_RELEASED"):
            if results.get(name, 0):
                report.fail("pool check", "%s: expected 0, seen %X" % (name, results[name]))
        return
    check_regions(frame, memory, partial > 0 or frame.zstore, report)
    check_pool_ends(frame, memory, report)
    split = None
    if defined and partial and frame.expect_overflow is not False:
        split = check_passes(frame, outdir, binned, partial, report)
    if halves and split is not None:
        resets, beats = reload_resets(frame, split[1], split[0], halves)
        rendered = render.render(frame, binned, resets=resets)
        report.note("reloads fail on %s, %d error beats expected, %d seen" % (
            ", ".join("the %s of tile %d" % ("depth" if half else "color", tile)
                      for tile, half in sorted(halves)), beats, injected))
        if injected < beats:
            report.fail("reload errors", "%d error responses expected at least, %d seen"
                        % (beats, injected))
    elif reload_error is not None and injected:
        report.fail("reload errors", "%d error responses, but the frame reloads nothing in "
                    "the range" % injected)
    # A lost depth store is 256 beats in bursts of 16 at most
    if lost:
        report.note("depth stores of tiles %s lost, %d error responses expected at least, %d "
                    "seen" % (", ".join(str(tile) for tile in sorted(lost)), 16 * len(lost),
                              injected))
        if injected < 16 * len(lost):
            report.fail("store errors", "%d error responses expected at least, %d seen"
                        % (16 * len(lost), injected))
    # a write answered with an error may be lost, so then no pixel has to have landed
    if store_error is not None or not results.get("ERROR", 0) & ERROR_AXI_WRITE:
        check_framebuffer(frame, memory, rendered, report, values=defined)
        if frame.zstore and defined:
            check_depth_store(frame, memory, rendered, report, lost)
    if not defined:
        report.note("%d AXI error responses injected, lists, records and pixel values not checked"
                    % injected)
    elif partial and frame.expect_overflow is not False:
        if split is not None:
            if frame.expect_draw_split:
                check_draw_split(frame, binned, split[0], packet_offset, report)
            check_tile_traffic(frame, traffic, split[1], report, halves)
    else:
        lists = decode_lists(frame, memory, binned, report)
        check_large_appends(frame, memory, lists, "", report)
        for text in check_lists(frame, binned, lists):
            report.fail("lists", text)
        check_records(frame, memory, binned, report)
        if not partial:
            check_pool_top(frame, memory, binned, report)
            check_tile_traffic(frame, traffic, [set()], report, {(tile, 1) for tile in lost})
        if frame.expect_draw_split:
            report.fail("draw split", "no partial render")


class FrameReport:
    """A report whose groups carry the frame number, for scenes of several frames."""

    def __init__(self, report, prefix):
        self.report = report
        self.prefix = prefix

    def fail(self, group, text):
        self.report.fail(self.prefix + group, text)

    def note(self, text):
        self.report.note(self.prefix + text)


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
    frames = scene.frames

    packet_file = os.path.join(outdir, "packets.hex")
    if os.path.isfile(packet_file):
        with open(packet_file) as handle:
            stimulus = [int(line, 16) for line in handle if line.strip()]
        if stimulus != scene.all_packets():
            report.fail("stimulus", "packets.hex differs from scene %s seed %d" % (name, seed))

    result_file = os.path.join(outdir, "result.txt")
    write_file = os.path.join(outdir, "writes.hex")
    if not os.path.isfile(result_file):
        report.fail("registers", "no result.txt in %s" % outdir)
        results = [{}]
    else:
        results = read_results(result_file)
    if not os.path.isfile(write_file):
        report.fail("memory", "no writes.hex in %s" % outdir)
        return report.print(name)
    memories = read_writes(write_file)
    if len(results) != len(frames) or len(memories) != len(frames):
        report.fail("frames", "%d frames in the scene, %d in result.txt, %d in writes.hex"
                    % (len(frames), len(results), len(memories)))

    reset_file = os.path.join(outdir, "reset.txt")
    if os.path.isfile(reset_file):
        with open(reset_file) as handle:
            reset = {words[0]: int(words[1]) for words in (line.split() for line in handle)
                     if len(words) == 2}
        report.note("reset in frame %d with %d quads at the shaders and %d bursts open"
                    % (reset.get("reset_frame", 0), reset.get("reset_quads_out", 0),
                       reset.get("reset_bursts_open", 0)))
        for key in getattr(scene, "reset_needs", ()):
            if not reset.get(key, 0):
                report.fail("reset", "%s is zero at the mid-frame reset" % key)
        render = getattr(scene, "reset_render", None)
        if render is not None and reset.get("reset_renders_started") != render + 1:
            report.fail("reset", "reset meant for render %d, but %s renders had started"
                        % (render, reset.get("reset_renders_started", "no count of")))
    elif getattr(scene, "reset_needs", ()):
        report.fail("reset", "no mid-frame reset happened")

    traffic_file = os.path.join(outdir, "tiles.txt")
    if os.path.isfile(traffic_file):
        traffic = read_tile_traffic(traffic_file)
    else:
        report.fail("tile visits", "no tiles.txt in %s" % outdir)
        traffic = []
    traffic += [{}] * (len(frames) - len(traffic))

    overwrite = overwrite_of(cases.plusargs(name).split())
    reload_error = reload_error_of(cases.plusargs(name).split())
    store_error = store_error_of(cases.plusargs(name).split())
    for frame, values, memory, seen in zip(frames, results, memories, traffic):
        prefix = "frame %d: " % frame.index if len(frames) > 1 else ""
        _, packet_offset = frame.taken()
        check_frame(scene, frame, outdir, values, memory, seen, packet_offset,
                    FrameReport(report, prefix), overwrite, reload_error, store_error)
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
