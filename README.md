# Tineo-TBR

Tineo-TBR is the binner and ordered raster back end of a tile-based GPU. It
sets up and bins triangles into per-tile lists in a parameter buffer, then
renders the target tile by tile: 2x2 quads at 1x or 4x multisampling, up to 64
quads at the shader cluster, returns accepted in any order and retired in
submission order through depth, stencil and blend into on-chip tile buffers,
which are written to the framebuffer over one AXI4 master. The RTL is
Verilog-2005; the testbench and checkers are SystemVerilog.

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
  schedule, with a table-seeded Newton-Raphson reciprocal and residual-corrected
  depth gradients; zero-area, facing and off-target cull; early tail-cache
  probes.
- Exact triangle-tile overlap test with block stepping over large triangles.
- Tile lists of run-length primitive entries and draw-state entries in 64-byte
  chunks, a 32-line write-back tail cache with a pending-append queue,
  write combining, and a tile-table clear at the start of binning.
- Raster-order tile walker with chunk prefetch, a 32-record buffer, a
  draw-state cache, pointer bounds checks and bounded chain walks.
- Rasterizer with shift-and-add start values, 8x8 block traversal, one quad per
  clock at 1x and one sample index per clock at 4x, the top-left rule, per-sample
  depth, and early or late depth and stencil decided per quad against a
  per-position scoreboard.
- Ordered retirement after the reference paper's ordered queues: a 64-tag pool
  freed at return, a 128-entry queue with sequence numbers, invalid-but-ready
  entries for discarded quads, late depth recomputed with adders only, and a
  three-stage fixed-point blend in RGBA8, RGB10A2 and RGB565.
- Tile buffers: two color buffers in ping-pong and one depth buffer (D24S8 or
  D16) behind the RAM wrapper, fast clear, every depth and stencil function and
  operation, 4x box resolve, and writeback with row swizzle. The save and
  reload engine for partial renders is built and unit-tested but is not yet
  driven at the top level (see Known issues).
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
| `make test` | unit testbenches of tn_setup, tn_order and tn_tile, the reference model's own tests, the depth-accuracy measurement, then every top-level scene in Verilator against the reference model, bit for bit |
| `make mutants` | the 30 deliberate test faults of `dv/mutants/mutants.tsv`, each on a copy of the tree |
| `make model` | the two Murphi protocol models (rumur, outside CI) |
| `make synth` | synthesis of `tn_top` on ASAP7 and pre-placement timing at the slow corner (outside CI) |

Tools: Verilator 5.052, slang 11, Yosys 0.69, Python 3 with NumPy, and for
`make model` rumur from Debian's packages.

## Measured results

Figures are printed by `make test` (lines starting with `figure`) from the
top-level scenes named below. Binning figures include the tile-table clear
and the final list flush; render figures divide released quads by every
render clock, tile changes and writeback included.

| target (requirements) | scene | measured |
|---|---|---|
| one triangle binned every 12 clocks, up to four tiles, 100-cycle memory | `bin_rate_mesh` (1920x1080 mesh) | 14.9 clocks per triangle |
| (reported) scattered stream | `bin_rate_scattered` | 36.7 clocks per triangle |
| at least 0.9 quads released per clock, 8 to 16-pixel boxes, shader latency 20, memory latency 100 | `quad_rate` | 0.29 quads per render clock |
| (reported) smaller triangles | `quad_rate_small` | 0.21 quads per render clock |
| (reported) heavy tiles | `tile_change` | 0.85 quads per render clock |
| depth within one 24-bit LSB of float64 | `python3 -m tnref.accuracy` in `make test` | worst error 1 LSB |
| at most 64 idle rasterizer clocks per tile change at 1x | none yet | not measured |

## Known issues

- The bin rate misses the 12-clock target (14.9 clocks per triangle on the
  1920x1080 mesh) and the quad rate misses the 0.9 target (0.29 quads per
  render clock on `quad_rate`). Neither has been analyzed yet.
- Overflow, partial renders and resume are not built: `tn_list` asserts that
  the pool never runs dry, and the frame-start check only requires the table,
  a 64-granule reserve and one small triangle. The tile unit's save and
  reload engine exists but no top-level frame exercises it.
- The new tile's quads do not yet run late while the old tile drains; the
  rasterizer waits for every pending late quad at a tile change.
- The tile-change idle figure is not measured.
- Synthesis of the whole design has not completed a timing run; a unit-level
  run of `tn_tile` showed its color write path (clear-bit select, merge and
  RAM write in one clock) about 3.1 ns too slow, and `tn_rast` about 0.09 ns
  short, at the slow corner.
- No formal proofs and no coverage run yet.
- Reset in mid-traffic, AXI error injection and stray returns have testbench
  modes but no scene in `make test` uses them yet.
