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
  gradients (a residual on the lanes, and two-bit-per-clock dividers for steep
  planes and slivers) and a depth plane kept modulo 2**43; zero-area, facing
  and off-target cull; early tail-cache probes.
- Exact triangle-tile overlap test with block stepping over large triangles.
- Tile lists of run-length primitive entries and draw-state entries in 64-byte
  chunks, a 48-line write-back tail cache held in a register file with a
  two-clock lookup, up to 32 fills outstanding, a 32-entry pending-append
  queue, write combining, and a tile-table clear at the start of every pass.
- Overflow declared in triangle order against a reserve of 96 granules,
  partial render with raw save of color and depth, pool reset and resume;
  triangles larger than the reserve are appended in tile order and split
  between tiles.
- Raster-order tile walker with chunk prefetch, a 60-record ring and the
  draw-state cache in the same register-file macros, pointer bounds checks and
  bounded chain walks.
- Rasterizer with eight primitive slots, shift-and-add start values, traversal
  of two-row segments of 8x8-quad blocks with a sample-box quad mask, an exact
  coverage test of two candidates per clock that passes on only covered quads,
  quads at 1x and one sample index per clock at 4x, the top-left rule, per-sample depth,
  and early or late depth and stencil decided per quad against a per-position
  scoreboard. A new tile's quads run late while the old tile's late quads
  drain, and the ordered queue hands the depth buffer over.
- Ordered retirement after the ordered queues of "Imposing Coarse-Grained
  Reconfiguration to General Purpose Processors": a 64-tag pool
  freed at return, a 128-entry queue with sequence numbers, invalid-but-ready
  entries for discarded quads, late depth recomputed with adders only, and a
  three-stage fixed-point blend in RGBA8, RGB10A2 and RGB565.
- Tile buffers: two color buffers in ping-pong and one depth buffer (D24S8 or
  D16) behind the RAM wrapper, fast clear, every depth and stencil function
  and operation, a depth handover by 8x8 block in the order the new tile's
  quads need them, with block reloads ahead of color traffic, 4x box resolve, writeback with row swizzle, and depth store at frame
  end.
- AXI4 master with per-client IDs, INCR bursts of up to 16 beats that never
  cross 4 KiB, APB registers, frame sequencer and level interrupts.
- Software register header in `include/tn_regs.h`.

The specification is in `doc/`: `interface.rst` (ports, registers, packets,
memory formats, errors), `arithmetic.rst` (bit-exact coverage, depth and
blend), `microarchitecture.rst` (units and the interfaces between them),
`protocol_models.rst`, `verification.rst` and `design_review.rst`.

## Build and test

The test command is `make ci` (lint, elab, test and mutants), which
`.ci/run` calls. Individual targets:

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the behavioral and the ASAP7 build; waivers in `rtl/tn_lint.vlt` and in the source, each with its reason |
| `make elab` | Yosys elaboration of `tn_top`: no latch, no combinational loop, no undriven or multiply driven net |
| `make test` | unit testbenches of tn_setup, tn_order, tn_tile and tn_rast (with the traversal's own quad rate), the reference model's own tests, the depth-accuracy measurement, then every top-level scene in Verilator against the reference model, bit for bit, with the bound checkers on; a scene runs one or several frames |
| `make mutants` | the deliberate test faults of `dv/mutants/mutants.tsv`, each on a copy of the tree |
| `make formal` | the SymbiYosys proofs in `dv/formal/` (outside CI) |
| `make model` | the two Murphi protocol models (rumur, outside CI) |
| `make synth` | synthesis of `tn_top` on ASAP7, then the report of `make synth-report`: cells, flops and area per unit with the macros apart, and pre-placement timing at the slow corner after high-fanout buffering, with the worst path of every unit (outside CI); `SYNTH_TOP=tn_rast` synthesizes one unit alone |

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
| one triangle binned every 12 clocks, up to four tiles, 100-cycle memory | `bin_rate_mesh` (1920x1080 mesh) | 12.06 clocks per triangle | missed by 0.5% |
| (reported) scattered stream | `bin_rate_scattered` | 18.6 clocks per triangle | |
| at least 0.9 quads retired per clock, 8 to 16-pixel boxes, returns permuted across 64 tags, shader latency 20, memory latency 100 | `quad_rate` | 0.828 quads per clock | missed |
| (reported) smaller triangles | `quad_rate_small` | 0.358 quads per clock | |
| at most 64 idle rasterizer clocks per tile change at 1x | `tile_change` | 27 clocks at most | met |
| depth within one 24-bit LSB of float64 | `python3 -m tnref.accuracy` in `make test` | worst error 1 LSB | met |

Synthesis of the whole design with `make synth` (OpenROAD flow, ASAP7, slow
corner, one clock of 1.667 ns, timed before placement on data pins and
outputs, with the reset tree left to placement):

| figure | value |
|---|---|
| cells | 390,501 |
| area | 58,855 um2, with the tile buffers, ordered-queue RAMs and walker record buffer in register-file macros |
| worst slack | -545 ps (target 0) |
| worst slack per unit | tn_setup +318, tn_bin +122, tn_list -114, tn_walk -459, tn_rast -197, tn_order -191, tn_tile +379, tn_axi +278 ps |

## Known issues

- The quad rate misses its target (0.828 of 0.9 quads per clock). The
  rasterizer is the limit: 13% of the quads it sends to the exact test are
  empty, and its emitter idles about 6% of the time. Testing every quad of a
  segment in one clock would close the gap at the cost of about 144 adders.
  The ordered queue sustains 0.99 quads per clock in its own testbench.
- The binning rate on the mesh is 12.06 clocks per triangle against 12; the
  excess is start-up and a few pending-queue stalls.
- The tile-change idle figure is not measured for resumed renders, where each
  tile reloads first; the tile unit's own testbench shows about 125 clocks
  before the first depth test of a reloading tile.
- The clock target is missed before placement: worst slack -545 ps at
  1.667 ns after two rounds of fixes (from -3,716 ps). The worst paths run
  from the configuration registers and the rasterizer's ready through the
  walker's output stage into its record RAM, and through the list unit's tail
  cache, the rasterizer's start unit and the ordered queue's tables. High-fanout
  nets are not buffered before placement, so part of this is that. Layout
  has not been run, and there is no `make pnr` target yet.
- Formal proofs are bounded at small depths except the tag proof; the release
  bound is proved only for quads accepted in the first clocks after reset.
- `make mutants`: of the 30 deliberate test faults, 27 are killed, M23 is
  proved equivalent by eqy (`dv/mutants/m23_eqy.sh`, waived with that reason
  in `dv/mutants/waivers.tsv`), and two survive, listed in
  `dv/mutants/known_survivors.txt`: M13 changes only an internal column
  register of tn_bin that is reloaded before use (no equivalence proof yet),
  and for M31 no test walks a chunk chain that reaches the chain bound
  exactly.
- Only one frame runs per simulation, so switching the sample mode, formats or
  target size between frames, and a register write during a frame, are not
  tested at the top level.
- No coverage run yet.
