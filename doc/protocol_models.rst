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
it holds. Reads keep their order and writes keep theirs (one AXI ID), but
memory may serve a read before or after an older write to the same address
has landed, which is what AXI allows. The model checks that a cached tail
always holds every append made to its tile, that memory holds every append
once the cache is flushed, that no read data arrives for a line that is not
filling, and that no state is stuck (after a flush the model starts over, so a
state with no enabled rule is a real deadlock).

The model explores 5,294 states. It leaves out the pending-append queue's
capacity limit (appends wait in the line as a count), chunk allocation and
the contents of the entries.

With the rule removed that a miss waits for its tile's outstanding write
response, the model fails in eight steps: tile 0 misses and takes two appends,
is evicted, misses again, and the new fill is served before the write-back
lands, so both appends are lost. The specification therefore requires the
wait (or forwarding from the write buffer). The top-level test
``tail_refill_race`` repeats the trace with a memory model whose writes land
late while reads are served early.

Early and late depth across a tile change
-----------------------------------------

``depth_port.m`` models three quads at one quad position, each from tile 0 or
1 in submission order and each allowed or not to run early, over every such
configuration. The rasterizer decides early or late in order and sends its
early tests and its own depth handover through an in-order pipe. Quads wait
for one of two tags, the shaders return in any order, and release runs the
late tests in order with priority at the depth port. A tile token in the
ordered queue hands the depth buffer to the next tile unless the rasterizer
already did, which it may only do while no late quad is pending. The model
checks that every depth test runs in submission order, that only the tile
owning the buffer touches it, and that every quad is tested exactly once.

The model explores 1,539 states. It treats a depth test as one atomic step at
the port, which is what the pipeline's forwarding provides, and leaves out
color, stencil and sample masks.

Two decisions came out of the model. A late quad must be counted in the
scoreboard when it is decided, not when it takes a tag: with the count made at
allocation, the model fails in seven steps when a late quad waits for a tag
and a younger early quad at the same position tests first. And the
rasterizer's own handover must travel in its in-order pipe behind its last
early test of the old tile, while a handover left to the token is made at
release. The top-level test ``late_then_early_backpressure`` repeats the first
trace with the shader's request ready held low.
