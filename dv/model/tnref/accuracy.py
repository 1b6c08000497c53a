"""Depth accuracy against a float64 plane: python3 -m tnref.accuracy [--random N]."""

import argparse
import random
import sys

import numpy as np

from . import arith, binning, cases
from .scene import Scene, triangle_raw

TERM_LIMIT = float(1 << 29)


class Worst:
    def __init__(self):
        self.inside = 0
        self.outside = 0
        self.samples = 0
        self.where = None

    def add(self, errors, inside, where):
        self.samples += errors.size
        if inside.any():
            worst = int(errors[inside].max())
            if worst > self.inside:
                self.inside = worst
                self.where = where
        if (~inside).any():
            self.outside = max(self.outside, int(errors[~inside].max()))


def measure(scene, binned, worst):
    for rec, position in zip(binned.records, binned.packet_index):
        tri = arith.decode_triangle(scene.packets[position])
        xs, ys, zs = tri["x"], tri["y"], tri["z"]
        dx1, dy1 = xs[1] - xs[0], ys[1] - ys[0]
        dx2, dy2 = xs[2] - xs[0], ys[2] - ys[0]
        area2 = float(dx1 * dy2 - dx2 * dy1)
        nx = (zs[1] - zs[0]) * dy2 - (zs[2] - zs[0]) * dy1
        ny = dx1 * (zs[2] - zs[0]) - dx2 * (zs[1] - zs[0])
        gx = 32.0 * nx / area2
        gy = 32.0 * ny / area2
        saturated = max(abs(rec["GX"]), abs(rec["GY"])) >= arith.GRAD_MAX

        py, px = np.mgrid[rec["ymin"]:rec["ymax"] + 1, rec["xmin"]:rec["xmax"] + 1]
        for ox, oy in arith.sample_offsets(scene.msaa):
            sx = 256 * px.astype(np.int64) + ox
            sy = 256 * py.astype(np.int64) + oy
            inside = np.ones(px.shape, dtype=bool)
            for k in range(3):
                inside &= arith.edge_value(rec, k, sx, sy, scene.msaa) >= 0
            if not inside.any():
                continue
            plane = arith.plane_value(rec, sx, sy, scene.msaa)
            hardware = np.clip((plane + (1 << 17)) >> 18, 0, arith.Z_MAX)[inside]

            term_x = gx * (sx[inside] - xs[0]) / 32.0
            term_y = gy * (sy[inside] - ys[0]) / 32.0
            exact = np.clip(np.floor(zs[0] + term_x + term_y + 0.5), 0, arith.Z_MAX)
            errors = np.abs(hardware - exact.astype(np.int64))
            bounded = (np.abs(term_x) < TERM_LIMIT) & (np.abs(term_y) < TERM_LIMIT)
            bounded &= not saturated
            worst.add(errors, bounded, (scene.name, position))


def random_scene(count, seed):
    """Random triangles of every size up to the coordinate limit."""
    rng = random.Random(seed)
    scene = Scene("random", 512, 512)
    scene.state()
    for _ in range(count):
        scale = rng.choice([1 << 8, 1 << 11, 1 << 14, 1 << 17, 1 << 20])
        centre_x = rng.randint(0, 512 * 256 - 1)
        centre_y = rng.randint(0, 512 * 256 - 1)
        vertices = []
        for _ in range(3):
            x = min(max(centre_x + rng.randint(-scale, scale), 0), (1 << 21) - 1)
            y = min(max(centre_y + rng.randint(-scale, scale), 0), (1 << 21) - 1)
            vertices.append((x, y, rng.randint(0, arith.Z_MAX)))
        scene.packets.append(triangle_raw(vertices, rng.getrandbits(31)))
    scene.end()
    return scene


def uses_depth(scene):
    return any(packet & 0xF == arith.PKT_DRAW_STATE and packet >> 4 & 1
               for packet in scene.packets)


def main():
    parser = argparse.ArgumentParser(description="depth accuracy of the hardware plane")
    parser.add_argument("--random", type=int, default=300,
                        help="random triangles measured in addition to the scenes")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    worst = Worst()
    for name in cases.names():
        for frame in cases.load(name, args.seed).frames:
            if uses_depth(frame):
                measure(frame, binning.bin_scene(frame), worst)
    scene_worst = worst.inside
    print("depth scenes: worst error %d LSB" % scene_worst)

    if args.random:
        scene = random_scene(args.random, args.seed)
        measure(scene, binning.bin_scene(scene), worst)
        print("with %d random triangles: worst %d LSB within the bounds, %d outside"
              % (args.random, worst.inside, worst.outside))
    print("%d samples measured" % worst.samples)
    if not worst.samples:
        print("FAIL: no covered sample to measure")
        sys.exit(1)
    if worst.inside > 1:
        print("FAIL: error above one LSB at %s packet %d" % worst.where)
        sys.exit(1)
    print("PASS")


if __name__ == "__main__":
    main()
