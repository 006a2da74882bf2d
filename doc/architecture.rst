Gongga-ATS architecture
=======================

Gongga-ATS is a store-and-forward switch with one shared cell buffer and one
in-order ingress pipeline. A frame is written into the buffer while it arrives.
When its last byte is in, a short record of it (where its cells are, its length,
its header and its timestamps) goes through lookup, filtering, policing and
shaping, and is then queued on every egress port it goes to. The frame data
itself never moves again until a transmit port reads it out. Everything runs on
one 320 MHz clock with one asynchronous active-low reset.

Block diagram
-------------

::

   MAC rx --> gg_rx[p] --EOF record--> merge --> gg_lkp --> filter/gate --> gg_frer --> meter --> gg_ats --> gg_qm
                 |                     (gg_psfp)              (gg_psfp)                  (gg_psfp)              |
                 | cells                                                                      | copies
                 v                                                                            v
               gg_bm  <----------------- discards, reads, frees -------------------- gg_txsel[p]
   (buffer, free list, links, counts)                                                        |
                 |                                                                           v
   MAC tx <---- gg_tx[p] <---------------------- descriptor ---------------------------------+

   gg_tb: local time, gPTP time, timestamp FIFOs      gg_csr: registers, tables, counters, irq

Units
-----

==========  ============  =============================================================
Unit        Instances     What it does
==========  ============  =============================================================
gg_rx       one per port  Parses the header, stamps arrival, packs 64-bit beats into
                          256-bit words, writes 128-byte cells, ends the frame with its
                          length and error state.
gg_psfp     one           Merges frame records in the order their last beats arrived,
                          issues the ordered sweep, and holds the stream filters,
                          stream gates and flow meters.
gg_lkp      one           Stream identification, FDB lookup and learning, aging, VLAN
                          membership.
gg_frer     one           802.1CB sequence recovery (elimination) and sequence
                          generation, recovery timers, latent error detection.
gg_ats      one           Eligibility time of every shaped frame, residence-time
                          discards, sweep clamps.
gg_bm       one           Cell banks, op scheduler, free list, cell links, read counts,
                          ingress admission, discard walker.
gg_qm       one           Descriptors, egress admission and replication, class queues,
                          shaped-queue heads and their minimum trees.
gg_txsel    one per port  Strict priority, credit-based shaper and time-aware gate,
                          judged at the frame's projected start.
gg_tx       one per port  Cell reads, 256-to-64-bit unpacking, VLAN and R-TAG edits,
                          egress timestamp.
gg_tb       one           Local time, gPTP-domain time, PTP timestamp FIFOs.
gg_csr      one           AXI4-Lite slave, staged table commits, 64-bit counters,
                          interrupt.
==========  ============  =============================================================

Shared pieces sit beside them: the package ``gg_pkg`` with every record that
crosses a unit boundary, the RAM wrappers, the reset synchronizer, a FIFO and a
round-robin arbiter. The gate control list engine ``gg_gcl`` also sits in the
common folder, but only the time-aware gate uses it. The stream gates have
their own engine in gg_psfp, with their lists in RAM.

Why the pipeline never stalls
-----------------------------

The eligibility rule needs the frame length, so shaping can only start once the
frame has fully arrived. We make every decision that depends on earlier frames
(learning, meters, ATS buckets, table commits) in one total order, the order in
which the frames' last beats were accepted, with same-cycle ends taken in
ascending port order. Table commits that change those decisions enter the same
order in the cycle they are written. Because the order depends only on what the
ports and the register bus see, the reference model can follow it exactly.

The merge issues at most one frame every two cycles, which is the lookup rate.
It fills the other cycles with commits and sweep ops. It only issues a frame
while it holds a credit for the input queue of gg_qm, so no stage between the
merge and gg_qm ever has to stall, and each unit can keep its state in a
read-modify-write loop without flow control.

The ATS loop
------------

gg_ats accepts one item per cycle. The instance and group RAMs are read and
the product of length and time per byte is formed early. A single update stage
then holds the whole loop: from the current bucket empty time and group time it
forms every candidate result with one carry-save sum and one adder, picks by
sign and writes back into its own registers. Two frames of the same instance in
adjacent cycles therefore go through at full rate, with older in-flight results
forwarded over the RAM read data.

Times are 40-bit nanoseconds with 16 fraction bits and wrap every 16.78 ms. To
keep every live time within half a wrap of now, the ordered sweep visits every
instance, group, meter and stream gate, and pulls state older than a fixed
horizon of 2^38 ns up to that horizon. The configuration bounds in the
specification make this clamp invisible to every result.

Frame replication and elimination
---------------------------------

A talker-side switch numbers each frame of a stream and sends copies over
disjoint paths, and a listener-side switch passes the first copy of each number
and drops the rest (IEEE 802.1CB). Replication is the multicast we already do,
so the new parts are the numbering, the elimination and the R-TAG. gg_rx parses
the tag and stores the frame as received. gg_frer sits in the ordered pipeline
between the stream gate and the meter, so the meter sees one frame per number
and is set for the compound stream's own contract, and a duplicate never uses
ATS bucket state. A frame that an earlier stage has already dropped passes
through gg_frer without touching its state, so it can never eliminate its good
twin.

The recovery state is a read-modify-write loop like the ATS loop: one read
stage, one update stage holding the loop, and forwarding from every item in
flight, so the two copies of one number that arrive on two ports in adjacent
frame slots are judged one after the other. The stream's FRER entry is read
while the filter and gate work on the frame, so recovery costs three cycles.
Timers count milliseconds from a tick that gg_tb derives from local time, so a
frame's decision depends only on its t_eof and the model reproduces it. The
ordered sweep resets functions whose timer ran out and runs the latent error
tests, late enough that no frame in flight sees a difference.

Frames of one stream must leave each port in arrival order, but the shaped queue
is chosen by ingress port. A recovery function therefore names a shaped queue
of its own for the frames it passes, and the descriptor keeps the real ingress
port for admission accounting. gg_tx inserts, rewrites or strips the R-TAG per
copy after the VLAN tag as edited, and only writes a tag when the frame has a
number.

Cut-through forwarding
----------------------

A long frame of an unshaped class does not need to wait for its last byte when
nothing on its way needs its length. Such a frame is forwarded while it is
still arriving, and the rest of it streams through the buffer behind the beats
that already left. Everything that needs the length or the end of the frame
(the eligibility rule, the meter, the maximum SDU checks, the stream gate,
FRER) keeps the store-and-forward path, so a frame that needs any of them is
simply not cut through and none of their rules change.

gg_rx sends an early record, the header item, once the first cell of a frame
on a cut-through network port is complete and the frame goes on. The header
item travels the ordered pipeline like a frame, but every stage only reads its
tables for it. gg_psfp decides there, once, whether the frame is cut through,
and keeps the decision per receive interface, so the frame's EOF record only
applies it and a commit in between changes nothing for that frame. gg_qm
queues the copies at the header item, counting each at the maximum frame
length, and corrects the count and completes the descriptor at the EOF record.
The head cell holds one extra reference until then, so its index and its
descriptor cannot be reused while the frame is still arriving.

Each receive unit publishes a frontier, the number of its frame's cells whose
write op has been granted, and a reader of a cut-through copy only reads cells
behind it. The writes of cut-through ports and the reads of cut-through copies
share the buffer's bounded class, so both waits have one bound, and gg_tx holds
a copy's first beat until the frontier leads by enough to cover both waits at
the egress rate. A copy whose frame turns out errored, or whose next beat is
missing, ends at once with tuser raised. It then reads and frees the rest of
its own cells as they arrive, so no discard ever waits for a frame that is
still arriving, and gg_rx bounds how long a frame of a cut-through port may
take to arrive.

Buffer
------

The buffer has four one-port banks, one per beat of a cell. A cell op started
in cycle T uses bank k in cycle T + 1 + k, so ops never collide and every port
streams its words on consecutive cycles. Cells are freed by counting reads: a
read op carries the number of copies of its frame, and the op that brings the
cell's count to that number frees the cell. Dropped frames and flushed copies
go through a discard walker that follows the cell links like a reader but skips
the data banks. The walker has the lowest op priority until it has waited six
cycles, and then it takes the next slot, so it gets at least one slot in eight
and the frames behind a discard wait a bounded time. A transmit port whose word
FIFO runs low marks its reads urgent, and these come right after a due walker,
ahead of the first cells of frames yet to start, so every urgent read is served
within about N + N / 7 cycles for N readers.

Admission is done twice. At every cell allocation, an ingress port may use its
reserve and then a power-of-two share of the free shared cells. When a frame is
replicated, each egress port and class checks cells and queue entries together,
and a refused copy is a counted drop before the frame's copy count is set.

Queues and transmission
-----------------------

Every egress port has eight classes. Classes 6 and 5 are ATS classes with 16
shaped queues each, chosen by ingress port and received priority, so frames from
different upstream sources never share a queue. Each shaped queue head keeps its
eligibility time extended by an 8-bit epoch, and a pipelined minimum tree picks
the earliest head of each class, ties to the lower queue.

gg_txsel judges every condition at the frame's projected start: eligibility,
the gate state with a guard band for the frame's length, and the shaper credit
projected to that start. gg_tx fetches the descriptor and first cell ahead and
holds the first beat until the start time, so frames run back to back at line
rate and an eligible head starts within a few cycles of its eligibility time.

Budgets
-------

======================================================  ======
Idle store-and-forward step                              Cycles
======================================================  ======
gg_rx: last beat to last write op and EOF record         4
merge                                                    2
gg_lkp                                                   6
gg_psfp filter, gate and meter                           4
gg_frer                                                  3
gg_ats                                                   6
gg_qm: admission, descriptor write, enqueue              5
gg_txsel: select on an idle port                         2
gg_qm: dequeue and descriptor read                       3
gg_tx: read op, RAM, stagger, tag edits, output          9
total (limit 48)                                         44
======================================================  ======

The worst frame rate is 86.3 Mpps (all ports, 64-byte frames), or one frame
every 3.7 cycles. Lookup manages one every two cycles and the rest of the
ingress pipeline one every cycle. The worst cell op load, with 129-byte frames,
uses 0.61 of the cycles for writes and reads together.
