Protocol models
===============

Two protocols in the block carry ordering rules that are easy to get wrong
and hard to reach in simulation, so each has a small Murphi model under
``dv/murphi/``. ``make model`` compiles them with rumur and runs them; each
finishes in well under a second. They are not part of CI.

Tail cache against the AXI channels
-----------------------------------

``tail_cache.m`` models the list unit's tail cache with two lines and two
tile pairs. A line holds the tails of both tiles of a pair, and fills and
write-backs move the pair's whole table beat, as in the block. Lines are
evicted while fills and write-backs of the same beat are still in flight, and
a pair can be missed again on either of its tiles. A table entry is reduced
to the number of appends it holds. A miss queues its fill read at once, and
reads leave the queue in order. Appends to either tile of a filling line wait
in the line. Reads keep their order and writes keep theirs (one AXI ID), but
memory may serve a read before or after an older write to the same address
has landed, which is what AXI allows. The model checks that a cached line
always holds every append made to both of its tiles, that memory holds every
append once the cache is flushed, that no read data arrives for a line that
is not filling, and that no state is stuck (after a flush the model starts
over, so a state with no enabled rule is a real deadlock).

The model explores 17,896 states in well under a second (``make model``).
It leaves out the pending-append queue's capacity limit (appends wait in the
line as a count), the two clocks in which an eviction closes the runs of its
two tiles (a write-back is one step), chunk allocation and the contents of
the entries.

With the rule removed that a fill read waits for its pair's outstanding
write response, the model fails in 14 steps. The odd tile of pair 0 misses,
its fill returns and it takes an append, and the line is evicted. The even
tile of the same pair then misses, and its read of the beat is served before
the write-back lands, so the odd tile's appends are lost although the even
tile was never written. The specification therefore requires the wait for
every tile of the beat, and tn_list holds such a fill at the head of its fill
queue until the write response has arrived. The top-level test
``tail_refill_race`` runs the single-tile form of this trace with a memory
model whose writes land late while reads are served early. The paired form
is left to the directed pair scenes.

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
