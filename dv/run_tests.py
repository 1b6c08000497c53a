#!/usr/bin/env python3
"""Build the top-level simulation once, then run every scene through it and the reference checker."""

import argparse
import os
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TB_FILES = ["tb_pkg.sv", "tb_apb_driver.sv", "tb_packet_driver.sv", "tb_shader_model.sv",
            "tb_axi_memory.sv", "tb_watchdog.sv", "tb_perf_monitor.sv", "tb_top.sv"]


def run(cmd, log, env=None, timeout=None):
    with open(log, "w") as out:
        try:
            return subprocess.run(cmd, stdout=out, stderr=subprocess.STDOUT, env=env,
                                  timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            out.write(f"\ntimed out after {timeout} s\n")
            return -1


def build(build_dir, rtl_files, sva_files, jobs, coverage, opt, cache):
    # The code that runs once (constructors, coverage set-up) keeps Verilator's
    # default of no optimization, because at -O2 it takes longer to compile
    # than the rest of the model.
    cmd = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal",
           "--x-assign", "unique", "--x-initial", "unique",
           f"-I{ROOT / 'rtl' / 'include'}", f"-I{ROOT / 'dv' / 'sva'}", "--top-module", "tb_top",
           "-Mdir", str(build_dir / "obj"), "-o", "tb_sim", "-j", str(jobs),
           "-MAKEFLAGS", f"OPT_FAST={opt}", "-MAKEFLAGS", f"OPT_GLOBAL={opt}"]
    if coverage:
        cmd += ["--coverage-line", "--coverage-user", str(ROOT / "dv" / "coverage.vlt")]
    # every generated file compiled alone, so that the unchanged ones hit the cache
    if cache:
        cmd += ["--output-groups", "0", "-MAKEFLAGS", "OBJCACHE=ccache"]
    cmd += [str(ROOT / "dv" / "tb" / name) for name in TB_FILES]
    cmd += [str(f) for f in rtl_files] + [str(f) for f in sva_files]
    log = build_dir / "build.log"
    if run(cmd, log) != 0:
        print(f"build failed, see {log}")
        return None
    return build_dir / "obj" / "tb_sim"


def read_known_failures():
    known = {}
    path = ROOT / "dv" / "tests" / "known_failures.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line:
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def case_dir_of(build_dir, scene, seed):
    return build_dir / "runs" / (scene if seed == 1 else f"{scene}.seed{seed}")


def run_scene(scene, sim, build_dir, env, args):
    # Seeds other than 1 get their own folder, so that seeds can run side by side.
    case_dir = case_dir_of(build_dir, scene, args.seed)
    case_dir.mkdir(parents=True, exist_ok=True)
    coverage_file = case_dir / f"coverage_seed{args.seed}.dat"
    for stale in ["writes.hex", "result.txt", "reset.txt", coverage_file.name] + [
            p.name for p in case_dir.glob("writes_*pass*.hex")]:
        (case_dir / stale).unlink(missing_ok=True)

    start = time.monotonic()
    gen = [sys.executable, "-m", "tnref.gen", scene, str(case_dir), "--seed", str(args.seed)]
    if run(gen, case_dir / "gen.log", env=env) != 0:
        return scene, "gen"

    # A scene can ask for its own test modes (for example +reset_at=N) in plusargs.txt.
    plusargs = []
    if (case_dir / "plusargs.txt").exists():
        plusargs = (case_dir / "plusargs.txt").read_text().split()
    sim_cmd = [str(sim), f"+case_dir={case_dir}", f"+out_dir={case_dir}", f"+seed={args.seed}",
               f"+verilator+seed+{args.seed}", "+verilator+rand+reset+2"]
    if args.coverage:
        sim_cmd.append(f"+verilator+coverage+file+{coverage_file}")
    sim_cmd += plusargs + args.plusargs
    if run(sim_cmd, case_dir / "sim.log", timeout=args.timeout) != 0:
        return scene, "sim"

    check = [sys.executable, "-m", "tnref.check", scene, str(case_dir)]
    status = run(check, case_dir / "check.log", env=env)
    (case_dir / "seconds.txt").write_text(f"{time.monotonic() - start:.1f}\n")
    if status != 0:
        return scene, "check"
    # A missed figure is the only failure that known_failures.txt waives
    if scene in FIGURES:
        met = figure_of(case_dir, scene)[1]
        if met is UNREADABLE:
            return scene, "result"
        if met is False:
            return scene, "figure"
    return scene, None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("build_dir", type=Path)
    parser.add_argument("--scenes", nargs="*", help="scenes to run (default: every scene)")
    parser.add_argument("--plusargs", nargs="*", default=[], help="added to every run, e.g. +bp=1")
    parser.add_argument("--rtl", nargs="*", type=Path, help="design files (default: rtl/*.v)")
    parser.add_argument("--sva", nargs="*", type=Path, help="checkers (default: dv/sva/*.sv)")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per simulation")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--coverage", action="store_true",
                        help="build with line and cover-point coverage, one .dat per scene and seed")
    parser.add_argument("--opt", default="-O2", help="C++ optimization of the model's clocked code")
    parser.add_argument("--cache", action="store_true",
                        help="compile through ccache (CCACHE_DIR), one file at a time")
    parser.add_argument("--build-only", action="store_true", help="build the simulation and stop")
    parser.add_argument("--no-build", action="store_true", help="run the simulation already built")
    args = parser.parse_args()

    build_dir = args.build_dir.resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    rtl_files = args.rtl if args.rtl else [
        ROOT / line.strip() for line in (ROOT / "rtl" / "tn.f").read_text().splitlines()
        if line.strip() and not line.strip().startswith(("//", "+"))]
    sva_files = args.sva if args.sva is not None else sorted((ROOT / "dv" / "sva").glob("*.sv"))
    env = dict(os.environ, PYTHONPATH=str(ROOT / "dv" / "model"))

    scenes = args.scenes
    if not scenes:
        listing = subprocess.run([sys.executable, "-m", "tnref.gen", "--list"], env=env,
                                 capture_output=True, text=True)
        if listing.returncode != 0:
            print(listing.stdout + listing.stderr)
            print("cannot list the scenes")
            return 1
        scenes = [line.split()[0] for line in listing.stdout.splitlines() if line.strip()]

    if args.no_build:
        sim = build_dir / "obj" / "tb_sim"
        if not sim.exists():
            sim = None
    else:
        sim = build(build_dir, rtl_files, sva_files, args.jobs, args.coverage, args.opt, args.cache)
    if sim is None:
        print(f"0 passed, {len(scenes)} failed")
        return 1
    if args.build_only:
        return 0

    # longest first, by the times of the last run in this folder
    def last_seconds(scene):
        path = case_dir_of(build_dir, scene, args.seed) / "seconds.txt"
        try:
            return float(path.read_text())
        except (OSError, ValueError):
            return 0.0

    # a name with .seedN is known to fail on that seed only
    known_all = read_known_failures()
    known = {scene: known_all.get(f"{scene}.seed{args.seed}", known_all.get(scene))
             for scene in scenes}
    known = {scene: reason for scene, reason in known.items() if reason is not None}
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        order = sorted(scenes, key=last_seconds, reverse=True)
        stages = dict(pool.map(lambda s: run_scene(s, sim, build_dir, env, args), order))
    results = [(scene, stages[scene]) for scene in scenes]

    passed = failed = 0
    for scene, stage in results:
        log_dir = case_dir_of(build_dir, scene, args.seed)
        name = scene if args.seed == 1 else f"{scene} seed {args.seed}"
        if stage is None:
            passed += 1
            note = "  (listed as a known failure)" if scene in known else ""
            print(f"PASS  {name}{note}")
        elif scene in known and stage == "figure":
            print(f"KNOWN {name}: missed its figure, {known[scene]}")
        else:
            failed += 1
            where = "result.txt" if stage in ("figure", "result") else f"{stage}.log"
            print(f"FAIL  {name}: failed in {stage}, see {log_dir}/{where}")
    print_figures(build_dir, args.seed,
                  [scene for scene, stage in results if stage in (None, "figure")])
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


# Figures of the requirements' targets, from the registers, cycle counts and monitor lines
# of a run that passed its check: (label, numerator, denominator, offset, target),
# figure = numerator / (denominator - offset). A figure that crosses its target fails
# the scene, and one that cannot be read fails it too.
AT_LEAST, AT_MOST = ">=", "<="
UNREADABLE = "unreadable"
FIGURES = {
    "bin_rate_mesh": ("clocks per triangle binned, 1920x1080 mesh, steady state",
                      "bin_span_clocks", "bin_triangles", 1, (AT_MOST, 12.0)),
    "bin_rate_scattered": ("clocks per triangle binned, scattered, steady state",
                           "bin_span_clocks", "bin_triangles", 1, (AT_MOST, 12.0)),
    "quad_rate": ("quads issued per rasterizer clock, 8-16 px boxes", "raster_quads",
                  "raster_clocks", 0, (AT_LEAST, 0.9)),
    "quad_rate_late": ("quads issued per rasterizer clock, 8-16 px boxes, early depth off",
                       "raster_quads", "raster_clocks", 0, (AT_LEAST, 0.9)),
    "quad_rate_small": ("quads issued per rasterizer clock, smaller triangles", "raster_quads",
                        "raster_clocks", 0, None),
    "tile_change": ("most idle rasterizer clocks at a 1x tile change", "tile_change_idle_max",
                    None, 0, (AT_MOST, 64)),
    "tile_change_zstore": ("most idle rasterizer clocks at a 1x tile change, ZSTORE",
                           "tile_change_idle_max", None, 0, (AT_MOST, 64)),
    "tile_change_partial": ("most idle rasterizer clocks at a 1x tile change, first partial "
                            "render", "tile_change_first_partial_idle_max", None, 0,
                            (AT_MOST, 64)),
    "tile_change_zstore_short": ("most idle rasterizer clocks at a 1x tile change, ZSTORE, "
                                 "short tiles between full ones", "tile_change_idle_max", None,
                                 0, (AT_MOST, 64)),
    "tile_change_zstore_medium": ("most idle rasterizer clocks at a 1x tile change, ZSTORE, "
                                  "tiles of 486 quads between full ones", "tile_change_idle_max",
                                  None, 0, (AT_MOST, 64)),
    "tile_change_partial_short": ("most idle rasterizer clocks at a 1x tile change, first "
                                  "partial render, short tiles between full ones",
                                  "tile_change_first_partial_idle_max", None, 0, (AT_MOST, 64)),
    "tile_change_zstore_alternate": ("most idle rasterizer clocks at a 1x tile change, ZSTORE, "
                                     "short and full tiles alternating", "tile_change_idle_max",
                                     None, 0, (AT_MOST, 64)),
    "tile_change_partial_alternate": ("most idle rasterizer clocks at a 1x tile change, first "
                                      "partial render, short and full tiles alternating",
                                      "tile_change_first_partial_idle_max", None, 0,
                                      (AT_MOST, 64)),
    "tile_change_zstore_runs": ("most idle rasterizer clocks at a 1x tile change, ZSTORE, "
                                "every tile short", "tile_change_idle_max", None, 0,
                                (AT_MOST, 64)),
    "overflow_tile_change": ("most idle rasterizer clocks at a 1x tile change, every render",
                             "tile_change_idle_max", None, 0, (AT_MOST, 64)),
    "resumed_empty_tiles": ("most idle rasterizer clocks at a 1x tile change, every render, "
                            "skipped tiles between", "tile_change_idle_max", None, 0,
                            (AT_MOST, 64)),
    "resumed_reload_runs": ("most idle rasterizer clocks at a 1x tile change, every render, "
                            "seven passes", "tile_change_idle_max", None, 0, (AT_MOST, 64)),
    "reload_hold_runs": ("most idle rasterizer clocks at a 1x tile change, every render, held "
                         "tile before a run of full tiles", "tile_change_idle_max", None, 0,
                         (AT_MOST, 64)),
    "reload_hold_empty": ("most idle rasterizer clocks at a 1x tile change, every render, held "
                          "tile before empty tiles", "tile_change_idle_max", None, 0,
                          (AT_MOST, 64)),
}

# Scenes whose render clocks are printed per pass
RENDER_SPANS = ("sparse_large_target",)

# Scenes whose visited tiles without quads are printed per kind of render
EMPTY_TILES = ("resumed_empty_tiles", "bin_rate_mesh")
EMPTY_TILE_KINDS = ("writeback", "saving", "reloading")


def read_values(case_dir):
    values = {}
    path = case_dir / "result.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            name, _, value = line.partition(" ")
            try:
                values[name] = int(value, 0)
            except ValueError:
                continue
    return values


def figure_of(case_dir, scene):
    """(text, met) of a scene's figure; met is None without a target, UNREADABLE without a figure."""
    label, top, bottom, offset, target = FIGURES[scene]
    values = read_values(case_dir)
    if top not in values or (bottom and bottom not in values):
        return f"{label}: missing from result.txt", UNREADABLE
    if bottom and values[bottom] - offset <= 0:
        return f"{label}: no {bottom} to divide by", UNREADABLE
    figure = values[top] / (values[bottom] - offset) if bottom else values[top]
    text = f"{label}: {figure:.3f}"
    if target is None:
        return text, None
    sense, limit = target
    met = figure >= limit if sense == AT_LEAST else figure <= limit
    return f"{text} (target {sense} {limit})", met


def render_spans(case_dir):
    values = read_values(case_dir)
    spans = []
    while f"render_clocks_{len(spans)}" in values:
        spans.append(values[f"render_clocks_{len(spans)}"])
    return spans


def empty_tiles(case_dir):
    values = read_values(case_dir)
    parts = []
    for kind in EMPTY_TILE_KINDS:
        count = values.get(f"empty_tile_{kind}_count")
        if count is None:
            return "missing"
        if count:
            parts.append(f"{kind} {values.get(f'empty_tile_{kind}_idle_max')} at most, mean "
                         f"{values.get(f'empty_tile_{kind}_idle_mean')} over {count} tiles")
    return ", ".join(parts) if parts else "none"


def print_figures(build_dir, seed, scenes):
    for scene in scenes:
        case_dir = case_dir_of(build_dir, scene, seed)
        if scene in FIGURES:
            text, _ = figure_of(case_dir, scene)
            print(f"figure {scene}: {text}")
        if scene in RENDER_SPANS:
            spans = render_spans(case_dir)
            shown = ", ".join(str(span) for span in spans) if spans else "missing"
            print(f"figure {scene}: render clocks per pass: {shown}")
        if scene in EMPTY_TILES:
            print(f"figure {scene}: idle clocks of a visited 1x tile without quads: "
                  f"{empty_tiles(case_dir)}")


if __name__ == "__main__":
    sys.exit(main())
