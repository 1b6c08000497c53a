Microarchitecture
=================

The block is eight units under ``tn_top``, which holds only instances and
wires. Binning runs tn_setup, tn_bin and tn_list. Rendering runs tn_walk,
tn_rast, tn_order and tn_tile. tn_axi owns the registers, the frame sequencer
and the AXI master that every unit reaches through a client port. Shared
widths and field positions are in ``rtl/include/tn_defs.vh``, the register map
in ``rtl/include/tn_regs.vh``.

Signals are named after the unit that drives them (``su_`` setup, ``bn_`` bin,
``ls_`` list, ``wk_`` walk, ``rs_`` rast, ``od_`` order, ``tl_`` tile, ``ax_``
axi) followed by the receiving unit. Configuration outputs of tn_axi are
named ``cfg_`` and are stable while ``STATUS.BUSY`` is set. Every stream
between units is a valid/ready handshake: a transfer happens on a clock edge
where both are high, valid never depends on ready, and payload holds while
valid is high and ready low.

Units
-----

=========  ===============================================================
unit       job
=========  ===============================================================
tn_setup   packet decode, draw-state slots, three 18x18 multiplier lanes
           under one static schedule, edge and depth planes, reciprocal,
           cull, early tail-cache probe
tn_bin     tile range of the bounding box, overlap test per tile at one
           tile per clock, hierarchical stepping over large triangles
tn_list    tile-table clear, record and chunk allocation, 32-line tail
           cache, pending-append queue, run-length entries, write combining,
           overflow reserve
tn_walk    raster-order tile scheduler, table and chunk walk, record and
           draw-state prefetch, bounds checks
tn_rast    start values, block traversal, quad coverage, sample depth,
           early depth and stencil requests, early or late decision
tn_order   tag pool, 128-entry ordered queue, scoreboard, late depth, blend
tn_tile    color ping-pong, depth buffer, depth-port pipeline, writeback,
           save and reload
tn_axi     APB registers, frame sequencer, AXI4 master and client ports
=========  ===============================================================

Memory client ports
-------------------

Each client of the AXI master has a read port and, where it writes, a write
port, with the AXI names less ID, size and burst (``ar_addr``, ``ar_len``,
``r_data``, ``r_resp``, ``r_last``, ``aw_addr``, ``aw_len``, ``w_data``,
``w_strb``, ``w_last``, ``b_resp``). A client keeps to the burst rules itself
(at most 16 beats, no 4 KiB crossing, 16-byte aligned addresses). tn_axi
arbitrates the address channels round robin, tags each burst with the client's
ID and returns read data and write responses to the client in that client's
order. A client may present write data before its address is accepted; tn_axi
only passes the beats of a burst whose address it has granted, in grant order,
so write data is never interleaved. Clients keep ``r_ready`` and ``b_ready``
high unless they say otherwise below.

Binning path
------------

tn_setup to tn_bin (``su_bin_*``) carries kind ``TRI`` with the finished
512-bit primitive record and the draw-state slot of the triangle, or kind
``EOF``. Setup sends triangles in packet order and only surviving ones.

Draw states live in ``TN_NSLOT`` slots in tn_setup. A DRAW_STATE packet is
written to a slot whose reference count is zero and which is not the current
slot (setup stalls the stream when there is none), and ``su_slot_load`` pulses
with its index. Setup counts one reference per triangle sent to tn_bin, and
tn_list returns it with ``ls_slot_release`` when it has finished that
triangle. tn_list reads slot contents through ``ls_slot_sel`` and
``su_slot_state`` (combinational). tn_list writes a slot's draw-state record
the first time a triangle of that slot is appended after the slot was loaded
or after a pool reset, and keeps the slot's granule until then.

``su_probe_*`` carries early probes: the tile indices of up to four tiles of
the bounding box, in raster order, as soon as setup knows the box. A probe is
a hint; setup drops it when ``ls_probe_ready`` is low.

tn_bin to tn_list (``bn_lst_*``) carries, per triangle, one ``REC`` item
(record, slot, and in ``bn_lst_ntiles`` the number of tiles of the bounding
box), then one ``APPEND`` item per overlapped tile in raster order
(``bn_lst_tile``), then one ``TRI_END`` item. ``EOF`` closes binning. tn_list
gives every ``REC`` the next record index, even when no ``APPEND`` follows.

tn_list admits each triangle at its ``REC`` against the reserve, as the
Interface specification states under Reserve and overflow. It keeps a second
count, the room, equal to the free count less 98, and registers three flags
from it every clock: room of at least ``bn_lst_ntiles`` for a normal ``REC``,
room of at least one for a large ``REC``, and room of at least zero for each
``APPEND`` of a large triangle. The flags are one clock old when used, which is
safe because the pool shrinks by at most three granules a clock and the
reserve has 31 to spare. ``bn_lst_ntiles`` is set in tn_bin before the ``REC``
reaches the FIFO head and holds until it is taken, so it is valid for the flag.

When a flag fails, tn_list stops taking items and probes, runs the same flush
as for ``EOF`` and pulses ``ls_overflow`` instead of ``ls_bin_done``. The
waiting item stays at the head of tn_bin's FIFO through the partial render.
``ax_bin_resume`` then resets the pool, the tile-table clear, the tail cache
and the per-slot draw-state granules, as ``ax_bin_start`` does, but keeps the
stream and setup untouched. With a large triangle in mid-append, tn_list
first writes its record again from ``bn_lst_record``. For this, tn_list
drives ``ls_bn_keep`` with every ``REC``, high for a large triangle, and tn_bin
then holds that triangle's record (and stops taking the next one from setup)
until its ``TRI_END`` has been taken. We chose this over a record copy in
tn_list because it costs one flag, and large triangles cover many tiles, so
the lost overlap does not matter.

tn_list pulses ``ls_bin_done`` when, after ``EOF``, every list has been written
back and every write response has arrived. ``ls_rec_count`` (records in the
pass) and ``ls_top_granule`` (lowest granule taken from the top, ``G`` when
none) hold their values through the render that follows, for the walker's
bounds checks.

Render path
-----------

``ax_render_start`` pulses once per render, with ``ax_render_mode`` bit 0 set
for a partial render (raw save) and bit 1 set when tiles reload from the save
area. tn_walk then sends, for every tile in raster order, ``TILE_BEGIN`` (tile
descriptor in ``wk_rs_data[19:0]``), the tile's draw states and primitives in
list order (``STATE`` with the 256-bit state in the low bits, ``PRIM`` with
the 512-bit record), and ``TILE_END`` with the same descriptor. Empty tiles
get the two markers, because they still have to be cleared and written.

The walker runs a fetcher ahead of its decoder. The fetcher reads tile-table
entries and chunks into two chunk slots, follows a link as soon as the chunk's
last beat brings it, and reads the next tile's table entry and first chunk
while the current tile is still being decoded. Records of a run are fetched in
bursts into a 32-record buffer of whole 512-bit records (``REC_SLOTS``), built
as four 32x128 lane RAMs, one per beat, each written with its own enable and no
mask, so a buffered record leaves in one clock. Draw-state records are fetched in order with the records on the same
port. A render start in the first clocks after reset waits until the pass
geometry has settled.

The tile descriptor (``TN_TD_*``) holds the tile position, ``LAST`` for the
last tile of the render, ``RELOAD``, ``SAVE`` and ``EMPTY``.

Rasterizer
^^^^^^^^^^

tn_rast works in five stages, each in its own module:

================  ==============  =============================================
stage             module          work per clock
================  ==============  =============================================
start values      tn_rast_start   one walker item, or one Horner digit
block walk        tn_rast_block   one segment, two candidate quads
coverage          tn_rast_cover   two quads at 1x, two sample indices at 4x
depth             tn_rast_quad    one covered quad at 1x, one covered sample
                                  index at 4x
issue             tn_rast_issue   one item
================  ==============  =============================================

``rs_wk_ready`` comes straight from a flop. The start stage works on a walker
item in the clock it arrives. An item that cannot finish in that clock (a
primitive with more than one digit, an item behind a stalled stage, a draw
state that the issue stage cannot take yet) stays in the start stage, and the
ready flop is low until it has left. A primitive also needs one of eight
slots, which it takes at intake and frees when its last quad leaves the issue
stage, so ready is also low while every slot is busy. A slot holds the edge
coefficients, the depth gradients, the handle, the facing bit and the box
clipped to the tile, kept as pixel offsets within the tile (five bits per
coordinate).

Each primitive's edge and depth values are moved from its anchor to the first
segment of its box in the tile by a radix-4 Horner loop over the quad-column
and quad-row offsets, in carry-save form. The loop has two stages. The first
forms the current digits' multiples of the quad-column and quad-row steps and
adds four times the running sum. The second adds the anchor value and resolves
the low halves into the output register, and it only does so when that
register is empty, so the block walk's ready never reaches the loop. A record
whose box starts in the current tile takes its first step in the clock it
arrives, with the coefficients taken from the record rather than from the
slot, because the slot is written at that same edge. A primitive within four
quads of its anchor therefore needs one clock in the loop, and its first digit
is summed while the previous primitive's sum is being resolved. A record whose
box starts in an earlier tile waits one clock, which keeps the tile compare
off the step's data path.

``cfg_msaa`` and ``cfg_depth_fmt`` are copied into tn_rast when the walker's
``TILE_BEGIN`` of tile (0, 0) is taken, which is the first tile of every
render. tn_rast is empty at that point and the registers only change between
frames, so every stage uses the copy.

Traversal runs over segments of two quad rows by eight quads within the
primitive's box, starting at the box's first quad column, one segment per
clock. The walk takes the next primitive in the clock the last segment of the
current one leaves. A segment's conservative mask comes from the edge values
at each quad's sample box (the bounding box of its sample positions), and an
empty segment is dropped.

The coverage stage takes the candidates of a segment two at a time. At 1x
these are the two lowest quads of the mask, each tested at its four pixel
centres. At 4x one quad is tested twice, for sample indices 0 and 1 and then
for 2 and 3. A result with no covered sample is dropped, and a two-entry queue
hands the rest to the depth stage, one quad (at 4x one covered sample index)
per clock. An empty quad or an empty sample index therefore never takes a
depth-stage clock. Note that at 4x the coverage stage needs two clocks per
quad, so quads with one covered sample index each run at half the depth
stage's rate. For example, a 1x segment with the mask ``0x00f3`` (quads
0, 1, 4, 5, 6 and 7) leaves the block walk in three clocks as the pairs (0, 1),
(4, 5) and (6, 7). If quads 1 and 6 cover no sample, the depth stage sees
quads 0, 4, 5 and 7 in four clocks.

The primitive's last candidates carry the flag that frees its slot. When
their result is empty, the flag moves to the newest queue entry of the same
primitive if that entry is not leaving in the same clock, and otherwise it
goes on as an item of its own that only frees the slot.

tn_rast to tn_order (``rs_od_*``) carries four kinds:

- ``QUAD``: position, sample mask, handle, facing, late flag, draw-state index
  and, for late quads, the gradient index and ``rs_od_zq``, the plane value
  ``P`` at the quad's top-left pixel corner (X = 256x, Y = 256y). The depth of
  sample ``s`` of pixel ``p`` is then recomputed from ``zq``, ``Gx`` and
  ``Gy`` with adders only.
- ``STATE``: loads ``rs_od_state`` into entry ``rs_od_state_idx`` of the
  order unit's draw-state table, ahead of the first quad that uses it. Bits
  255:152 are zero.
- ``GRAD``: loads ``rs_od_gx`` and ``rs_od_gy`` into gradient entry
  ``rs_od_grad_idx`` ahead of the first late quad of a primitive.
- ``TILE``: the end of the tile whose quads came before it, with its
  descriptor in ``rs_od_tile`` and ``rs_od_x`` and ``rs_od_y`` at zero. It
  becomes an entry that is ready at allocation. tn_rast sends it when it
  begins the next tile, so the item can say whether the depth handover has
  been made. With ``rs_od_late`` set the handover is still pending and
  ``rs_od_handle[19:0]`` holds the next tile's descriptor (see Depth port).
  The ``TILE`` of a ``LAST`` tile is sent at its ``TILE_END`` and is never
  late.

``od_state_free[i]`` and ``od_grad_free[i]`` are high when no queue entry
refers to table entry ``i``. tn_rast sends a ``STATE`` as soon as the walker
delivers it, ahead of any item waiting at its output, possibly while older
quads are still on their way to tn_order.
It therefore picks an entry that is free in tn_order and named by no draw
state still in flight inside tn_rast. A ``GRAD`` entry is picked at the
output stage, other than the one in use, so every older quad has already been
accepted.

Scoreboard
^^^^^^^^^^

tn_order counts pending late quads per quad position in the tile (1x:
``16*qy + qx``, 4x: ``8*qy + qx``). tn_rast pulses ``rs_sb_inc`` with the
position when it decides that a quad runs late, before the quad waits for a
tag. tn_order decrements the count one clock after the quad's late depth
answer arrives or the quad is dropped. ``od_sb_busy`` answers
``rs_sb_query_pos`` combinationally and includes an increment not yet
counted. ``od_sb_any`` is registered: it is high while any count is held or an
increment is in flight, and falls about two clocks after the last count. A quad runs early only if its draw allows early depth,
``od_sb_busy`` is low for its position and no depth handover is pending.

A pending handover also holds a count. When tn_rast begins a tile while
``od_sb_any`` is high, it pulses ``rs_sb_inc`` with position 0 and sends the
``TILE`` item late. tn_order removes that count in the clock tn_tile accepts
the handover (see Depth port). The scoreboard therefore only empties once
every handover has reached tn_tile, and tn_rast waits for that before it runs
quads early again.

Depth port
^^^^^^^^^^

tn_tile has one depth read-modify-write pipeline with two requesters, tn_order
(``od_zt_*``) and tn_rast (``rs_zt_*``). tn_order wins when both are valid, so
a full tag pool always drains. A ``TEST`` request names a buffer word, the
lanes to test, four 24-bit lane depths (lane ``l`` at bits ``24*l +: 24``),
the depth-and-stencil slice of the draw state and the facing bit. The
pipeline reads the word, runs the per-sample operations of steps 1 to 3 of
the Interface specification for each enabled lane, writes the word and
returns the pass mask on ``tl_zr_*`` or ``tl_zo_*``, one response per
request, in request order, with no ready. A later request to the same word
sees the earlier one's write (forwarding), so a requester may stream
requests back to back.

A ``TILE`` request carries the descriptor of the next tile. Depth ownership
passes to that tile when the request leaves the pipeline: the old tile's
words are saved when it is a partial render or depth store, and every word is
then cleared or reloaded. Per-word pending bits let the new tile's accesses
go ahead and stall only on words not yet ready. A ``TILE`` request gets no
response. One for the tile that already owns the buffer changes nothing, and
one for a new tile waits while the previous save or reload is busy. A
``TILE`` from tn_rast that waits also holds off tn_order's requests, because
everything tn_order sends after it belongs to the new tile. ``TEST``
responses come four clocks after acceptance. In D16 mode the requester sends
``z >> 8`` in bits 15:0 of each lane depth, and tn_tile compares and stores
those 16 bits.

Who hands depth over depends on the scoreboard when tn_rast begins the next
tile:

- With ``od_sb_any`` low, tn_rast sends ``TILE`` on ``rs_zt_*`` at once,
  behind its last ``TEST`` of the old tile, and sends the ``TILE`` item not
  late.
- With ``od_sb_any`` high, late quads of the old tile still have to test.
  tn_rast counts the handover at position 0, sends the ``TILE`` item late and
  runs every quad late from then on, so the rasterizer keeps working. tn_order
  sends ``TILE`` on ``od_zt_*`` with ``od_zt_tile = rs_od_handle[19:0]`` when
  the item reaches its depth requests, which is after every older late
  ``TEST`` and before every younger one. It removes the position-0 count in
  the clock the request is accepted. Once ``od_sb_any`` falls, tn_rast sends
  the same ``TILE`` again on its own port, which changes nothing, and runs
  quads early again.

For example, say tile 5 ends with a late quad at position 17 still at the
shaders and tile 6 begins. tn_rast sends the ``TILE`` item late, naming tile
6, and position 0 now counts 1. If tile 6 has no quads and tile 7 begins
before the quad returns, a second late item follows, naming tile 7, and
position 0 counts 2. tn_order tests the quad at 17, hands depth to tile 6 and
then to tile 7, and each handover removes one count. Without the counts,
tn_rast would see an empty scoreboard as soon as the quad at 17 had tested
and send ``TILE`` for tile 7 itself, and tn_order's handover to tile 6 would
then move the buffer back.

Color port and tile token
^^^^^^^^^^^^^^^^^^^^^^^^^

The color port belongs to tn_order. A read (``od_ct_rd_*``) returns the
word's data on ``tl_ct_rd_*`` exactly two clocks later, with a cleared word
reading as the clear color. A write (``od_ct_wr_*``) stores the enabled lanes
of the word. Both are always accepted. A read in the same clock as a write to
the same word returns the old data; tn_order resolves its own hazards.

When a ``TILE`` entry is released and every older write has left the blend
pipeline, tn_order presents ``od_tok_*`` with the ended tile's descriptor.
A late entry sends its depth handover first, so in a reloading render the
next tile's reload has already started when tn_tile sees the token. tn_tile
accepts it when the spare color buffer has finished its previous
writeback or save and has been cleared or reloaded for the next tile. The
buffers then swap: the ended tile's buffer is written back (or saved raw) and
tn_order's next color accesses go to the other buffer. When the token of the
``LAST`` tile has been written back and its write responses have arrived,
``tl_render_done`` pulses. Color accesses in the clock of the token handshake
still reach the ended tile's buffer; the swap takes effect from the next
clock.

Frame sequencer
---------------

tn_list registers its pass geometry from ``cfg_pb_size`` and
``cfg_tile_count`` over two clocks, so ``ax_bin_start`` and ``ax_bin_resume``
must come at least two clocks after reset and after a change of either. The
sequencer's pool check and the APB access that writes START already take
longer. START with a passing pool check pulses ``ax_bin_start``: tn_list clears the
tile table and resets its allocation, and tn_setup opens the packet stream
until it has taken ``EOF``. ``ls_bin_done`` starts the final render with
``ax_render_start``. ``tl_render_done`` ends the frame.

``ls_overflow`` sets ``INT_STATUS.OVERFLOW`` and starts a partial render with
``ax_render_mode`` bit 0 set. Its ``tl_render_done`` pulses ``ax_bin_resume``
and binning goes on. ``ax_render_mode`` bit 1 is set for every render after
the first of the frame, and the mode holds from ``ax_render_start`` until
the next one. Only tn_list sees ``ax_bin_resume``. tn_setup must not see a
second ``ax_bin_start``, because the stream may already have taken ``EOF``.

A reloading render loads the color of its first tile, always tile (0, 0),
straight into the current buffer before the handover of that tile is accepted.
Two rules keep that load from being overwritten. tn_rast holds the quads of
that tile, including those without a depth test, until its ``TILE`` request
has been taken, and tn_tile holds a reloading render's token until a handover
has happened in that render, because the token of an empty first tile can
otherwise arrive first.

RAMs and reset
--------------

Arrays over 4,096 bits sit behind ``tn_ram_1r1w`` (one write port, one read
port with a per-bit write mask, read data registered one clock after the read
enable and held while the enable is low, and a read of a word written in the
same clock returns the old data). Reset enters through
``tn_reset_sync``. RAM contents are not reset; every control bit that says
whether RAM data is valid is.
