Verification
============

The block is checked from outside against a transaction-level reference
model written from the Interface specification and the Arithmetic document.
The top-level testbench drives packets and APB writes, plays the shader
cluster and the memory, and dumps what the block wrote. The reference model
computes the expected tile lists, records and framebuffer from the same test
case, and a checker compares the two bit for bit.

Test cases
----------

A test case is a scene: register settings and a packet stream. Scenes are
written in Python under ``dv/tests/cases/`` and turned into files that the
testbench reads:

==============  ===========================================================
file            contents
==============  ===========================================================
regs.hex        APB writes in order, one ``ADDR DATA`` pair of hex words per
                line; the last line writes START
packets.hex     one 256-bit packet per line, 64 hex digits, most significant
                digit first
plusargs.txt    the testbench plusargs that the scene asks for, on one line
                (an empty file when it asks for none)
==============  ===========================================================

The testbench writes ``writes.hex``, one line per 16-byte beat that the block
wrote to memory (``ADDR DATA STROBE`` in hex, last value written), and
``result.txt`` with the final register values and the cycle counts. The
checker reads these, runs the reference model and reports every mismatch.

In ``writes.hex`` the address is 16-byte aligned, ``DATA`` has 32 hex digits
with byte 0 in the least significant digits, and strobe bit ``i`` is set when
byte ``i`` was written at least once. When an address appears on several
lines, the checker applies them in file order. ``result.txt`` holds one
``NAME VALUE`` pair per line, with the register name of the Interface
specification and the value in hex (for example ``CNT_BINNED 00000190``).
Lines with other names, such as cycle counts, are ignored by the checker.

Each scene is a file ``dv/tests/cases/NAME.py`` with a function
``build(seed)`` that returns a ``tnref.scene.Scene``. The case files and the
check come from the model package::

  export PYTHONPATH=dv/model
  python3 -m tnref.gen one_triangle build/one_triangle --seed 1
  # run the testbench on build/one_triangle
  python3 -m tnref.check one_triangle build/one_triangle

``gen`` also writes ``case.txt`` (scene name and seed), so ``check`` rebuilds
the same scene without being told the seed again.

A scene that needs a particular testbench mode says so with a module-level
string of plusargs, for example::

  PLUSARGS = "+bp=1 +mem_lat=100"

``gen`` copies it to ``plusargs.txt``, and the test runner adds those words
to the simulator's command line after its own. ``python3 -m tnref.gen
--list`` prints every scene name followed by its plusargs, one scene per
line. A scene without ``PLUSARGS`` runs with the testbench defaults (shader
latency mean 20, memory latency mean 20, no backpressure). The memory model
starts from random contents in every run, so no scene has to ask for that.

Shader cluster model
--------------------

The shader model's colors are a function of the request, so the reference
model can reproduce them. For pixel ``(px, py)`` of a quad with handle ``h``
and channel ``c`` (0 R, 1 G, 2 B, 3 A, 4 for the discard draw), with all
arithmetic modulo 2**32::

  v(c) = ((h ^ (px * 0x85EBCA77) ^ (py * 0xC2B2AE3D) ^ (c * 0x27D4EB2F))
          * 0x9E3779B1) mod 2**32
  channel c = v(c) >> 22                          10-bit unorm
  discarded = h[31] == 1 and (v(4) >> 30) == 0    one pixel in four

Latency per quad is random with mean 20 clocks, drawn so that returns
reorder across all 64 tags. ``sh_req_ready`` is randomly deasserted in
backpressure runs.

Memory model
------------

The AXI memory model answers with a configurable latency (100 clocks in the
rate tests), reorders responses across IDs, keeps order within an ID, and
starts from random contents drawn from the run's seed. Error responses can be
injected per ID and address range.

Reference model
---------------

The model in ``dv/model/tnref`` is written from the Interface specification
and the Arithmetic document only. It uses plain Python integers where the
arithmetic must be exact and NumPy arrays for the per-sample work.

=================  ==========================================================
module             contents
=================  ==========================================================
``arith``          triangle setup into a primitive record or a cull reason,
                   reciprocal seed table, gradients, coverage, sample depth,
                   tile overlap test, color formats, blend, depth and stencil,
                   4x resolve, the shader cluster model
``scene``          packet encoders, register writes and the case-file writer
``binning``        serial binning into records and per-tile lists
``render``         serial render of every covered sample in submission order
``check``          decode of the written parameter buffer and framebuffer,
                   comparison and mismatch report
``accuracy``       depth error against a float64 plane
=================  ==========================================================

Binning gives the ``k``-th triangle that survives setup record ``k``, whether
or not it overlaps a tile, and adds it to the list of every tile of its
bounding box that passes the tile overlap test. Each list entry carries the
draw-state packet that was current when the triangle arrived.

Rendering takes the records in order and runs the per-sample operations on
every covered sample of the bounding box. When the draw allows early depth,
steps 1 to 3 run for discarded pixels too and their depth and stencil updates
are kept. Otherwise a discarded pixel changes nothing. Because every sample
of one triangle is independent, we evaluate a whole triangle at once with
NumPy and keep the triangle order serial.

Checks
------

A run passes when every check below passes. The report lists the first
mismatches of each group with tile or pixel coordinates and the expected and
seen values, and ``check`` exits with status 1.

==============  ==============================================================
group           what is compared
==============  ==============================================================
registers       ``ERROR``, ``CNT_TRI_IN``, ``CNT_CULLED``, ``CNT_BINNED``,
                ``CNT_PARTIAL`` and ``CNT_STRAY`` equal the model's values,
                ``INT_STATUS.FRAME_DONE`` is set, ``STATUS.BUSY`` is clear and
                ``CNT_ISSUED`` equals ``CNT_RELEASED``
tile table      every tile-table entry was written
lists           per tile, the decoded list (chunk chain, runs and draw-state
                records) equals the reference sequence of (record index,
                256-bit draw state)
records         every reference record was written and matches bit for bit,
                including the zero bits 511:484
framebuffer     every pixel of the target was written and holds the
                expected value
stray writes    no byte outside the parameter buffer, the target rows of the
                framebuffer and (after a partial render or with ZSTORE) the
                save area was written
stimulus        ``packets.hex`` equals the scene's packets
==============  ==============================================================

The framebuffer rows are padded by 64 bytes beyond the target width by
default, so a write past the right edge of the target shows up as a stray
write. Lists and records can only be read back for the last pass of a frame.
A scene that expects an overflow is therefore checked on registers and the
framebuffer alone, and any other scene fails when ``CNT_PARTIAL`` is not
zero.

Test plan
---------

Scenes are grouped by what they aim at. Unless the table says otherwise a
scene is 1x, RGBA8 and D24S8 and allows early depth, and its handles keep bit
31 clear, so the shader model discards nothing. Handles with bit 31 set
discard one pixel in four. Every scene is checked on every group of the
Checks table. The measurement scenes carry the workloads of the performance
targets, and their figures come from the cycle counts that the testbench
reports.

Basic path and coverage:

================  ===========  ===================================================
scene             target       what it checks
================  ===========  ===================================================
one_triangle      64x64        one triangle across four tiles, the basic path
full_screen       128x128      two triangles that cover the target exactly once
tile_edges        128x128      edges on tile boundaries, a diagonal through tile
                               corners, a fan around a pixel centre, horizontal
                               and vertical shared edges through pixel centres
                               and a sliver along ``y = 64``. Additive blend over
                               black, so a sample covered twice shows
big_triangle      99x70        triangles far larger than a target that ends
                               inside a tile and inside a beat, vertices up to
                               8191, one blended
many_small        128x128      400 random triangles of 2 to 16 pixels with random
                               depth and facing under LESS, a few of zero area
mesh_256x128      256x128      1,024 triangles in strips of 8-pixel cells with
                               jittered inner vertices and alternating winding.
                               Additive blend, so every pixel is covered once
mesh_640x480      640x480      2,400 strip triangles of 16-pixel cells, the large
                               case
cull_and_drop     64x64        a triangle before any draw state, an unknown
                               packet type, back and front culling, zero area,
                               triangles off the target and a coordinate at
                               8192.0. Expects ``ERROR.PACKET`` and
                               ``ERROR.COORD``
cull_modes        64x64        cull modes 0 to 3, each with both facing bits and
                               both windings. Four triangles are culled, and the
                               winding never decides
================  ===========  ===================================================

Modes and per-sample operations:

=====================  ===========  ==============================================
scene                  target       what it checks
=====================  ===========  ==============================================
msaa_4x_depth          128x96, 4x   16x16 tiles, rotated-grid samples and box
                                    resolve. Interpenetrating planes, edges on
                                    tile boundaries, slivers that cover only some
                                    samples of a pixel, 60 random triangles
depth_overlap          128x128      interpenetrating planes under LESS with depth
                                    writes, then GEQUAL without writes
depth_functions        128x128      each of the 8 depth functions with and without
                                    depth write, against a flat stored plane, with
                                    a flat triangle at exactly the stored depth.
                                    An EQUAL pass afterwards shows where the plane
                                    survived
depth_d16              96x64, D16   compare on ``z >> 8``, clear depth from
                                    ``CLEAR_DEPTH[23:8]``, depths equal only in
                                    their upper 16 bits, and stencil state (NEVER)
                                    that must change nothing
stencil_ops            128x128      every stencil operation in the stencil-fail,
                                    depth-fail and depth-pass slots, for both
                                    faces chosen by the facing bit, all 8
                                    functions, read and write masks, saturation
                                    and wrap. The other face inverts, so a wrong
                                    face shows. Eight additive passes make every
                                    stencil bit visible in color. Odd rows run
                                    late
blend_alpha            128x64       source-over blending of overlapping triangles
blend_modes            128x128      every blend factor as source and destination,
                                    every operation code including the three
                                    unused ones, constant color and five write
                                    masks
blend_rgb10a2          128x128,     the blend set of ``blend_modes`` and more
                       RGB10A2      operation pairs over a partly opaque
                                    underlayer, so the 2-bit destination alpha
                                    varies
blend_rgb565           128x136,     the same set on RGB565, where destination
                       RGB565       alpha reads as one, with a depth test
discard_late           96x96        discards in draws without early depth, so
                                    discarded pixels keep depth, stencil and
                                    color. Each discard draw is followed by an
                                    early-depth probe on the same pixels
discard_early          96x96        the same geometry with early depth allowed,
                                    so discarded pixels keep their depth and
                                    stencil updates
=====================  ===========  ==============================================

Ordering cases of the design review:

============================  =========  ================  ======================
scene                         target     plusargs          what it checks
============================  =========  ================  ======================
late_then_early_backpressure  64x64      ``+bp=1``         12 rounds of a late
                                                           discard draw followed
                                                           by an early-depth draw
                                                           on the same pixels,
                                                           just behind it, so an
                                                           early test that
                                                           overtakes a pending
                                                           late one shows
last_quad_late_blend          128x96                       every tile ends with
                                                           late, blending,
                                                           depth-writing quads at
                                                           its first and last
                                                           quad positions, over
                                                           an early floor
random_memory_frame           200x136                      a normal frame with the
                                                           parameter buffer, the
                                                           framebuffer and the
                                                           save area at odd
                                                           addresses in memory
                                                           that starts random, so
                                                           a stale tile-table
                                                           entry shows
tail_refill_race              1024x256   ``+mem_lat=100``  four sweeps over all
                                                           256 tiles (raster,
                                                           column order, shuffled,
                                                           reversed) and one long
                                                           triangle per tile row,
                                                           so tails are evicted
                                                           from the 32-line cache
                                                           and appended again
============================  =========  ================  ======================

Measurement scenes. Each is also checked bit for bit:

==================  ==========  ========================  ==========================
scene               target      plusargs                  what it measures
==================  ==========  ========================  ==========================
bin_rate_mesh       1920x1080   ``+mem_lat=100``,         binning rate on 2,400
                                ``+max_cycles=4000000``   strip-mesh triangles of
                                                          16-pixel cells (a row
                                                          crosses 60 tiles) and 480
                                                          triangles four tiles wide
                                                          and one high
bin_rate_scattered  1920x1080   as bin_rate_mesh          binning rate on 2,880
                                                          triangles of 6 to 24
                                                          pixels at random places
quad_rate           128x128     ``+sh_lat=20``,           released quads per clock
                                ``+mem_lat=100``          on 1,536 overlapping
                                                          triangles with 8 to
                                                          16-pixel boxes under LESS,
                                                          in bursts of eight per
                                                          tile
quad_rate_small     128x128     as quad_rate              the same with 2,048
                                                          triangles of 2 to 6 pixels
tile_change         128x128     ``+mem_lat=100``          idle rasterizer clocks per
                                                          tile change, with four
                                                          full layers per tile
                                                          (about 1,000 quads, more
                                                          than a 256-beat
                                                          writeback)
==================  ==========  ========================  ==========================

Depth accuracy
--------------

``python3 -m tnref.accuracy`` evaluates every covered sample of the scenes
with a depth test, and 300 random triangles from one pixel up to the
coordinate limit, against the float64 plane of the Arithmetic document. It
fails when a sample within the stated bounds is more than one 24-bit LSB
off. Samples outside the bounds (saturated gradients or plane terms of 2**29
and more) are counted but not judged.

===========================================  =========================
run                                          worst error within bounds
===========================================  =========================
scenes, seed 1                               1 LSB
scenes and 300 random triangles, seed 1      1 LSB
scenes and 2,000 random triangles, seed 7    1 LSB
===========================================  =========================

Model self-tests
----------------

``dv/model/tests`` checks the model against hand-computed cases: the
coverage count of a right triangle with and without vertices on pixel
centres, a shared edge and a four-triangle fan covered once, culling
reasons, the record layout, a linear depth plane, gradient precision,
tile overlap at tile boundaries, blends worked by hand in all three formats,
rounding of the blend product for every width, and stencil and depth
sequences. The vectorized render is compared with a per-sample loop in both
sample modes, all color formats and both depth formats, and the checker is
run on a behavioral stand-in of the block's writes with and without
injected faults.

``test_scenes.py`` builds every scene, checks its docstring and plusargs and
the files that ``gen`` writes, and passes every scene up to 640x480 through
the checker and the stand-in. The two 1920x1080 scenes pass as well, but take
about 20 seconds each in the stand-in, so the self-test leaves them out. It
then checks that each new scene does what its row in the test plan says, by
tracing the serial render: every depth function passes and fails somewhere,
every stencil operation changes a value in every slot on both faces, discards
happen in late and early draws, early quads follow pending late ones at the
same pixels, the last primitive of every tile is late and blends, a 32-line
LRU tail cache would refill more than 600 tails in ``tail_refill_race``, the
bin-rate triangles are small and touch at most four tiles, and every tile of
``tile_change`` has more than 256 quads. The stand-in writes exactly what the
model expects, so it exercises neither shader reordering, backpressure nor
random initial memory. Those need the top-level testbench.

The tests run under pytest or as plain scripts::

  python3 dv/model/tests/test_arith.py
  python3 dv/model/tests/test_render.py
  python3 dv/model/tests/test_check.py
  python3 dv/model/tests/test_scenes.py

Formal proofs
-------------

The ordering and ownership rules of tn_order and tn_list are also proved with
SymbiYosys at small sizes. Each proof has a harness in ``dv/formal/`` that
instantiates the unit with its size parameters turned down (``NTAG``,
``NSEQ`` and ``NPOS`` of tn_order, ``NTAG`` of tn_order_tags), drives every
input freely within the interface rules and binds a small checker into the
unit for the properties that need internal state. ``make formal`` runs every
task of every ``.sby`` file in that folder into ``$(BUILD)/formal`` and fails
when a proof fails, errors, runs past ten minutes or ends undecided.

The harnesses keep to these interface rules:

- Reset is asserted in the first clock. The tag, order, step and scoreboard
  proofs may assert it again at any clock, with traffic in flight.
- tn_rast items hold while stalled. A late quad is counted on the scoreboard
  in the clock it is first presented, as tn_rast does when it decides, and a
  late tile end is counted at position 0.
- The depth port answers every ``TEST`` four clocks after acceptance and
  color reads come back two clocks later. Ready inputs are free, except in
  the bound proof.
- Shader returns come in any order. The release-order and step proofs also
  send stray returns and returns of quads that are still in the request
  buffer. The bound and scoreboard proofs return only quads that the shader
  has received, and the scoreboard proof leaves out draw-state and gradient
  items, which never enter the queue.
- The bound proof assumes a fair environment, in which every quad at the
  shader returns within L = 2 clocks of its request, and ``sh_req_ready``,
  ``tl_zo_ready`` and ``tl_tok_ready`` are never low for more than one clock
  in a row. The rasterizer side stays free.
- The list harness sends ``REC``, ``APPEND`` and ``TRI_END`` in order and
  ``EOF`` once, answers single-beat reads in order and answers a write burst
  only after its last beat. A triangle's tile count (1 to 16) is on
  ``bn_lst_ntiles`` from the clock before its ``REC`` until the ``REC`` is
  taken, and it bounds the triangle's ``APPEND`` items, whose tiles rise in
  raster order. One pass starts three clocks after reset, because the
  admission limit is registered twice from ``PB_SIZE`` and an earlier start
  opens the pass with no room. ``ax_bin_resume`` is free once
  ``ls_overflow`` has pulsed, and a resume starts a new pass for the granule
  check.
- The ownership proof also models the tile table, with one bit per entry
  that says whether the entry may hold a list whose head or tail is the
  watched granule. The bit follows the data of every write to the entry and
  is free at reset, and a fill of an entry without the bit returns no such
  list. It accepts write data only after the burst's address and keeps at
  most four reads and four bursts outstanding.

In the release-order proof every item carries its allocation number in its
``zq`` field (quads) or tile descriptor (tile ends), so the check does not
trust the queue pointers. The bound, scoreboard, granule and ownership proofs
watch one item that the solver picks (a quad, a position or a granule). The
bound proof may pick any quad in the clock it is accepted, not only one of
the first few.

=============  ======================================  ==============  ======================  ===========  ===========  ======  ========
proof          property                                module          size                    method       depth        result  run time
=============  ======================================  ==============  ======================  ===========  ===========  ======  ========
tags           no tag lost or duplicated, the pool     tn_order_tags   8 tags                  k-induction  complete     pass    121 s
               never hands out a tag in flight, and                                            (yices)      (k = 4)
               a return frees its tag and steers to
               the entry it was taken for
order          release in allocation order with the    tn_order        2 tags, 4 entries,      BMC          20 clocks    pass    134 s
               payload intact, so in order at every                    4 positions, 1x and 4x  (abc bmc3)
               position
bound          every quad released within B = 24       tn_order        2 tags, 2 entries       BMC          36 clocks    pass    23 s
               clocks of acceptance, in the fair                                               (abc bmc3)
               environment above
step           a ready queue head leaves within 20     tn_order        2 tags, 2 entries       BMC          36 clocks    pass    26 s
               clocks that are not port stalls                                                 (abc bmc3)
scoreboard     no early depth write at P while an      tn_order and    2 tags, 2 entries,      BMC          16 clocks    pass    41 s
               older late quad at P is pending         an abstract     4 positions             (abc bmc3)
                                                       rasterizer
granules       no granule handed out twice in a pass,  tn_list         102 granules, 16 tiles  BMC          56 clocks    pass    338 s
               records stay below the chunks and                                               (abc bmc3)
               draw-state records
owned          list words are written only into        tn_list and     102 granules, 16 tiles  BMC          21 clocks    pass    59 s
               chunks taken in this pass               the tile table                          (yices)
=============  ======================================  ==============  ======================  ===========  ===========  ======  ========

Run times are from one ``make formal`` on a shared machine, about 15
minutes in all. The list pool of 102 granules is the smallest that the
frame-start check accepts, so the admission limit is 4 granules and every
triangle of more than 4 tiles is large. The list task ``reach`` is a cover
run of 46 clocks (151 s). It refuses a triangle at clock 8
(``c_overflow_declared``) and takes a chunk after two records at clock 18
(``c_chunk_and_record``), so the granule proof reaches real allocations and
refused triangles. The flush that follows an overflow ends with
``ls_overflow`` at clock 44 (``c_overflow``).

The step and bound proofs split the progress argument. The step property
needs no assumption on returns or ports. Once the oldest entry is ready
(returned, marked invalid-but-ready, or a tile end), it leaves the queue
within 20 clocks, not counting clocks in which ``od_zt_valid`` or
``od_tok_valid`` waits for its ready. The head waits longest while the word
buffer of the release back end has no space (``wf_space`` low), and 12
clocks fail at clock 25 for that reason. The property speaks of the queue
head and the back end only, and tn_order_release has no size parameter, so
the simulation checker runs it at full size with the same number. A quad
therefore leaves the queue at most one step per entry, counting itself and
the entries ahead of it, after the last of their returns, stall clocks not
counted. The bound proof gives the end-to-end figure for the fair
environment at the small size.

The bounded proofs are short, so note what they leave out:

- The bound proof at 36 clocks judges quads accepted up to clock 12, with
  the queue full or empty and with returns and stalls in any order that the
  fair environment allows. B = 16 fails at clock 25, for a quad accepted at
  clock 7. Unbounded runs with ``abc pdr`` did not finish. At B = 16, which
  is false, PDR stalled at frame 19 for 18 minutes, and at B = 24 it stalled
  at frame 26 for 14 minutes. The bound for quads accepted later, and at
  the real queue depth, is therefore not proved.
  In simulation ``a_release_progress`` is a watchdog of 4,096 clocks on the
  oldest entry, and ``a_release_step`` holds the step.
- The scoreboard proof follows the first late quad at the watched position
  and assumes that no second late quad is decided there until the first one
  has its last depth answer. That is the case of the design review's first
  row. Two late quads at one position are checked in simulation only
  (``a_sb_covers_late``).
- The first depth answer of a late quad comes about 14 clocks after it is
  presented, so 16 clocks reach one answer but not a second one. A
  scoreboard that frees the position at the first answer of a quad with two
  sample words fails this proof only at clock 17, and clock 18 took more than
  five minutes. That fault is caught in the unit testbench by the
  scoreboard's underflow check.
- The granule proof runs 56 clocks. That is past the flush after an
  overflow, which ends with ``ls_overflow`` at clock 44 because it scans all
  32 tail lines, past a resume and into the second pass, so the pool reset
  and the first clocks of the new pass are judged. A cover run found no chunk
  taken after a resume within 53 clocks, so the second pass's chunk
  allocations are not proved.
  The ownership proof stops at 21 clocks, inside the first pass, because the
  table model is costly (23 clocks took 9 minutes with yices). Across a pool
  reset both properties run in simulation in every overflow scene
  (``a_granule_once``, ``a_chunk_written_owned``, ``a_pool_left``,
  ``a_overflow_boundary``).
- The list harness leaves record contents, draw-state contents and memory
  read data outside the tile table free, and it does not model tn_bin
  holding a large triangle's record (``ls_bn_keep``).

Every proved property is also a concurrent assertion in the bound checkers,
where it runs against the full-size design in the unit and top-level
testbenches. The step proof reads its property straight from the simulation
checker file.

=============================  =======================  ============================================
property                       checker                  assertions
=============================  =======================  ============================================
tags                           tn_order_sva             ``a_tag_once``, ``a_free_tail``,
                                                        ``a_return_hit``, ``a_return_steer``
release order                  tn_order_sva             ``a_release_order``, ``a_release_returned``
release bound                  tn_order_sva             ``a_release_progress``
release step                   tn_order_formal_sva      ``a_release_step``
scoreboard                     tn_order_sva             ``a_sb_covers_late``
granules                       tn_list_sva              ``a_granule_once``, ``a_regions_apart``
chunk ownership                tn_list_formal_sva       ``a_chunk_written_owned``
=============================  =======================  ============================================

The simulation checkers keep a shadow of the queue built from the rasterizer
and shader ports, so ``a_release_order`` compares every released entry with
the one allocated in its turn, and ``a_sb_covers_late`` counts each late quad
from its decision to the depth answer of its last sample word.
``a_chunk_written_owned`` keeps the set of chunks taken since the last pass
start and checks every list word the tail cache writes against it.

Mutants
-------

``dv/mutants/mutants.tsv`` lists deliberate test bugs: one-line faults of the
RTL, each with the old and new text and the test that must catch it. They are
never part of the product. ``dv/mutants/draw.py`` drew the lines once with
``shuf`` on a fixed random source, half in control logic and half in the
datapath, and took each line's fault from a fixed list of operators. The table
was committed before any run. A row leaves it only when its line is gone or it
does not build, and later draws only add rows, with numbers never reused.

``make mutants`` applies each fault to its own copy of the tree and runs its
test: the unit testbench for tn_setup, tn_order and tn_tile, and ten
top-level scenes for the other units. A fault is killed when the test fails,
including by an assertion or the testbench's cycle watchdog. A build error or
a wall-clock time-out is not a kill. A mutant that survives is either given a
new test, proved equivalent, waived with a reason in ``waivers.tsv`` (at most
two), or listed in ``known_survivors.txt`` as an open test gap until then.

