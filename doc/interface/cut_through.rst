Cut-through forwarding
----------------------

A long frame of an unshaped class can leave before its last byte has arrived.
Such a frame is queued from an early record, the header item, and its copies
read the cells behind the receive unit as they are written. Everything that
needs the length or the end of the frame (the eligibility rule, the meter, the
maximum SDU checks, the stream gate, FRER) keeps the store-and-forward path, so
a frame that needs any of them is never cut through and none of their rules
change. The feature is built with EN_CUT = 1 (default). With EN_CUT = 0 no
header item is made, the registers of this section read as zero and every
frame takes the store-and-forward path.

Header item
~~~~~~~~~~~

A receive unit makes a header item when all of these hold:

* it is the eMAC unit of a network port (never the host port, never a pMAC
  interface),
* the port's cut-through enable (CUT_CTRL) was set when the frame's first beat
  was accepted,
* the first cell of the frame is complete and its last beat has ``tlast``
  clear, so the frame is at least 129 bytes long,
* no error is known yet (no refused cell, no ``tuser``).

The header item is a record on the receive unit's record output, like an EOF
record, with ``header`` set. It carries the port, the head cell, the arrival
time, the parsed header and ``t_eof`` = the cycle it was made. Its ``len``,
``tail_cell`` and ``cell_cnt`` are zero. The EOF record of a frame that made a
header item has ``announced`` set. It leaves after the header item, and the
header item leaves after the EOF record of the frame before, so records of one
receive interface stay in arrival order.

The merge issues header items in the same order FIFO as EOF records and
commits, and they take lookup slots like frames. Every stage reads its tables
for a header item and changes no state: gg_lkp does the DA, VLAN and stream
lookups but never learns, moves or ages an entry, and no stage touches meter,
gate, FRER, ATS or sweep state. A header item counts nothing.

Decision
~~~~~~~~

gg_psfp decides, in its filter stage, whether the frame is cut through. It
keeps the decision and the forwarding fields of the header item in a register
per receive interface. The frame is cut through when all of these hold:

* the lookup dropped nothing (no VLAN ingress drop, at least one destination),
* its stream has no filter, or a filter that enables no maximum SDU, stream
  gate, meter, ATS instance and FRER function,
* it is not a PTP event frame,
* every destination port e has its cut-through enable set, is not the host
  port, has rate_mbps no higher than the ingress port's, and has the frame's
  internal priority in its cut-through priority mask.

The cut-through priority mask of an egress port has bit p set when priority p
maps (TBL_PORT_OUT prio_to_class) to a class c that is not an ATS class (5 or
6), whose credit-based shaper is off, and whose class maximum SDU
(TBL_TAS_MAXSDU) is zero or at least MAX_FRAME_LEN. gg_csr derives the masks
in the cycles after any commit of TBL_PORT_OUT, TBL_CBS or TBL_TAS_MAXSDU and
after a write of MAX_FRAME_LEN, and they can be read in CUT_MASK. A frame
decided in the cycle of a change sees either the old or the new mask.

The enables of the destination ports are read in the filter stage as well,
which a header item reaches a varying number of cycles after the receive unit
made it. A CUT_CTRL write that takes effect after the header item was made and
before it leaves gg_ats can therefore decide the frame either way. Only the
ingress port's enable is fixed at the first beat.

A header item that is not cut through goes on as a bubble and gg_qm ignores
it. Its frame takes the store-and-forward path at its EOF record, which reads
every table as usual.

The EOF record of a cut-through frame applies the kept decision. It does
learning, the receive counters and the length and error checks as any frame,
but it never reads the forwarding, filter, gate, meter, FRER or ATS tables
and never changes their state, and its frame never goes to the discard walker.
It brings the kept forwarding fields with its length, tail cell, cell count and
error to gg_qm. A commit between the header item and the EOF record therefore
changes nothing for that frame. The frame is errored when its EOF record drops
it for any receive reason (``tuser``, oversize, a refused cell, the reception
bound).

Queueing and admission
~~~~~~~~~~~~~~~~~~~~~~

gg_qm enqueues a cut-through frame's copies at its header item. The admission
checks of the queues section run for every destination with the frame counted
as C_max = ceil(MAX_FRAME_LEN / 128) cells (12 cells at 1,518 bytes). The copy
count is the number of admitted copies and is final. A refused copy counts in
REFUSED with the frame's real length when its EOF record arrives. The
descriptor is written with ``cut`` and ``pending`` set and its length fields
zero. The queue head of a pending copy shows the length MAX_FRAME_LEN + 4
(``pending`` set in gg_head_t) until the frame's end is known.

At the EOF record gg_qm writes the length, tail cell, cell count and error into
the descriptor and clears ``pending``, returns C_max minus the real cell count
of every admitted copy to the egress counters it was taken from, and then
broadcasts the end on ``qm_tx_cut_end``. A copy handed to a transmit unit
before that broadcast sees it, and a copy handed in its cycle or after it
carries the complete descriptor. Heads of the frame still queued show their
real length from then on, except that a copy which becomes a head later is
shown pending for two cycles while its length is fetched (queues section,
Cut-through frames).

If the header item admitted no copy, the frame falls back to store-and-forward:
its EOF record is admitted at its real length with the kept forwarding fields
and queued as usual, or dropped, like any other frame.

The head cell of a cut-through frame carries one extra reference, so its read
count target is copies + 1. gg_qm drops that reference with a one-cell
discard (head cell, one cell, copies + 1) after the descriptor update. Until
then the head cell cannot be freed, so the descriptor at its index stays the
frame's own until the frame is complete. Every other cell has the target
copies. An errored cut-through frame keeps its copies queued, and each copy
releases its cells as described under Transmission.

Buffer
~~~~~~

The write op of every cell that is not the last of its frame writes
link[cell] = next cell, where the next cell is taken from the receive unit's
spare cells at the last beat of the cell. A read of cell k therefore finds its
link once the write op of cell k has been granted.

Each receive unit publishes its frontier (gg_frontier_t) from a flop. From the
cycle after its frame's first cell is taken, ``active`` is set, ``head_cell``
is the frame's head cell and ``cells`` counts the frame's cells whose write op
has been granted, but a cell whose op carries no link (``link_en`` clear, the
frame's last) is counted only with ``ended``, even when its op was queued at
its fourth word, as when the frame reaches MAX_FRAME_LEN or finds no spare cell
there. Once the frame has ended and its last write op has been granted,
``ended`` is set with the frame's length and error. A frame that stops being
stored early (oversize, no spare cell, the reception bound) is shown ended at
that point with ``error`` set and the bytes stored as its length, so its
started copies end at once, while its EOF record still leaves at the last beat
or the bound. The last cell is counted in the same cycle as ``ended`` is set,
so a cell counted while ``ended`` is clear is a full cell and not the frame's
last. It can still hold the frame's last bytes, when storing stopped on the
first beat of the cell taken after it (the reception bound, or an oversize beat
when MAX_FRAME_LEN mod 128 is 1 to 7). That empty cell is counted with
``ended``, and the frame is errored. The frontier shows the ended frame until
the next frame's first cell is taken, and at least for one cycle. A transmit
unit issues the read op of cell k of a cut-through copy only once the frontier,
or the completed descriptor, shows cell k written. So a read still never
overtakes the write of its cell.

Write ops of a frame in progress on a port with cut-through enabled, and every
continuing read of a cut-through copy, are in the buffer's bounded class with
the urgent reads (buffer section). With N_u bounded sources the wait of each
is at most B = floor((8 N_u - 1) / 7) cycles.

=====================================  =======  ===  ==  ==
Build                                  NUM_SRC  N_u  B   U
=====================================  =======  ===  ==  ==
13 ports, no preemption                13       25   28  10
13 ports, preemption on ports 8 to 11  17       29   33  11
16 ports, preemption on ports 8 to 11  20       35   39  13
=====================================  =======  ===  ==  ==

U is the transmit watermark, ceil((B + 6) / 4) + 1, which stays below the
FIFO's 16 words in every build.

Start rule
~~~~~~~~~~

gg_tx holds the first beat of a cut-through copy until the frontier leads it by
enough to cover the write and read grant waits and the largest tag-edit shift
at the egress rate. With tpb the egress port's time per byte, the lead is
K = 2B + 9 cycles: B for the write of the next cell, B for its read, and nine
cycles for the frontier's two flops, the read latency, the transmit pipeline
and the 4-byte shift of a stripped tag. Two cases:

* Quarter rate (four times the egress rate is at most the ingress rate): the
  first beat may leave once the first cell is written and local time has
  reached the cycle the frontier showed it plus max(0, K x 3.125 ns - 96 x tpb).
* Otherwise (the egress is at most as fast as the ingress): the first beat may
  leave once the second cell is written and local time has reached the cycle
  the frontier showed it plus max(0, K x 3.125 ns - 128 x tpb).

The cycle the frontier showed it is taken as the first cycle in which gg_tx
sees the cells, which is later for a copy set up after they were written. Such
a copy often sees more cells than it needs, and each further cell puts 128
bytes more ahead of the reader, so the wait is reduced by 128 x tpb for each
cell beyond the first (quarter rate) or the second (otherwise), counting at
most three. With three further cells the wait is zero in every build. For
example, a copy from 10 Gb/s to 10 Gb/s that is set up with three cells
written waits 234.4 - 204.8 = 29.6 ns instead of 132.0 ns, and with four it
does not wait. A copy committed 24 cycles before the end of the frame ahead
then starts without a gap. If the frame's end is known first, the copy starts
as a store-and-forward copy.
The hold is the start-not-before time of the transmit section, combined with
the selector's. The figures for the default build (K = 75 cycles, 234.4 ns):

====================  ==========  =========  =====================
Ingress to egress     Case        Wait       Gap limit (cycles)
====================  ==========  =========  =====================
10 Gb/s to 10 Gb/s    equal       132.0 ns   0
1 Gb/s to 1 Gb/s      equal       0          252
10 Gb/s to 1 Gb/s     quarter     0          219
====================  ==========  =========  =====================

The gap limit is the number of cycles by which the receive MAC may fall behind
its line pace, summed over the frame, without an underrun when every bounded
source waits its full bound. It is 16 x Te + wait - K for the equal case and
16 x (Te - Ti) + wait - K for the quarter case, with Te and Ti the beat times
at the egress and ingress rates (2.048 cycles at 10 Gb/s, 20.48 at 1 Gb/s). At
equal 10 Gb/s rates it is zero: the start rule then leaves no margin for a
late MAC when the buffer is at its worst, and every cycle by which the grant
waits fall short of 2B adds one cycle of margin. On an idle buffer the margin
is about 60 cycles.

The start rule and the gap limit hold for a transmit MAC that takes beats at
its line rate, one beat in Te. The transmit section lets a MAC take beats
faster, up to one per cycle, but gg_tx never drops ``tvalid`` inside a frame,
so it cannot pace a copy itself. Such a MAC empties the cells read ahead and
then finds no beat, and the copy ends as an underrun. For example, a 1,500-byte
frame cut through from 1 Gb/s port 0 to 1 Gb/s port 1 whose transmit MAC takes
a beat in every cycle sends its first two cells in about 35 cycles and then
waits 328 cycles for the third, so it underruns after 256 bytes. Tests that
expect no underrun therefore run the egress MAC at its line rate, and
cut-through must only be enabled on ports whose MAC keeps to its line rate.
The host port never takes cut-through copies.

Transmission
~~~~~~~~~~~~

gg_txsel judges a pending copy with the length MAX_FRAME_LEN + 4 that its head
shows, in every rule of the transmit section (gate guard band, wire end,
preemption). Only the maximum SDU is compared with MAX_FRAME_LEN, the longest
stored frame. When the frame's end is known before the copy is selected, the
head shows the real length and the copy is judged with it. When a selected copy
learns its end, gg_tx reports the real end on tx_txsel_busy_end. gg_tx holds
tx_txsel_ready low while it reads a copy whose end is not known, so the
selector commits the next copy only once it can project its start from that
real end.

gg_tx reads a cut-through copy at the pace of the frontier and takes the length
and error from the frontier, from ``qm_tx_cut_end`` or from the completed
descriptor, whichever shows them first. A copy whose frontier has moved on to
the next frame waits for the end from gg_qm. Its read ops carry copies + 1 for
the head cell and copies for every other cell.

An errored frame ends its copies in one of two ways, depending on timing:

* A copy that has started ends at once. Its next beat carries ``tlast`` and
  ``tuser`` and it counts in CUT_ERROR of its egress port.
* A copy that has not started by then is not sent. It counts in CUT_FLUSH.

When gg_tx lacks the next beat of a started cut-through copy, it ends the copy
the same way, counts it in CUT_ERROR and in UNDERRUN, and never drops
``tvalid`` inside a frame. A cut-through copy sent whole without error counts
in TX and in CUT_TX. So every admitted copy of a cut-through frame counts in
exactly one of TX, CUT_ERROR, CUT_FLUSH and TX_GATE_DROP.

A copy that ended early, or was flushed, reads the rest of its frame's cells as
the frontier shows them written, without sending, and so releases them. Its
port starts nothing else until the frame's last cell has been read, and the
released cells leave the egress accounting as for a transmitted copy.

Reception bound
~~~~~~~~~~~~~~~

On a port with cut-through enabled, a frame whose reception runs longer than
MAX_FRAME_LEN x tpb + 2,048 ns from its first beat, with tpb the port's time
per byte, is ended there as errored (DROP_RX_ERROR) and counts in RX_BOUND. Its
beats up to ``tlast`` are accepted and dropped. At 1,518 bytes that is 3.26 us
at 10 Gb/s and 14.19 us at 1 Gb/s. The bound limits how long a port whose copy
ended early waits for the frame's last cell.

Counters
~~~~~~~~

The cut-through counters are a counter set of their own (set 4), one entry per
port and kind, entry index port x 8 + kind, each a frame count and an octet
count of the frame's length.

====  =========  =================================================================
Kind  Name       Counts
====  =========  =================================================================
0     CUT_TX     copies of cut-through frames sent whole, on the egress port
1     CUT_ERROR  cut-through copies ended early with ``tuser``, on the egress port
2     UNDERRUN   the part of CUT_ERROR ended for a missing beat
3     CUT_FLUSH  cut-through copies of an errored frame flushed before their start
4     RX_BOUND   frames ended by the reception bound, on the ingress port
====  =========  =================================================================

CUT_TX counts the frame's length in its octet count. The other kinds count
frames only, and their octet counts stay zero. A copy counts in CUT_TX whether
it started before or after its frame's end was known.

Targets
~~~~~~~

On an idle egress port the first beat of a cut-through copy is offered within
48 cycles of the last beat of the frame's second cell at equal rates, and of
its first cell at quarter rate. Every port runs at line rate with cut-through
on and frames of every length from 64 to 1,518 bytes, without loss. Header
items and EOF records together stay within one lookup in two cycles (129-byte
frames on every port need 94.7 M lookups per second of 160 M).
