Protocol models
===============

Two protocols in the block carry ordering rules that are easy to get wrong
and hard to reach in simulation, so each has a small Murphi model under
``dv/murphi/``. ``make model`` compiles them with rumur and runs them; each
finishes in well under a second. They are not part of CI.

Tail cache against the AXI channels
-----------------------------------

``tail_cache.m`` models the list unit's tail cache with two lines and three
tiles, so lines are evicted while fills and write-backs of the same tile-table
entry are still in flight. A table entry is reduced to the number of appends
it holds. A miss queues its fill read at once, and reads leave the queue in
order. Reads keep their order and writes keep theirs (one AXI ID), but
memory may serve a read before or after an older write to the same address
has landed, which is what AXI allows. The model checks that a cached tail
always holds every append made to its tile, that memory holds every append
once the cache is flushed, that no read data arrives for a line that is not
filling, and that no state is stuck (after a flush the model starts over, so a
state with no enabled rule is a real deadlock).

The model explores 9,644 states. It leaves out the pending-append queue's
capacity limit (appends wait in the line as a count), chunk allocation and
the contents of the entries.

With the rule removed that a fill read waits for its tile's outstanding
write response, the model fails in 14 steps. Tile 1 misses with one append
and its fill returns, the line is evicted, tile 1 misses again, and the new
read is served before the write-back lands, so the first append is lost. The specification therefore requires the
wait, and tn_list holds such a fill at the head of its fill queue until the
write response has arrived. The top-level test ``tail_refill_race`` repeats
the trace with a memory model whose writes land late while reads are served
early.

Early and late depth across tile changes
----------------------------------------

``depth_port.m`` models three quads at one quad position, in submission
order, over every configuration of up to three tiles and of which quads may
run early. A tile can be empty, so two tile changes may sit between two
quads. The rasterizer begins tiles and decides early or late in order. Its
early tests and its own handovers leave in that order on its depth port,
while every quad and tile item also enters an in-order pipe towards the
ordered queue, where quads wait for one of two tags. The shaders return in
any order, and release runs the late tests and the pending handovers in
queue order. Release has priority at the depth port, except over a waiting
handover from the rasterizer.

The handover is modeled as built. When a tile begins with the scoreboard
empty, the rasterizer hands over at once and its tile item is not late.
Otherwise the item is late, carries the next tile and holds one scoreboard
count, every quad runs late, and release hands over when the item reaches
the port and drops the count. Once the scoreboard is empty the rasterizer
repeats the handover on its own port and runs quads early again. The model
checks that every depth test runs in submission order, that only the tile
owning the buffer touches it, that the buffer never goes back to an older
tile, that every pending handover holds a count and that every quad is
tested exactly once. A state with no enabled rule is a deadlock.

The model explores 8,461 states. It treats a depth test as one atomic step
at the port, which is what the pipeline's forwarding provides, and leaves out
color, stencil, sample masks, other positions and the save and reload
engines (a handover is one step).

Two switches in the model show why the rules are there. With
``INC_AT_DECISION`` false a late quad is counted when it takes a tag, and the
model fails in seven steps when a late quad waits for a tag and a younger
early quad at the same position tests first. The top-level test
``late_then_early_backpressure`` repeats that trace with the shader's
request ready held low. With ``HOLD_COUNT`` false a pending handover holds no
count, and the model fails in nine steps. A late quad of tile 0 is pending
when tile 1 begins, so tile 1's handover is left to release. The quad tests,
the scoreboard empties, tile 1 has no quads, and the rasterizer begins
tile 2 and hands the buffer to it at once. Release then hands it back to
tile 1. The top-level test ``handover_empty_tile`` repeats the trace, with
tiles that end on late quads followed by empty tiles, and the unit test of
tn_order sends every handover late (``handover_1x``).
