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
  two-clock lookup, up to 40 fills outstanding, a 40-entry pending-append
  queue, write combining, and a tile-table clear at the start of every pass.
- Overflow declared in triangle order against a reserve of 176 granules,
  partial render with raw save of color and depth, pool reset and resume;
  triangles larger than the reserve are appended in tile order and split
  between tiles.
- Raster-order tile walker with chunk prefetch, a 60-record ring and the
  draw-state cache in the same register-file macros, pointer bounds checks and
  bounded chain walks.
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
  entries for discarded quads, late depth recomputed with adders only, and a
  three-stage fixed-point blend in RGBA8, RGB10A2 and RGB565.
- Tile buffers: two color buffers in ping-pong and one depth buffer (D24S8 or
  D16) behind the RAM wrapper, fast clear, every depth and stencil function
  and operation, a depth handover by 8x8 block in the order that the new
  tile's quads need the blocks, with block reloads ahead of color traffic,
  4x box resolve, writeback with row swizzle, and depth store at frame end.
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
mutants), which `.ci/run` calls. Individual targets:

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the behavioral and the ASAP7 build; waivers in `rtl/tn_lint.vlt` and in the source, each with its reason |
| `make elab` | Yosys elaboration of `tn_top`: no latch, no combinational loop, no undriven or multiply driven net |
| `make test` | unit testbenches of tn_setup, tn_order, tn_tile and tn_rast (with the traversal's own quad rate), the reference model's own tests, the depth-accuracy measurement, then every top-level scene in Verilator against the reference model, bit for bit, with the bound checkers on; a scene runs one or several frames |
| `make coverage` | merges the line, branch and cover-point data that the tests of `make test` wrote (they run on coverage builds; `COVERAGE=0` turns that off), reports it per unit and for the block, and fails below 90% of lines or branches or on a missed cover point of the test plan; exclusions with their reasons in `dv/coverage.vlt` |
| `make mutants` | the deliberate test faults of `dv/mutants/mutants.tsv`, each on a copy of the tree |
| `make formal` | the SymbiYosys proofs in `dv/formal/`, side by side (`FORMAL_JOBS`), each with its time limit, one result line per proof |
| `make model` | the two Murphi protocol models (rumur, outside CI) |
| `make synth` | synthesis of `tn_top` on ASAP7, then the report of `make synth-report`: cells, flops and area per unit and per submodule with the macros apart, and pre-placement timing at the slow corner after high-fanout buffering, with the worst path of every unit (outside CI); `SYNTH_TOP=tn_rast` synthesizes one unit alone |
| `make pnr UNIT=tn_bin` | layout of one unit by the OpenROAD flow through routing and the final reports, from the same `syn/config.mk` and SDC, then its routed figures: cells, area, utilization, setup slack at the slow corner, hold slack at the fast corner, router DRC count and unrouted nets (outside CI; the whole block is too large for the flow) |
| `make pnr-summary` | the routed figures of every unit laid out so far; a missing report, section or unparsed line fails it |
| `make gate` | gate-level checks of the `make synth` netlist on the ASAP7 cell models: reset from unknown values with an APB read right after it (Icarus), and the `full_screen` scene against the reference model (Verilator, `GATE_SCENE=` picks another) (outside CI) |

Tools: Verilator 5.052, slang 11, Yosys 0.69 with SymbiYosys, Python 3 with
NumPy, the OpenROAD flow with ASAP7 for `make synth`, and for `make model`
rumur from Debian's packages.

## Measured results

The performance figures are printed by `make test` (lines starting with
`figure`) from the top-level scenes named below, at the memory and shader
latencies the requirements give. The binning figure is the steady state,
from the first to the last triangle packet taken. The quad rate is the number
of quads the rasterizer sends to the ordered queue per clock, from its first
to its last quad of the frame; every such quad is retired.

| target (requirements) | scene or target | measured | status |
|---|---|---|---|
| one triangle binned every 12 clocks, up to four tiles, 100-cycle memory | `bin_rate_mesh` (1920x1080 mesh and one-by-four-tile triangles) | 11.99 clocks per triangle | met |
| the same, small triangles at random places | `bin_rate_scattered` | 12.33 clocks per triangle | missed by 3% |
| at least 0.9 quads retired per clock, 8 to 16-pixel boxes, returns permuted across 64 tags, shader latency 20, memory latency 100 | `quad_rate` | 0.934 quads per clock | met |
| (reported) smaller triangles | `quad_rate_small` | 0.412 quads per clock | |
| (reported) rasterizer traversal alone on the `quad_rate` mix | `make test-unit`, tn_rast rate case | 0.918 quads per clock | |
| at most 64 idle rasterizer clocks per tile change at 1x | `tile_change` | 4 clocks at most | met |
| the same in resumed renders, where every tile saves and reloads | `overflow_tile_change` | 256 clocks at most, 168 on average | missed |
| depth within one 24-bit LSB of float64 | `python3 -m tnref.accuracy` in `make test` | worst error 1 LSB, against float64 and against the exact plane | met |

Synthesis of the whole design with `make synth` (OpenROAD flow, ASAP7, slow
corner, one clock of 1.667 ns). Timing is taken before placement, after the
flow's high-fanout buffering (`repair_design` on the synthesized netlist), on
data pins and outputs, with the reset tree left to placement. The register
files (tile buffers, ordered-queue return data, walker record ring, tail-cache
lines) are macros and counted apart; a unit's area is that of its standard
cells.

| unit | cells | flops | area (um2) | macros (um2) | worst slack (ps) |
|---|---|---|---|---|---|
| tn_setup | 64,097 | 8,885 | 8,742.0 | | +133.5 |
| tn_bin | 11,828 | 1,800 | 1,675.1 | | +443.0 |
| tn_list | 63,934 | 9,830 | 8,654.2 | 2 (468.2) | +114.3 |
| tn_walk | 19,443 | 3,131 | 2,647.9 | 8 (1,872.6) | +338.6 |
| tn_rast | 82,846 | 8,208 | 10,361.8 | | +88.2 |
| tn_order | 76,701 | 9,384 | 10,364.1 | 5 (1,404.5) | +129.9 |
| tn_tile | 45,447 | 5,545 | 5,747.5 | 12 (3,370.8) | +329.2 |
| tn_axi | 8,143 | 1,371 | 1,124.8 | | +473.0 |
| tn_top | 373,059 | 48,156 | 49,373.5 in cells, 56,489.5 with the macros | 27 (7,116.0) | +88.2 (target 0) |

The depth handover by published owner and ready blocks came after this
table. Synthesized alone with `make synth SYNTH_TOP=tn_tile` and
`SYNTH_TOP=tn_rast`, the two units it changed measure 47,184 cells, 5,748
flops, 5,964.1 um2 and +253.2 ps (tn_tile), and 83,483 cells, 8,262 flops,
10,491.6 um2 and +107.0 ps (tn_rast). The whole design has not been
synthesized again since.

The total was 58,855 um2 with a worst slack of -482 ps after buffering
(-545 ps before) ahead of the unit timing and area work.

The same run split by submodule (`make synth-report`, lines `submodule`),
for every submodule over 1,000 um2 of cells. Submodules that synthesis
flattens into their unit keep only their flops' names, so their logic is
counted in the unit's own line.

| submodule | cells | flops | area (um2) | macros (um2) |
|---|---|---|---|---|
| u_setup.u_core | 52,690 | 7,151 | 7,200.7 | |
| u_order.u_release | 40,018 | 3,126 | 5,043.7 | |
| u_list.u_mem | 20,962 | 3,709 | 2,950.2 | |
| u_rast.u_block | 24,429 | 1,419 | 2,822.9 | |
| u_rast.u_start | 20,899 | 3,154 | 2,789.1 | |
| u_list.u_combine | 19,079 | 2,965 | 2,518.2 | |
| u_tile.u_depth | 18,716 | 2,669 | 2,476.8 | 4 (1,123.6) |
| u_order.u_sb | 14,009 | 2,145 | 2,080.6 | |
| u_rast.u_cover | 17,287 | 870 | 2,065.9 | |
| u_list (own) | 12,475 | 1,781 | 1,654.0 | |
| u_setup (own) | 11,407 | 1,734 | 1,541.3 | |
| u_walk.u_list | 11,048 | 1,862 | 1,518.2 | |
| u_list.u_tail | 11,267 | 1,224 | 1,476.6 | 2 (468.2) |
| u_bin (own) | 11,240 | 1,212 | 1,460.7 | |
| u_rast.u_issue | 9,923 | 1,894 | 1,420.6 | |
| u_tile.u_wb | 11,012 | 1,125 | 1,361.7 | |
| u_tile.u_color | 11,680 | 1,083 | 1,335.8 | 8 (2,247.2) |
| u_rast.u_quad | 10,308 | 871 | 1,263.3 | |
| u_order.u_tables | 7,341 | 1,529 | 1,066.6 | |

## Known issues

- The tile-change target is missed in resumed renders: `overflow_tile_change`
  measures up to 256 idle or held rasterizer clocks per 1x tile change
  against 64 (361 before the new tile's quads ran late on pending blocks,
  565 before the depth handover by block). The new tile's quads now run late
  and wait in the ordered queue, which fills before the first block is
  back: 16 clocks of save, the memory latency (in-order reads of uniformly
  random latency between 50 and 150 clocks, so nearer 150 than 100) and 16
  beats. The queue is then held back further by the release word buffer,
  because late quads release at about 0.8 per clock. Final renders meet the
  target (`tile_change`, 4 clocks).
- The binning rate misses 12 clocks per triangle on the scattered stream
  (12.33; the mesh bins at 11.99). Nearly all of the excess is the list
  unit's decision stage waiting on a full 40-entry pending-append queue
  (987 clocks over 2,880 triangles, against about 950 clocks of excess),
  because appends to missed tiles wait about as long as a fill takes less
  the probe's lead. The list checker prints these stalls by cause. The setup alone
  holds 12 clocks per small triangle, slivers and steep planes included
  (setup unit testbench, 12.00).
- tn_list synthesized alone (`make synth SYNTH_TOP=tn_list`) meets
  1.667 ns with 94.3 ps of slack, on the path from the tail cache's fill
  request into the draw-state table of tn_list_mem. Its cells take
  10,473.0 um2 and its four register-file macros 936.3 um2.
- Layout goes unit by unit (`make pnr UNIT=...`), because the block is far
  past what the flow takes whole. This round the layouts of tn_bin, tn_axi
  and tn_walk were started; tn_setup, tn_list, tn_rast, tn_order and tn_tile change in this
  round and are laid out after it. Detailed routing of the three was still in
  its first iterations after about an hour on a shared machine (tn_axi had
  2,209 router violations left after the first pass), so this round has no
  routed figure yet. Up to global routing the stage reports of `make pnr` show
  no negative setup slack, and its clock-tree repair found no hold
  violation in tn_bin and tn_axi and 29 in tn_walk, fixed with 49 buffers.
  The register-file Liberty files have a single corner, which the flow reads
  for both WC and BC, so macro pins see the same figures at both corners.
- `make gate-scene` has not run to the end. Verilator's conversion of the
  flattened 373k-cell netlist had reached 7.5 GB after 7 minutes on a shared
  machine with 2 GB left, and was stopped. On tn_axi alone (8k cells) the
  build took 92 s with Liberty functions at -O0 and 261 s with the Verilog
  cell models at -O1, so the whole netlist needs a machine of its own for an
  hour or more. `make gate-reset` passes: from unknown values the netlist
  leaves reset with every control output known and reads `ID` as 0x544E0100
  in the first clock after reset (Icarus, 164 s, 4 GB).
- The formal proofs are bounded. The release bound (24 clocks under a fair
  return environment) is judged for quads accepted up to clock 12 of a
  36-clock run; unbounded runs did not finish, and k-induction with
  strengthening invariants did not close (Verification, Formal proofs). The list proofs stay within
  the first pass and run on a pool of 182 granules, the reserve of 176 and
  6 more. Chunk ownership passes to 21 clocks (132 s) and chunk uniqueness
  to 44 clocks (467 s). Neither reaches the flush after an overflow, which
  scans all 64 paired tail lines, so across a pool reset these rules are
  checked in simulation only. For the same reason the list cover task
  `reach` no longer sees `ls_overflow` within its 66 clocks, so it fails
  `make formal`.
- The release watchdog in simulation (`a_release_progress`, 8,192 clocks)
  is set from a measured worst case, not a proof. A run of empty tiles in a
  reloading 4x render under AXI backpressure keeps the oldest queue entry
  for up to about 4,200 clocks, because an empty tile still pays a full raw
  save and reload.
- `make mutants JOBS=4`: of the 30 deliberate test faults, 29 are killed,
  each by the one test named in its row, and M23 is proved equivalent by eqy
  on the split core (`dv/mutants/m23_eqy.sh`, waived with that reason in
  `dv/mutants/waivers.tsv`). None survives. M31 dies in `chain_loop`, M44
  and M46 on the binning-rate check of `bin_rate_mesh` (12.007 and 12.189
  clocks per triangle against 11.994 unmutated). The last full run built the
  tile testbench into a missing folder for M24 and M26, so those two rows
  and M50, whose test changed to `cull_and_drop`, were rerun alone with the
  fixed `dv/mutants/run.sh`.
- `make coverage` was run once locally on every unit testbench and scene:
  99.2% of line and 99.5% of branch points of the RTL, with three cover
  points of the test plan missed (two walker checks that need list memory
  the block did not write, and a token cover that was too tight). The cover
  files were changed after that run (those three points, and one point per
  format, function and mode), and the changed files have been linted but
  not run. A failing frame-start pool check has no scene, because the
  reference model does not model it.
