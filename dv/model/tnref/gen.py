"""Write the case files of one scene: python3 -m tnref.gen CASE OUTDIR [--seed N] | --list."""

import argparse
import os

from . import binning, cases


def main():
    parser = argparse.ArgumentParser(description="write regs.hex, packets.hex and plusargs.txt "
                                     "of a scene")
    parser.add_argument("case", nargs="?")
    parser.add_argument("outdir", nargs="?")
    parser.add_argument("--seed", type=int, default=0)
    parser.add_argument("--list", action="store_true",
                        help="print every scene with its plusargs and stop")
    args = parser.parse_args()

    if args.list:
        for name in cases.names():
            print(("%s %s" % (name, cases.plusargs(name))).rstrip())
        return
    if args.case is None or args.outdir is None:
        parser.error("CASE and OUTDIR are needed unless --list is given")

    scene = cases.load(args.case, args.seed)
    scene.write(args.outdir, args.seed)
    with open(os.path.join(args.outdir, "plusargs.txt"), "w") as handle:
        line = cases.plusargs(args.case)
        handle.write(line + "\n" if line else "")
    for frame in scene.frames:
        binned = binning.bin_scene(frame)
        listed = sum(len(entries) for entries in binned.tile_lists.values())
        print("%s frame %d: %dx%d, %d packets, %d triangles, %d records, %d list entries"
              % (args.case, frame.index, frame.width, frame.height, len(frame.packets),
                 binned.triangles_in, len(binned.records), listed))


if __name__ == "__main__":
    main()
