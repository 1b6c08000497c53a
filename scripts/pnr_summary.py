#!/usr/bin/env python3
"""Routed figures of each unit and hard block from its layout folder (make pnr UNIT=...)."""

import argparse
import json
import math
import re
import sys
from pathlib import Path

SYN = Path(__file__).resolve().parent.parent / "syn"
SLACKS = ["setup_slack_wc_ps", "setup_slack_bc_ps", "hold_slack_wc_ps", "hold_slack_bc_ps"]
CHECK_KEYS = ["parasitics", "cells", "macros", "area_um2", "core_area_um2", "utilization_pct",
              *SLACKS, "reset_timed", "unrouted_nets"]
NUMBER = r"-?\d+(?:\.\d+)?"
DRC_LINE = re.compile(r"violation type: |\s+srcs: |\s+congestion information: |\s+bbox = |\s+comment: ")


class Missing(Exception):
    pass


def designs(unit):
    """The unit's blocks, then the unit, as (name, nickname) pairs."""
    blocks = sorted(config.parent.name for config in (SYN / unit).glob("*/config.mk"))
    return [(block, f"{unit}_{block}") for block in blocks] + [(unit, unit)]


def figures_of(folder, nickname):
    base = Path("asap7", nickname, "base")
    logs, reports, results = (folder / kind / base for kind in ("logs", "reports", "results"))
    if not (logs / "6_report.log").exists():
        raise Missing("no final report (6_report.log)")

    # checks.rpt: one 'key: number' per line, every key present, newer than the layout
    checks = reports / "checks.rpt"
    if not checks.exists():
        raise Missing(f"{checks} missing")
    if checks.stat().st_mtime < (results / "6_final.odb").stat().st_mtime:
        raise Missing(f"{checks} is older than 6_final.odb")
    figures = {}
    for line in checks.read_text().splitlines():
        match = re.fullmatch(rf"(\w+): ({NUMBER})", line)
        if not match or match[1] not in CHECK_KEYS:
            raise Missing(f"unparsed line in {checks}: {line!r}")
        figures[match[1]] = float(match[2])
    for key in CHECK_KEYS:
        if key not in figures:
            raise Missing(f"{key} missing from {checks}")

    # router violations, counted in its report and checked against its metric
    drc_report = reports / "5_route_drc.rpt"
    metrics = logs / "5_2_route.json"
    if not drc_report.exists() or not metrics.exists():
        raise Missing(f"{drc_report.name} or {metrics.name} missing")
    violations = 0
    for line in drc_report.read_text().splitlines():
        if not DRC_LINE.match(line):
            raise Missing(f"unparsed line in {drc_report}: {line!r}")
        violations += line.startswith("violation type: ")
    metric = json.loads(metrics.read_text()).get("detailedroute__route__drc_errors")
    if metric is None or metric != violations:
        raise Missing(f"router metric {metric} against {violations} violations in {drc_report.name}")
    figures["drc_violations"] = violations
    return figures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folders", nargs="+", type=Path, help="layout folders (BUILD/pnr_<unit>)")
    parser.add_argument("--design", help="report only this unit or block")
    args = parser.parse_args()

    print(f"{'unit or block':18} {'cells':>8} {'macros':>6} {'area um2':>9} {'util %':>6} "
          f"{'setup WC ps':>11} {'setup BC ps':>11} {'hold WC ps':>10} {'hold BC ps':>10} "
          f"{'DRC':>4} {'unrouted':>8}  result")
    failed = False
    for folder in args.folders:
        unit = folder.name.removeprefix("pnr_")
        for name, nickname in designs(unit):
            if args.design not in (None, name):
                continue
            label = name if name == unit else f"  {name}"
            try:
                figures = figures_of(folder, nickname)
            except Missing as missing:
                print(f"{label:18} missing: {missing}")
                failed = True
                continue
            # The report rounds to 0.1 ps, so a small violation prints as -0.0.
            passed = (all(math.copysign(1.0, figures[key]) > 0 for key in SLACKS)
                      and figures["drc_violations"] == 0 and figures["unrouted_nets"] == 0
                      and figures["reset_timed"] == 1 and figures["parasitics"] == 1)
            failed |= not passed
            print(f"{label:18} {figures['cells']:8.0f} {figures['macros']:6.0f} "
                  f"{figures['area_um2']:9.1f} {figures['utilization_pct']:6.1f} "
                  f"{figures['setup_slack_wc_ps']:11.1f} {figures['setup_slack_bc_ps']:11.1f} "
                  f"{figures['hold_slack_wc_ps']:10.1f} {figures['hold_slack_bc_ps']:10.1f} "
                  f"{figures['drc_violations']:4d} {figures['unrouted_nets']:8.0f}  "
                  f"{'pass' if passed else 'FAIL'}")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
