#!/usr/bin/env python3
"""Sum merged Verilator coverage by unit, list what no test reached and check the floors."""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

POINT = re.compile(r"^C '(.*)' (\d+)$")

# files named after no unit belong to the unit that instantiates them
OWNER = {"blend": "order", "zs": "tile", "mul18": "setup", "fifo": "shared", "ram": "shared",
         "reset": "shared", "top": "shared"}


def read_points(path):
    points = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.startswith("C "):
            continue
        match = POINT.match(line)
        if not match:
            sys.exit(f"coverage: cannot parse line {number} of {path}")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
        points.append((fields, int(match.group(2)), line))
    return points


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("merged", help="verilator_coverage --write output")
    parser.add_argument("out", type=Path, help="folder for rtl.dat and uncovered.txt")
    parser.add_argument("--line-min", type=float, default=90.0)
    parser.add_argument("--branch-min", type=float, default=90.0)
    args = parser.parse_args()

    # Instances of one module share a point, which counts as hit when any instance hit it.
    rtl = defaultdict(int)
    plan = defaultdict(int)
    kept = ["# SystemC::Coverage-3"]
    for fields, count, line in read_points(args.merged):
        kind, source = fields.get("t"), fields.get("f", "")
        if kind in ("line", "branch") and "/rtl/" in source:
            rtl[(Path(source).name, int(fields["l"]), int(fields.get("n", 0)), kind,
                 fields.get("o", ""))] += count
            kept.append(line)
        elif kind == "user" and source.endswith("_cover.sv"):
            name = fields["h"].split(".u_points.", 1)[-1]
            plan[(fields["page"].split("/", 1)[-1], name)] += count
            kept.append(line)
    (args.out / "rtl.dat").write_text("\n".join(kept) + "\n")
    if not rtl or not plan:
        sys.exit("coverage: no RTL line or test-plan cover points in the data")

    # per unit: tn_order_queue.v belongs to order
    totals = defaultdict(lambda: [0, 0, 0, 0])
    for (name, _, _, kind, _), count in rtl.items():
        unit = name[len("tn_"):].split(".")[0].split("_")[0]
        unit = OWNER.get(unit, unit)
        slot = 0 if kind == "line" else 2
        for key in (unit, "block"):
            totals[key][slot] += count > 0
            totals[key][slot + 1] += 1

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    print(f"{'unit':8}  {'lines':>16}  {'branches':>16}")
    for unit in sorted(totals, key=lambda u: (u == "block", u)):
        lh, lt, bh, bt = totals[unit]
        print(f"{unit:8}  {lh:5}/{lt:<5} {percent(lh, lt):5.1f}%  {bh:5}/{bt:<5} {percent(bh, bt):5.1f}%")

    missed = sorted(key for key, count in rtl.items() if count == 0)
    with open(args.out / "uncovered.txt", "w") as out:
        for name, line, column, kind, comment in missed:
            out.write(f"{name}:{line}:{column} {kind} {comment}\n")
    print(f"{len(missed)} line and branch points not reached, listed in {args.out / 'uncovered.txt'}")

    print("test-plan cover points (hits):")
    for (module, name), count in sorted(plan.items()):
        print(f"  {count:10}  {module}.{name}")

    failed = []
    lh, lt, bh, bt = totals["block"]
    if percent(lh, lt) < args.line_min:
        failed.append(f"block line coverage {percent(lh, lt):.1f}% is below {args.line_min}%")
    if percent(bh, bt) < args.branch_min:
        failed.append(f"block branch coverage {percent(bh, bt):.1f}% is below {args.branch_min}%")
    failed += [f"cover point {m}.{n} never hit" for (m, n), count in sorted(plan.items()) if count == 0]
    for line in failed:
        print(f"coverage: {line}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
