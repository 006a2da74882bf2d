Cell buffer
-----------

gg_bm holds NUM_CELLS cells of 128 bytes. A cell is four 256-bit words, and
word k of every cell lives in one-port bank k at the cell's index. Three kinds
of cell op share the banks: write ops from the receive ports, read ops from the
transmit ports and the ops of the discard walker. At most one op starts per
cycle, and an op moves from bank to bank one cycle apart, so two ops never meet
on a bank and every port streams its words on consecutive cycles. Beside the
banks, gg_bm keeps the cell links, a read count per cell, the free list and the
admission counters. Cell allocation has its own path and does not use an op
slot.

Writers and readers are numbered by source, as in the merge section. Source p
below NUM_PORTS is port p's eMAC unit, and source NUM_PORTS + i belongs to the
pMAC interface of the i-th preemption port, so the default build has 17
writers and 17 readers. Arbitration, spacing and read data are per source.
Admission is per port, and both receive units of a preemption port count
against that port.

Ports
~~~~~

=====================  ===  ======================================================
Signal                 Dir  Meaning
=====================  ===  ======================================================
bm_init_done           out  Read counts cleared, high from cycle N after reset
csr_dcmd_valid, _dcmd  in   Direct table command, TBL_BM_ADMIT only
bm_csr_rsp             out  Read-back of a TBL_BM_ADMIT entry
rx_bm_alloc_req        in   Per source, asks for one cell
bm_rx_alloc_gnt        out  Allocation answered in this cycle
bm_rx_alloc_ok         out  With the grant: 1 cell given, 0 refused
bm_rx_alloc_cell       out  With the grant and ok: the cell
rx_bm_wr_req, _wr      in   Write op request (gg_wr_req_t)
bm_rx_wr_gnt           out  Write op granted
rx_bm_wr_data          in   Word k of an op granted in cycle T, in cycle T + 1 + k
tx_bm_rd_req, _rd      in   Read op request (gg_rd_req_t)
bm_tx_rd_gnt           out  Read op granted
bm_tx_rd_valid, _data  out  Word k of a read op granted in cycle T, in cycle T + 3 + k
bm_tx_link_valid       out  Link of the cell read, in cycle T + 3
bm_tx_link             out  The link, valid with ``bm_tx_link_valid``
qm_bm_disc_valid       in   Discard request (gg_disc_t)
bm_qm_disc_ready       out  Discard walker idle
bm_qm_free_cells       out  Free cells F, from a flop
=====================  ===  ======================================================

Grants depend on the requests of the same cycle. Requests must not depend on
the grants. Every field of the selected request is sampled in its grant cycle.

Cell ops
~~~~~~~~

An op granted in cycle T uses bank k in cycle T + 1 + k for every k below its
``words`` field, which must be 1 to 4. Words past ``words`` are neither written
nor read.

A write op writes ``rx_bm_wr_data`` of cycle T + 1 + k into word k of
``cell_index``. If ``link_en`` is set it also writes link[``cell_index``] =
``next_cell`` in cycle T + 1. A read op of the cell granted after cycle T
therefore finds the link.

A read op returns word k on ``bm_tx_rd_data`` with ``bm_tx_rd_valid`` in cycle
T + 3 + k, so the read latency from grant to first word is three cycles. In
cycle T + 3 it also returns link[``cell_index``] on ``bm_tx_link`` with
``bm_tx_link_valid``. For the last cell of a frame the link holds whatever an
earlier frame left there.

The table shows an op of four words granted in cycle 10.

=====  ==========================  ==========================
Cycle  Write op                    Read op
=====  ==========================  ==========================
10     grant                       grant
11     bank 0 written, link write  bank 0 read, link read
12     bank 1 written              bank 1 read
13     bank 2 written              bank 2 read, word 0 out
14     bank 3 written              bank 3 read, word 1 out
15                                 word 2 out
16                                 word 3 out
=====  ==========================  ==========================

A source that was granted an op of w words in cycle T is not granted another
op of the same kind (write for a receive unit, read for a transmit unit) before
cycle T + w. A requester may therefore keep its request high, and its words
never overlap. The read count and the free list are updated in cycle T + 3 of
a read or walker op.

Arbitration
~~~~~~~~~~~

A request is eligible when it is high, ``bm_init_done`` is high and its source
is outside the spacing window above. A read with ``first`` = 0 and ``urgent`` = 1
is an urgent read. The ``urgent`` field of a read with ``first`` = 1 is
ignored. With EN_CUT = 1, a write with ``urgent`` = 1 from source p below
NUM_PORTS − 1 (the eMAC unit of a network port) is an urgent write. The
``urgent`` field of every other write, and of every write with EN_CUT = 0, is
ignored. Urgent reads and urgent writes form the bounded class. In every cycle
the op slot goes to the first class in this list that has an eligible request:

1. the discard walker, once its request has waited W = 6 cycles,
2. the bounded class,
3. read ops with ``first`` = 1,
4. the other write ops and the other read ops with ``first`` = 0, alternately,
5. the discard walker.

The walker's wait count starts at zero when its request rises and grows by one
in every cycle in which the request is not granted. We give the walker this
guaranteed share because it would otherwise wait for as long as the other
classes fill every slot. The share costs no line rate: a busy walker takes at
most one slot in W + 2 = 8 while the other classes need at most 0.61 of the
slots, and a walker op that goes ahead delays any other request by one cycle.

A transmit unit sets ``urgent`` while its word FIFO runs low (transmit section),
so urgent reads are the ones that keep a frame on the wire without a gap. They
go ahead of first reads, which only fetch a frame ahead of its start.

Alternation uses one turn flag, which starts with writes. A grant of a write of
class 4 passes the turn to reads and a grant of a read of class 4 passes it to
writes. The bounded class leaves the flag alone. When both kinds of class 4 have an eligible
request, the one holding the turn wins. When only one has, it wins and takes
the turn as above.

Within the bounded class, first reads, the other reads and the other writes,
four separate round-robin pointers choose the source. The bounded class has
N_u = NUM_SRC + NUM_PORTS − 1 sources with EN_CUT = 1 and N_u = NUM_SRC
without. Source r below NUM_SRC is the urgent read of reader r, and source
NUM_SRC + p is the urgent write of port p. After a grant to source s, the
sources above s come first in that class, in ascending order, followed by the
sources from 0 up to s.

Because frame records leave gg_rx only after the last write op of their frame
was granted, and a read uses the same bank stagger, a read never overtakes the
write of its cell. A cut-through copy keeps the same order, because its reader
waits for the write frontier to show the cell written.

Read grant bound
~~~~~~~~~~~~~~~~

Take a request of the bounded class from source r that is eligible from cycle
t0 and stays requested with the same record until its grant in cycle t0 + D.
The slots before its grant can only go to:

* the other sources of the bounded class, at most N_u − 1, because of the
  round robin,
* the walker once due, at most one in every W + 2 = 8 cycles, so at most
  ceil(D / 8).

So D <= N_u − 1 + ceil(D / 8), and the longest wait is

``B = floor((8 N_u − 1) / 7)``

=====================================  =======  ===============  ==========
Build                                  NUM_SRC  N_u (EN_CUT 1)   B (0 / 1)
=====================================  =======  ===============  ==========
13 ports, no preemption                13       25               14 / 28
13 ports, preemption on ports 8 to 11  17       29               19 / 33
16 ports, preemption on ports 8 to 11  20       35               22 / 39
=====================================  =======  ===============  ==========

The bound is reached when every source of the class turns urgent in the same
cycle and the walker is due. The other writes and the first reads never delay
the bounded class, however many of them wait. The transmit watermark follows
B (transmit section).

A transmit unit asks for its next cell four cycles after the grant of the one
before, when the link is back, so two urgent grants of one reader are at most
B + 4 cycles apart. With EN_CUT = 1 that is 37 cycles in the default build,
more than the 32.8 cycles in which a 10 Gb/s line sends a cell, so the bound
alone does not keep a 10 Gb/s reader at its rate. The rates of the other
sources do. A 1 Gb/s reader turns urgent only with its FIFO below the
watermark U, and each grant adds four words, so after its first few cells it
asks again at most once in the 246 cycles its line takes for three words. A
1 Gb/s writer whose MAC keeps to its line pace asks once in the 328 cycles of a
cell. Between two such requests a 10 Gb/s reader of the default build competes
only with the twelve other 10 Gb/s sources (the other eight readers of ports 8
to 12 and their pMAC interfaces, and the writers of ports 8 to 11) and the
walker, so its wait is at most floor((8 × 13 − 1) / 7) = 14 cycles and its
cells come at most 18 cycles apart. In a window of 246 cycles it therefore
needs at most one wait of 37 cycles and waits of 18 cycles for the rest,
37 + 7 × 18 = 163 cycles for the 7.5 cells its line takes. The watermark covers the one long
wait. The limit of this argument is a receive MAC that falls behind its line
pace and then catches up at one beat per cycle, or many 1 Gb/s copies that
start together. Their sources can then ask as often as 10 Gb/s ones, the waits
of B + 4 cycles can repeat, and a cut-through copy at 10 Gb/s can underrun
(transmit section).

Reads with ``first`` = 1 come next. A first read waits for at most N − 1 first
reads of the other sources, the urgent reads and the due walker. In the case
the lead of the transmit selection is sized for, k copies of a frame start
together on k idle ports. Each needs its first cell and then its second cell,
which is urgent because the FIFO holds only the first cell's words. The 2k
reads and the walker fill the slots, except for at most three cycles in which
the last second cell waits for its link. If the first reads are all requested
in cycle t0, the last of the 2k reads is therefore granted by cycle t0 + S + 2,
where S is the largest value with S <= 2k + ceil(S / 8). With
k = NUM_PORTS = 13 that is S = 30, against 45 when the second cells alternated
with writes. Urgent reads of other sources in frames already running add to
this, one each at most in every B + 1 cycles.

The other continuing reads, and the writes, have no bound of their own beyond
the round robin of class 4. A continuing read that waits turns urgent once its
FIFO drops below the watermark, and a write waits only while the classes above
it keep every slot busy.

Read counts and freeing
~~~~~~~~~~~~~~~~~~~~~~~

Every cell has a read count, which is zero while the cell is free. Each read op
and each walker op adds one to the count of its cell. Let c be the op's
``copies``, with c = 0 taken as 1. The op that brings the count to c frees the
cell: the count goes back to zero, the cell goes to the tail of the free list,
F grows by one and the use count of the op's ``in_port`` drops by one. So the
reader must give the frame's copy count and ingress port with every op, and a
cell is freed exactly once after all of its copies have read it or been
discarded.

Ops on the same cell count correctly in any spacing, also in adjacent cycles.
The count is read in cycle T + 1, registered, and updated in cycle T + 3, so
the new counts of the two ops just ahead are forwarded to the op that follows
them. Data and link of a freed cell are left as they are.

Discard walker
~~~~~~~~~~~~~~

The walker takes a discard request (``head_cell``, ``cell_cnt``, ``copies``,
``in_port``) when ``bm_qm_disc_ready`` is high. Ready is high when
``bm_init_done`` is high and the walker is idle. A request with
``cell_cnt`` = 0 is taken and changes nothing. Otherwise the walker issues one
op per cell, starting at ``head_cell`` and following the links, and each op
counts like a read op with the request's ``copies`` and ``in_port``. Walker ops
touch no data bank. Ready rises again in the cycle after the grant of its last
op.

The walker requests its first op in the cycle after it takes a request, and
each further op two cycles after the grant of the one before, because the link
of a cell leaves the link RAM two cycles after the cell's grant. With the
arbitration above, each op waits at most W = 6 cycles for its grant, so a
request of n cells taken in cycle A has its last op granted by cycle
A + 8n − 1 and ready is high again by cycle A + 8n. A request of 12 cells, the
most that a frame of 1,518 bytes holds, keeps the walker busy for at most 96
cycles.

On its way into the queues, a frame can find up to 34 discards ahead of it
(one in the walker, one waiting at its input, and 32 in the input queue and
decode stage of gg_qm). It leaves the decode stage in the cycle the last of
them is taken, so it waits for at most 33 walks, which is 33 × 8 × c cycles,
where c is the most cells a frame can hold
(ceil(``max_frame_len`` / 128)). That is 3,168 cycles at the default
``max_frame_len`` of 1,518 bytes and 528 cycles for frames of two cells.

Allocation
~~~~~~~~~~

At most one allocation is answered per cycle. The eligible sources are
served round-robin, with the same pointer rule as the op classes, and every
answer (given or refused) moves the pointer. A request of source s is judged
against the counts of its port. In the grant cycle
``bm_rx_alloc_ok`` tells whether a cell was given and ``bm_rx_alloc_cell``
carries it. The cell output is shared by all ports and is meaningful only with
a grant and ok.

After reset, cells are handed out in ascending order from cell 0, from a
counter of never-used cells, until all NUM_CELLS cells have been used once.
From then on they come from the free list in the order they were freed. A
four-entry queue of ready cells sits in front of both and refills one cell per
cycle.

Admission
~~~~~~~~~

Admission runs at every allocation, per port, with these values:

==========  ================================================================
Symbol      Meaning
==========  ================================================================
F           free cells, as on ``bm_qm_free_cells``
U(p)        cells held by ingress port p (given to either of its sources and
            not yet freed)
R(p)        reserve of port p from TBL_BM_ADMIT
s(p)        share shift of port p from TBL_BM_ADMIT
V           unused reserve, the sum over all ports of max(R(q) − U(q), 0)
S           free shared cells, max(F − V, 0)
L(p)        limit of port p, R(p) + floor(S / 2^s(p))
==========  ================================================================

A request of port p answered in cycle T is given a cell when

    F > 0 and U(p) < L(p)

and refused otherwise. F and U(p) are the values at the start of cycle T. L(p)
is a register, loaded at the end of every cycle, so it is computed from R(p),
s(p), F and V as they were at the start of cycle T − 1. We let the limit trail
by one cycle to keep the allocation path short. Because at most one cell is
given per cycle, a port can end up at most one cell above the limit that
current values would give. After reset L(p) starts from the reset values of
the table and F = NUM_CELLS.

A refusal is answered at once. A request that would be given a cell is only
granted while the ready queue holds a cell. The queue can be empty with F > 0
for at most two cycles after a cell is freed into an empty buffer, and the
request just waits for them.

The cells held by a port include the spare cells of both its receive units. Each port keeps its
reserve against every other port, because unused reserve never counts as
shared. Example: in the default build (4,096 cells, 13 ports, reserve 16 and
shift 1 everywhere) twelve idle ports hold two spare cells each, so V = 168.
A thirteenth port flooding alone holds 16 + x cells, and S = 3,888 − x. It is
given cells while x < floor((3,888 − x) / 2), so it stops at 1,312 cells and
leaves the other ports their reserve and more than half of the shared cells.
A port below its reserve is never refused while F > 0, because L(p) is at
least the reserve it was computed from.

``bm_qm_free_cells`` shows F from a flop. It drops in the cycle after a given
allocation and rises in cycle T + 4 of a freeing op granted in cycle T.

TBL_BM_ADMIT
~~~~~~~~~~~~

TBL_BM_ADMIT is a direct table with one entry per ingress port, at index p.

=======  ===========  =========  ==============================================
Bits     Field        Reset      Meaning
=======  ===========  =========  ==============================================
13:0     reserve      16         R(p), cells the port always gets
19:16    share_shift  1          s(p), the port may use S / 2^s(p) shared cells
others   \-           0          ignored on write, zero on read
=======  ===========  =========  ==============================================

The command is registered before use. A WRITE in cycle C takes effect at the
end of cycle C + 1, and the port's limit follows one cycle later, as described
under admission. A WRITE to an index of NUM_PORTS or above changes nothing. A
READ in cycle C is answered in cycle C + 2 with ``bm_csr_rsp.valid`` and the
entry, or with zero data for an index of NUM_PORTS or above. A new reserve may be below the cells a port holds already.
That port is then refused until it has freed enough cells, and nothing else
changes.

The reset values let the switch run without any table write, as long as the
sum of the reserves stays below NUM_CELLS.

Initialization
~~~~~~~~~~~~~~

After reset the unit writes zero to every read count, one cell per cycle, and
raises ``bm_init_done`` in exactly N = gg_init_cycles(NUM_CELLS) cycles,
counting cycle 0 as the first cycle after the internal reset is released.
Until then no op is granted and ``bm_qm_disc_ready`` stays low. Allocations
are answered from cycle 0, because they touch none of the RAMs being cleared,
so the receive ports can fetch their spare cells before they accept any beat.
Links and data are never cleared, because every link is written before it is
read.

RAMs
~~~~

=================  ===========================  ===========
RAM                Words × bits (default)       Ports
=================  ===========================  ===========
data, four banks   4 × 4,096 × 256              one-port
link               4,096 × 12                   1R1W
read count         4,096 × 5                    1R1W
free list          4,096 × 12                   1R1W
=================  ===========================  ===========

The outputs of the banks, the read count RAM and the free list go straight
into flops. Read data are registered once and then reach their port through a
four-way selection. The link RAM output feeds the link register of the readers
and, through two multiplexers, the op register of the walker.

Assertions
~~~~~~~~~~

gg_bm_chk is bound into gg_bm and keeps a shadow bitmap of the cells held.

===========================  =======================================================
Assertion                    Property
===========================  =======================================================
a_no_double_alloc            A cell is never given while it is held.
a_free_held                  A freed cell was held.
a_count_on_held              Read and walker ops act on held cells only.
a_count_below_copies         The count before an op is below the op's copy count.
a_list_no_underflow          The free list is never read while empty.
a_list_no_overflow           The free list never holds more than NUM_CELLS cells.
a_conservation               F plus the held cells is always NUM_CELLS.
a_port_counts                The use counts of all ports add up to the held cells.
a_unused_reserve             V equals its definition over all ports.
a_share_limit                L(p) equals its definition over last cycle's values.
a_one_op                     At most one op is granted per cycle.
a_walker_bound               A walker request of n cells is done within 8n cycles.
a_urgent_bound               An urgent read is granted within B cycles of becoming eligible.
a_urgent_write_bound         An urgent write is granted within B cycles of becoming eligible.
a_write_held                 A write op is granted only for a held cell.
a_read_after_write           A read op is granted only for a cell whose write op was granted
                             since the cell was last freed.
a_walker_pause               The walker never asks in the cycle after its grant.
a_one_word_per_port          No source gets two read words in one cycle.
a_alloc_port                 An allocation to a source counts against its port.
===========================  =======================================================

The checker also holds the handshake rules: grants only with requests, one
allocation per cycle, nothing granted before ``bm_init_done``, and a ready
queue that never overflows or underflows.
