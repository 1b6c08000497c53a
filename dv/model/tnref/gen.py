"""Write the case files of one scene: python3 -m tnref.gen CASE OUTDIR [--seed N]."""

import argparse

from . import binning, cases


def main():
    parser = argparse.ArgumentParser(description="write regs.hex and packets.hex of a scene")
    parser.add_argument("case")
    parser.add_argument("outdir")
    parser.add_argument("--seed", type=int, default=0)
    args = parser.parse_args()

    scene = cases.load(args.case, args.seed)
    scene.write(args.outdir, args.seed)
    binned = binning.bin_scene(scene)
    listed = sum(len(entries) for entries in binned.tile_lists.values())
    print("%s: %dx%d, %d packets, %d triangles, %d records, %d list entries"
          % (args.case, scene.width, scene.height, len(scene.packets),
             binned.triangles_in, len(binned.records), listed))


if __name__ == "__main__":
    main()
