#!/usr/bin/env python3
"""Stimulus and expected records for the tn_setup unit testbench.

Edges, box and fields other than depth come from tnref.arith. The depth plane (ZA, GX,
GY) is computed here from the Depth plane section of the Arithmetic document.
"""
import argparse
import pathlib
import math
import random
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
from tnref import arith  # noqa: E402

PKT_STATE, PKT_TRI, PKT_EOF = 1, 2, 3
LIMIT = 1 << 21

# record fields of the depth plane: name, lsb, width
PLANE_W = 43
PLANE_FIELDS = [("ZA", 267, PLANE_W), ("GX", 310, PLANE_W), ("GY", 353, PLANE_W)]
PLANE_SPAN = (267, 403)


def wrap(value, width=PLANE_W):
    """Low bits of value as a two's complement number."""
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def gradient(numerator, area2):
    """Exact quotient 32 * N / D with 18 fraction bits, rounded to nearest, ties away."""
    n, a = abs(numerator), abs(area2)
    q = (n * (1 << 24) + a) // (2 * a)
    return -q if (numerator < 0) != (area2 < 0) else q


def plane(xs, ys, zs, ax, ay):
    dx1, dy1 = xs[1] - xs[0], ys[1] - ys[0]
    dx2, dy2 = xs[2] - xs[0], ys[2] - ys[0]
    area2 = dx1 * dy2 - dx2 * dy1
    dz1, dz2 = zs[1] - zs[0], zs[2] - zs[0]
    gx = gradient(dz1 * dy2 - dz2 * dy1, area2)
    gy = gradient(dx1 * dz2 - dx2 * dz1, area2)
    za = (zs[0] << 18) + ((gx * (ax - xs[0]) + gy * (ay - ys[0])) >> 5)
    return {"ZA": wrap(za), "GX": wrap(gx), "GY": wrap(gy)}


def record_bits(rec, xs, ys, zs, msaa):
    """Record with the depth fields of this specification in place of the model's."""
    value = arith.record_to_int(rec)
    low, high = PLANE_SPAN
    value &= ~(((1 << (high - low)) - 1) << low)
    ax, ay = arith.record_anchor(rec, msaa)
    for name, lsb, width in PLANE_FIELDS:
        value |= (plane(xs, ys, zs, ax, ay)[name] & ((1 << width) - 1)) << lsb
    return value


def state_packet(cull, salt):
    value = PKT_STATE | (cull << 11) | (salt << 160)
    return value & ((1 << 256) - 1)


def tri_packet(xs, ys, zs, facing, handle):
    value = PKT_TRI | (facing << 4) | (handle << 8)
    for i, base in enumerate((40, 112, 184)):
        value |= (xs[i] & 0xFFFFFF) << base
        value |= (ys[i] & 0xFFFFFF) << (base + 24)
        value |= (zs[i] & 0xFFFFFF) << (base + 48)
    return value


class Frame:
    def __init__(self, width, height, msaa, ready_mode):
        self.width, self.height, self.msaa = width, height, msaa
        self.ready_mode = ready_mode
        self.packets = []
        self.expect = []
        self.state = None
        self.cull = 0
        self.counts = [0, 0, 0, 0]  # tri_in, culled, err_packet, err_coord
        self.probes = []

    def draw_state(self, cull, rng):
        pkt = state_packet(cull, rng.getrandbits(64))
        self.packets.append(pkt)
        self.state = pkt
        self.cull = cull

    def junk(self, rng):
        self.packets.append((rng.getrandbits(252) << 4) | rng.choice([0, 4, 9, 15]))
        self.counts[2] += 1

    def triangle(self, xs, ys, zs, facing, handle):
        self.packets.append(tri_packet(xs, ys, zs, facing, handle))
        self.counts[0] += 1
        if self.state is None:
            self.counts[1] += 1
            self.counts[2] += 1
            return
        tri = {"x": xs, "y": ys, "z": zs, "facing": facing, "handle": handle}
        rec, reason = arith.setup_triangle_reason(tri, self.width, self.height, self.msaa,
                                                  self.cull)
        self.probe(xs, ys, rec is not None)
        if rec is None:
            self.counts[1] += 1
            if reason == "coord":
                self.counts[3] += 1
            return
        self.expect.append("R %064x %0128x" % (self.state, record_bits(rec, xs, ys, zs, self.msaa)))

    def probe(self, xs, ys, required):
        # A culled triangle on target may or may not get probes, a survivor always does
        if any(v >= LIMIT for v in xs + ys):
            return
        xmin, ymin = min(xs) >> 8, min(ys) >> 8
        if xmin > self.width - 1 or ymin > self.height - 1:
            return
        xmax = min(max(xs) >> 8, self.width - 1)
        ymax = min(max(ys) >> 8, self.height - 1)
        size = 16 if self.msaa else 32
        tiles_x = (self.width + size - 1) // size
        tiles = [ty * tiles_x + tx
                 for ty in range(ymin // size, ymax // size + 1)
                 for tx in range(xmin // size, xmax // size + 1)][:4]
        self.probes.append("T %d %d %s" % (int(required), len(tiles),
                                           " ".join(str(t) for t in tiles)))

    def close(self):
        self.packets.append(PKT_EOF | (0xABCDEF << 40))
        self.expect.append("E")
        self.expect.append("N %d %d %d %d" % tuple(self.counts))


def clamp(v):
    return max(0, min(LIMIT - 1, v))


def small_tri(rng, width, height, span):
    bx = rng.randrange(0, max(1, width * 256))
    by = rng.randrange(0, max(1, height * 256))
    xs = [clamp(bx + rng.randrange(0, span)) for _ in range(3)]
    ys = [clamp(by + rng.randrange(0, span)) for _ in range(3)]
    return xs, ys


def sliver_tri(rng, width, height):
    """A small sliver from a tile corner: |D| of 1 to 3 with edges up to 128 pixels long."""
    tiles_x, tiles_y = max(1, width // 32 - 5), max(1, height // 32 - 5)
    bx = rng.randrange(tiles_x) * 8192
    by = rng.randrange(tiles_y) * 8192
    while True:
        dx1 = rng.randrange(1, 32767)
        dy1 = rng.randrange(1, 32767)
        if math.gcd(dx1, dy1) == 1:
            break
    # dx1 * dy2 - dx2 * dy1 = area with 0 <= dx2 < dx1, found by the extended gcd
    area = rng.choice([1, 1, 2, 3]) * rng.choice([1, -1])
    inverse = pow(dy1, -1, dx1) if dx1 > 1 else 0
    dx2 = (-area * inverse) % dx1 if dx1 > 1 else 0
    dy2 = (area + dx2 * dy1) // dx1
    if not 0 <= dy2 < 32768:
        return sliver_tri(rng, width, height)
    xs = [bx, bx + dx1, bx + dx2]
    ys = [by, by + dy1, by + dy2]
    return xs, ys


def steep_tri(rng, width, height):
    """A triangle a few pixels across, for depth planes with large gradients."""
    while True:
        xs, ys = small_tri(rng, width, height, rng.choice([3, 40, 600]))
        if (xs[1] - xs[0]) * (ys[2] - ys[0]) != (xs[2] - xs[0]) * (ys[1] - ys[0]):
            return xs, ys


def random_z(rng):
    return [rng.choice([0, (1 << 24) - 1, rng.getrandbits(24), rng.getrandbits(12)])
            for _ in range(3)]


def build(seed, count):
    rng = random.Random(seed)
    frames = []

    # directed, 1x
    f = Frame(640, 480, 0, "random")
    f.triangle([0, 256, 0], [0, 0, 256], [5, 6, 7], 1, 1)           # before any state
    f.junk(rng)
    f.draw_state(0, rng)
    f.triangle([256, 512, 256], [256, 256, 512], [100, 200, 300], 1, 2)   # tiny
    f.triangle([256, 256, 512], [256, 512, 256], [100, 200, 300], 1, 3)   # negative area
    f.triangle([0, 8192, 0], [0, 0, 8192], [0, 0, 0], 0, 4)               # on tile edges
    f.triangle([8192, 8192, 16384], [0, 8192, 0], [9, 9, 9], 0, 5)        # shares an edge
    f.triangle([100, 200, 300], [100, 200, 300], [1, 2, 3], 1, 6)         # zero area
    f.triangle([LIMIT, 0, 0], [0, 0, 256], [1, 2, 3], 1, 7)               # coordinate limit
    f.triangle([LIMIT - 1, 0, 0], [0, 0, LIMIT - 1], [0, 1 << 23, (1 << 24) - 1], 1, 8)
    f.triangle([700 * 256] * 3, [10, 20, 30000], [1, 2, 3], 1, 9)         # off target
    f.triangle([0, 639 * 256 + 255, 0], [0, 0, 479 * 256 + 255], [0, 1000, 2000000], 0, 10)
    f.triangle([1000, 1001, 50000], [1000, 1002, 1003], [0, 16777215, 3], 1, 11)  # sliver
    f.triangle([5000, 5000 + 32767, 5000], [7000, 7000, 7000 + 32767], [1, 2, 3], 1, 12)
    f.triangle([5000, 5000 + 32768, 5000], [7000, 7000, 7000 + 32767], [1, 2, 3], 1, 13)
    # slivers and steep planes: the lane path, its rounding step and the divider
    f.triangle([128, 96 * 256 + 128, 48 * 256 + 131], [128, 32 * 256 + 128, 16 * 256 + 128],
               [0, 0, (1 << 24) - 2], 1, 14)
    f.triangle([2688, 2688 + 28657, 2688 + 17711], [15488, 15488 + 17711, 15488 + 10946],
               [0x123456, 0xFEDCBA, 1], 1, 15)
    f.triangle([64, 8191 * 256 + 200, 4096 * 256 + 132], [100 * 256, 120 * 256, 110 * 256 + 1],
               [16, 0xFFFFF0, 16], 0, 16)
    f.triangle([70 * 256, 73 * 256, 70 * 256], [70 * 256, 70 * 256, 73 * 256],
               [0, (1 << 24) - 1, 1 << 23], 1, 17)
    f.triangle([300 * 256, 300 * 256 + 1, 420 * 256], [20 * 256, 200 * 256, 21 * 256],
               [(1 << 24) - 1, 0, 5], 1, 18)
    for cull in (1, 2, 0):
        f.draw_state(cull, rng)
        for facing in (0, 1):
            f.triangle([300, 2000, 900], [400, 600, 3000], [7, 70, 700], facing, 20 + facing)
    f.close()
    frames.append(f)

    # random mixes over sizes and modes
    shapes = [(640, 480, 0), (1920, 1080, 0), (1920, 1080, 1), (4096, 4096, 0),
              (4096, 4096, 1), (37, 23, 1), (100, 3000, 0)]
    for width, height, msaa in shapes:
        f = Frame(width, height, msaa, "random")
        for i in range(count):
            if i % 23 == 0:
                f.draw_state(rng.randrange(3), rng)
            kind = rng.random()
            if kind < 0.45:
                xs, ys = small_tri(rng, width, height, rng.choice([2, 64, 4096, 32768]))
            elif kind < 0.75:
                xs, ys = small_tri(rng, width, height, rng.choice([40000, 200000, LIMIT]))
            elif kind < 0.9:
                xs = [rng.randrange(LIMIT) for _ in range(3)]
                ys = [rng.randrange(LIMIT) for _ in range(3)]
            elif kind < 0.95:
                bx, by = rng.randrange(LIMIT), rng.randrange(LIMIT)
                dx, dy = rng.randrange(-400, 400), rng.randrange(-400, 400)
                xs = [clamp(bx), clamp(bx + dx), clamp(bx + 2 * dx + rng.choice([0, 1]))]
                ys = [clamp(by), clamp(by + dy), clamp(by + 2 * dy)]
            else:
                xs = [rng.randrange(LIMIT + 5000) for _ in range(3)]
                ys = [rng.randrange(LIMIT) for _ in range(3)]
            if rng.random() < 0.02:
                f.junk(rng)
            f.triangle(xs, ys, random_z(rng), rng.getrandbits(1), rng.getrandbits(32))
        f.close()
        frames.append(f)

    # rate: small triangles only, tn_bin always ready; one in four a sliver and one in four
    # a steep plane, both with extreme depths half the time
    f = Frame(1920, 1080, 0, "always")
    f.draw_state(0, rng)
    for i in range(count):
        if i % 4 == 1:
            xs, ys = sliver_tri(rng, 1800, 1000)
        elif i % 4 == 3:
            xs, ys = steep_tri(rng, 1800, 1000)
        else:
            xs, ys = small_tri(rng, 1800, 1000, 32 * 256)
            xs, ys = [x + 4 * 256 for x in xs], [y + 4 * 256 for y in ys]
            xs[1] += 4096
            ys[2] += 4096
        zs = random_z(rng)
        if i % 2 == 1 and rng.random() < 0.5:
            zs = rng.choice([[0, (1 << 24) - 1, 0], [(1 << 24) - 1, 0, (1 << 24) - 1],
                             [0, (1 << 24) - 1, (1 << 23)]])
        f.triangle(xs, ys, zs, 1, i)
    f.close()
    frames.append(f)
    return frames


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=300)
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    frames = build(args.seed, args.count)
    with open(out / "stim.txt", "w") as stim, open(out / "expect.txt", "w") as exp, \
            open(out / "probe.txt", "w") as probe:
        for f in frames:
            tiles_x = (f.width + (15 if f.msaa else 31)) // (16 if f.msaa else 32)
            stim.write("C %x %x %x %d %d\n" % (f.width - 1, f.height - 1, tiles_x - 1, f.msaa,
                                               1 if f.ready_mode == "always" else 0))
            for pkt in f.packets:
                stim.write("P %064x\n" % pkt)
            exp.write("\n".join(f.expect) + "\n")
            probe.write("".join(line + "\n" for line in f.probes) + "F\n")
        stim.write("Q\n")


if __name__ == "__main__":
    main()
