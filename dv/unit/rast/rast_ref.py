#!/usr/bin/env python3
"""Walker streams for the tn_rast testbench and the check of its log."""

import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', '..', 'model'))
from tnref.patterns import small_triangle  # noqa: E402

TILE_BEGIN, STATE, PRIM, TILE_END = 0, 1, 2, 3
EDGES = ((1, 2), (2, 0), (0, 1))
SAMPLES_1X = ((128, 128),)
SAMPLES_4X = ((96, 32), (224, 96), (32, 160), (160, 224))
PLANE_W = 43


def field(value, lsb, width):
    return (value & ((1 << width) - 1)) << lsb


def wrap(value):
    return signed(value, PLANE_W)


def rounded_gradient(numerator, area):
    magnitude = ((abs(numerator) << 24) + abs(area)) // (2 * abs(area))
    return -magnitude if (numerator < 0) != (area < 0) else magnitude


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def draw_state(early_ok, depth_en=1, func=1):
    return (field(depth_en, 4, 1) | field(1, 5, 1) | field(func, 6, 3)
            | field(early_ok, 10, 1) | field(0xF, 14, 4) | field(0x5A5A5, 120, 20))


class Triangle:
    def __init__(self, verts, handle, facing, width, height, tile):
        self.verts = verts
        self.handle = handle
        self.facing = facing
        (x0, y0, z0), (x1, y1, z1), (x2, y2, z2) = verts
        dx1, dy1, dx2, dy2 = x1 - x0, y1 - y0, x2 - x0, y2 - y0
        area = dx1 * dy2 - dx2 * dy1
        self.area = area
        if area == 0:
            return
        sign = 1 if area > 0 else -1
        self.coef = []
        for a, b in EDGES:
            xa, ya = verts[a][0], verts[a][1]
            xb, yb = verts[b][0], verts[b][1]
            coef_a = -sign * (yb - ya)
            coef_b = sign * (xb - xa)
            top_left = coef_a > 0 or (coef_a == 0 and coef_b > 0)
            self.coef.append((coef_a, coef_b, xa, ya, 0 if top_left else 1))
        xs = [v[0] for v in verts]
        ys = [v[1] for v in verts]
        self.xmin = max(min(xs) >> 8, 0)
        self.ymin = max(min(ys) >> 8, 0)
        self.xmax = min(max(xs) >> 8, width - 1)
        self.ymax = min(max(ys) >> 8, height - 1)
        self.ax = 256 * tile * (self.xmin // tile)
        self.ay = 256 * tile * (self.ymin // tile)
        nx = (z1 - z0) * dy2 - (z2 - z0) * dy1
        ny = dx1 * (z2 - z0) - dx2 * (z1 - z0)
        self.gx = rounded_gradient(nx, area)
        self.gy = rounded_gradient(ny, area)
        self.za = wrap(z0 * (1 << 18) + (self.gx * (self.ax - x0) + self.gy * (self.ay - y0)) // 32)

    def edge(self, k, x, y):
        coef_a, coef_b, xa, ya, bias = self.coef[k]
        return coef_a * (x - xa) + coef_b * (y - ya) - bias

    def plane(self, x, y):
        return wrap(self.za + self.gx * (x - self.ax) // 32 + self.gy * (y - self.ay) // 32)

    def record(self):
        rec = 0
        for k in range(3):
            rec |= field(self.edge(k, self.ax, self.ay), 45 * k, 45)
            rec |= field(self.coef[k][0], 135 + 44 * k, 22)
            rec |= field(self.coef[k][1], 157 + 44 * k, 22)
        rec |= field(self.za, 267, PLANE_W) | field(self.gx, 310, PLANE_W)
        rec |= field(self.gy, 353, PLANE_W)
        rec |= field(self.xmin, 403, 12) | field(self.ymin, 415, 12)
        rec |= field(self.xmax, 427, 12) | field(self.ymax, 439, 12)
        rec |= field(self.handle, 451, 32) | field(self.facing, 483, 1)
        return rec


def sample_depth(plane, d16):
    z = max(0, min((1 << 24) - 1, (plane + (1 << 17)) >> 18))
    return z >> 8 if d16 else z


def quads(tri, tile_x, tile_y, tile, msaa, d16):
    """Covered quads of a triangle in one tile: {(x, y): (mask, lanes per sample, zq)}."""
    samples = SAMPLES_4X if msaa else SAMPLES_1X
    out = {}
    for qy in range(tile_y * tile, tile_y * tile + tile, 2):
        for qx in range(tile_x * tile, tile_x * tile + tile, 2):
            mask = 0
            lanes = []
            for s, (ox, oy) in enumerate(samples):
                depth = []
                for p in range(4):
                    px, py = qx + (p & 1), qy + (p >> 1)
                    x, y = 256 * px + ox, 256 * py + oy
                    inside = tri.xmin <= px <= tri.xmax and tri.ymin <= py <= tri.ymax
                    if inside and all(tri.edge(k, x, y) >= 0 for k in range(3)):
                        mask |= 1 << (4 * p + s if msaa else p)
                    depth.append(sample_depth(tri.plane(x, y), d16))
                lanes.append(depth)
            if mask:
                out[(qx, qy)] = (mask, lanes, tri.plane(256 * qx, 256 * qy))
    return out


def rate_case(seed, msaa, count, width, height):
    """The quad_rate scene's mix: bursts of eight 8 to 16-pixel triangles per tile, each
    nearer than the last, so every covered quad passes the depth test."""
    rng = random.Random(seed)
    tile = 16 if msaa else 32
    tiles_x = (width + tile - 1) // tile
    tiles_y = (height + tile - 1) // tile
    tris = []
    while len(tris) < count:
        for ty in range(tiles_y):
            for tx in range(tiles_x):
                for _ in range(8):
                    box = rng.randint(8, 16)
                    x = min(tile * tx + rng.randint(0, tile - 1), width - 1 - box)
                    y = min(tile * ty + rng.randint(0, tile - 1), height - 1 - box)
                    near = 0xF00000 - 16 * len(tris)
                    verts = small_triangle(rng, x, y, box, z_range=(near - 8, near))
                    tri = Triangle(verts, 0x1000 + len(tris), rng.getrandbits(1), width, height,
                                   tile)
                    if tri.area == 0:
                        continue
                    tri.early = 1
                    tris.append(tri)
    return tris[:count], tile


def make_case(seed, msaa, d16, count, width, height, small):
    if small == 2:
        return rate_case(seed, msaa, count, width, height)
    rng = random.Random(seed)
    tile = 16 if msaa else 32
    tris = []
    while len(tris) < count:
        if small:
            cx, cy = rng.randrange(width * 256), rng.randrange(height * 256)
            span = rng.choice((4, 8, 16)) * 256
            verts = [(max(0, min(width * 256 + 600, cx + rng.randrange(-span, span))),
                      max(0, min(height * 256 + 600, cy + rng.randrange(-span, span))),
                      rng.randrange(1 << 24)) for _ in range(3)]
        else:
            verts = [(rng.randrange(-2000 + 2000, (width + 8) * 256),
                      rng.randrange(0, (height + 8) * 256),
                      rng.randrange(1 << 24)) for _ in range(3)]
        if rng.random() < 0.1:
            verts[1] = (verts[0][0], verts[1][1], verts[1][2])
        tri = Triangle(verts, 0x1000 + len(tris), rng.randrange(2), width, height, tile)
        if tri.area == 0 or tri.xmin >= width or tri.ymin >= height:
            continue
        if min(v[0] for v in verts) >> 8 >= width or min(v[1] for v in verts) >> 8 >= height:
            continue
        tri.early = 1 if (len(tris) // 5) % 3 != 2 else 0
        tris.append(tri)
    return tris, tile


def stream(tris, tile, width, height):
    items = []
    tiles_x = (width + tile - 1) // tile
    tiles_y = (height + tile - 1) // tile
    for ty in range(tiles_y):
        for tx in range(tiles_x):
            last = int(tx == tiles_x - 1 and ty == tiles_y - 1)
            desc = tx | (ty << 8) | (last << 16)
            items.append((TILE_BEGIN, desc))
            current = None
            for tri in tris:
                if tri.xmax // tile < tx or tri.xmin // tile > tx:
                    continue
                if tri.ymax // tile < ty or tri.ymin // tile > ty:
                    continue
                if current != tri.early:
                    items.append((STATE, draw_state(tri.early)))
                    current = tri.early
                items.append((PRIM, tri.record()))
            items.append((TILE_END, desc))
    return items


def parse_log(path):
    rows = []
    with open(path) as log:
        for line in log:
            parts = line.split()
            if parts:
                rows.append((parts[0], [int(v, 16) for v in parts[1:]]))
    return rows


def check(tris, tile, width, height, msaa, d16, rows):
    errors = []
    by_handle = {t.handle: t for t in tris}
    tiles_x = (width + tile - 1) // tile
    tiles_y = (height + tile - 1) // tile
    order = [(tx, ty) for ty in range(tiles_y) for tx in range(tiles_x)]

    # split the log at the order-side TILE items
    state_table, grad_table = {}, {}
    tile_rows, current = [], []
    tests, tile_requests = [], 0
    for tag, values in rows:
        if tag == 'S':
            state_table[values[0]] = values[1]
        elif tag == 'G':
            grad_table[values[0]] = (signed(values[1], PLANE_W), signed(values[2], PLANE_W))
        elif tag == 'Q':
            x, y, mask, late, handle, sidx, gidx, zq = values
            tri = by_handle.get(handle)
            if tri is None:
                errors.append('quad with unknown handle %x' % handle)
                continue
            if state_table.get(sidx) != draw_state(tri.early):
                errors.append('quad %d,%d of %x names a wrong draw state' % (x, y, handle))
            if late and grad_table.get(gidx) != (wrap(tri.gx), wrap(tri.gy)):
                errors.append('late quad %d,%d of %x names a wrong gradient' % (x, y, handle))
            if late == 0 and tri.early == 0:
                errors.append('quad %d,%d of %x is early in a late draw' % (x, y, handle))
            current.append((x, y, mask, late, handle, signed(zq, PLANE_W)))
        elif tag == 'T':
            tile_rows.append((values[0], current))
            current = []
        elif tag == 'Z':
            tests.append(values)
        elif tag == 'ZT':
            tile_requests += 1
    if current:
        errors.append('%d quads after the last tile item' % len(current))
    if len(tile_rows) != len(order):
        errors.append('%d tile items, expected %d' % (len(tile_rows), len(order)))
    if tile_requests != len(order):
        errors.append('%d tile requests, expected %d' % (tile_requests, len(order)))

    # replay every tile against the depth buffer model
    expected_tests = []
    quad_count = 0
    for (desc, got), (tx, ty) in zip(tile_rows, order):
        if desc & 0xFFFF != tx | (ty << 8):
            errors.append('tile item %x out of order' % desc)
        got_map = {}
        for x, y, mask, late, handle, zq in got:
            key = (handle, x, y)
            if key in got_map:
                errors.append('quad %d,%d of %x issued twice' % (x, y, handle))
            got_map[key] = (mask, late, zq)
        depth = {}
        for tri in tris:
            if tri.xmax // tile < tx or tri.xmin // tile > tx:
                continue
            if tri.ymax // tile < ty or tri.ymin // tile > ty:
                continue
            for (qx, qy), (mask, lanes, zq) in sorted(quads(tri, tx, ty, tile, msaa, d16).items()):
                key = (tri.handle, qx, qy)
                seen = got_map.pop(key, None)
                if seen is not None and seen[1]:
                    quad_count += 1
                    if seen[0] != mask or seen[2] != zq:
                        errors.append('late quad %d,%d of %x: mask %x zq %x, expected %x %x'
                                      % (qx, qy, tri.handle, seen[0], seen[2], mask, zq))
                    continue
                passed = 0
                for s, lane in enumerate(lanes):
                    lane_mask = 0
                    for p in range(4):
                        bit = 4 * p + s if msaa else p
                        if mask >> bit & 1:
                            lane_mask |= 1 << p
                    if not lane_mask:
                        continue
                    lx, ly = (qx % tile) // 2, (qy % tile) // 2
                    word = (64 * s + 8 * ly + lx) if msaa else (16 * ly + lx)
                    expected_tests.append((word, lane_mask,
                                           tuple(lane[p] if lane_mask >> p & 1 else None
                                                 for p in range(4))))
                    for p in range(4):
                        if lane_mask >> p & 1:
                            stored = depth.get((word, p), 0xFFFFFF)
                            if lane[p] < stored:
                                depth[(word, p)] = lane[p]
                                passed |= 1 << (4 * p + s if msaa else p)
                if passed:
                    quad_count += 1
                    if seen is None:
                        errors.append('early quad %d,%d of %x missing' % (qx, qy, tri.handle))
                    elif seen[0] != passed:
                        errors.append('early quad %d,%d of %x: mask %x, expected %x'
                                      % (qx, qy, tri.handle, seen[0], passed))
                elif seen is not None:
                    errors.append('early quad %d,%d of %x should be dropped' % (qx, qy, tri.handle))
        for key in got_map:
            errors.append('extra quad %d,%d of %x' % (key[1], key[2], key[0]))

    # test requests carry the right lanes
    got_tests = sorted((w, m, tuple(d[p] if m >> p & 1 else None for p in range(4)))
                       for w, m, *d in ((v[0], v[1], *v[2:6]) for v in tests))
    if sorted(got_tests, key=str) != sorted(expected_tests, key=str):
        errors.append('depth tests differ: %d sent, %d expected'
                      % (len(got_tests), len(expected_tests)))
    return errors, quad_count


def main():
    mode, seed, msaa, d16, count, width, height, small, out = sys.argv[1:10]
    seed, msaa, d16, count = int(seed), int(msaa), int(d16), int(count)
    width, height, small = int(width), int(height), int(small)
    tris, tile = make_case(seed, msaa, d16, count, width, height, small)
    if mode == 'gen':
        with open(out, 'w') as items:
            for kind, data in stream(tris, tile, width, height):
                items.write('%02x%0128x\n' % (kind, data))
        return 0
    errors, quad_count = check(tris, tile, width, height, msaa, d16, parse_log(out))
    for line in errors[:20]:
        print('ERROR', line)
    print('%s: %d triangles, %d quads, %d errors'
          % ('FAIL' if errors else 'PASS', len(tris), quad_count, len(errors)))
    return 1 if errors else 0


if __name__ == '__main__':
    sys.exit(main())
