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
           under one static schedule, edge and depth planes, reciprocal
           and residual, dividers for steep planes, cull, early tail-cache
           probe
tn_bin     tile range of the bounding box, overlap test per tile at one
           tile per clock, hierarchical stepping over large triangles
tn_list    tile-table clear, record and chunk allocation, 64-line tail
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
so write data is never interleaved. Each ID may have up to 128 read bursts
and 128 write bursts outstanding, which covers one burst a clock at
100 cycles of memory latency. Clients keep ``r_ready`` and ``b_ready`` high
unless they say otherwise below.

Every address port ends in a request register inside tn_axi, so its ready
comes straight from a flop and no grant goes back to a client in the clock
of its request. From the first clock edge after reset the ready is high
while the port's register is empty. A request that arrives then goes to the
arbiter in the same clock, and it is kept in the register only when another
port wins or the channel's output register still waits on AXI. The ready is
then low until the arbiter has taken the kept request. For example, when the
walker's two ports and tn_tile ask in one clock, one burst is granted and the
other two wait in their registers, while the walker can present its next
burst on the winning port in the next clock. Each address channel has one
output register, and every AXI output comes from a flop.

The readies of tn_axi reset low and rise at the first clock edge after reset,
which is also the first edge at which a client can ask, so no ready needs a
gate on the reset.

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
triangle. tn_list writes a slot's draw-state record the first time a
triangle of that slot is appended after the slot was loaded or after a pool
reset, and keeps the slot's granule until then.

tn_list names a slot on ``ls_slot_sel`` one clock before it needs the slot's
contents. tn_setup decodes the index into one-hot select flops and drives
``su_slot_state`` through a single AND-OR level behind them, so the state
reaches tn_list's write data almost straight from flops. tn_list keeps at most one draw-state write in flight. The index is the
slot of that write, or the slot it would pick next when none is in flight. A
second slot's write is picked after the first one's last beat, and other
bursts use the write channel in the meantime.

``su_probe_*`` carries early probes: the tile indices of up to four tiles of
the bounding box, in raster order, as soon as setup knows the box. A probe is
a hint and is never held. ``ls_probe_ready`` is high throughout a pass,
because tn_list registers every probe and drops the ones that find no free
port itself.

tn_bin to tn_list (``bn_lst_*``) carries, per triangle, one ``REC`` item
(record, slot, and in ``bn_lst_ntiles`` the number of tiles of the bounding
box), then one ``APPEND`` item per overlapped tile in raster order
(``bn_lst_tile``), then one ``TRI_END`` item. ``EOF`` closes binning. tn_list
gives every ``REC`` the next record index, even when no ``APPEND`` follows.

tn_bin keeps its own copy of the sample mode and the number of tiles per row,
loaded while it holds no triangle. The register block thus drives one flop per
bit, and the copy cannot change while a triangle is being binned.

tn_list admits each triangle at its ``REC`` against the reserve, as the
Interface specification states under Reserve and overflow. It keeps a second
count, the room, equal to the free count less 202 (the reserve and the two
granules of ``W`` beyond the tile count), and registers three flags from it
every clock: room of at least the triangle's tile count for a normal
``REC``, room of at least one for a large ``REC``, and room of at least zero
for each ``APPEND`` of a large triangle. The flags are one clock old when
used, which is safe because the pool shrinks by at most two granules a clock
(a chunk, and a record or a draw-state record) and the reserve has 5 to
spare. The reserve is one constant, ``TN_POOL_RESERVE`` in ``tn_defs.vh``,
which tn_list and the frame-start check in tn_axi_seq both use. The tile
count travels with the ``REC`` through tn_list's skid buffer. Whether a triangle is large is decided
from ``bn_lst_ntiles`` at tn_bin's FIFO head, which tn_bin sets before the
``REC`` gets there and holds until it is taken.

When a flag fails, tn_list stops deciding items and probes, runs the same
flush as for ``EOF`` and pulses ``ls_overflow`` instead of ``ls_bin_done``.
The waiting item stays in tn_list's decision register through the partial
render, and up to two later items wait in the skid buffer.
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

Setup unit
----------

tn_setup_core runs every triangle through six windows of 12 slots. A small
triangle enters at a window boundary and moves one phase per window, so six
triangles overlap and one leaves every 12 clocks. The three multiplier lanes,
every capture and every bank shift are fixed by the slot alone. A large
triangle runs alone at four clocks per slot, which leaves room for its extra
limbs. The record leaves in slot 2 of the last window and waits there only
when tn_bin is not ready.

A gradient whose first estimate exceeds 2**30 (a steep plane or a sliver) is
too long for the lane path and goes to a divider. Each gradient has two
dividers that take turns by window. A division starts in the first clock of
its triangle's third window and must be done when the quotient is taken in
slot 10 (x) or 11 (y) of the fourth window, because the schedule does not
wait for it.

The divider (``tn_setup_div``) runs radix-2 SRT steps on a carry-save
remainder, four chained steps per clock, so no step carries a borrow across
the remainder. Each step picks its digit from -1, 0 or +1 with a four-bit
add of the top bits of sum and carry. The divisor is shifted up to bit 49,
and the numerator is placed so that the remainder starts below it with every
bit of ``n`` already inside. The quotient of ``n * 2**24 / a`` has
``bitlen(n) + 25 - bitlen(a)`` bits, which is at most 63 for a small
triangle (``|N| < 2**39``), and leading zero digits round the step count up
to a multiple of four. The digits are converted on the fly into the quotient
and the quotient less one, and the sign of the last remainder, resolved in
two halves over two clocks, picks the floor. The worst small sliver thus
takes 16 clocks of steps and two of sign, and its quotient is ready in slot 7
of the fourth window. The rounding of the Arithmetic document is then one
add, ``(q + 1) / 2`` on the low 49 bits of the floor.

We compared this with a third pair of two-bit-per-clock dividers in the
rotation. Such a pair can start a y division no earlier than slot 8 of the
second window, which leaves about 27 clocks for up to 32, so it cannot hold
the 12-clock window for every small triangle.

List unit
---------

tn_list moves one item per clock through three registers: a two-entry skid
buffer, the decision register D and the apply stage of the tail cache.
``ls_bn_ready`` is the skid buffer's not-full flag, gated by pass flops and,
for a ``REC``, by a free record buffer, so the binner's FIFO pop never waits
on the tag compare. The ``REC`` copies its record into one of the two record
buffers as it enters, because tn_bin may load the next triangle's record as
soon as the ``REC`` is taken. The record gets its granule when it is admitted
in D. A large triangle's ``TRI_END`` is taken only when the skid buffer and D
are empty. Taking it lets tn_bin drop the record that it holds for a resume,
and an overflow at one of the triangle's ``APPEND`` items still waiting in
tn_list would then write the next triangle's record instead.

A tail-cache line holds the tails of two tiles, an even tile and its odd
neighbour in index order, whose table entries make up one 16-byte beat of the
tile table. A small triangle over a 2x2 group of tiles thus needs two lines
when the group starts at an even index and three or four otherwise. When the
tile count is odd, the last line uses only its even half, and the odd half
reads and writes the table's padding.

The tail-cache lookup takes two clocks. The skid head's tile pair is compared
with the 64 tags, and the match vector is registered as the item moves into D.
One clock later D chooses a direct append, a queued append, a miss or a
stall from that match and the current line states. A miss decided in the
compare clock writes a tag that the compare did not see, so the registered
match drops every line whose tag is written in that clock and sets it where
the written pair is the item's own. The same correction runs every clock
while an item waits in D. For example, a probe for tile 7 misses and takes
line 3 for tiles 6 and 7 while ``APPEND`` 6 is being compared. In the next
clock the append finds line 3 in its match and queues behind the fill instead
of taking a second line. Probes wait in a four-entry FIFO, are compared at its head and
decided in their own register (p2), which holds a probe that finds no free
port and keeps its match current in the same way. A probe that finds the
FIFO full is dropped. The bound checker compares both registered matches
with a fresh compare against the tags in every clock (``a_lookup_current``,
``a_probe_current``) and covers the corrected cases (``c_lookup_bypass``,
``c_lookup_bypass_held``, ``c_probe_bypass``).

An append to a line that is filling, or that already has queued appends,
waits in the pending queue, and so does every append that misses. The queue
holds appends only, each with its line and the half of the line it goes to. A ``TRI_END`` marks its triangle's last queued append,
and that append's replay releases the draw-state slot. A queued append takes
its draw-state granule from the slot table at replay, which is safe because
the slot cannot be reloaded before the release.

The queue (``u_queue``) holds 64 entries of 34 bits (end flag, odd-tile bit,
line, record granule and slot) in one 64x64 register file behind
``tn_ram_1r1w``. Every push is written to the RAM, but the head and the entry
behind it are also kept in flops, so the head is there without latency and
appears in the clock after its push, as it did from a flop array. A pop
loads the head from the second entry, and a RAM read in the same clock brings
the third entry up as the new second one. A push that will be the head or
the second entry in the next clock is loaded into those flops directly,
because its RAM read would arrive a clock late. The mark of a ``TRI_END`` is
a masked write of the end flag to the last entry pushed. When that entry is
already the head or the second entry, we set a flag beside it instead. For
example, with three entries queued, a replay and a mark in the same clock
read the marked entry from the RAM as the mark writes it, so the read
returns the old flag and the flag beside the second entry keeps the mark.
The bound checker ``tn_list_queue_sva`` compares the head and its end flag
with a model queue in every clock.

The queue fills every word of the RAM, so its pointers wrap at 63 and its
level, like each line's count of queued appends (``ls_pend_count``), is 7
bits wide to hold 64. With 64 entries queued the write pointer points at the
head's own word. That is harmless, because no push is taken while the queue
is full and the head and the second entry are read from flops anyway. A mark
then writes the word before the head while a pop reads the third entry, so
the two never meet. A line's count must not wrap to zero, or the line would
look idle, a later append to it could go straight into the cache ahead of
the queued ones, and the line could be chosen as a victim. The scene
``list_queue_full_line`` queues 64 appends on one line while its fill waits
behind the tile-table clear.

Tags, states and the lookup sit in flops. The line contents (for each tile
the run, chunk position and draw state, 112 bits, so 224 bits a line) sit in
a 64-word register-file RAM behind ``tn_ram_1r1w``, read in the clock an
operation is chosen and written by the apply stage one clock later. A read
of a line written in the same clock takes the written value from a bypass
register. The RAM has one write port, so ``ls_r_ready`` is low in a clock
where an append writes its line and a fill's read data waits one clock. That
holds only the read channel, never the decision register.

The read port takes one operation a clock, and the item in D has it first.
A replay from the pending queue takes the port only in a clock where D does
not use it, so D never waits for the queue. A hit append that finds the port
taken goes to the queue instead of waiting, and only a miss waits for the
port, for at most one clock (the second clock of an eviction). A probe's
miss comes last and yields to every replay that is ready, which keeps the
probe's decision off the path of the replay choice.

An append that opens a run keeps the run and, when the draw state changed,
the draw-state entry in the line. Both entries are written when the run
closes (at the next append that does not extend it, or when the line is
evicted), so most closes leave as one burst of two words.

An eviction never extends a run, so it builds its table entry with placement
logic of its own and does not wait for the append's run check. That check
compares the record with first + length as a sum-addressed compare, without a
carry chain.

A miss takes a line that is neither filling nor has queued appends, writes
the evicted pair's beat back and reads the new pair's beat. Empty lines go
first, then lines not used since the last sweep. The victim is chosen one
clock ahead, away from the line offered in that clock, and is checked once
more when a miss takes it, so the choice over 64 lines is off the miss
decision path.

An eviction (a miss or a flush) closes the even tile's open run in its first
clock and, when the odd tile has changed since the fill, the odd tile's run
in a second clock. Each clock thus sends at most three chunk words and takes
at most one chunk, as an append does. A flop per line records whether the
odd tile has changed, so the choice of operation knows one clock ahead that
an eviction needs its second clock, and chooses nothing in that clock
(``lt_port_busy``). The beat is written back with both entries when either
tile has changed since its fill, the unchanged one as it was filled. The evicted pair stays in a list of 32 tags
until its write response arrives, and a fill of a pair in that list waits at
the head of the fill queue. This is the wait rule of the tail-cache protocol
model, since AXI does not order a read behind a write to the same address.
It applies to both tiles of the beat: a miss on the even tile must wait for
a write-back that only the odd tile's appends made. A fill with an error
response gives both tiles an empty list.

The combine buffer's word queue holds 16 words. An operation is chosen only
while it holds at most 7, because up to nine words can still arrive behind
that check: the second clock of an eviction already chosen and both clocks
of the next one.

=====================  =======  ======================================
storage                entries  held until
=====================  =======  ======================================
skid buffer            2        moved into D
probe FIFO and p2      4 + 1    decided or dropped
tail-cache lines       64       evicted (two tiles each)
pending appends        64       replayed into a ready line
fills                  40       read data returns
write-back tags        32       write response
write-back data        8        last beat written
write bursts           128      write response
record buffers         2        last beat written
combine words          16       moved into an entry
combine entries        4        last beat written
=====================  =======  ======================================

The work in flight that the reserve of the Interface specification covers
is at most 193 granules: a chunk for each of the 64 pending appends and the
one being applied, and one to close each open run, of which a line holds
two. The admission flags are one clock old and the pool shrinks by at most
two granules a clock, so 195 granules must fit the reserve of 200. A
deeper queue or more lines must come with a larger reserve.

Fills stay at 40 in flight (``MAX_FILLS``). The fill request FIFO
(``u_fill_req``, 21 bits) and the tag FIFO of reads in flight
(``u_fill_track``, 6 bits) in tn_list_mem are 40 deep and take every push
without a room check, so a 41st fill would be dropped. Its line would then
stay filling for ever, and a lost tag would steer a table beat into the
wrong line. The bound checker asserts that both FIFOs have room at every
push (``a_fill_req_room``, ``a_fill_track_room``). More fills would need
deeper tracking FIFOs, about 650 flops for 64 (24 more entries of 27
bits), and we have not built them. With the queue at 64, a scattered stream
now waits mostly on this fill limit instead of on the queue.

Render path
-----------

``ax_render_start`` pulses once per render, with ``ax_render_mode`` bit 0 set
for a partial render (raw save) and bit 1 set when tiles reload from the save
area. tn_walk then sends, for every tile it visits in raster order,
``TILE_BEGIN`` (tile descriptor in ``wk_rs_data[35:0]``), the tile's draw
states and primitives in list order (``STATE`` with the 256-bit state in the
low bits, ``PRIM`` with the 512-bit record), and ``TILE_END`` with the same
descriptor. Empty tiles get the two markers, because they still have to be
cleared and written. The exception is a later partial render (both mode bits
set). There an empty tile other than tile (0, 0) and the last tile gets no
marker at all, because its save area already holds its contents, and nothing
downstream ever hears of it.

The walker reads the tile table ahead in bursts of four beats (eight tiles)
into an eight-beat flop queue, so two bursts are in flight at once. A
scanner takes one tile a clock from that queue and drops the tiles to skip.
It holds each visited tile back until it has found the next visited one, so
that the tile's descriptor can name it, and then passes the tile to a
two-entry queue. The fetcher behind it takes the visited tiles, reads chunks
into two chunk slots, follows a link as soon as the chunk's last beat brings
it, and reads the next visited tile's first chunk while the current tile is
still being decoded. A run of empty tiles costs the scanner one clock a tile
once its entries are on chip, so it is normally passed while the current tile
is still rendering.

Records of a run are fetched in bursts of up to four into a ring of 60 whole
512-bit records (``REC_SLOTS``). The ring lives in four 64x128 lane RAMs, one
per beat, each written with its own enable and no mask, so a buffered record
leaves in one read. The top four rows of the same RAMs hold the four lines of
the draw-state cache in lanes 0 and 1. Draw states are therefore fetched in
order with the records on the same port and have no flop copy. The ring is not
a power of two because of those rows, so its pointers carry a slot index and a
wrap bit. We gave the ring every row the RAMs have left, because at 100-cycle
memory latency the records in flight are what limit the rate on very small
triangles.

The RAM read register is the output stage for records and states. When
tn_rast takes the item on show, the next record or state is read in the same
clock, so items leave at one per clock. A marker waits in a small register of
its own, and while it is on show the RAM can read the next item. A flag says
which of the two held items is older. On ``wk_rs_data`` the bits a marker or a
state does not use are zero. ``rs_wk_ready`` enters each of these decisions at
its last gate, and from there it reaches only the RAM read enables, the marker
register and the read-side control flops. Note that ``wk_rs_data`` comes
from the RAM outputs through a select that drives all 512 bits, so it settles
later than a flop output would. It takes about 340 ps after the clock in
``make synth SYNTH_TOP=tn_walk``, and the SDC budgets it to settle by 0.24 of
the period (400 ps) because tn_rast's start stage also passes it through
logic before its flops.

At a render start tn_walk copies what it needs from the registers and the list
unit (parameter-buffer base and size, tile counts, render mode,
``ls_rec_count`` and ``ls_top_granule``) into its own registers. It works out
the pass geometry from the copies in the next three clocks and then starts the
front end, so no register-block net reaches the walk logic.

The tile descriptor (``TN_TD_*``) holds the tile position, ``LAST`` for the
last tile of the render, ``RELOAD``, ``SAVE``, ``EMPTY`` and the position of
the next tile the walker visits (the tile itself when ``LAST`` is set). A
token needs only the low 20 bits (``TN_TD_TOKEN_W``). A TILE item therefore
carries the full descriptor of the new tile and the short one of the ended
tile. tn_rast_issue keeps the new tile's next position in the position
fields of its wait queue, and sends it to tn_order in ``rs_od_mask``, where it
stays in the mask field of the queue entry until release.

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

Depth values and gradients are held in ``TN_ZP_W`` (43) bits from the start
stage to ``rs_od_zq``, and every partial sum wraps, as the Depth plane section
of the Arithmetic document allows. Carries past bit 42 are dropped, and the
final clamp only looks at bit 42, because a covered sample's plane value lies
below 2**42. The resolving adds keep their split into a low and a high half
for timing, with 29 low bits for the quad plane value and 22 for the sample
depths (tn_rast_quad and tn_order_zcalc).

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

Inside, the coverage stage has three register stages ahead of its queue. The
first forms each lane's edge values at the pixel-0 sample from the segment's
start values and the slot's edge coefficients, the second steps them to the
four pixels and applies the box, and the third holds the result for the
queue. The coefficients are read from the slot table as the candidates enter,
with the block walk's registered slot number, and travel with them through
both stages. This keeps the eight-way select of 66-bit slot words out of the
first stage's adder. It is safe because a slot is only reloaded after its end
item has left the issue stage, and ``a_cover_coef`` checks that the slot
still holds the captured coefficients while a candidate is in the first stage.

The primitive's last candidates carry the flag that frees its slot. When
their result is empty, the flag moves to the newest queue entry of the same
primitive if that entry is not leaving in the same clock, and otherwise it
goes on as an item of its own that only frees the slot.

tn_rast to tn_order (``rs_od_*``) carries three kinds (``rs_od_kind`` 2 is
not used):

- ``QUAD``: position, sample mask, handle, facing, late flag, draw-state index
  and, for late quads, the gradient name, the gradients ``rs_od_gx`` and
  ``rs_od_gy``, and ``rs_od_zq``, the plane value ``P`` at the quad's
  top-left pixel corner (X = 256x, Y = 256y). The depth of sample ``s`` of
  pixel ``p`` is then recomputed from ``zq``, ``Gx`` and ``Gy`` with adders
  only.
- ``STATE``: loads ``rs_od_state`` into entry ``rs_od_state_idx`` of the
  order unit's draw-state table, ahead of the first quad that uses it. Bits
  255:152 are zero.
- ``TILE``: the end of the tile whose quads came before it, with its
  descriptor in ``rs_od_tile`` and ``rs_od_x`` and ``rs_od_y`` at zero. It
  becomes an entry that is ready at allocation. tn_rast sends it when it
  begins the next tile, so the item can say whether the depth handover has
  been made. With ``rs_od_late`` set the handover is still pending and
  ``rs_od_handle[19:0]`` holds the next tile's descriptor (see Depth port).
  The ``TILE`` of a ``LAST`` tile is sent at its ``TILE_END`` and is never
  late.

``od_state_free[i]`` is high when no queue entry refers to table entry
``i``. tn_rast sends a ``STATE`` as soon as the walker delivers it, ahead of
any item waiting at its output, possibly while older quads are still on their
way to tn_order. It therefore picks an entry that is free in tn_order and
named by no draw state still in flight inside tn_rast.

Gradients cost no clock of their own. tn_rast gives every late primitive a
gradient name (``rs_od_grad_idx``, 0 to 7) that differs from the previous late
primitive's, picked at its first late quad among the names that
``od_grad_free`` offers, and every late quad of the primitive carries the name
and the gradients. ``od_grad_free`` has every bit high except the name of the
last late primitive that tn_order has taken. When a late quad's name differs
from that one, tn_order takes an idle entry of its own 16-entry gradient table
for it and loads the quad's gradients there. Every later quad of the name gets
the same entry. An entry is idle when no queued quad holds it and it does not
belong to the current name. For example, a late primitive named 3 whose first
quad finds entries 0 to 4 held gets entry 5, and its remaining quads hold
entry 5 as well. A quad that arrives after all earlier quads of its name have
left still finds the name current, so it never reloads an entry.

The issue stage decides per quad, at its first covered sample index, whether
its depth and stencil test runs early. The decision and the block names are
described under Scoreboard and Depth port. tn_rast keeps a copy of tn_tile's
owner register one clock old, compared with the tile it is working on, and
clears the comparison in the clock a tile begins. The copy can only make a
quad late, because a block turns pending only when the owner changes, and
that happens after tn_rast has decided every quad of the old owner.

``od_rs_ready`` is a flop. tn_order sets it when a quad could be taken in the
next clock, that is when a queue entry, a tag and a place in its two-entry
shader request buffer will be free after this clock's allocation, release,
return and request, and at least two gradient entries are idle (a new name
can take one in this clock). Every kind waits for that room, although only
``QUAD`` and ``TILE`` use it, so that the ready never depends on
``rs_od_kind``. A ``STATE`` writes its table entry in the clock it is taken.

Scoreboard
^^^^^^^^^^

tn_order counts pending late quads per quad position in the tile (1x:
``16*qy + qx``, 4x: ``8*qy + qx``). When tn_rast decides that a quad runs
late, it registers the decision and pulses ``rs_sb_inc`` with the position in
the next clock, before the quad waits for a tag. tn_order counts it at once
and takes the count off one clock after the quad's late depth answer arrives
or the quad is dropped.

The question is asked one clock ahead. tn_rast_quad shows the position of its
output quad on ``rs_sb_query_pos``, and tn_order registers whether that
position is busy, counting the increment on ``rs_sb_inc`` in that clock. The
answer arrives on ``od_sb_busy`` in the clock after the quad enters the
look-ahead buffer, whether the quad is then at the head or waits behind
another. Each buffer entry keeps its answer in a flag, and every clock tn_rast
ORs into the head's answer the late decision it made in the clock before,
which the answer cannot hold yet. The entry behind the head never needs this,
because a decision pops the head and leaves that entry empty. The answer is not asked again while a quad waits, so a count
that drops meanwhile only keeps the quad late.

For example, a late quad at position 17 is decided in clock 10, and the next
quad at 17 reaches the head in clock 11. Its answer was registered in clock 10
without the new count, but the decision of clock 10 makes it late. A quad at
17 that reaches the head in clock 12 finds the count in its answer.

``od_sb_any`` is registered. It is high while any count is held or an
increment is on ``rs_sb_inc``, so it rises two clocks after a late decision,
and tn_rast covers the clock between with its own decision. It falls about
two clocks after the last count.

A quad runs early only when all of these hold:

- its draw allows early depth;
- the quad's scoreboard answer is low, so no older late quad is pending at
  its position;
- tn_tile's published owner is the quad's own tile;
- every block the quad touches is ready. At 1x that is one block, at 4x the
  four blocks that hold its four sample indices.

Every other quad runs late. A pending handover also holds a count. When
tn_rast begins a tile while ``od_sb_any`` is high or its own late decision of
the clock before is not yet counted, it counts position 0 in the same way as a
late decision and sends the ``TILE`` item late. tn_tile pulses
``tl_hand_done`` when a handover from tn_order takes effect, in the clock the
owner register changes, and the position-0 count is removed in that clock.
The scoreboard therefore only empties once every handover has been made.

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

Each port has a one-entry holding register, and its ready is high exactly
when that register is empty, so neither ready depends on a request. A request
that cannot enter the pipeline at once waits there. Requests enter in the
order the two ports took them. Of two taken in the same clock, tn_order's goes
first unless tn_rast's is a ``TILE``. A waiting request holds back every
later one from either port, with one exception. A tn_order ``TEST`` whose
block is pending waits in its holding register, and a tn_rast ``TEST`` of
another word may enter ahead of it. This is safe because an early test is
never at the position of a pending late quad.

A ``TILE`` request carries the descriptor of the next tile. Depth ownership
passes to that tile when the request leaves the pipeline: the old tile's
words are saved when it is a partial render or depth store, and every word is
then cleared or reloaded. The buffer is handed over in sixteen blocks of
16 words (an 8x8-pixel block of the tile, at 4x of one sample index), and a
block stays pending until it has been saved and refilled (see Tile unit).
tn_rast tests only blocks that are ready, so only tn_order's late tests can
meet a pending block, and they wait until their own word has been saved and
its bank of the block refilled. A tn_rast test that met one
would wait in stage 1 as well, and the checker bound into the top level
(``a_rast_never_pending``) fails if that ever happens. A
``TILE`` request gets no response. One for the tile that already owns the
buffer changes nothing, and one for a new tile waits while the previous save
or reload is busy. ``TEST`` responses come four clocks after the request
enters the pipeline, which is the clock it is taken unless it waits. In D16
mode the requester sends ``z >> 8`` in bits 15:0 of each lane depth, and
tn_tile compares and stores those 16 bits.

tn_tile publishes the owner in one register, and tn_rast names the blocks it
needs first:

====================  ======  ==============================================
signal                width   meaning
====================  ======  ==============================================
``tl_own_valid``      1       a tile owns the depth buffer in this render
``tl_own_tile``       16      its position (``TN_TD_TX``, ``TN_TD_TY``)
``tl_own_ready``      16      blocks that hold the owner's data, one bit each
``tl_hand_done``      1       a handover sent by tn_order has taken effect
``rs_zn_valid``       1       a block name, held until ``tl_zn_ready``
``rs_zn_block``       4       the block
``rs_zn_tile``        16      the tile the name is for
====================  ======  ==============================================

The owner and the ready mask change in the same clock. At a handover the
mask becomes zero, or all ones when nothing is saved or reloaded. After a
save or reload every bit is set together, one clock after the last block has
been saved and refilled, so tn_rast runs the whole new tile late until then.
When the save waited 96 clocks or more for a writeback, or the handover
passed such a hold on in a reloading render, the mask also waits for
``od_sb_any`` to be low (see Tile unit for these rules). The mask is cleared
again when the last tile's depth is stored.

tn_rast names each pending block that a late quad of its current tile needs,
once per tile. While an earlier name still waits for ``tl_zn_ready``, no
new name is made, and the next late quad on that block makes it again.
tn_tile keeps eight names in order. A name for a tile that does not own the buffer yet waits at the head
until its handover, and one for the previous owner is dropped.

The first ``TILE`` of a render is not taken until tn_tile can hand the buffer
over. Until then tn_tile reads the request's descriptor from the port, so a
reloading render can load the tile's color first.

Who hands depth over depends on the scoreboard when tn_rast begins the next
tile:

- With ``od_sb_any`` low, tn_rast sends ``TILE`` on ``rs_zt_*`` at once,
  behind its last ``TEST`` of the old tile, and sends the ``TILE`` item not
  late. Quads that do not test early wait until the port has taken that
  ``TILE``, so every depth request that tn_order later makes for them comes
  after it.
- With ``od_sb_any`` high, late quads of the old tile still have to test.
  tn_rast counts the handover at position 0, sends the ``TILE`` item late and
  runs every quad late from then on, so the rasterizer keeps working. tn_order
  sends ``TILE`` on ``od_zt_*`` with ``od_zt_tile = rs_od_handle[19:0]`` when
  the item reaches its depth requests, which is after every older late
  ``TEST`` and before every younger one. The position-0 count leaves when
  tn_tile pulses ``tl_hand_done``. From then on quads of the new tile can run
  early on ready blocks. Once ``od_sb_any`` falls, tn_rast sends the same
  ``TILE`` again on its own port, which changes nothing.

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

When a ``TILE`` entry reaches the head of the word buffer and every older
write has left the blend pipeline, the entry moves into a token register and
tn_order presents ``od_tok_*`` from it with the ended tile's descriptor. The
words behind it wait until the token is taken. A late entry sends its depth
handover first. tn_tile accepts the token when the spare color buffer has
finished its previous writeback or save and has been cleared or reloaded
for the next tile. In a reloading render that
color has usually been read while the ended tile still rasterized. The
buffers then swap: the ended tile's buffer is written back (or saved raw) and
tn_order's next color accesses go to the other buffer. When the token of the
``LAST`` tile has been written back and its write responses have arrived,
``tl_render_done`` pulses. Color accesses in the clock of the token handshake
still reach the ended tile's buffer; the swap takes effect from the next
clock.

tn_order takes ``tl_tok_ready`` into no logic, because ``tok_allow`` in
tn_tile already depends on ``od_tok_tile``. It registers the ready and the
presented valid, and in the clock after a handshake it drops
``od_tok_valid`` and lets the next word leave the head. A second token can
load in that clock too, so it is presented two clocks after the first was
taken, as with a ready held high. The token's word-buffer slot, its place in
the token FIFO and its queue entry are freed when it is presented, so during
a long wait one more word and one more quad can enter behind it.

Ordered release
^^^^^^^^^^^^^^^

Inside tn_order a taken ``QUAD`` gets a tag and the next queue entry in one
clock. Its request fields go to a 128-entry request RAM and its tag to the
shader request buffer. A return frees its tag at once, writes its colors to
the return RAM and its discard bits to a flop array, and marks the entry
ready. The head entry leaves when it is ready, at most one per clock, and the
table below follows it.

=======  ===============================================================
stage    work
=======  ===============================================================
r0       read the request RAM and the discard bits at the head index
r1       live samples from the mask and the discard bits, gradient read
r2       one word per sample index with live samples, into the word buffer,
         late words start the depth calculation
test     late words get their lane depths and go to the depth port in
         buffer order, a late ``TILE`` sends its handover
c0       the buffer head reads its tile word once its pass mask is back
c1       the quad's colors are read from the return RAM
c2       both reads return, older writes to the word are merged in
b1-b3    three blend stages, b3 writes the word
=======  ===============================================================

Words carry their queue index rather than their colors, so an entry stays
taken until its quad's last word has left the word buffer. The colors are
read two clocks after that. This is safe because a new quad in the entry must
first be taken, sent to the shaders and returned, so its colors reach the RAM
no earlier than four clocks after the entry was freed. The 128 entries
therefore count a quad from its allocation until its last word leaves the
word buffer.

The test pointer's word, lanes and flags are kept in flops that load the
next slot one clock ahead, both for a pointer that stays and for one that
moves, and the move is chosen last. A word that the splitter writes into
that slot in the same clock is taken from the splitter. The depth port's
valid is worked out the same way, so every field of ``od_zt_*`` except the
depths, the depth-and-stencil state and the next tile leaves tn_order from a
flop. Valid, kind and word need to, because tn_tile's pending-word check
uses them before its own flops. The same flops decide the pointer's move,
the drop of an empty late word and its scoreboard position.

The word buffer has 16 slots. A late word holds its slot from r2 until its
depth answer returns, about ten clocks at the top level, and an early word
holds one for about three, so late words enter at one per clock like early
ones. A slot keeps only what the test and the head need: the word address,
the lane, paint and pass masks, the queue index, the draw-state index and a
few flags. The lane depths leave the depth calculation three clocks after r2,
in the order of the late words, and wait in a five-entry FIFO until the test
pointer sends them. A late word enters the buffer only while its depth has a
place there, counting the depths still in the calculation, and five places
cover the clocks from r2 to the depth port. A tile end keeps its two tile
descriptors in an eight-entry FIFO, where the test pointer reads the next tile
of a handover and the head reads the ended tile for the token. It enters the
buffer only while that FIFO has a place. Eight places let a run of empty tiles
into the buffer, so the queue head does not wait behind tile ends that
tn_tile takes one by one. In ``make test`` the ``quad_rate`` scene sends 0.934
quads per clock and ``quad_rate_late``, the same scene with early depth off,
sends 0.922. The difference is the clocks in which tn_order holds its ready
low for want of two idle gradient entries.

A blending word waits at c0 while an older write to the same word is still in
c0 or c1, which gives the two-clock gap of consecutive blends on one word.

A late quad of a draw that allows early depth keeps its discarded pixels in
the live mask, so they are tested and keep their depth and stencil updates.
The discard bits travel with every word as paint lanes and only remove the
color write. For example, a late 1x quad of such a draw with pixels 1 and 3
discarded and all four covered sends one ``TEST`` with lanes ``1111``, and if
every lane passes it writes color to lanes 0 and 2 only. A wholly discarded
quad of that draw still tests and writes nothing. In a draw without early
depth, discarded pixels are removed before the test, and a quad left empty
releases its scoreboard count without a test.

The gradient table sits in a 1R1W RAM. It is read at r1 with the entry from
the request RAM, and the data stays on the RAM output while r2 splits the quad
into words. A load only goes to an idle entry and a read only to a held one,
so the two never meet on one entry.

The draw-state table is read one clock ahead of its use and registered. The
depth-and-stencil fields are read for the slot that the test pointer moves
to. When the splitter writes that slot in the same clock, the index is taken
from the splitter rather than from the slot. The blend fields are read at c1
for c2. A table load never needs a bypass, because tn_rast loads only entries
that no queued quad holds, and every read is for a held entry.

The blend works in the target format's precision, one channel at a time, on
four lanes. Because the rounded product of ``x`` and one is ``x``, MIN and MAX
multiply both operands by one and pick a term in the last stage with the
comparator that SUB and REV_SUB use, and a disabled blend adds the source
times one to the destination times zero. No raw operand is carried past the
multipliers. The alpha channel uses 8x8 multipliers, since its stored width
is at most eight bits.

tn_order keeps its own copies of ``cfg_msaa``, ``cfg_color_fmt`` and
``cfg_depth_fmt``. They are loaded in every clock in which the queue, r1, r2,
the word buffer and the color pipeline are empty, which includes the clocks
before a render's first quad.

Frame sequencer
---------------

tn_list registers ``cfg_pb_base`` and its pass geometry from ``cfg_pb_size``
and ``cfg_tile_count`` while no pass runs, and the admission limit from the
geometry one clock later, so ``ax_bin_start`` and ``ax_bin_resume`` must come
at least two clocks after reset and after a change of any of them. The
sequencer's pool check and the APB access that writes START already take
longer. START with a passing pool check pulses ``ax_bin_start``: tn_list clears the
tile table and resets its allocation, and tn_setup opens the packet stream
until it has taken ``EOF``. ``ls_bin_done`` starts the final render with
``ax_render_start``. ``tl_render_done`` ends the frame.

``ls_overflow`` sets ``INT_STATUS.OVERFLOW`` and starts a partial render with
``ax_render_mode`` bit 0 set. Its ``tl_render_done`` pulses ``ax_bin_resume``
and binning goes on. ``ax_render_mode`` bit 1 is set for every render after
the first of the frame, and the mode holds from ``ax_render_start`` until
the next one. Both bits set mark a later partial render, which is all the
walker needs to know to skip empty tiles. Only tn_list sees ``ax_bin_resume``. tn_setup must not see a
second ``ax_bin_start``, because the stream may already have taken ``EOF``.

A reloading render loads the color of its first tile, always tile (0, 0),
straight into the current buffer before the handover of that tile is accepted.
Two rules keep that load from being overwritten. tn_rast holds the quads of
that tile, including those without a depth test, until its ``TILE`` request
has been taken, and tn_tile holds a reloading render's token until a handover
has happened in that render, because the token of an empty first tile can
otherwise arrive first.

Tile unit
---------

tn_tile holds the two color buffers in ping-pong and the depth buffer with
its pipeline (``tn_tile_color``, ``tn_tile_depth``), writeback and raw color
save (``tn_tile_wb``), the order of the depth save and refill
(``tn_tile_pending``), and the save-area traffic and handover control
(``tn_tile_move``). Its configuration inputs are copied into flops in the
clock of ``ax_render_start`` and follow the register block between renders,
so a change during a render takes effect at the next one.

Depth handover
^^^^^^^^^^^^^^

At a handover we keep three sets of block bits: blocks still holding the old
tile's words (save), blocks waiting for reload data (fill, one bit per bank),
and blocks whose refill has not been asked for yet (fetch). The save engine
reads one block at a time, one word per clock on a bank the pipeline leaves
free, in offset order, and chooses the next block in the clock of its last
read. tn_tile_move issues four 4-beat write bursts per block. A block's
refill is asked for in the clock its save starts, and when nothing is saved
every block is due for refill at the handover. tn_tile_move takes at most one
block fetch every 16 clocks, which is the rate at which the read channel
returns blocks, so a fetch sent earlier would gain nothing. The spacing
matters when nothing is saved, because the names that tn_rast makes in the
meantime still choose the later blocks.

A test waits while its word is pending. A word is pending while its block is
still to be saved and the save has not read that word yet, or while its bank
of the block still waits for reload data. Once the save has read a word, the
old tile's value has left the buffer and the word's clear bit belongs to the
new tile, so a test of that word can go ahead while the rest of its block is
still being saved, and the save never reads the word again. For example, a
late 1x test of word 0x25 (block 1, offset 9) waits while the save of block
1 is at offsets 0 to 9 and enters the pipeline in the clock after the save
has read offset 9. It then reads the clear depth. The refill is tracked per
block and bank only, so in a reloading render the test also waits until its
half of the block has landed.

The owner's ready mask is all zeros from a handover that saves or reloads
until every block has been saved and refilled, and then becomes all ones in
one clock. tn_rast therefore runs every quad of the new tile late until the
handover is complete, even in blocks that are already done. We do this
because a late quad is tested at its release, about one shader latency after
it was issued, while an early quad is tested at once. A full tile keeps the
depth port busy at one test a clock. If the rasterizer moved from a ready
block into a pending one, the port would wait a shader latency for the first
late test, and that time is never made up. With every quad late, the tests
reach the port as one ordered stream that only waits where the save or the
refill is behind it. A handover with nothing to save or reload makes every
block ready at once.

When the save of a handover waits 96 clocks or more for a writeback (see
Write channel), the new tile's quads fill the ordered queue while none of
them can retire. At 1x, one quad a clock and a shader latency of 20 the
queue holds about 32 quads anyway, so after such a wait all 128 entries hold
late quads when the save ends. (At 4x a quad takes up to four clocks of the
depth port, so the queue holds fewer quads but about as many clocks of late
tests.) An early test and a late test each take one clock of the depth port,
and tn_order goes first. If the mask turned ready then, the rasterizer would
issue one quad every two clocks until those late quads had been tested. In
that case we keep the mask at zero after the last block is done for as long
as tn_order still has a late quad pending (``od_sb_any``), and it turns all
ones in the clock after ``od_sb_any`` is seen low. Usually that is the next
handover, so the tile runs late to its end at one test a clock.
``tn_tile_depth`` counts the clocks that ``save_held`` is high after a
handover (``save_wait_q``, seven bits) and stops at 96.

A held tile hands over once tn_order has tested its queue of late quads,
and tn_rast meanwhile fills the freed entries with the next tile's quads, so
at 1x the queue is still full at that handover. What the next tile does then
depends on the render:

- Where nothing is reloaded, the next tile's tests follow its save word by
  word, and it switches to early tests when the save is done, with the full
  queue, and pays for it at that change. In ``tile_change_zstore_short``
  that is 177 idle clocks. Keeping it late as well would delay its own
  handover by a queue of late quads, and with it the save and the writeback
  behind it on the write channel, which the next full tile after a short one
  pays for. A hold chosen by queue depth instead of the wait did exactly
  that and raised the change into such a tile from 323 to 437 idle clocks.
- In a reloading render every change already waits about a memory latency
  for the new tile's first block after the handover, and the next tile
  waits it with the queue full. Switching it to early tests after its
  reload would make it pay for the same queue a second time. A handover to a
  tile that reloads, made from either port while the mask is still held,
  therefore passes the hold on (``chain_hold_q``, set at the handover and
  cleared by ``ax_render_start``). The next tile then stays late until
  ``od_sb_any`` is seen low after its blocks are done, and passes the hold
  on in the same way. ``od_sb_any`` is seldom low there, because the late
  quads of the next tile or a pending handover keep it high, so once a
  reloading render holds a tile, it usually runs every later tile late to
  its end.

In the reloading renders of ``make test`` that is the better choice. In
``resumed_reload_runs`` the change into the full tile after a held one
costs 166 idle clocks with the hold passed on and 297 without. In
``reload_hold_runs``, whose later partial renders hold a full tile after a
short one and then run four full tiles, a short one and a full one, the
changes between the full tiles cost 167 each instead of 298, 175 and 171,
the change from the last of them into the short tile costs 140 instead of
64 or less, the change into the full tile after the short one stays at 446,
and the mean change of the render falls by about two clocks. The cost moves
into the change after the last full tile, because that tile hands over
behind its queue, but every reloading change already carries the memory
latency of its first block, so the queue costs it little more.

The threshold matters. A hold after a short wait would leave a tile late
whose queue was not full, and the next handover would then come from
tn_order behind all of that tile's late quads, which delays its save and
everything behind it on the write channel. In ``tile_change_zstore_medium``
the save after each tile of 486 quads waits only a few clocks, and a hold
there would raise the worst change from 43 to 86 idle clocks and slow the
later changes of the frame as well. A hold on every handover would carry a
full queue of late quads into every later tile in the same way. A reloading
render that has held a tile accepts that cost for the reason given above,
and a render that reloads nothing never passes the hold on.

A fetched block is read back in four 4-beat bursts, one per run of four
words, and the save reads the block's words in the same order. The save
areas of two tiles never overlap, so the refill need not wait for the save's
write responses, but a beat must not overwrite a word before the save has
read it. The read burst of a run is therefore issued only once the save has
read the last word of that run. Every beat then finds its word already read,
and tn_tile keeps ``tl_r_ready`` high as every client does. Read data never
waits on the write channel, which a memory may couple to its read data.

Each beat lands in its word through a three-entry queue per bank. A beat
waits in the queue while the pipeline writes its bank, and while a bank's
queue holds a beat no test of that bank enters the pipeline (a handover
waits for both queues to empty). Tests of the other bank go on, so the late
tests of the new tile are not stopped by every beat of a block that streams
in at one beat per clock.

The next block to save, or to fetch when nothing is saved, is chosen in this
order:

#. the block of a test waiting at the port or in stage 1;
#. the block at the head of the names from tn_rast, if it is for the owner;
#. the lowest pending block.

A name leaves the list once its block's refill has been asked for, or once
its save has started when nothing is reloaded.

Take the handover from tile (1, 0) to tile (2, 0) in ``tile_change_zstore``,
where every tile is four layers of two triangles with depth stored, the
shaders answer after 20 clocks and the memory after 100. tn_rast sends the
``TILE`` request right behind the last test of tile (1, 0), and the handover
takes effect in clock C. The save starts on block 0 in the same clock and
reads one word a clock. The first quads of tile (2, 0) reach the shaders
from C+3, all late, and their tests reach the port from C+32, when block 0
has been saved and the save is on block 1. From then on the port takes one
late test a clock, and a test waits only when it needs a word that the save
has not read yet. The save reads its last word 271 clocks after C, the mask
turns ready and the rasterizer goes back to early tests. The depth port has
nothing to do in the 32 clocks before the first test, and the rasterizer
pays for them when the mask turns ready. Its early tests then wait behind
the late tests still on their way, because tn_order goes first at the port,
and it stops issuing quads for about that long.

Depth blocks and color bursts share one AXI ID, so their data returns in the
order the reads were issued. Up to 16 reads (a depth block or a color burst
each) are tracked, and at most eight of them are color bursts. A handover
that comes while the next tile's color is being read therefore waits behind
at most 128 color beats, and the other eight entries cover the blocks in
flight. Eight bursts of 16 beats cover a round trip of about 116 clocks at a
mean memory latency of 100, so color still reads at about one beat per
clock. Four bursts would halve that, and in ``sparse_large_target`` (``make
test``), where light tiles wait for the next tile's color, the final render
took 234,228 clocks with four, 180,177 with eight and 172,495 without a
limit. Color reads also wait until every block of the owner has been asked
for, because a 16-beat color burst issued between two blocks delays the
second by 16 clocks. They do not wait for a save that is itself waiting for
the write channel (see below), since no block is fetched meanwhile.

In a reloading render the first block is ready for the release tests about
one memory latency and 20 clocks after the handover, or up to 128 clocks
later behind color reads, and the blocks follow each other every 16 clocks,
which is the rate at which the rasterizer needs them on a full tile. The
memory latency before the first block is not hidden, so such a tile change
costs more than one without a reload.

Write channel
^^^^^^^^^^^^^

The depth save of a handover and the writeback (or raw color save) of a
token share the write channel, and they take it in the order they begin. A
writeback job begins at its token and ends when its reader has read the
whole spare and its last burst address has been taken. The next token is
only accepted after that, so a writeback's claim on the channel never passes
to the next writeback. A handover normally comes before the old tile's
token, so its depth save goes first, and a writeback address waits while
that save has blocks or bursts left. A test waiting on a block then never
waits behind color beats. After a short tile, though, the next handover can
come while the previous tile's writeback is still running. Its save
addresses then wait until that writeback's last burst address has been
taken, and while they wait no block is fetched. Both jobs are needed before the tile after the
short one can run: its quads need the depth, and the token of the short
tile needs the writeback to have emptied the spare (in a reloading render,
also the next tile's color, which is read into that buffer). Letting the
save cut in would delay the token by a whole depth save, while the save only
waits for the rest of one writeback. Write data follows the address order
in every case.

In a render that saves depth, a tile change therefore costs more than 64
idle clocks when the tile before it is short. Every tile moves 256 depth
beats and, at 1x RGBA8 or in a partial render, 256 color beats on the write
channel. Take tiles A, B and C in walk order, with B short. No quad of C can
be tested before A's whole depth save has been read out, because B's
handover waits for it, and none can retire before B's token, which waits
until A's writeback has read the whole spare buffer. Both jobs begin at A's
handover and A's token, which come within a few clocks of each other, so
whatever their order, C's first quad retires about 506 clocks after A's
handover at the earliest. That is 512 beats, less the few that the second
job's output buffer still holds when its reads are done. In
``tile_change_zstore_short`` B's 136 quads go out in the 140 clocks after
A's handover and leave release about 25 clocks later, so release then waits
about 340 clocks for C.

Release, like the rasterizer, handles at most one quad a clock, so those
clocks are never made up. The ordered queue only decides where they show.
With 128 entries tn_rast stops after C's first 128 quads, and the change
into C costs at least 506 + 960 - 140 - 1,088, about 240 idle clocks. A
deeper queue would let tn_rast go on through C, but release would stay the
same distance behind, and the clocks would show at a later change, once the
queue is full. Over a long run of tiles, each full tile after a short one
therefore costs about 340 idle clocks in the changes after it, less the
queue's 128 entries once. ``tile_change_zstore_short`` measures 319 at the
change into C and 177 at the change after it. The tiles' quads do cover
their write traffic over such a run (1,536 beats in 2,312 quad clocks in
that scene), but A's depth, A's color and B's depth only leave the buffers
at the two handovers and at A's token, and C's first layer of quads needs
all three. A wider write path would lift the limit. So would a third color
buffer together with a job order that sends B's save ahead of A's
writeback, because C would then need only A's and B's depth. The area
rules out both. The hold
of the ready mask described under Depth handover brings the change into C
from about 450 idle clocks, where C switches to early tests with a full
queue of late quads, to 319.

Color reload
^^^^^^^^^^^^

The first tile of a reloading render, always (0, 0), loads into the current
buffer while its handover waits. After that, tn_tile_move reads the color of
the next tile the walker visits, named in the owner's descriptor, into the
spare buffer, and the token of the owner's tile waits until the spare holds
the next owner's color. The spare is still being read out by writeback, so
each color burst is issued only once writeback has read every word that the
burst writes. tn_tile_wb reports how many leading words, in word order, it
has read. For a raw save that is every word below its read index. At 1x
writeback reads each quad row twice, for its two pixel rows, so it reports
whole quad rows of 16 words once both are done. At 4x the sample indices
interleave, so it reports the finished quad rows of sample index 0 (eight
words each) and everything at the end. When the reader has finished, all 256
words count as read. For example, at 1x a burst for words 16 to 31 (quad row
1) is issued once the reader has moved on to pixel row 4. A beat is only
asked for after its word has been read, so it can never overwrite a word
that writeback still needs, whatever the memory latency.

In a reloading render the spare is not cleared at the end of its writeback.
Every word gets a reload beat before the next token can be taken, and a
clear at that point would wipe the beats that have already landed. A beat
with an error response sets its word's clear bit, so the word reads as the
clear color whatever the buffer held before. In the other renders the spare
is cleared when writeback has read it. ``ax_render_start`` clears both
buffers, which covers the buffers that the last tiles of a reloading render
leave behind.

A handover to a tile other than the named one reads that tile again, and the
beats of the abandoned read still land in the spare but are not counted. At
the top level the walker always hands over the tile it named, so this only
happens in the unit testbench. The next tile's save-area base is the owner's
plus 8 KiB when it is the raster successor. Any other tile's base takes eight
clocks of shift and add, which start as soon as the owner is known and so
finish long before the spare is free.

A render ends when every write response and every read beat has arrived,
and the last tile's depth store waits until its reload is complete.

RAMs and reset
--------------

Arrays over 4,096 bits sit behind ``tn_ram_1r1w`` (one write port, one read
port with a per-bit write mask, read data registered one clock after the read
enable and held while the enable is low, and a read of a word written in the
same clock returns the old data). Reset enters through
``tn_reset_sync``. RAM contents are not reset, and every control bit that
says whether RAM data is valid is. The 768 fast-clear bits of tn_tile are
the exception in form only. They have no asynchronous reset and are set
synchronously in every clock in which the unit's ``run_q`` is low, which is
every clock in reset and the first one after it. Every word therefore reads
as cleared from the first clock out of reset, as with a reset flop, and the
768 flops stay off the reset tree, whose end they could not reach in time
for recovery. A read in the first clock out of reset sees bits set in a
clock before it, so this needs one clock edge during reset. The reset
synchronizer gives it, because its first edge after ``rst_n`` rises still
holds the units in reset.

Storage over 1 Kbit
^^^^^^^^^^^^^^^^^^^

The table lists every array of 1 Kbit or more, sized from the RTL
parameters. A macro row is built by ``tn_ram_1r1w`` from the platform's
register files in columns of 64 bits and rows of 128 words (64 where the
depth is not a multiple of 128), so its macro count follows from its shape.

========  ==========================================  ===============  =====  ===================
unit      array                                       words x bits     Kbit   kind
========  ==========================================  ===============  =====  ===================
tn_setup  draw-state slots (``slot_mem``)             4 x 256          1.0    flops
tn_list   tail-cache lines (``u_tail.u_lines``)       64 x 224         14.0   4 macros, 64x64
tn_list   combine-buffer entries (``lc_e_data``)      4 x 512          2.0    flops
tn_list   record double buffer (``lm_rec_buf``)       2 x 512          1.0    flops
tn_list   pending appends (``u_queue.u_entries``)     64 x 34          2.1    1 macro, 64x64
tn_walk   record ring, one per lane (``u_records``)   4 x 64 x 128     32.0   8 macros, 64x64
tn_order  quad requests (``u_request_ram``)           128 x 75         9.4    2 macros, 128x64
tn_order  shader returns (``u_return_ram``)           128 x 160        20.0   3 macros, 128x64
tn_order  scoreboard counters (``u_sb``)              256 x 8          2.0    flops
tn_tile   depth banks (``u_depth``)                   2 x 128 x 128    32.0   4 macros, 128x64
tn_tile   color buffers (``u_color``)                 4 x 128 x 128    64.0   8 macros, 128x64
========  ==========================================  ===============  =====  ===================

tn_bin, tn_rast and tn_axi hold no array that large. The reciprocal seed
table of tn_setup (128 x 17) is a constant and becomes logic.

A register file costs about 0.06 um2 a bit in the 64x64 macro (234 um2) and
0.03 in the 128x64 one (281 um2), against about 0.4 for a flop with its
write enable and read multiplexer. The macros only come 64 or 128 words
deep, though, and four of the arrays kept in flops are 2 to 256 words deep.

- The draw-state slots are read a clock after tn_list names the slot, which
  a macro could also do. Behind the wrapper, though, the four words of 256
  bits would take four 64x64 macros (940 um2) for 1 Kbit, more than twice
  the area of the flops.
- The combine buffer is written one 32-bit word at a time and read in
  128-bit beats. Its four entries of 512 bits would take eight 64x64 macros
  (1,870 um2).
- The record double buffer has two entries, one filling while the other is
  read without latency by the list writer. It would take eight macros too.
- The scoreboard takes one increment and two decrements a clock, each a
  read-modify-write of a different counter, answers tn_rast's query for one
  position in the next clock, and ORs all 256 pending flags into ``any``. A
  RAM with one read and one write port can do none of this at rate.

The pending-append queue is a plain FIFO with one write and one read a
clock, so it sits in one 64x64 macro (234 um2) in place of about 2,180
flops, with its first two entries copied into about 70 flops (see List
unit). It uses all 64 words of the macro, so its depth cost pointer and
count bits and 24 granules of reserve, but no storage.
