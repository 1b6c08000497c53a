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
==============  ===========================================================

The testbench writes ``writes.hex``, one line per 16-byte beat that the block
wrote to memory (``ADDR DATA STROBE`` in hex, last value written), and
``result.txt`` with the final register values and the cycle counts. The
checker reads these, runs the reference model and reports every mismatch.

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
