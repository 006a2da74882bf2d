Queues and replication
----------------------

gg_qm takes every frame that leaves the ingress pipeline, decides which of its
destination ports may queue a copy, writes the frame's descriptor once at its
head cell index and then queues the admitted copies, one per cycle. Each egress
port has eight classes. Classes 6 and 5 are the ATS classes with 16 shaped
queues each, and the other six classes are plain FIFOs. The unit offers every
class head of every port to that port's gg_txsel, and on a dequeue it hands the
copy and its descriptor to the gg_tx of the channel that dequeued it.

A frame goes through four steps:

1. It waits in the input queue (``QM_IN_CREDITS`` entries). When the queue is
   empty and the decode stage is free, the frame skips it.
2. The decode stage looks up the egress class of every port, the shaped queue
   and the epoch-extended E. The shaped queue is ``TBL_SQ_MAP`` of the ingress
   port and ``fwd.rx_prio``, or ``fwd.sq`` when ``fwd.sq_en`` is set (see
   Shaped queue of a recovery function).
3. The admission stage checks all destination ports at once and sends the
   frame either to the replicator or to the discard walker of gg_bm. The
   descriptor with the copy count is written in the next cycle.
4. The replicator queues one copy per cycle, lowest port first.

We keep queue entries in a pool of ``2 * NUM_CELLS`` entries with its own free
list. An entry holds nothing itself. The link word stored at an entry carries
the successor's entry number and its whole head record (head cell, extended E
and length), so one link read loads the next head after a dequeue.

Dequeue sources
~~~~~~~~~~~~~~~

Frames leave through NUM_SRC dequeue sources. Source p, below NUM_PORTS, is
the express channel of port p, which feeds the eMAC interface (the only
interface of a port without preemption). Source NUM_PORTS + i is the
preemptable channel of the i-th preemption port in ascending port order, which
feeds that port's pMAC interface. NUM_SRC is NUM_PORTS plus the number of
preemption ports, so in the default build sources 13 to 16 are the preemptable
channels of ports 8 to 11. Queues, heads and admission counts belong to the
port, and both channels of a port dequeue from the same queues.

Ports
~~~~~

======================  =========  ========================================================
Signal                  Direction  Meaning
======================  =========  ========================================================
ats_qm_item             in         Pipeline item, every cycle. Only ``ITEM_FRAME`` items
                                   (EOF records and header items) are used.
qm_psfp_credit          out        One pulse for each item that leaves the input queue.
qm_bm_disc_valid        out        Discard request, held until ``bm_qm_disc_ready``.
qm_bm_disc              out        Head cell, cell count, ``copies`` and ingress port.
                                   ``copies`` is 1, except for the extra reference of a
                                   cut-through frame (Cut-through frames).
bm_qm_free_cells        in         Free cells of the buffer.
qm_txsel_head[p][c]     out        Head of class c on port p, registered.
txsel_qm_deq_valid[s]   in         Dequeue of the head of (``tclass``, ``shaped_queue``)
                                   on the port of source s. Always accepted.
qm_tx_copy_valid[s]     out        A copy dequeued by source s, valid for one cycle.
qm_tx_copy[s]           out        Head cell, class and descriptor of the copy. The data is
                                   shared by all sources and is meaningful only with its
                                   valid.
tx_qm_release_valid[s]  in         A copy sent by source s left the port. Releases
                                   ``cell_cnt`` cells from the count of (port of s,
                                   ``tclass``).
qm_csr_in_evt_valid     out        One counter event per frame, in pipeline order. Its
                                   ``pmac`` field is ``eof.pmac``.
qm_csr_drop_valid[p]    out        A copy refused by egress admission on port p. Many bits
                                   can be set in one cycle.
qm_csr_drop_len         out        Frame length for the refused copies.
qm_tx_cut_end_valid     out        End of a cut-through frame, broadcast to every transmit
                                   unit, valid for one cycle.
qm_tx_cut_end           out        Head cell, tail cell, cell count, length and error of
                                   that frame (``gg_cut_end_t``).
csr_qm_cfg              in         Global registers. Only ``max_frame_len`` is used.
tb_now, tb_epoch        in         Local time and its epoch, used to extend E.
csr_dcmd_valid,         in         Direct table commands.
csr_dcmd
qm_csr_rsp              out        Read-back of the unit's tables.
qm_init_done            out        Initialization finished.
======================  =========  ========================================================

Tables
~~~~~~

All three tables are direct tables. A write on ``csr_dcmd`` takes effect in the
cycle after the command. A read is answered on ``qm_csr_rsp`` in the cycle after
the command, valid for one cycle. An index beyond the build's size ignores a
write and reads as zero.

gg_txsel and gg_tx also decode writes of ``TBL_PORT_OUT``, but only gg_qm
answers its reads. gg_qm therefore keeps the whole entry, although it uses only
``prio_to_class``.

==============  ===================  ====================================================
Table           Index                Entry
==============  ===================  ====================================================
TBL_PORT_OUT    egress port          Port settings, below.
TBL_SQ_MAP      in_port * 8 +        ``data[3:0]``: shaped queue used in both ATS
                rx_prio              classes.
TBL_QM_ADMIT    egress port          Admission limits, below.
==============  ===================  ====================================================

A ``TBL_PORT_OUT`` entry holds the port's rate and its two priority maps.
Priority p takes bits 3p+18:3p+16 of prio_to_class and bits 3p+42:3p+40 of
pcp_remap. Bits above 64 are ignored on WRITE and read as zero.

==========  =============  =========  ==================================================
Bits        Field          Reset      Meaning
==========  =============  =========  ==================================================
15:0        rate_mbps      10,000     Port rate in Mb/s, which sets the frame time of
                                      transmission selection (transmit section) and
                                      the rate test of cut-through (cut-through
                                      forwarding section).
39:16       prio_to_class  p to p     Traffic class of each priority.
63:40       pcp_remap      p to p     PCP sent in the tag of a frame of each priority
                                      (transmit section).
64          tx_enable      1          Stored and read back. It has no effect.
==========  =============  =========  ==================================================

A ``TBL_QM_ADMIT`` entry holds the port's admission limits:

==========  =============  =========  ==================================================
Bits        Field          Reset      Meaning
==========  =============  =========  ==================================================
15:0        cell_reserve   16         Cells a port may hold in each class regardless
                                      of the free count.
19:16       cell_shift     1          Dynamic share of the free cells, as a right shift.
35:20       entry_reserve  32         Queue entries a port may hold regardless of the
                                      free count.
39:36       entry_shift    1          Dynamic share of the free entries, as a right
                                      shift.
==========  =============  =========  ==================================================

After reset every entry of ``TBL_SQ_MAP`` is 0.

Admission
~~~~~~~~~

For a frame whose ``eof.drop`` is ``DROP_NONE``, every port p set in
``fwd.dst_mask`` (bits at or above ``NUM_PORTS`` are ignored) is checked with its
class c = ``prio_to_class[fwd.prio]`` of that port. The copy is admitted when all
three checks hold:

- cells: ``cells[p][c] + cell_cnt <= cell_reserve + (F_cells >> cell_shift)``
- entries: ``entries[p] < entry_reserve + (F_entries >> entry_shift)``
- pool: ``used <= 2 * NUM_CELLS - NUM_PORTS``

``cells[p][c]`` and ``entries[p]`` are the counts after every earlier frame,
including the one admitted in the cycle before. ``F_cells`` is
``bm_qm_free_cells`` and ``F_entries`` is ``2 * NUM_CELLS - used``, both as they
were one cycle before the check, because we register the thresholds. ``used`` is
the number of entries held or promised to admitted copies. The pool check keeps
a full frame's worth of entries spare, so an admitted copy always finds a free
entry and the free list never underflows.

For example, with the reset limits and 1,000 free cells, a port may hold
16 + 500 = 516 cells in each class.

Every refused copy is a counted drop. ``qm_csr_drop_valid[p]`` pulses for it,
together with the frame's counter event. The copy count written into the
descriptor is the number of admitted copies. The descriptor is written in the
cycle after admission, the cycle in which the first copy is queued. A copy can
be dequeued three cycles after its enqueue at the earliest, so the descriptor
is always in place before its first read.

The counts change as follows. Where several changes meet in one cycle, all of
them are applied.

===============  ======================================  ================================
Count            Rises                                   Falls
===============  ======================================  ================================
cells[p][c]      by ``cell_cnt`` when a copy is          by ``tx_qm_release.cell_cnt`` on
                 admitted                                ``tx_qm_release_valid[s]`` for
                                                         class c, for each source s of
                                                         port p (both channels can
                                                         release in one cycle)
entries[p]       by 1 when a copy is admitted            by 1 when a dequeue of either
                                                         channel of port p is served (the
                                                         entry is freed then)
used             by the copy count of an admitted frame  by 1 for every served dequeue
===============  ======================================  ================================

Drops and discards
~~~~~~~~~~~~~~~~~~

A frame with ``eof.drop`` other than ``DROP_NONE``, and a frame with no
admitted copy, goes to the discard walker with ``copies`` = 1, unless its cell
count is zero. Only one discard request is held at a time. While it waits for
``bm_qm_disc_ready`` the admission stage holds the next EOF record. A header
item never discards, so it passes, and a cut-through frame is queued even while
the walker is busy.

Every frame gives one ``qm_csr_in_evt`` in the cycle after its EOF record
passes admission, whether it is queued or dropped. Header items give none. An
item does not pass admission in the cycle of a counter event, so two counter
events are never in adjacent cycles. Its ``drop`` field is the reason carried in
``eof.drop``. Refusals by egress admission show only in ``qm_csr_drop_valid``.

Cut-through frames
~~~~~~~~~~~~~~~~~~

A cut-through frame reaches gg_qm twice, first as its header item and later as
its EOF record (Cut-through forwarding). We queue its copies at the header item
and complete them at the EOF record. A header item is an item with
``eof.header`` set, and items are told apart as follows:

==============================  ==================================================
Item                            Treatment
==============================  ==================================================
header item, ``fwd.cut`` = 0    Returns its credit, nothing else.
header item, ``fwd.cut`` = 1    Starts a cut-through frame.
EOF record, ``fwd.cut`` = 1     Ends the frame held in its port's record (below),
                                or is admitted as any frame when none is held.
other EOF record                Admitted as any frame.
==============================  ==================================================

A cut-through frame can only come from the eMAC interface of a network port, so
gg_qm keeps one record for each of the ports 0 to NUM_PORTS - 2. A pMAC record
never matches it.

At the header item, every destination port is checked as in Admission, with
the frame counted as C_max = ``gg_cut_bound_cells(max_frame_len)`` cells
(12 cells at 1,518 bytes). The descriptor is written with ``cut`` and
``pending`` set, the copy count final and ``len``, ``tail_cell`` and
``cell_cnt`` zero, and the admitted copies are queued at once with the length
``max_frame_len`` + 4. If at least one copy is admitted, the port's record
takes the head cell, the copy count, the admitted and refused ports, the class
of each copy and C_max. A header item counts nothing and discards nothing. If
no copy is admitted, the record stays empty and the EOF record is admitted at
its real length like any frame, which is the fallback to store-and-forward.

The EOF record of a frame held in its port's record passes admission without
being checked, and in that cycle gg_qm:

* gives back C_max minus the real cell count to ``cells[p][c]`` of every
  admitted port p, with c the class that copy took at the header item,
* pulses ``qm_csr_drop_valid`` for the refused ports, with the real length in
  ``qm_csr_drop_len``, also when the frame is errored,
* gives the frame's counter event as for any frame,
* empties the record.

The full descriptor is written again in the next cycle, with the real
``len``, ``tail_cell`` and ``cell_cnt``, ``pending`` clear and ``error`` set
when ``eof.drop`` is not DROP_NONE. ``qm_tx_cut_end`` follows one cycle after
that write, and the discard request for the extra reference (head cell,
``cell_cnt`` = 1, ``copies`` = copy count + 1, ingress port) is raised in the
same cycle as the broadcast. The walker grants its op at the earliest one cycle
later, so the head cell cannot be freed before every transmit unit has seen the
end. No other discard is made for a cut-through frame, also when it is errored.

For example, a header item with destinations 1, 2 and 3 whose copy on port 3
is refused queues two copies of length 1,522 and adds 12 cells to each class
count. Its EOF record with 700 bytes in 6 cells gives back 6 cells to each,
counts one refusal of 700 bytes on port 3, and the walker gets a one-cell
discard with ``copies`` = 3.

The copy count and the admission result are taken from the record, never from
the configuration at the EOF record. The real cell count must not exceed
C_max. The receive unit stores no more than ``max_frame_len`` bytes of a
frame, so that holds as long as ``max_frame_len`` is not raised while a port
has cut-through enabled, and the bound checker asserts it. A release of a copy
(``tx_qm_release``) carries the real cell count and can come before the EOF
record, because a copy that ended early releases its cells as they are
written. The count stays non-negative either way, since the copy was counted
with C_max.

A copy dequeued before the end is handed on with the pending descriptor. From
the cycle of the broadcast on, every copy carries the complete descriptor. The
two descriptor reads that are still in flight when the descriptor is written
(the read in the cycle before the write and the read in the cycle of the write)
are completed from the write data and from the broadcast.

A queued copy shows the length ``max_frame_len`` + 4 and ``pending`` = 1 in
``qm_txsel_head`` while its frame's end is unknown. The broadcast completes
every class head that holds a copy of the frame, and ``qm_txsel_head`` shows
the real length three cycles after the broadcast. A copy that was still behind
another entry when the frame ended keeps the bound length in its link word.
When it becomes a head it is shown pending for two more cycles (G + 4 and
G + 5 of its dequeue's timeline below) while its real length is read from the
length table, which the broadcast writes at the head cell index. Shaped-queue heads never show
``pending``. A copy lands in an ATS class only when ``prio_to_class`` is
committed between the decision and the header item, and its head then shows
the bound length without ``pending`` until the end is known.

Descriptor and eligibility time
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The descriptor (``gg_desc_t``) is written at the head cell index in the cycle
after the frame passes admission with at least one copy. Its ``elig`` is the 40-bit E extended
with the epoch of ``tb_now`` in the cycle the frame enters the decode stage:

==================================================  ==================
E compared with tb_now                              Epoch of E
==================================================  ==================
after now (modulo 2^40) and numerically below it    ``tb_epoch + 1``
not after now and numerically above it              ``tb_epoch - 1``
otherwise                                           ``tb_epoch``
==================================================  ==================

For example, with ``tb_epoch`` = 3 and ``tb_now`` = 0xFF_FF00_0000, an E of
0x00_0100_0000 is 512 ns ahead and is stored as epoch 4. The same extended value
goes into the queue, and heads are never extended again. A head that waits
longer than 2^39 time units (8.39 ms) behind other traffic therefore keeps its
place among the shaped queues for up to 2^47 units (2.1 s).

The descriptor also carries the replication and elimination fields that gg_tx
needs for the R-TAG edit of each copy:

===============  =====================================================
Field            Source
===============  =====================================================
frer_en          ``fwd.frer_en``
rtag_stored      ``eof.hdr.rtag``, the stored frame carries an R-TAG
seq_valid        ``fwd.seq_valid``
seq              ``fwd.seq``
encode_mask      ``fwd.encode_mask``
===============  =====================================================

Shaped queue of a recovery function
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A frame passed by a recovery function with sq_en set arrives with
``fwd.sq_en`` = 1 and ``fwd.sq`` naming the function's shaped queue. gg_qm then
uses ``fwd.sq`` in place of the ``TBL_SQ_MAP`` entry, on every egress port of
the frame. The choice matters only for a copy whose class is an ATS class, as
for every shaped queue. The descriptor and the admission counts keep the real
ingress port. The rules that software must keep for these queues are given in
the replication and elimination section (Queues and groups).

Heads
~~~~~

For each queue we keep the head record and the tail entry in flops. The head of
a FIFO class is the head of its queue. The head of an ATS class comes from a
16-way minimum tree over the extended E of the shaped queue heads, in two
register stages. The E values are compared modulo 2^48, by the sign of their
difference, so the order holds across the wrap of the epoch from 255 to 0
while the heads lie within 2^47 units of each other. An equal E goes to the
lower queue index.

===============  ====================================================================
Field            Meaning
===============  ====================================================================
valid            The class has a head that can be dequeued.
len              Head length L of the copy: the stored frame length, plus 6 when
                 the copy gains an R-TAG (see below). ``max_frame_len`` + 4 for a
                 pending cut-through copy.
elig             Extended E of the head.
shaped_queue     Winning shaped queue (ATS classes). Zero for FIFO classes.
pending          The head is a cut-through copy whose length is not yet known.
                 Always zero in the ATS classes.
===============  ====================================================================

A copy gains an R-TAG when its frame has ``fwd.frer_en`` and ``fwd.seq_valid``
set, the stored frame has no R-TAG and the copy's port is in
``fwd.encode_mask``. Only such a copy is queued with a length other than the
stored one, so the selector's bound of L + 4 bytes covers every sent copy
(transmit section, Frame time). For example, an untagged 100-byte frame that
gains an R-TAG on port 2 and leaves port 2 tagged is queued there with
L = 106 and sent with 110 bytes.

A copy queued into an empty queue is seen in ``qm_txsel_head`` three cycles
after its enqueue. The copies of one frame are enqueued one per cycle in
ascending port order.

Dequeue
~~~~~~~

A dequeue names a class and, for an ATS class, the shaped queue. It must name a
valid head of its port. All sources share one link read, so one dequeue is
served per cycle. A source whose dequeue cannot be served at once waits, and
waiting sources are served in round-robin order over a ring in which every
port's express channel is followed by its preemptable channel. A preemptable
channel does not take part while the express channel of its port has a dequeue
new or waiting, so when both channels of a port dequeue in the same cycle the
express one is served first. With the ring order this costs the preemptable
channel one grant at most, and every source is served at most NUM_SRC - 1
cycles after its dequeue.

Serving a dequeue in cycle G frees the head's entry, reads the link word of the
next entry and reads the descriptor. The next head is loaded at the end of
G + 1. The copy appears on ``qm_tx_copy_valid`` of the dequeuing source in
cycle G + 2.

For example, when both channels of port 8 dequeue in cycle D of an otherwise
idle unit, the express dequeue is served in D and its copy goes to source 8 in
D + 2, and the preemptable dequeue is served in D + 1 and its copy goes to
source 13 in D + 3.

After a dequeue in cycle D the dequeued head may still show in cycles D + 1
and D + 2. From D + 3 on, heads read as not valid until the new heads have
passed the output stages, and they are up to date from G + 4 on. Which heads
are hidden depends on the channel:

==========================  =================================================
Dequeue by                  Heads hidden from D + 3 to G + 3
==========================  =================================================
express channel (source p)  every class head of port p
preemptable channel         the head of the dequeued class of its port only
==========================  =================================================

So a preemptable dequeue never hides an express class, and an express frame
enqueued just after a preemptable dequeue on its port is offered and served as
on an idle port. With no other dequeue waiting, G = D and the heads are up to
date after ``QM_HEAD_LAT`` = 4 cycles.

===================================================  =========  ==================
Figure                                               Idle       Worst case
===================================================  =========  ==================
``txsel_qm_deq_valid`` to ``qm_tx_copy_valid``       2 cycles   NUM_SRC + 1
``txsel_qm_deq_valid`` to up-to-date heads           4 cycles   NUM_SRC + 3
``ats_qm_item`` to the first copy in                 5 cycles   input queue wait
``qm_txsel_head``                                                plus one cycle per
                                                                 earlier copy
===================================================  =========  ==================

Hiding the heads means gg_txsel never acts on a stale head. A source loses at
most NUM_SRC - 1 cycles to it (16 in the default build, 19 with sixteen ports
and four preemption ports), which is still below the 21.5 cycles of a 64-byte
frame at 10 Gb/s. Twenty sources each dequeuing once every 21 cycles are
served with no backlog. Note that a hidden head does not mean an empty class,
so gg_txsel must not act on the gap as it would on an empty queue (for example
by clearing a positive shaper credit) until ``QM_HEAD_LAT`` + NUM_SRC - 1
cycles after its dequeue: 20 cycles in the default build and 23 with sixteen
ports and four preemption ports.

The selector must keep two rules that gg_qm does not enforce. A source does not
dequeue again before G + 4, two cycles after its previous copy appeared on
``qm_tx_copy_valid``, because the dequeued class may show its old head until
then. The two channels of a port never dequeue the same class in one cycle, and one
channel does not dequeue a class while a dequeue of that class by the other
channel is still being served, because that class's head is stale then. The
class binding of gg_txsel keeps both (frame preemption section, Channels and
class binding).

Special cases
~~~~~~~~~~~~~

- A dequeue of a queue's last entry in the cycle that a copy is enqueued into
  the same queue makes the new copy the head at once.
- A frame with cell count zero and no admitted copy sends nothing to gg_bm, but
  still gives its counter event.
- A frame that arrives while the input queue is not empty waits behind the
  earlier frames. The merge's credits keep the queue from overflowing.

Reset and initialization
~~~~~~~~~~~~~~~~~~~~~~~~

After reset every queue is empty and every count is zero. Entries are handed
out from a never-used counter until all ``2 * NUM_CELLS`` have been used once,
and from the free list after that, so no RAM needs clearing. Descriptors and
link words are always written before they are read. ``qm_init_done`` rises
``gg_init_cycles(NUM_CELLS)`` cycles after the reset is released (4,096 cycles
in the default build). The tables take their reset values at once.

Storage
~~~~~~~

=================  ==========================  =====================================
Storage            Size                        Kind
=================  ==========================  =====================================
descriptors        NUM_CELLS x 168 bits        1R1W RAM
link words         2 * NUM_CELLS x 92 bits     1R1W RAM
entry free list    2 * NUM_CELLS x             1R1W RAM, with a two-entry prefetch
                   log2(2 * NUM_CELLS) bits
input queue        32 x 206 bits               flops
queue heads        38 per port, 108 bits each  flops (head record, valid, tail)
cut-through        NUM_PORTS - 1 x 107 bits    flops (EN_CUT only)
records
length table       NUM_CELLS x 14 bits         1R1W RAM (EN_CUT only)
=================  ==========================  =====================================

Assertions
~~~~~~~~~~

The bound checker gg_qm_chk holds these properties.

========================  ==============================================================
Property                  Meaning
========================  ==============================================================
a_inq_no_overflow         No frame is pushed into a full input queue.
a_disc_hold               A discard request stays valid and stable until taken.
a_disc_has_cells          A discard has a nonzero cell count and one copy, or is the
                          one-cell discard of an extra reference.
a_disc_one_source         A frame's discard and an extra reference are never loaded
                          in one cycle.
a_entry_conservation      ``used`` equals the entries out of the free list plus the
                          copies still to be queued.
a_entry_port_sum          The per-port entry counts add up to ``used``.
a_entry_no_underflow      The free list always holds the entries the replicator still
                          needs.
a_alloc_when_needed       A waiting copy gets an entry within four cycles.
a_copies_match_mask       The copy count equals the number of admitted ports.
a_copies_queued           The copies queued for a frame equal its copy count.
a_release_covered         The releases of both channels of a port never exceed the cells
                          counted for their class.
a_cells_no_underflow      No class count falls below zero after admissions, releases
                          and the returns of cut-through frames together.
a_cut_start_idle          A cut-through frame starts only on an idle network
                          interface.
a_cut_end_matches         The EOF record that ends it is announced and has its head
                          cell.
a_cut_eof_announced       No other EOF record of that interface arrives before it.
a_cut_end_within_bound    Its real cell count does not exceed C_max.
a_cut_state_consistent    The record's admitted and refused ports are disjoint, and
                          the copy count is the number of admitted ports.
a_extra_ref_once          Each extra reference is discarded exactly once, with the
                          frame's head cell.
a_extra_ref_new           A cut-through frame never starts on a head cell whose
                          extra reference is still held.
a_copy_done_after_end     No pending copy is handed on in the three cycles from the
                          broadcast of its frame.
a_deq_after_update        No dequeue arrives while the source's last one is being served.
a_deq_of_head             A served dequeue names a valid head.
a_grant_one_source        At most one source is served per cycle.
a_grant_bound             Every source is served within NUM_SRC - 1 cycles of its dequeue.
a_copy_after_deq          A copy goes only to a source with a dequeue outstanding.
a_one_deq_in_flight       A source dequeues again only from two cycles after its copy.
a_one_copy                At most one copy is sent per cycle.
a_express_first           A preemptable channel is not served while the express channel
                          of its port has a dequeue new or waiting.
a_pmac_class_free,        The two channels of a port never have a dequeue of the same
a_express_class_free      class outstanding.
========================  ==============================================================

E is not asserted to be non-decreasing within a shaped queue. gg_qm keeps every
queue in arrival order, so that property holds only when ``TBL_SQ_MAP`` keeps
every shaped queue to traffic whose E comes from one scheduler group.
