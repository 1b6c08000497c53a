# Tineo-TBR

Tineo-TBR is the binner and ordered raster back end of a tile-based GPU. It
sets up and bins triangles into per-tile lists in a parameter buffer, then
renders the target tile by tile: 2x2 quads at 1x or 4x multisampling, up to 64
quads at the shader cluster, returns accepted in any order and retired in
submission order through depth, stencil and blend into on-chip tile buffers,
which are written to the framebuffer over one AXI4 master. When the parameter
buffer runs low, the block renders what it has binned with a raw save of
every tile, frees the pool and resumes. The RTL is Verilog-2005; the
testbench and checkers are SystemVerilog.

```
 packets (AXI4-Stream, 256 bit)                        APB registers, IRQs
        |                                                     |
   +----v-----+   +--------+   +---------+            +-------v------+
   | tn_setup |-->| tn_bin |-->| tn_list |<---------->|              |
   +----------+   +--------+   +---------+            |              |
                                                      |    tn_axi    |<==> AXI4 master
   +---------+   +---------+   +----------+           | (sequencer,  |     (128 bit)
   | tn_walk |-->| tn_rast |-->| tn_order |           |  registers,  |
   +---------+   +---------+   +----------+           |  arbiter)    |
        ^            |  early     |    ^  late        |              |
        |            |  depth     |    |  depth,      |              |
        |            v            v    |  color       |              |
        |         +------------------------+          |              |
        +-------->|        tn_tile         |<-------->|              |
    (tile lists)  | 2 color + 1 depth 4 KiB|          +--------------+
                  +------------------------+
                        quad requests ---> shader cluster ---> returns (any order)
```

## Features

- Packet decode of draw states, triangles and end of frame; four draw-state
  slots; setup on three pipelined 18x18 multiplier lanes under one static
  schedule (12 clocks per small triangle), with exact, correctly rounded depth
  gradients (a residual on the lanes, and carry-save SRT dividers at four bits
  per clock for steep planes and slivers) and a depth plane kept modulo
  2**43; zero-area, facing and off-target cull; early tail-cache probes.
- Exact triangle-tile overlap test with block stepping over large triangles.
- Tile lists of run-length primitive entries and draw-state entries in 64-byte
  chunks, a 64-line write-back tail cache whose lines each hold a pair of
  tiles (one beat of the tile table), held in a register file with a
  two-clock lookup, up to 40 fills outstanding, a 64-entry pending-append
  queue in a register file with its first two entries in flops, write
  combining, and a tile-table clear at the start of every pass.
- Overflow declared in triangle order against a reserve of 200 granules,
  partial render with raw save of color and depth, pool reset and resume;
  triangles larger than the reserve are appended in tile order and split
  between tiles.
- Raster-order tile walker with the tile table read ahead in bursts, chunk
  prefetch, a 60-record ring and the draw-state cache in the same
  register-file macros, pointer bounds checks and bounded chain walks. Every
  render after the first partial render of a frame skips tiles whose list is
  empty in that pass (their save area already holds them), except tile
  (0, 0) and the last tile, and every tile descriptor names the next visited
  tile.
- Rasterizer with eight primitive slots, shift-and-add start values, traversal
  of two-row segments of 8x8-quad blocks with a sample-box quad mask, an exact
  coverage test of two candidates per clock that passes on only covered quads,
  quads at 1x and one sample index per clock at 4x, the top-left rule,
  per-sample depth, and early or late depth and stencil decided per quad
  against a per-position scoreboard and the depth owner and ready blocks that
  tn_tile publishes. A new tile's quads run late until their blocks are
  ready, and the blocks they need are named so that they are refilled first.
- Ordered retirement after the ordered queues of "Imposing Coarse-Grained
  Reconfiguration to General Purpose Processors": a 64-tag pool
  freed at return, a 128-entry queue with sequence numbers, invalid-but-ready
  entries for discarded quads, late depth recomputed with adders only from
  gradients that the first late quad of a primitive carries, a 16-slot
  release word buffer that releases late words at one per clock, and a
  three-stage fixed-point blend in RGBA8, RGB10A2 and RGB565.
- Tile buffers: two color buffers in ping-pong and one depth buffer (D24S8 or
  D16) behind the RAM wrapper, fast clear, every depth and stencil function
  and operation, a depth owner and 16-block ready mask published in one
  register, a save and refill by 8x8 block that takes the blocks the new
  tile's late quads name first and lets a waiting test in as soon as the save
  has read its word, depth saves and writeback on the write channel in the
  order they begin, the next visited tile's color read into the spare buffer
  right behind the writeback's reads, a new tile kept late to its end when
  its save waited long for a writeback, 4x box resolve, writeback with row
  swizzle, and depth store at frame end.
- AXI4 master with per-client IDs and up to 128 outstanding bursts per ID
  each way, INCR bursts of up to 16 beats that never
  cross 4 KiB, APB registers, frame sequencer and level interrupts.
- Software register header in `include/tn_regs.h`.

The specification is in `doc/`: `interface.rst` (ports, registers, packets,
memory formats, errors), `arithmetic.rst` (bit-exact coverage, depth and
blend), `microarchitecture.rst` (units and the interfaces between them),
`protocol_models.rst`, `verification.rst` and `design_review.rst`.

## Build and test

The test command is `make ci` (lint, elab, test, coverage, formal and
mutants), which `.ci/run` calls. It runs every target in one pool of `JOBS`
jobs (every core by default), in which each scene and seed, proof and mutant
is a job of its own, and it reports every target even when one fails.
Individual targets:

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the behavioral and the ASAP7 build; waivers in `rtl/tn_lint.vlt` and in the source, each with its reason |
| `make elab` | Yosys elaboration of `tn_top`: no latch, no combinational loop, no undriven or multiply driven net |
| `make test` | unit testbenches of tn_setup, tn_order, tn_tile and tn_rast (with the traversal's own quad rate), the reference model's own tests, the depth-accuracy measurement, then every top-level scene in Verilator against the reference model, bit for bit, with the bound checkers on; a scene runs one or several frames, on seed 1 and for some scenes on further seeds (`SEEDED_SCENES`, `SCENE_SEEDS` and `RATE_RUNS` in the Makefile) |
| `make coverage` | merges the line, branch and cover-point data that the tests of `make test` wrote (they run on coverage builds; `COVERAGE=0` turns that off), reports it per unit and for the block, and fails below 90% of lines or branches or on a missed cover point of the test plan; exclusions with their reasons in `dv/coverage.vlt` |
| `make mutants` | the deliberate test faults of `dv/mutants/mutants.tsv`, each on a copy of the tree, with the top-level builds through ccache |
| `make formal` | the SymbiYosys proofs in `dv/formal/`, side by side (`FORMAL_JOBS`), each with its time limit, one result line per proof |
| `make model` | the two Murphi protocol models (rumur, outside CI) |
| `make synth` | synthesis of `tn_top` on ASAP7, then the report of `make synth-report`: cells, flops and area per unit and per submodule with the macros apart, and pre-placement timing at the slow corner after high-fanout buffering, with the worst path of every unit (outside CI); `SYNTH_TOP=tn_rast` synthesizes one unit alone |
| `make pnr UNIT=tn_bin` | layout of one unit by the OpenROAD flow through routing and the final reports, from the same `syn/config.mk` and SDC, then its routed figures: cells, area, utilization, setup slack at the slow corner, hold slack at the fast corner, router DRC count and unrouted nets (outside CI; the whole block is too large for the flow). A unit with hard blocks lays them out first, and `UNIT` may also name one block |
| `make pnr-summary` | the routed figures of every unit and block; a unit or block not laid out, a missing report or an unparsed line fails it |
| `make gate` | gate-level checks of the `make synth` netlist on the ASAP7 cell models: reset from unknown values with an APB read right after it (Icarus), and the `full_screen` scene against the reference model (Verilator, `GATE_SCENE=` picks another) (outside CI) |

Tools: Verilator 5.052, slang 11, Yosys 0.69 with SymbiYosys, Python 3 with
NumPy, the OpenROAD flow with ASAP7 for `make synth`, and from Debian's
packages ccache for `make mutants` and rumur for `make model`.

## Measured results

The performance figures are printed by `make test` (lines starting with
`figure`) from the top-level scenes named below, at the memory and shader
latencies the requirements give, and a scene fails when its figure crosses
the target (those that miss today are listed in `dv/tests/known_failures.txt`).
The binning figure is the steady state, from the first to the last triangle
packet taken. The quad rate is the number of quads the rasterizer sends to
the ordered queue per clock, from its first to its last quad of the frame;
every such quad is retired. The tile-change figure counts the clocks with
`sh_req_ready` high and `sh_req_valid` low from the last quad request of one
tile to the last quad request of the next tile with quads in the same
render, in every kind of render. Skipped tiles between the two do not
count, and a visited tile without quads is not part of a change. Visited
tiles without quads between two tiles with quads share the idle clocks
between those tiles' last quad requests, and that share is reported per kind
of render (Verification document, Test plan). A figure is from seed 1, the
seed `make test` runs for most scenes. Where a row gives seeds 1 to 8, the
scene was also run on seeds 2 to 8 with `dv/run_tests.py BUILD --seed N`.

| target (requirements) | scene or target | measured | status |
|---|---|---|---|
| one triangle binned every 12 clocks, up to four tiles, 100-cycle memory | `bin_rate_mesh` (1920x1080 mesh and one-by-four-tile triangles) | 11.994 clocks per triangle on seed 1, 12.014 on seed 6 | met on seeds 1, 4, 7 and 8, missed on seeds 5 and 6 (see Known issues) |
| the same, small triangles at random places | `bin_rate_scattered` | 12.293 clocks per triangle on seed 1, 12.381 on seed 4 | missed by 2.4% on seed 1 |
| the same, setup alone, slivers and steep planes included | `make test-unit`, tn_setup random-depth stream | 12.00 clocks per triangle | met |
| at least 0.9 quads retired per clock, 8 to 16-pixel boxes, returns permuted across 64 tags, shader latency 20, memory latency 100 | `quad_rate` | 0.933 quads per clock | met |
| the same with early depth off in every draw | `quad_rate_late` | 0.923 quads per clock | met |
| (reported) smaller triangles | `quad_rate_small` | 0.414 quads per clock | |
| (reported) rasterizer traversal alone on the `quad_rate` mix | `make test-unit`, tn_rast rate case | 0.918 quads per clock | |
| at most 64 idle rasterizer clocks per tile change at 1x | `tile_change` | 19 clocks at most on seed 1, 32 on seeds 1 to 8 | met |
| the same in a render that stores depth (ZSTORE), 1,088 quads a tile, shader latency 20, memory latency 100 | `tile_change_zstore` | 38 clocks at most | met |
| the same in the first partial render, which saves depth | `tile_change_partial` | 38 clocks at most | met |
| the same where a full tile follows one of 136 quads in a render that saves depth | `tile_change_zstore_short`, `tile_change_partial_short` | 323 clocks at most, 177 at the full tile after it | missed, a limit of the write traffic (Known issues) |
| the same where tiles of 486 quads alternate with full tiles, ZSTORE | `tile_change_zstore_medium` | 43 clocks at most | met |
| the same with tiles of 1,088 and 136 quads alternating in a render that saves depth | `tile_change_zstore_alternate`, `tile_change_partial_alternate` | 437 clocks at most (319 at the first such change) | missed, a limit of the write traffic (Known issues) |
| the same between tiles of 136 quads in a render that stores depth | `tile_change_zstore_runs` | 397 clocks at most | missed, 376 at least by the write traffic (Known issues) |
| the same in reloading renders, where every visited tile saves and reloads | `overflow_tile_change` | 246 clocks at most on seed 1, 256 on seeds 1 to 8 (seed 4) | missed; `make test` fails a change of more than 256 between tiles of 1,024 quads or more in any reloading render |
| the same, runs of 136-quad tiles in a reloading partial render | `resumed_reload_runs` | 452 clocks at most with `SAVE_BASE` a multiple of 256 bytes, as in every scene, and 618 at other bases (Known issues) | missed |
| the same, a held tile and full tiles after it in reloading renders, then a short tile and a full one | `reload_hold_runs` | 725 clocks at most, in the final render, where a full tile follows a short one (446 in a later partial render, 167 between full tiles) | missed |
| the same with ZSTORE and visited and skipped empty tiles | `reload_hold_empty` | 622 clocks at most on seed 1, from tile (0, 0) of 106 one-quad triangles to a full tile (589 to 626 on seeds 1 to 4) | missed |
| the same, across a skipped empty tile in a later partial render | `resumed_empty_tiles` | 238 clocks at most on seed 1, 248 on seeds 1 to 8 | missed |
| (reported) idle clocks of a visited tile without quads, in an only render without ZSTORE | `bin_rate_mesh` (a row of 60 such tiles) | 267 clocks, 266 with `+sh_fixed=1` | |
| (reported) the same in a first partial render, which saves depth (no scene has such a tile in a render with ZSTORE) | `resumed_empty_tiles` | 597 clocks at most on seed 1 (591 with `+sh_fixed=1`), 602 on seeds 1 to 8 | |
| (reported) the same in a reloading render | `resumed_empty_tiles` | 958 clocks at most on seed 1 (957 with `+sh_fixed=1`), 964 on seeds 1 to 8 | |
| (reported) render clocks per pass of a sparse 1024x256 frame that overflows three times | `sparse_large_target` | 131,943, 43,782, 43,211 and 180,319 | |
| depth within one 24-bit LSB of float64 | `python3 -m tnref.accuracy` in `make test` | worst error 1 LSB, against float64 and against the exact plane | met |

Verification figures:

| check | make target | required | measured |
|---|---|---|---|
| line points of the RTL, block | `make coverage` | 90% | 100% (1,150 of 1,150) |
| branch points of the RTL, block | `make coverage` | 90% | 99.9% (2,030 of 2,032) |
| cover points of the test plan | `make coverage` | every one | 190 of 190 |
| proofs at small sizes, bounds in the Verification document | `make formal` | every one | 8 of 8 pass |
| deliberate test faults | `make mutants` | every one killed, at most two waived | 29 of 30 killed by the test named in their row, M23 proved equivalent by eqy and waived |

The figures are from one run of `.ci/run` (`make ci`) on a clean clone with
an empty HOME and the default `JOBS` of 8, which passed in 7 minutes 53 s
on the 8-core development machine with nothing else running. Every unit has
all of its line points covered and at least 99.4% of its branch points.
The two branch points left unreached cannot be reached from the ports, and
the Verification document gives the reason for each. tn_bin line 407 (the
binner holding a triangle's record for lack of room in its output queue) is
reached by one scene only, `tile_change_partial_alternate`.

### Synthesis

`make synth` synthesizes the whole design on the current RTL (OpenROAD flow,
ASAP7, slow corner, one clock of 1.667 ns) to 392,697 cells, 50,921 flops,
52,017.1 um2 of standard cells and 60,303.5 um2 with the 32 register-file
macros. Timing is taken before placement, after the flow's high-fanout
buffering, on data pins and outputs, with the reset tree left to placement.
The table gives each unit inside that run, with its worst path. A unit's
area is that of its standard cells, and its macros are counted apart.

| unit | cells | flops | area (um2) | macros (um2) | worst slack (ps) |
|---|---|---|---|---|---|
| tn_setup | 67,808 | 9,135 | 9,209.1 | | +133.5 |
| tn_bin | 12,026 | 1,800 | 1,695.4 | | +547.2 |
| tn_list | 72,533 | 10,651 | 9,699.7 | 5 (1,170.4) | +41.9 |
| tn_walk | 24,948 | 4,227 | 3,441.8 | 8 (1,872.6) | +286.6 |
| tn_rast | 82,636 | 8,435 | 10,382.6 | | +197.3 |
| tn_order | 75,658 | 9,280 | 10,207.0 | 7 (1,872.6) | +102.6 |
| tn_tile | 47,956 | 5,972 | 6,125.9 | 12 (3,370.8) | +249.8 |
| tn_axi | 8,664 | 1,419 | 1,207.3 | | +346.1 |

The block meets the clock by 41.9 ps, in tn_list, from the fill-request
flop of the tail cache to a fill's draw-state field (`lt_fill_req_line` to
`lt_draw_a` in tn_list_tail). tn_list's RTL is the same as in the previous
run of `make synth`, which missed by 13.0 ps on the victim choice (a tail
line's state through the choice back to the state of the chosen line), and
earlier runs put its worst path between +0.1 and +41.9 ps, so the margin on
these paths moves with the flow's mapping from run to run (Known issues).
Before the high-fanout buffering the worst path runs from the
pending-append count through its own update (`ls_pend_count` in tn_list,
-844.0 ps). tn_rast's coverage stage now takes the slot's edge
coefficients as its candidates enter (Microarchitecture document,
Rasterizer), so the slot select that missed by 3.8 ps in an earlier run is
off the start-value path. Synthesized alone under the port budgets of the
Layout section, tn_rast misses by 1,347.1 ps on the late-quad scoreboard
loop (Known issues). `make synth-report` also splits the run by submodule (lines
`submodule`). The largest are `u_setup.u_core` (7,667.8 um2),
`u_order.u_release` (5,324.9 um2) and `u_list.u_mem` (3,441.1 um2). The
microarchitecture document lists every array of 1 Kbit or more, whether it
is flops or a macro, and why.

### Layout

`make pnr UNIT=<unit>` lays out one unit from the same `syn/config.mk` and
SDC, and `make pnr-summary` prints the figures below from the flow's final
reports (setup at the WC corner, hold at the BC corner) for every unit and
block. A unit or block without reports fails there. The design is about
392,000 cells, far past what the flow takes whole, so it is laid out unit by
unit.

Each unit and block is laid out alone against the one SDC, so its port
delays stand for the units around it. They are measured from the clock at
one of the unit's own flops, because the flops on the far side hang off the
same balanced tree. tn_rast has no flops of its own, so its ports are
measured from the clock pin of its first hard block plus that block's
insertion delay, which the block's Liberty abstract gives as the clock tree
path of its clock pin. The SDC stops the flow when it finds neither. A port
that faces a flop in the neighbouring unit leaves 0.30 of the period outside
the unit, for that flop's clock-to-output and a buffered route across the
block of about 400 ps (0.24 of the period). A net with logic at both ends is
budgeted once for both instead. tn_axi's grants are an example, decoded from
the requests of the same clock and used by the clients before their flops.
Such a net settles at the driver's port by a fraction of the period given
in the SDC (`settle`). The driver's output delay is the rest of the period
and the receiver's input delay is that fraction plus the route, so the
driver, the route and the receiver add up to one period, and a unit that
passes such a net on gets the time between its input's and its output's
budgets. `make synth` first runs `syn/ports.tcl`, which lists these nets
from the RTL (55 today) and fails on a net without a budget or a budget
without a net.

Under these budgets five units miss the clock before placement, each
synthesized alone (`make synth SYNTH_TOP=<unit>`), because four chains
cross between units two or three times in one clock:

| unit | worst slack, 0.30 everywhere (ps) | worst slack, shared budgets (ps) | worst path under the shared budgets |
|---|---|---|---|
| tn_setup | +139.0 | +14.0 | `ls_slot_sel` to `su_slot_state` |
| tn_bin | +560.8 | +72.7 | `ls_bn_ready` |
| tn_list | -11.7 | -914.0 | draw-state read, `su_slot_state` to `ls_w_data` |
| tn_walk | +308.9 | -299.4 | read grant from tn_axi |
| tn_rast | +153.8 | -1,347.1 | scoreboard, `od_sb_busy` to `rs_sb_inc` |
| tn_order | +189.3 | -161.9 | `tl_tok_ready` |
| tn_tile | +219.1 | -364.8 | tile token |
| tn_axi | +173.6 | +12.5 | `tl_aw_valid` to `ax_tl_aw_ready` |

The tn_bin, tn_axi and tn_tile rows below were laid out under these
budgets. Every other routed row was laid out under the earlier SDC, which
gave every port 0.30 of the period outside.

tn_setup, tn_list, tn_rast and tn_order (68,000 to 84,000 cells each) are
laid out hierarchically, through the flow's `BLOCKS`. Their submodules are
laid out first as hard blocks, each with its own checks, and the flow writes
an abstract of each (a LEF and a Liberty timing model per corner). The unit
is then synthesized with the blocks as black boxes, and its own logic is
placed and routed around them, so a path from one block to another is timed
through both abstracts at both corners. `make pnr UNIT=tn_order` lays out
each block of tn_order that is missing or out of date, then tn_order. A
block can also be laid out alone (`make pnr UNIT=tn_order_tags`). It goes
into its parent's folder (`build/pnr_tn_order`), where the parent's run
finds it and does not lay it out again.

| unit | cells | hard blocks | own logic, placed around them |
|---|---|---|---|
| tn_setup | 67,582 | tn_setup_grad, tn_setup_sched, tn_setup_round | tn_setup and tn_setup_core, 20,665 cells |
| tn_list | 78,160 | tn_list_tail, tn_list_combine, tn_list_mem | tn_list, its two FIFOs and its queue, 15,145 cells |
| tn_rast | 83,627 | tn_rast_start, tn_rast_block, tn_rast_cover, tn_rast_quad, tn_rast_issue | none |
| tn_order | 76,078 | tn_order_tables, tn_order_tags, tn_order_queue, tn_order_zcalc, tn_order_release, tn_order_sb | 2,295 cells |

The cell counts are from the whole-design `make synth` run, with
tn_setup_core split by its own run (`make synth SYNTH_TOP=tn_setup_core`).
tn_setup_core sits between tn_setup and the three blocks, and its own logic
is laid out with tn_setup's. Making it a block of its own would put a block
inside a block, and every level needs two routing layers above the one
below it.

Each of these units has a folder under `syn/`, and each block a folder
inside it with a `config.mk` that only includes `syn/config.mk`, where every
setting that differs by design is keyed by the design's name. A block routes
on M2 to M5, and its M5 power stripes are its power pins (`syn/pdn.tcl`).
The parent's M6 stripes land on them, and the parent's own wires cross the
blocks on M6 and M7. Since a block has two layers fewer, its core is
sparser than a unit's. A block gets the parameters that its parent sets on
the instance (the `TN_PARAMS_<module>` lines of `syn/config.mk`, passed as
the flow's `VERILOG_TOP_PARAMS`). Only tn_order's blocks get any, and of
those only the queue's `RQ_W` of 76 differs from the default. A block's
ports get the same budgets as a unit's when it is laid out, and in its
parent they are timed through its abstract.

Every row below is from the current RTL and names the run that measured
it. For a parent, the cells and area are those of its own logic, and its
macros include its blocks.

| run | cells | area (um2) | utilization | setup WC (ps) | hold BC (ps) | DRC | unrouted | result |
|---|---|---|---|---|---|---|---|---|
| `make pnr UNIT=tn_bin` (shared budgets) | 12,474 | 1,768.6 | 52.8% | +16.9 | +15.0 | 0 | 0 | pass |
| `make pnr UNIT=tn_axi` (shared budgets) | 10,224 | 1,346.2 | 56.7% | -330.7 | +13.7 | 0 | 0 | fail |
| `make pnr UNIT=tn_tile` (shared budgets) | 49,160 | 9,740.9 | 46.5% | -414.7 | +9.0 | 0 | 0 | fail |
| `make pnr UNIT=tn_walk` | 27,041 | 5,563.5 | 47.2% | +64.7 | +14.1 | 0 | 0 | pass |
| `make pnr UNIT=tn_order_zcalc` (block) | 4,520 | 619.0 | 39.2% | +168.3 | +13.0 | 0 | 0 | pass |
| `make pnr UNIT=tn_order_sb` (block) | 15,934 | 2,209.1 | 41.1% | +39.4 | +22.0 | 0 | 0 | pass |
| `make pnr UNIT=tn_order_tags` (block) | 5,258 | 763.1 | 40.2% | +16.6 | +19.6 | 0 | 0 | pass |
| `make pnr UNIT=tn_order_tables` (block) | 5,178 | 1,187.1 | 40.7% | +123.6 | -9.0 | 0 | 0 | fail |
| `make pnr UNIT=tn_list_tail` (block) | 19,049 | 3,367.7 | 40.7% | -153.1 | -2.1 | 0 | 0 | fail |
| `make pnr UNIT=tn_setup_round` (block) | 3,233 | 432.0 | 41.5% | +338.3 | +17.9 | 0 | 0 | pass |
| `make pnr UNIT=tn_setup_sched` (block) | 18,344 | 2,367.6 | 39.9% | +235.7 | +20.9 | 0 | 0 | pass |
| `make pnr UNIT=tn_rast_quad` (block) | 10,431 | 1,286.8 | 40.2% | +100.8 | +9.9 | 0 | 0 | pass |
| `make pnr UNIT=tn_rast_start` (block) | 22,868 | 3,047.8 | 41.7% | +65.6 | +12.7 | 0 | 0 | pass |
| `make pnr UNIT=tn_rast_cover` (alone, six layers, 50%) | 16,968 | 2,047.0 | 52.4% | +42.5 | +26.2 | 0 | 0 | pass |
| `make pnr UNIT=tn_rast_issue` (alone, six layers, 50%) | 11,968 | 1,647.8 | 55.7% | +59.9 | +16.3 | 0 | 0 | pass |

These layouts of the current RTL were stopped in detailed routing, so they
have no rows. Nearly all of their violations were end-of-line and short
violations on M2 at cell pins, while the global route was far from full.

| run | settings | cells | stopped | violations | memory |
|---|---|---|---|---|---|
| `make pnr UNIT=tn_list_mem` | alone, six layers, 50% | 24,560 | after 80 minutes | 3,850 | 7.5 GB |
| `make pnr UNIT=tn_walk` | six layers, 50% | | after the first pass | 5,539 | about 6 GB |
| `make pnr UNIT=tn_order_tags` | alone, six layers, 50% | | after the first pass | 1,415 | |
| `make pnr UNIT=tn_walk` | six layers, 35%, density 0.45 | | after the first pass | 5,409 | 10 GB |
| `make pnr UNIT=tn_setup_sched` | block, 38%, density 0.50 | | after the first pass | 3,752 | 5.7 GB |
| `make pnr UNIT=tn_order_sb` | block, 38%, density 0.50 | | in the second pass | 3,558 after the first, 2,526 halfway through the second | 5.5 GB |

The percentage is the core's utilization. The memory of detailed routing
grows with the core's area more than with the cell count, so a sparser core
costs memory and, as tn_walk shows, did not remove these violations. Every
block, tn_walk and tn_tile are now placed with a one-site gap on each side
of every cell instead (`syn/config.mk`). The tn_order_zcalc row above was
laid out before that change, and the tn_rast_cover and tn_rast_issue rows
before the hard-block settings, each as a unit of its own on six layers, so
they are not in the folder where `make pnr UNIT=tn_rast` looks for its
blocks.

The first pass leaves about one violation for every five cells in every run
so far, and the second pass shows whether they clear. In the tn_walk row
above the first pass left 6,150, and the next passes left 491, 278, 3 and
none (37 minutes of detailed routing on four cores, 9.5 GB). tn_order_sb
went from 3,189 to 154, 64 and none (21 minutes, 5.3 GB), where without the
padding its second pass was still at 2,526 halfway through. The runs in the
table were stopped on their first-pass count, which is not by itself a sign
of congestion here.

tn_axi misses setup at the WC corner by 330.7 ps on the path from its
`rst_n` port through the reset tree to `ax_ls_w_ready`, a ready that the
shared budgets give 0.28 of the period. The skid buffers gate their ready
flops with the reset, so that they take no beat during reset and one in the
first clock after it, and the reset reaches those gates at the end of a
buffer tree, about 480 ps after the port. Under the earlier budgets the
same kind of path to `m_axi_rready` missed by 46.9 ps. The fix is a
separate, lightly loaded copy of the synchronized reset for those gates,
which has not been made.

tn_tile is laid out whole, with its twelve register files placed as
macros, on a core of 20,967.3 um2. Detailed routing left 17,464 violations
after its first pass and 2,844, 2,148, 75, 4 and none after the next,
in 33 minutes on six cores with a peak of 17.3 GB. It misses setup at the
WC corner on three kinds of path:

| path | worst slack WC (ps) | cause |
|---|---|---|
| `od_tok_tile` to `tl_tok_ready` | -414.7 | the tile token, which crosses from tn_order to tn_tile and back in one clock (Known issues) |
| `od_zt_word` through the pending-word check to the depth port's holding register (`order_held_req_q`) | -403.1 | tn_order's depth request settles at 0.36 of the period under the shared budgets, which leaves the check about 0.4 of the period |
| `rst_n` to the clear bits of the depth buffer (`u_depth/zt_clear_q`, recovery) | -275.2 | the 256 depth and 512 color clear bits, set asynchronously, sit at the end of a placed reset tree, here of eleven buffers (1.35 ns), behind the port's 0.30 of the period. The color clear bits met recovery by 33.0 ps in this run and missed by 221.6 ps in the one before |

Hold at the BC corner is met by 9.0 ps. The first two are the chains that
need one end registered. The third needs the clear bits on a reset copy of
their own or reset synchronously, which has not been made.

tn_order_tables misses hold at the BC corner by 9.0 ps, on paths from its
input ports to the write port of the gradient register file
(`u_grad_ram/g_row[0].g_col[0].g_rf64.u_macro`). The worst runs from
`grad_load_y[9]` to `wdata_in[52]`, and `grad_load_y[19]`, `[5]`, `[18]` and
`grad_read` follow within 2.4 ps. The macro's clock arrives 16 ps after that
of the block's flops, behind the delay buffers that clock tree synthesis put
in to balance it, and its hold time is 50 ps.

tn_list_tail misses setup at the WC corner by 153.1 ps on the path from
the fill-request flop `lt_fill_req_line` through about twenty levels of the
victim choice to the output port `lt_victim_entry`, which tn_list's combine
logic takes before any flop. The path has 0.70 of the period inside the
block under the block-port budget, and the same path through tn_list was
timed at +0.1 to +41.9 ps before placement in whole-design runs, so the
block boundary sits in the middle of one near-critical path. It misses hold at
the BC corner by 2.1 ps from the input port `lt_op_line[4]` to the read
address of a tail-line register file, whose clock arrives 25 ps after that
of the reference flop. The run took 40 minutes in detailed routing on three
cores and 7.4 GB.

The register-file Liberty files have a single corner, which the flow reads
for both WC and BC, so macro pins see the same figures at both corners.

### Gate level

`make gate-reset` passes: started from unknown values in Icarus on the
ASAP7 cell models and the register-file models, the `make synth` netlist of
`tn_top` leaves reset with every control output known and reads `ID` as
0x544E0100 in the first clock after reset, on the netlist of the current
RTL.

`make gate-scene` passes on the current `make synth` netlist with two
scenes, each run on the netlist against the reference model, with the ASAP7
cell functions from the Liberty files and the register-file models:

| scene | what it runs | result |
|---|---|---|
| `full_screen` (the default) | one full-screen triangle at 1x, 4,160 quads | pass, 6 s |
| `overflow_4x` (`GATE_SCENE=overflow_4x`) | 4x with partial renders: 32 tiles of 16x16, raw save and reload, depth-tested and blended triangles over a small pool | pass, 85 s |

Yosys replaces every cell by its function and flattens each module that
`tn_top` instantiates. There are sixteen, because synthesis dissolved
tn_rast, tn_tile and tn_axi into their submodules. Verilator then converts
each of them alone into a library (`--lib-create`), and the testbench links
the libraries. We went this way because one conversion of the whole netlist
grew past 7.5 GB, and Verilator's own `--hierarchical` mode parses the whole
netlist again for every block, which took it past 10 GB with two blocks at a
time. In an earlier run the flattening took about 4 minutes and the sixteen
libraries and the testbench about 8 minutes, with `JOBS=2` on the shared
8-core machine. An earlier run measured the flattening at 6.2 GB and the
library builds at 3.4 GB.

## Known issues

- `bin_rate_mesh` meets 12 clocks per triangle on seeds 1, 4, 7 and 8
  (11.994) but takes 12.008 and 12.014 clocks on seeds 5 and 6, where the
  memory model draws other latencies around the same mean of 100
  (`dv/run_tests.py BUILD --seed N --scenes bin_rate_mesh`). There the
  64-entry pending-append queue still fills at times, and the list
  checker counts 68 and 81 clocks of the decision stage waiting on it,
  against about 19 and 34 clocks of excess. `make test` runs the scene on
  seeds 1 and 6, and seed 6 is listed as a known failure.
- The tile-change target of 64 idle clocks is met where a full tile follows
  a full tile in a final render, with or without ZSTORE, and in a first
  partial render (`tile_change` 19 on seed 1 and 32 on seeds 1 to 8,
  `tile_change_zstore` and `tile_change_partial` 38). It is missed where the
  write or read channel has more to move at a handover than the new tile's
  quads can cover, in the following cases, all in `make test`:
  - In a render that saves depth (ZSTORE or a first partial render), a full
    tile after one of 136 quads costs 323 clocks
    (`tile_change_zstore_short`, `tile_change_partial_short`) and the full
    tile after it 177. Where short and full tiles alternate, the first full
    tile after a short one costs 319 and every later one 437
    (`tile_change_zstore_alternate`, `tile_change_partial_alternate`),
    because the full tile before, kept late to its end, hands over only
    behind its queue of late quads. This is a limit of the write traffic.
    Over a run of such tiles the quads cover it (1,536 beats in 2,312 quad
    clocks in `tile_change_zstore_short`), but the full tile after a short
    one cannot retire a quad until the write channel has carried the depth
    save and the writeback (or raw color save) of the tile before the short
    one, 512 beats from that tile's handover. Release, like the rasterizer,
    handles at most one quad a clock, so that wait is never made up. Over a
    long run each such full tile costs about 340 idle clocks in the changes
    after it, less the queue's 128 entries once, whatever tn_tile does with
    these buffers, and a deeper ordered queue would only move them to a
    later change (Microarchitecture document, Write channel). A wider write
    path would lift the limit, and so would a third 4 KiB buffer with a job
    order that sends first what the full tile needs. The area rules out
    both. A ready-mask hold chosen by the queue's depth
    instead of the save's wait was tried and raised the 323 to 437.
  - Between tiles of 136 quads in a render that stores depth, 397 clocks
    (`tile_change_zstore_runs`). Each tile moves 256 depth and 256 color
    beats, 512 clocks at one beat a clock, and its quads take 136 clocks,
    so a long run of such tiles idles at least 376 clocks a change with
    this memory path, whatever the design does.
  - Between full tiles of a reloading render, 246 clocks on seed 1 and 256
    on seeds 1 to 8 (`overflow_tile_change`, seed 4), and 238 (248 on seeds 1
    to 8) across a skipped empty tile in a later partial render
    (`resumed_empty_tiles`). Every block of the new tile is reloaded, and
    its first block arrives one memory latency after the handover, so the
    new tile runs late for about 256 beats plus that latency. `make test`
    fails any change of more than 256 idle clocks between two tiles of
    1,024 quads or more in a reloading render, and runs
    `overflow_tile_change` on seed 4 as well.
  - In a reloading partial render, 452 clocks where a full tile follows
    tiles of 136 quads (`resumed_reload_runs`), and 609 between light
    tiles in a reloading final render (`tile_change_partial`, which is judged
    on its first partial render). Every visited tile moves 512 beats each way
    whatever its quad count, and the write channel is busy throughout.
  - In a reloading final render without ZSTORE, 725 clocks where a full tile
    follows one of 136 quads (`reload_hold_runs`), against 446 in the later
    partial renders of the same scene. That render saves no depth, so no
    tile is held, and the full tile switches to early tests behind its queue
    of late quads. The first change of a later render, from tile (0, 0)
    with a few one-quad triangles to a full tile, costs 524 to 663 clocks
    in `reload_hold_runs` and `reload_hold_empty`: the token of tile (0, 0)
    waits until the spare holds the next tile's color, and that tile's depth
    blocks follow on the same read channel.
  By our count the reloading cases need a second depth buffer or a wider
  memory path, which the area rules out. A visited tile without quads is
  not part of a change, but it still holds the rasterizer while its own
  tile moves through memory, for up to 964 clocks in a reloading render
  (Measured results).
- Every scene places `SAVE_BASE` at a multiple of 256 bytes, and the
  figures above are for such bases, where no save or reload burst is split
  at a 4 KiB boundary. The Interface specification allows any 64-byte
  aligned base, and at the other 48 offsets of a 4 KiB page the reloading
  figures differ. A sweep of all 64 offsets (the scenes run through
  `dv/run_tests.py` with only the base changed, outside `make test`) gave
  at worst 618 idle clocks in `resumed_reload_runs` (offsets 0x1C0, 0x2C0
  and so on, for example `SAVE_BASE` 0xA803C1C0, at the change from a tile
  of 136 quads to the next one; 377 at a multiple of 256), 264 in
  `overflow_tile_change` on seed 3 (247 at a multiple of 256) and 260 in
  `resumed_empty_tiles` (238). `tile_change_partial` gives 609 at every
  base. The high bits of the base do not change any figure. The
  reference checker needs a base that is a multiple of 512 bytes to tell
  the tiles' visits apart, so at the other offsets that one check failed
  as it must, and every other check passed.
- The binning rate misses 12 clocks per triangle on the scattered stream:
  12.293 on seed 1, 12.285 at best (seed 5) and 12.381 at worst (seed 4)
  of seeds 1 and 4 to 8. With the pending-append queue at 64 entries it no
  longer fills there. Most of the excess is now the list unit's decision
  stage waiting for a fill slot with 40 fills outstanding: 739 clocks over
  2,880 triangles on seed 1 (about 844 clocks of excess) and 1,097 on seed
  4 (1,097 of excess). The list checker prints the stalls by cause, on
  seed 4 `empty 23922 rec 0 end 14 queue_full_hit 0 port 3 combine_room 0`
  and `writeback_room 0 no_victim 0 fill_limit 1097 queue_full_miss 0
  other 0`. The fill limit is the depth of the fill tracking FIFOs, and 64
  fills would need about 650 more flops (Microarchitecture document, List
  unit), which we have not built. Paired tail lines (from 12.85),
  one-clock evictions, a parked fill slot (reverted, because the mesh went
  over 12) and the deeper queue (from 12.310) were tried.
- Four chains cross between units two or three times in one clock, so
  under port budgets that add up to one period with 400 ps routes (Layout)
  five units miss the clock before placement: the read and write-address
  grants of tn_axi back into tn_walk, tn_list and tn_tile (-299.4 ps in
  tn_walk), the draw-state read from tn_list through tn_setup's slot select
  into tn_list's write data (-914.0 ps in tn_list), the late-quad scoreboard
  from tn_rast through tn_order and back (-1,347.1 ps in tn_rast), and the
  tile token from tn_order through tn_tile and back (-364.8 ps in tn_tile,
  -161.9 ps in tn_order). Each needs one end registered in the RTL, which
  changes the cycle at which the handshake completes and so needs its own
  plan review. Registering the requests inside tn_axi would close the
  grants in one place. Under the shared budgets tn_axi's response readies
  also have 0.28 of the period instead of 0.70, and its layout misses
  setup by 330.7 ps at a reset-gated ready (Layout).
- The layouts do not yet sign off the block. No unit has been laid out with
  its hard blocks, and only tn_bin, tn_axi and tn_tile under the shared
  port budgets. Routed figures exist for tn_bin, tn_axi, tn_tile and tn_walk,
  for tn_rast_cover and tn_rast_issue laid out alone, and for the blocks
  tn_order_zcalc,
  tn_order_sb, tn_order_tags, tn_order_tables (which misses hold by
  9.0 ps), tn_setup_round, tn_setup_sched, tn_rast_start, tn_rast_quad and
  tn_list_tail (which misses setup by 153.1 ps and hold by 2.1 ps). tn_axi
  misses setup by 330.7 ps at its reset-gated ready outputs, and tn_tile by
  414.7 ps on the tile token, by 403.1 ps on tn_order's depth request and
  by 275.2 ps in reset recovery at its depth buffer's clear bits (Layout).
  tn_setup, tn_list, tn_rast and tn_order have no routed figures, so
  routed timing and hold at the fast corner are open for them, and for every path between two blocks. A trial
  of `make pnr UNIT=tn_order` on abstracts taken after placement
  (`ABSTRACT_SOURCE=3_place`) went through synthesis with the blocks as
  black boxes, floorplan, macro placement, power grid and placement. Its
  worst setup path before clock tree synthesis ran from the port
  `tl_zo_ready` through tn_order_release to tn_order_tables (-183 ps on
  those early abstracts). Clock tree synthesis then stopped when hold repair
  reached its buffer limit, with about 5.5 ns of hold violation at the
  block inputs. An abstract taken before the block's own clock tree shows
  its whole unbuffered clock net at the clock pin (1.6 pF for
  tn_order_release, against 5 to 8 fF in the final abstracts of
  tn_order_zcalc and tn_order_sb), so the trial says nothing about the clock
  tree of the real run.
- `make gate-scene` has run `full_screen` and `overflow_4x` on the netlist.
  The other scenes (`GATE_SCENE=`) have not been run there.
- The formal proofs are bounded. The release bound (24 clocks under a fair
  return environment) is judged for quads accepted up to clock 12 of a
  36-clock run. Unbounded runs did not finish, and k-induction with
  strengthening invariants was tried twice and did not close (Verification
  document, Formal proofs). The list proofs run on a pool of 206 granules
  (the reserve of 200 and 6 more) and stay within the first pass: chunk
  uniqueness to 44 clocks and chunk ownership to 21 clocks. The overflow
  output, after the flush of 64 tail lines, is not reached formally. Across
  an overflow and a pool reset these rules are checked in simulation only.
- The release watchdog in simulation (`a_release_progress`) fails after
  8,192 clocks in which the oldest queue entry waits while tn_tile's depth
  port is ready and no token waits on it, so clocks spent on tn_tile's
  memory traffic are not counted. The bound is a measured margin, not a
  proof: the longest counted wait in `make test` is 474 clocks
  (`stray_on_held_request`). `a_release_step` counts a test that
  tn_tile holds on a pending block as a stall, but would still count the
  clocks of a handover that tn_tile holds for its save and refill with no
  other request behind it. No scene has shown that case.
- `slow_memory_4x` shows the release watchdog quiet behind a slow memory
  on one frame. A 4x frame of 48 tiles with partial renders, write data
  accepted on half the clocks and read and write latencies drawn up to 104
  and 99 clocks did not fire the earlier watchdog, so no scene for it was
  kept.
- The release-step proof (`make formal`, 36 clocks) also passes with a step
  of 8 or 12 clocks, and a 24-step cover run did not reach a ready head
  that failed to fire in its clock, so at this size it shows little beyond
  the simulation check. With the holding register modeled, the checker's
  earlier form still passed at 36 clocks, and a run at 56 clocks was too
  slow to finish.
- A STATUS read whose setup phase directly follows the START write returns
  zero, because BUSY is set one clock after the write and APB read data is
  taken in the setup phase. Software that polls BUSY right after START must
  skip that first read (Interface specification, Registers).
- tn_list's margin in the whole-design `make synth` moves with the flow's
  mapping from run to run on the same RTL: the current run meets the clock
  by 41.9 ps, the one before missed it by 13.0 ps on tn_list_tail's victim
  choice (a tail line's state through the choice to the state of the chosen
  line), and earlier runs gave +0.1 to +23.7 ps. Cut at the block boundary
  of tn_list_tail, the victim choice misses the block's port budget by 153.1
  ps after routing (Layout). The fix is a victim chosen one clock ahead,
  which changes the tail cache's timing and needs its own plan review. It
  has not been made, and tn_list has not been laid out whole.
- The pool clamp at 2**24 - 1 granules is checked by what the block writes
  (`pool_clamped`): nothing past granule G - 1 and exactly the granules T to
  G - 1 above the records. Reads past G - 1 are not checked, because the
  memory model does not log read addresses, and no scene fills a clamped
  pool to an overflow, which would take millions of triangles.
- Verilator 5.052 built no code, and gave no warning, for an assertion
  written as a sequence (`!x ##1 x |-> ...`) inside a generate loop. The
  assertion in question was rewritten without the sequence. A search of
  the checkers for `##` found no other sequence inside a generate loop.
