Interface specification
=======================

Tineo-TBR takes triangles from a geometry stage, bins them into per-tile lists
in a parameter buffer in memory, and then renders the target one tile at a
time. Shaded quads come back from an external shader cluster in any order and
are depth-tested and blended in submission order into on-chip tile buffers,
which are written to the framebuffer over one AXI4 master. This document
specifies everything that can be seen at the block's ports. The bit-exact
arithmetic (coverage, depth, blend) is in the Arithmetic document.

Clock and reset
---------------

The block has one clock, ``clk``, and one active-low asynchronous reset,
``rst_n``. Reset is released synchronously inside the block through a
two-flop synchronizer, so the first clock edge at which the logic leaves reset
is the second rising edge after ``rst_n`` rises. While the logic is in reset
no port accepts or starts a transfer: ``s_axis_tready``, ``pready``,
``sh_ret_ready``, ``sh_req_valid``, every AXI valid and every AXI ready are
low. A transfer may start (``psel`` or ``s_axis_tvalid`` high) no earlier
than the clock after the second rising edge after ``rst_n`` rises. For
example, an APB read of ``ID`` whose setup phase comes one clock earlier
completes with zero.

A reset loses every frame in progress. The shader cluster and the AXI
interconnect must be reset together with the block, because neither a 6-bit
tag nor an AXI ID can tell a response to a request made before the reset from
one made after it. After reset every tag is free and every register holds its
reset value. A tag is in flight from the clock after the shader cluster takes
its request until its return. A shader return whose tag is not in flight is
dropped, counted in ``CNT_STRAY`` and flagged as ``STRAY`` in ``ERROR``, so a
return in the clock its own request is taken, or for a quad whose request
still waits on ``sh_req_ready``, is a stray. An AXI response with
no outstanding request of its ID is dropped and flagged as ``AXI_READ`` or
``AXI_WRITE``.

Ports
-----

========================  ===  =====  ==========================================
port                      dir  width  description
========================  ===  =====  ==========================================
clk                       in   1      clock
rst_n                     in   1      asynchronous reset, active low
s_axis_tvalid             in   1      packet valid
s_axis_tready             out  1      packet ready
s_axis_tdata              in   256    packet, one per beat
psel                      in   1      APB select
penable                   in   1      APB enable
pwrite                    in   1      APB write
paddr                     in   8      APB byte address
pwdata                    in   32     APB write data
prdata                    out  32     APB read data
pready                    out  1      APB ready
pslverr                   out  1      APB error (unmapped address)
sh_req_valid              out  1      quad request valid
sh_req_ready              in   1      quad request ready
sh_req_tag                out  6      tag of the quad
sh_req_x                  out  12     pixel x of the quad's top-left pixel (even)
sh_req_y                  out  12     pixel y of the quad's top-left pixel (even)
sh_req_mask               out  16     sample mask (see Quads)
sh_req_handle             out  32     attribute handle of the triangle
sh_req_facing             out  1      facing bit of the triangle
sh_req_late               out  1      depth and stencil run after shading
sh_ret_valid              in   1      return valid
sh_ret_ready              out  1      high whenever the block is out of reset
sh_ret_tag                in   6      tag of the returned quad
sh_ret_color              in   160    four colors, see Quads
sh_ret_discard            in   4      one bit per pixel, set when discarded
sh_ret_late               in   1      must equal the request's late flag
m_axi_aw*, w*, b*         out  \-     AXI4 write channels, see Memory interface
m_axi_ar*, r*             out  \-     AXI4 read channels
irq_frame_done            out  1      level, ``INT_STATUS.FRAME_DONE`` and enable
irq_overflow              out  1      level, ``INT_STATUS.OVERFLOW`` and enable
========================  ===  =====  ==========================================

The AXI signals are ``awid[3:0]``, ``awaddr[31:0]``, ``awlen[7:0]``,
``awsize[2:0]``, ``awburst[1:0]``, ``awcache[3:0]``, ``awprot[2:0]``,
``awvalid``, ``awready``, ``wdata[127:0]``, ``wstrb[15:0]``, ``wlast``,
``wvalid``, ``wready``, ``bid[3:0]``, ``bresp[1:0]``, ``bvalid``, ``bready``
and the matching read signals ``arid`` to ``rready``, all prefixed
``m_axi_``.

Registers
---------

The APB port runs on ``clk``. Every access completes with ``pready`` high in
its access phase (no wait states). An address outside the map reads zero,
ignores writes and answers ``pslverr``. Fields not listed read zero.

======  ==============  ======  ===========================================
offset  name            access  contents
======  ==============  ======  ===========================================
0x00    ID              RO      0x544E0100
0x04    CONTROL         RW      bit 0 START (writing one starts a frame,
                                reads zero), bit 1 ZSTORE (store depth at
                                frame end)
0x08    STATUS          RO      bit 0 BUSY, bit 1 BINNING, bit 2 RENDERING
0x0C    INT_STATUS      W1C     bit 0 FRAME_DONE, bit 1 OVERFLOW
0x10    INT_ENABLE      RW      bit 0 FRAME_DONE, bit 1 OVERFLOW
0x14    ERROR           W1C     error flags, see Errors
0x20    TARGET          RW      bits 11:0 width - 1, bits 27:16 height - 1
0x24    FORMAT          RW      bit 0 sample mode (0 1x, 1 4x), bits 5:4
                                color format (0 RGBA8, 1 RGB10A2, 2 RGB565),
                                bit 8 depth format (0 D24S8, 1 D16)
0x28    PB_BASE         RW      parameter-buffer base, bits 5:0 read zero
0x2C    PB_SIZE         RW      parameter-buffer size in bytes, bits 5:0 read
                                zero
0x30    FB_BASE         RW      framebuffer base, bits 3:0 read zero
0x34    FB_PITCH        RW      framebuffer row pitch in bytes, bits 3:0 read
                                zero
0x38    SAVE_BASE       RW      save-area base, bits 5:0 read zero
0x3C    CLEAR_COLOR     RW      clear color in the color format's layout
0x40    CLEAR_DEPTH     RW      bits 23:0 depth, bits 31:24 stencil
0x50    CNT_TRI_IN      RO      triangle packets accepted this frame
0x54    CNT_CULLED      RO      triangles culled or dropped by setup
0x58    CNT_BINNED      RO      primitive records written (a large
                                triangle split by an overflow counts once
                                per pass)
0x5C    CNT_PARTIAL     RO      partial renders this frame
0x60    CNT_ISSUED      RO      quads sent to the shader cluster
0x64    CNT_RELEASED    RO      quads released from the ordered queue
0x68    CNT_STRAY       RO      stray shader returns
======  ==============  ======  ===========================================

Every register resets to zero except ``ID``. An address with bits 1:0 not
zero is unmapped. Color format 3 is reserved and must not be used. A quad
that fails its early test in every sample is never queued, so at frame end
``CNT_RELEASED`` equals ``CNT_ISSUED``.

While ``STATUS.BUSY`` is set, a write to any register from ``TARGET`` to
``CLEAR_DEPTH``, or a write of START, is ignored and sets
``ERROR.REG_BUSY``. A CONTROL write with START set during a frame still
writes ZSTORE. ``INT_STATUS``, ``INT_ENABLE``, ``ERROR`` and
``CONTROL.ZSTORE`` may be written at any time, and ZSTORE is sampled at
frame start.

STATUS reads BUSY alone while the frame-start check runs, in the first
clocks after START. BUSY is set in the clock after the START write, and read
data is taken in the setup phase, so a STATUS read whose setup phase directly
follows the START write still returns zero. At frame end BUSY and RENDERING clear one clock before
``INT_STATUS.FRAME_DONE`` is set, so a configuration write in the clock that
sets FRAME_DONE is applied. The interrupt outputs are registered and follow
``INT_STATUS`` and ``INT_ENABLE`` one clock later.

``ERROR.STRAY`` and ``CNT_STRAY`` change two clocks after the stray return
is taken. A set and a write-one-to-clear of one bit of ``INT_STATUS`` or
``ERROR`` in the same clock leave it set. The counters are cleared in the
clock that takes the START write, and a count that reaches a counter in that
clock is lost. For example, a stray return taken two clocks before START is
not counted.

Frame sequence
--------------

Software programs the target, formats, buffers and clear values and writes
START. The block sets BUSY and runs the frame-start check (see below). It
then sets BINNING and clears the tile table of the parameter buffer with
streaming writes. It bins every triangle up to the END_FRAME packet, writes
the list state back to the parameter buffer and waits for every write
response. Packets can be taken from the clock after BINNING is set, while
the table is cleared, until the END_FRAME packet, partial renders included.
``s_axis_tready`` is low at all other times, so packets sent early wait.

The render phase then sets RENDERING, walks every tile in raster order (row by
row from tile (0, 0)), renders it and writes it to the framebuffer. When the
last tile's writeback has all its write responses, the frame ends with
``INT_STATUS.FRAME_DONE`` (see Registers for the clock at which BUSY and
RENDERING clear). A frame always ends with frame-done, whatever errors it
met.

When the parameter buffer runs short during binning, the block declares an
overflow at a triangle boundary (see Reserve and overflow), sets
``INT_STATUS.OVERFLOW``, counts the render in ``CNT_PARTIAL`` and renders
every tile from the lists so far with a raw save of color and depth to the
save area (a partial render). It then clears the tile table, frees the pool
and resumes binning with the triangle at which it stopped. Only the final render
writes the framebuffer, and with ZSTORE the depth. The framebuffer contents
equal those of a frame rendered in one pass. ``STATUS.RENDERING`` is set
during partial renders as well.

Every render reads the whole tile table of its pass, but it need not visit
every tile. A visited tile is reloaded when the render reloads, rendered from
its list, and then saved or written back. A skipped tile gets no chunk or
record read, no reload and no save. Visits are in raster order, and the
renders of a frame visit tiles as follows:

=======================  ==========================  ======  ===========
render                   tiles visited               reload  end of tile
=======================  ==========================  ======  ===========
only render of a frame   every tile                  no      writeback
first partial render     every tile                  no      save
later partial render     tile (0, 0), the last tile  yes     save
                         and every tile whose list
                         is not empty
final render after a     every tile                  yes     writeback
                         partial render
=======================  ==========================  ======  ===========

A tile's list is empty in a pass when its tile-table entry has the valid bit
clear or was read with an error response. Skipping such a tile is safe
because its save area already holds its contents: the first partial render
saved every tile, and every later save of it was made by a visit. Tile (0, 0)
and the last tile in raster order are visited even when empty, so a later
partial render whose triangles reach no tile still visits those two and ends
as usual.

For example, take a 1x frame of 4 by 2 tiles (indices 0 to 7) that is
rendered in three passes, where the second pass has triangles only in tiles 1
and 2. The first partial render saves tiles 0 to 7. The second reloads and
saves tiles 0, 1, 2 and 7, in that order, and touches no save area of tiles 3
to 6. The final render reloads tiles 0 to 7 and writes each to the
framebuffer.

The frame-start check requires ``PB_SIZE`` to hold the tile table, the
reserve of 200 granules and 6 more granules, and the buffer to end at or
below 2**32 (``PB_BASE + PB_SIZE <= 2**32``). A frame that fails the check
sets ``ERROR.POOL_SMALL``, ``ERROR.PB_RANGE`` or both, and ends at once with
frame-done, without accepting a packet or writing memory. For example,
``PB_BASE`` 0xFFC00000 with ``PB_SIZE`` 0x00400000 passes, and the first list
chunk of a pass is then written at 0xFFFFFFC0. The same size at 0xFFC00040
fails with ``PB_RANGE`` because the block would wrap to address 0.

Packets
-------

Every beat of the stream is one 256-bit packet. Bits 3:0 give the type:

====  ==============  =======================================
type  name            contents
====  ==============  =======================================
1     DRAW_STATE      state for the following triangles
2     TRIANGLE        one triangle
3     END_FRAME       closes binning; other bits ignored
====  ==============  =======================================

Any other type is dropped and sets ``ERROR.PACKET``.

Triangle packet:

=========  ==========================================================
bits       field
=========  ==========================================================
3:0        type (2)
4          facing: 1 front-facing, 0 back-facing
7:5        reserved, ignored
39:8       attribute handle
63:40      vertex 0 x, unsigned 16.8
87:64      vertex 0 y, unsigned 16.8
111:88     vertex 0 depth, unsigned 24-bit
183:112    vertex 1 (x, y, depth as for vertex 0)
255:184    vertex 2
=========  ==========================================================

A triangle with any coordinate at or above 8192.0 is dropped and sets
``ERROR.COORD``. A triangle that arrives before the frame's first DRAW_STATE
packet is dropped and sets ``ERROR.PACKET`` only, whatever its coordinates.
Setup culls a triangle with zero area, one that faces the way the draw's cull
mode removes, and one whose bounding box lies wholly off the target. Dropped
and culled triangles count in ``CNT_CULLED``. Every TRIANGLE packet counts in
``CNT_TRI_IN``, whether it is binned, culled or dropped.

Draw-state packet (bits not listed are reserved and ignored):

=========  ==========================================================
bits       field
=========  ==========================================================
4          depth test enable
5          depth write enable
8:6        depth function
9          stencil test enable
10         early depth allowed
12:11      cull mode (0 none, 1 back, 2 front)
13         blend enable
17:14      color write mask, bit 14 R to bit 17 A
53:18      front stencil face
89:54      back stencil face
93:90      RGB source factor
97:94      RGB destination factor
100:98     RGB operation
104:101    alpha source factor
108:105    alpha destination factor
111:109    alpha operation
151:112    constant color, 10-bit R at 121:112, G, B, A at 151:142
=========  ==========================================================

A stencil face holds, from its bit 0: function (3 bits), stencil-fail
operation (3), depth-fail operation (3), depth-pass operation (3), reference
(8), read mask (8) and write mask (8). The facing bit of the triangle selects
the front or back face.

Cull mode 3 culls nothing, as mode 0. In D16 mode the stored depth is 16
bits, the clear depth is ``CLEAR_DEPTH[23:8]``, there is no stencil (the
stencil test always passes and stencil operations change nothing), and a
sample's depth is compared as ``z >> 8``.

Functions (depth and stencil): 0 NEVER, 1 LESS, 2 EQUAL, 3 LEQUAL, 4 GREATER,
5 NOTEQUAL, 6 GEQUAL, 7 ALWAYS. A depth test passes when the sample's depth
compares true against the stored depth. A stencil test passes when
``ref & rmask`` compares true against ``stored & rmask``.

Stencil operations: 0 KEEP, 1 ZERO, 2 REPLACE, 3 INCR_SAT, 4 DECR_SAT,
5 INVERT, 6 INCR_WRAP, 7 DECR_WRAP. The stored value becomes
``(stored & ~wmask) | (op_result & wmask)``.

Blend factors: 0 ZERO, 1 ONE, 2 SRC_COLOR, 3 INV_SRC_COLOR, 4 DST_COLOR,
5 INV_DST_COLOR, 6 SRC_ALPHA, 7 INV_SRC_ALPHA, 8 DST_ALPHA, 9 INV_DST_ALPHA,
10 CONST_COLOR, 11 INV_CONST_COLOR, 12 CONST_ALPHA, 13 INV_CONST_ALPHA,
14 SRC_ALPHA_SAT. Blend operations: 0 ADD, 1 SUB, 2 REV_SUB, 3 MIN, 4 MAX.
Other codes behave as ZERO and ADD.

Per-sample operations
---------------------

For every covered sample of a triangle, in submission order:

1. With stencil enabled, the stencil test runs. On failure the stencil-fail
   operation is applied and the sample ends.
2. With depth test enabled, the depth test runs. On failure the depth-fail
   operation is applied (with stencil enabled) and the sample ends. With
   depth test disabled the test passes and depth is never written.
3. The depth-pass operation is applied (with stencil enabled), and the
   sample's depth is written when depth write is enabled.
4. Unless the shader discarded the pixel, the color is blended into the
   color buffer.

When the draw allows early depth, steps 1 to 3 may run before shading, and
a discarded pixel keeps its depth and stencil updates. This holds for every
quad of such a draw, including quads that the block runs after shading
because an older quad at the same position is still pending. When the draw does
not allow early depth, steps 1 to 3 run after shading and a discarded pixel
makes no depth, stencil or color change. Software allows early depth only for
draws whose shader does not discard. Either way the result equals a serial
execution of the steps in submission order.

Quads
-----

The rasterizer works on 2x2 quads aligned to even pixel coordinates. Pixel
``p`` of a quad at ``(x, y)`` is ``(x + (p & 1), y + (p >> 1))``. At 1x,
``sh_req_mask`` bit ``p`` is set when pixel ``p``'s sample is covered (and
passed an early test); bits 15:4 are zero. At 4x, bit ``4*p + s`` stands for
sample ``s`` of pixel ``p``. Only quads with at least one bit set are sent.

A return carries one color per pixel: pixel ``p``, channel ``c`` (0 R, 1 G,
2 B, 3 A) is ``sh_ret_color[40*p + 10*c +: 10]``, 10-bit unorm. A set
``sh_ret_discard`` bit removes that pixel. At most 64 quads are at the shaders
at once, one per tag; a tag is reused only after its return. Returns are
accepted on every clock outside reset, in any order. A return whose late flag
differs from its request's sets ``ERROR.LATE_FLAG``; the request's flag is
used.

Parameter buffer
----------------

The parameter buffer starts at ``PB_BASE`` and holds ``PB_SIZE`` bytes. Tiles
are 32x32 pixels at 1x and 16x16 at 4x. With ``TX`` tiles per row and ``TY``
rows, tile ``(tx, ty)`` has index ``ty*TX + tx``.

The tile table sits at the base: one 8-byte entry per tile, in index order,
rounded up to a multiple of 64 bytes. The rest is the pool of 64-byte
granules. Granule ``g`` is at ``PB_BASE + table_bytes + 64*g``, and there are
``G = min((PB_SIZE - table_bytes) / 64, 2**24 - 1)`` granules. Granule
numbers are 24 bits wide, so the bytes of a larger buffer past granule
``G - 1`` are never read or written, and no error is raised. For example, a
``PB_SIZE`` of 0xB000_0000 with a 256-byte table would hold 46,137,340
granules, so ``G`` is 16,777,215 and the block never touches the bytes from
``PB_BASE + 0x4000_00C0`` on. Primitive records take granules upward from 0,
so record ``k`` is the ``k``-th triangle binned in the pass. A triangle that
setup keeps is binned (a record and a ``CNT_BINNED`` count) even when the
overlap test passes for no tile.
List chunks and draw-state records take granules downward from ``G - 1``,
one at a time in binning order. A tile's entries are held on chip while its
run of records is open, so its first chunk is taken only when that first run
closes: at the next append to the tile that does not extend the run, or when
the block writes the tile's tail state back (to make room for another tile,
or at the end of binning). A further chunk is taken when an entry no longer
fits the tail chunk. A draw state's record is taken at the first append in
the pass of a triangle that uses it, so one clock can take a record and a
chunk, in either order. Every granule taken from the top therefore holds a
chunk or a draw-state record that a list of the pass names. For example, when
the first triangle of a pass touches only tile 0 and the second only tile 1,
both under one draw state, the draw-state record is granule ``G - 1``. Both
runs stay open until the end of binning writes them out, tile 0 first, so
tile 0's head chunk is granule ``G - 2`` and tile 1's is ``G - 3``.

Tile-table entry (little-endian 64-bit, word 0 at the lower address):

==========  =================================================
bits        field
==========  =================================================
23:0        head chunk granule
31          valid (the list is not empty)
55:32       tail chunk granule
59:56       entries used in the tail chunk, 1 to 15
==========  =================================================

A chunk holds fifteen 32-bit entries in words 0 to 14 and a link in word 15
(bits 23:0 next granule, bit 31 valid). Only the tail chunk is partly filled.

List entry:

==========  =================================================
bits        field
==========  =================================================
31:30       0 primitive run, 1 draw state; 2 and 3 are invalid
29:24       run length minus one (run only)
23:0        first record granule (run), or draw-state granule
==========  =================================================

A run covers records ``first`` to ``first + length - 1``. A draw-state entry
names the state of every following primitive of the list.

A draw-state record holds the 256-bit DRAW_STATE packet verbatim, type and
reserved bits included, in its first 32 bytes; the other 32 bytes are not
written.

Primitive record (512 bits, bit 0 at the lowest address):

==========  ==========================================================
bits        field
==========  ==========================================================
44:0        E0 at the anchor, signed
89:45       E1 at the anchor
134:90      E2 at the anchor
156:135     A0, signed
178:157     B0
200:179     A1
222:201     B1
244:223     A2
266:245     B2
309:267     ZA, signed, 18 fraction bits, low 43 bits
352:310     Gx, signed, 18 fraction bits, low 43 bits
395:353     Gy
402:396     zero
414:403     xmin (clamped pixel bounding box)
426:415     ymin
438:427     xmax
450:439     ymax
482:451     attribute handle
483         facing
511:484     zero
==========  ==========================================================

List contents
^^^^^^^^^^^^^

A tile's list holds, in submission order, every binned triangle that passes
the tile overlap test of the Arithmetic document for that tile. A draw-state
entry precedes the first primitive of the list and every primitive whose draw
state differs from the previous primitive's in the list. The encoding is
otherwise free: the block may split a run, repeat a draw-state entry or name
equal states by different records. Verification therefore compares the
decoded list, the sequence of (record, draw-state contents) pairs, against the
reference, and compares every record bit for bit.

List walk
^^^^^^^^^

A render reads each list from its tile-table entry and checks every granule
that it reads from memory against the allocations of the pass. Below, ``T`` is
the lowest granule taken from the top in the pass (``G`` when none), so the
pass took ``G - T`` granules from the top, chunks and draw-state records
together.

The walk starts at the head chunk. A chunk whose granule equals the entry's
tail granule is the last one: its first ``used`` entries are read and the list
ends. Any other chunk has its 15 entries read, and then its link decides:

1. A link whose valid bit is clear, or that names a granule outside ``T`` to
   ``G - 1``, sets ``ERROR.POINTER``, and the list ends.
2. Otherwise, when this chunk was the ``(G - T)``-th of the list, the link is
   not followed. ``ERROR.CHAIN`` is set and the list ends.
3. Otherwise the walk goes on at the named chunk.

A list therefore uses at most ``G - T`` chunks, repeats included. A list that
the block wrote never reaches the bound, because its chunks are distinct
granules and its tail ends it first, so only a corrupted link does. For
example, in a pass that took 7 granules from the top, a tile whose head chunk
(not its tail) links back to itself is rendered from the 15 entries of that
chunk 7 times over, and its other chunks are never read.

Reserve and overflow
^^^^^^^^^^^^^^^^^^^^

The list unit keeps the free count ``F`` of the pass, the ``G`` granules less
the records and the granules taken from the top. A triangle whose bounding box
holds ``n`` tiles has the worst case ``W = n + 2`` (a record, a chunk per tile
and a draw-state record). The block admits it at its ``REC`` item only when
``F >= 200 + W``. The reserve of 200 granules covers the work admitted before
and still in flight, which can take at most 193 granules: a chunk for each of
the 64 queued appends and the one being applied, and a chunk to close the
open run of each tile held in the tail cache. The cache has 64 lines of two
tiles each, so up to 128 runs are open. The rest covers the admission flags,
which are registered and so one clock behind ``F``, while up to 2 granules a
clock are taken (a chunk, and a record or a draw-state record). The pool
therefore never runs dry, and an overflow is never caused by an allocation.

When a triangle is not admitted, none of its items is taken. The work in
flight completes, every list is written back, every write response arrives,
and the partial render runs. The next pass starts with a cleared tile table
and an empty pool, and the first triangle of every draw-state slot writes that
state's record again. Binning then takes the triangle that waited.

A triangle is large when ``W > G - 200``, so that it would not fit even an
empty pool. It is admitted when ``F >= 203`` (a record, a draw state and one
chunk), and each of its ``APPEND`` items is then taken only while
``F >= 202``. An overflow can thus stop it between two tiles. The next pass
writes its record again (``CNT_BINNED`` counts it once more) and appends it to
the remaining tiles in raster order. A large triangle can reach more tiles in
a pass than ``F`` suggests, because its appends open runs and their head
chunks are taken later, out of the reserve.

For example, take a screen-wide triangle as the first of a frame on a 1x
target with ``G = 206``, the smallest pool that passes the frame-start check.
On a 128-tile target it is large (``W = 130 > 6``) and is admitted at
``F = 206``. Its record and draw-state record leave ``F = 204``. Each of its
128 appends opens a run in the tail cache, whose 64 lines hold all 128
tiles, so no chunk is taken until the end of binning. The whole triangle is
binned in one pass, and the 128 head chunks then come out of the reserve. On
a 512-tile target the first 128 tiles go the same way, but later appends
evict lines whose runs close and take their head chunks, so ``F`` falls
below 202 after some more tiles. A pass then reaches at most
``206 - 202 - 1 + 193 = 196`` tiles (the large-triangle bound of the
Verification document, Checks), so the triangle is spread over at least
three passes, and each tile gets it in exactly one of them.

For every tile, the lists of all passes of a frame joined in pass order equal
the list of a frame binned in one pass, with records compared by content.

Save area
^^^^^^^^^

Partial renders save each tile raw, color then depth, at ``SAVE_BASE +
8192*tile_index``: 4 KiB of color words then 4 KiB of depth words, in the
tile buffer's word order (see Tile buffer).

The save area of a tile is written in every partial render that visits the
tile and read in every reloading render that visits it (see Frame sequence).
The first partial render of a frame writes the save area of every tile and
reads none. A later partial render reads and then writes the save area of
each tile it visits, exactly 8 KiB each way, and neither reads nor writes the
save area of a tile it skips. The final render after a partial render reads
the save area of every tile. With ZSTORE it then writes the depth half of
every tile's save area, whether or not the frame had a partial render. The
order of save-area accesses between different tiles is free. Within one tile,
every word is read by the reload before it is written by the save of the
same render.

Tile buffer
-----------

A tile buffer holds 1,024 samples of 32 bits as 256 words of four samples. At
1x, word ``16*qy + qx`` holds the quad at ``(2*qx, 2*qy)`` inside the tile,
lane ``p`` for pixel ``p``. At 4x, word ``64*s + 8*qy + qx`` holds sample
``s`` of that quad. A word is stored as 16 bytes, lane 0 first. Color lanes
use the layouts of the Arithmetic document, depth lanes hold depth in bits
23:0 and stencil in bits 31:24 (D24S8) or depth in bits 15:0 (D16). Bits
31:16 of an RGB565 color lane and of a D16 depth lane are undefined in the
save area and ignored by the reload.

Writeback
---------

At the end of a final render each tile is written to the framebuffer at
``FB_BASE + y*FB_PITCH + x*bpp`` for pixel ``(x, y)``, with ``bpp`` 4 for
RGBA8 and RGB10A2 and 2 for RGB565. Pixels outside the target are not
written. At 4x the four samples of a pixel are resolved first. With
``CONTROL.ZSTORE`` set when the frame started, the final render also saves
the depth words of every tile to the save area.

Memory interface
----------------

The block is one AXI4 master with 128-bit data and 32-bit addresses. Every
burst is INCR with ``size`` 16 bytes and at most 16 beats, and never crosses a
4 KiB boundary. ``awcache`` and ``arcache`` are 0011, ``awprot`` and
``arprot`` 000. There is no exclusive access and no write interleaving.

====  =========================================================
ID    client
====  =========================================================
0     list unit: tile-table clear and writeback, chunks, records,
      draw-state records, tail-cache fills
1     walker: tile-table entries and chunks
2     walker: primitive and draw-state records
3     tile unit: writeback, save and reload
====  =========================================================

Responses on one ID return in order. The block accepts responses on different
IDs in any interleaving.

Ordering rules
^^^^^^^^^^^^^^

The block never has a read and a write outstanding to the same address unless
the write's response has arrived, so AXI's lack of order between the read and
write channels never matters. A phase change (binning to render, render to
binning, render to frame-done) waits for every outstanding write response.
Within a phase, two writes to the same address are issued in program order on
one ID and the later one wins.

Errors
------

==========  ========  ============================================================
ERROR bit   name      cause and effect
==========  ========  ============================================================
0           AXI\_     an error response on a read, with the effect given below
            READ      for each kind of read.
1           AXI\_     an error response on a write. The data may be lost; the
            WRITE     frame goes on.
2           PACKET    unknown packet type, or a triangle before any draw state;
                      the packet is dropped.
3           COORD     a coordinate at or above 8192.0; the triangle is dropped.
4           POINTER   a granule read from memory lies outside the pass's
                      allocations. A run that names records past the pass's
                      records loses those records and the list goes on, and a
                      head chunk, link (see List walk) or draw-state granule
                      outside the allocations ends the list there.
5           CHAIN     a list that reaches its ``(G - T)``-th chunk, and that
                      chunk is not its tail (see List walk); the list ends
                      after that chunk.
6           REG\_     a register write that would change a running frame; the
            BUSY      write is ignored.
7           STRAY     a shader return whose tag is not in flight; it is dropped.
8           LATE\_    a shader return whose late flag differs from its request.
            FLAG
9           POOL\_    the pool cannot hold the table, the reserve and 6
            SMALL     granules.
10          ENTRY     an invalid list entry type; the list ends.
11          PB\_      the parameter buffer runs past 2**32 at frame start.
            RANGE
==========  ========  ============================================================

An AXI response is an error when ``resp[1]`` is set (SLVERR or DECERR). An
error response on a read has this effect:

=================  ============================================================
read               effect
=================  ============================================================
tile-table entry   every tile in that beat gets an empty list
list chunk         an error on any beat of a chunk read ends the list before
                   that chunk's entries
primitive record   the primitive is dropped
draw-state record  the state is dropped, so the primitives after it are drawn
                   with the state before it in the list, or with an undefined
                   state when it is the list's first draw-state entry
reload             those words are left at the clear value
tail-cache fill    the lists of both tiles in that beat are treated as empty
=================  ============================================================

Each error bit is set by the cause and cleared by writing one. No error stops
a frame, and frame-done always follows.
