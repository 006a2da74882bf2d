Receive ports
-------------

Each port has its own gg_rx. It takes one 64-bit beat per cycle from the MAC,
packs four beats into a 256-bit word and stages the words in an eight-word ring
until gg_bm has taken the write op of their cell. A frame is stored in 128-byte
cells, and each cell comes from a small queue of cells that the port has already
allocated, so a cell start never waits for gg_bm. While the beats go by, the
unit parses the header. At the last beat it closes the frame's end-of-frame
record, which goes to the merge in gg_psfp once the frame's last write op has
been granted.
On a network port with cut-through enabled the unit also sends a header item
when the first cell is complete, and every eMAC unit of a network port
publishes its write frontier (cut-through forwarding section).

A preemption port has a second gg_rx on its pMAC receive interface (parameter
``PMAC`` = 1), which reports the same port number. The MAC merge delivers the
reassembled preemptable frame there, with gaps of any length between its
fragments (``s_tvalid`` low), while express frames arrive whole on the eMAC
interface in between. Everything in this section applies to the pMAC unit as
well, with the additions given under Preemptable frames.

Frame byte ``i`` is stored in cell ``i / 128`` of the frame, in word
``(i mod 128) / 32`` of that cell, at bits ``8j+7:8j`` with ``j = i mod 32``.
Bytes of the last word past the end of the frame are undefined.

Ports
~~~~~

=====================  ===  =====================================================
Signal                 Dir  Meaning
=====================  ===  =====================================================
s_tvalid, s_tready     in   MAC client handshake, one beat per cycle at most
s_tdata, s_tkeep       in   Beat, byte 0 of the beat in bits 7:0
s_tlast, s_tuser       in   Last beat of the frame, MAC error at the last beat
s_tdest                in   Host port only: bit 4 direct flag, bits 3:0 port
csr_dcmd_valid, _dcmd  in   Direct table command, read by the pMAC unit only
csr_cut_cfg            in   Cut-through configuration, ``enable[PORT_ID]`` only
txsel_rx_tpb           in   Time per byte of the port, for the reception bound
rx_bm_alloc_req        out  Asks gg_bm for one cell
bm_rx_alloc_gnt        in   Allocation answered, with ``bm_rx_alloc_ok`` and cell
rx_bm_wr_req, _wr      out  Write op of one cell (gg_wr_req_t)
bm_rx_wr_gnt           in   Write op taken
rx_bm_wr_data          out  Word k of the taken op in cycle T + 1 + k
rx_psfp_last           out  Pulse in the cycle a record is queued
rx_psfp_eof_valid      out  Record offered (gg_eof_t), end-of-frame or header item
psfp_rx_eof_ready      in   Record taken
rx_tb_ts_valid, _ts    out  PTP event arrival timestamp, one-cycle pulse
rx_tx_frontier         out  Write frontier (gg_frontier_t), from a flop
rx_csr_bound_evt       out  One-cycle pulse per frame ended by the reception bound
=====================  ===  =====================================================

MAC interface
~~~~~~~~~~~~~

Every beat but the last carries eight bytes, and its ``s_tkeep`` is ignored.
On the last beat ``s_tkeep`` must have its ones packed from bit 0 (for example
``0x07`` for three bytes), and only their number is used. ``s_tuser`` is sampled
on the last beat only.

``s_tready`` comes from a flop. It is high in cycle c when ``init_done`` was
high in cycle c − 1 and, after the pushes and pops of cycle c − 1, none of the
staging queues is full: the word ring holds fewer than 8 words, the write-op
queue fewer than 8 ops and the record queue fewer than 4 records. At one
beat per cycle, back-to-back 64-byte frames included, it therefore stays high
as long as each write op is granted within 12 cycles of its request and each
record is taken within 16 cycles of being offered. A beat is never refused
because a cell is missing, so a full buffer never stops the MAC.

Header parse
~~~~~~~~~~~~

The fields come from fixed byte offsets of the frame, with the most significant
byte first. Bytes 12 and 13 decide whether the frame is VLAN tagged (0x8100).
An R-TAG (0xF1C1) is recognized at bytes 12 and 13 of an untagged frame or at
bytes 16 and 17 of a tagged one. The two bytes behind the last recognized tag
are the EtherType. Only one VLAN tag and one R-TAG are parsed, and anything
else that follows them is seen as the EtherType (a second 0x8100, or 0xF1C1
behind an R-TAG, for example). An R-TAG is never looked for in front of a VLAN
tag, so bytes 12 to 17 holding an R-TAG and then 0x8100 give an untagged frame
with an R-TAG and EtherType 0x8100.

====================  ===============  ===============  ===============  ===============
Field                 Plain            VLAN tag         R-TAG            VLAN tag, R-TAG
====================  ===============  ===============  ===============  ===============
da                    bytes 0 to 5     bytes 0 to 5     bytes 0 to 5     bytes 0 to 5
sa                    bytes 6 to 11    bytes 6 to 11    bytes 6 to 11    bytes 6 to 11
vlan_tagged           0                1                0                1
pcp, dei, vid         0                byte 14 bits     0                byte 14 bits
                                       7:5, bit 4,                       7:5, bit 4,
                                       then bits 3:0                     then bits 3:0
                                       and byte 15                       and byte 15
rtag                  0                0                1                1
rtag_seq              0                0                bytes 16, 17     bytes 20, 21
etype                 bytes 12, 13     bytes 16, 17     bytes 18, 19     bytes 22, 23
ptp                   etype 0x88F7     etype 0x88F7     etype 0x88F7     etype 0x88F7
ptp_msg_type          byte 14 bits     byte 18 bits     byte 20 bits     byte 24 bits
                      3:0              3:0              3:0              3:0
ptp_seq_id            bytes 44, 45     bytes 48, 49     bytes 50, 51     bytes 54, 55
====================  ===============  ===============  ===============  ===============

The payload starts at byte 14, 18, 20 or 24 in the four columns. The reserved
bytes of the R-TAG are ignored. A PTP event frame behind an R-TAG is still
timestamped, because ``ptp`` follows the EtherType behind the tag.
``ptp_msg_type`` and ``ptp_seq_id`` are zero when ``ptp`` is 0. A field whose
bytes lie past the end of the frame is undefined, and so is the whole header of
a runt. The frame is stored as received, with its tags.

On the host port (the last port) the record also carries ``s_tdest`` of the
first beat, bit 4 as ``direct`` and bits 3:0 as ``direct_port``. Every other
port sets both to zero.

Timestamps
~~~~~~~~~~

Let F be the cycle in which the first beat of a frame is accepted and L the
cycle of its last beat. The record's ``arrival`` is ``tb_now`` of cycle F and
its ``t_eof`` is ``tb_now`` of cycle L. ``rx_psfp_last`` is high in cycle L
for every frame, errored ones included, and in the cycle a header item is
queued. For a frame ended by the reception bound, L is the cycle the bound
ends it.

In cycle L + 1, ``rx_tb_ts_valid`` pulses for a frame that is PTP, has a
``ptp_msg_type`` below 8 and ends with drop reason ``DROP_NONE``. The event
carries ``ptp_msg_type``, ``ptp_seq_id`` and ``tb_ptp_now`` of cycle F.

Cells and write ops
~~~~~~~~~~~~~~~~~~~

The port keeps up to two allocated spare cells. It holds
``rx_bm_alloc_req`` high whenever it has fewer than two spares, also during
initialization, so every port has both spares by the time ``s_tready`` rises.
A refused request is simply asked again in the next cycle. The first beat of a
frame takes the oldest spare for cell 0. Cell k + 1 is taken at beat 16k + 15,
the last beat of cell k, if that beat is stored, does not carry ``s_tlast`` and
leaves the frame shorter than ``max_frame_len`` (a longer frame turns oversize
at its next beat, so it needs no further cell). A frame therefore never holds
more than ceil(``max_frame_len`` / 128) cells. Spare cells belong to the port
in gg_bm's accounting, and they stay with the port from one frame to the next.
With two spares, a port at one beat per cycle sees a missing cell only after a
refusal, or when an allocation request waits 15 cycles or more for its grant
with frames of 64 bytes or more.

A cell gets exactly one write op. It is queued when the cell's fourth word is
staged or when the frame stops being stored (its last beat, the beat at which
it turns oversize, or the reception bound). The op carries the cell and the
number of words the cell holds (1 to 4, a partial last word counts as one). A
cell that was taken ahead and gets no beat before the frame stops still gets an
op of one word, whose data are undefined. The op of a cell that was followed by
a next cell at its last beat has ``link_en`` = 1 and ``next_cell`` set to that
cell, so the link of every cell but the frame's last is written with the cell's
own write op. ``urgent`` is set on every op of a frame whose first beat was
accepted while the port's cut-through enable was set. Ops are requested in the
order they were queued. After a grant in cycle T for an op of w words, word k
is driven in cycle T + 1 + k and ``rx_bm_wr_req`` stays low until cycle
T + w.

Errors
~~~~~~

The unit finds four reasons to drop a frame. When several apply, the record
carries the first one in this list:

===================  ===========================================================
Reason               Condition
===================  ===========================================================
DROP_RX_ERROR        ``s_tuser`` high on the last beat, or the reception bound
DROP_RX_OVERSIZE     length above ``max_frame_len``
DROP_RX_RUNT         length below the header: 14 bytes, plus 4 with a VLAN tag
                     and 6 with an R-TAG (14, 18, 20 or 24 bytes)
DROP_RX_NOBUF        a cell start found no spare cell
DROP_RX_PMAC_LIMIT   pMAC unit only: reception took longer than the port's limit
===================  ===========================================================

A frame with ``s_tuser`` or a runt is stored like a good frame. An oversize
frame is stored up to the beat that takes its byte count above
``max_frame_len``. That beat and every later one are dropped, and the open cell
gets its write op with the words staged so far. A frame that finds no spare
cell, at its first beat or at the last beat of a cell, loses every beat of the
cell that got none and the rest of the frame, without any backpressure, and it
keeps the cells it already has. In both cases the port goes on counting bytes
to the last beat.

Every frame, errored or not, yields exactly one record. The record of an
errored frame lists every cell the frame was given, so gg_qm can hand them to
the discard walker. Its ``cell_cnt`` can be zero, for example when the very
first beat found no spare cell.

End-of-frame record
~~~~~~~~~~~~~~~~~~~

=============  ==============================================================
Field          Value
=============  ==============================================================
port           PORT_ID
head_cell      first cell of the frame, zero when ``cell_cnt`` is zero
tail_cell      last cell of the frame, zero when ``cell_cnt`` is zero
cell_cnt       cells given to the frame
len            bytes from the first to the last beat, at most 16,383
arrival        ``tb_now`` of cycle F
t_eof          ``tb_now`` of cycle L
hdr            parsed header
direct         host port: ``s_tdest[4]`` of the first beat, else 0
direct_port    host port: ``s_tdest[3:0]`` of the first beat, else 0
pmac           1 in the pMAC unit of a preemption port, else 0
header         0
announced      1 when the frame made a header item, else 0
drop           reason from the table above, or DROP_NONE
=============  ==============================================================

Records leave in the order they were queued, so a header item leaves after the
record of the frame before and ahead of its own frame's record. A record is offered from the cycle after the
grant of the frame's last write op, and never before cycle L + 1. Without
waiting for gg_bm, a frame with cells is therefore offered in cycle L + 2 at
the earliest and a frame without cells in cycle L + 1. Once offered, the record
stays valid and unchanged until ``psfp_rx_eof_ready`` takes it.

Example: a 64-byte untagged frame accepted in cycles 100 to 107 has one cell
with two words. Its write op is queued at the end of cycle 107 and requested in
cycle 108. If gg_bm grants it in cycle 108, the words are on
``rx_bm_wr_data`` in cycles 109 and 110 and the record is offered from cycle
109, with ``arrival`` taken in cycle 100 and ``t_eof`` in cycle 107.

Header item
~~~~~~~~~~~

The eMAC unit of a network port (never the host port, never a pMAC unit)
samples the port's bit of ``csr_cut_cfg.enable`` with the first beat of every
frame. If it was set, the unit queues a header item at beat 15, the last beat
of the frame's first cell, when that beat is stored, does not carry
``s_tlast`` and takes the frame's second cell. The frame is then longer than
128 bytes, and no error is known yet. The header item is a record with these
fields, and it is released like an end-of-frame record, from the cycle after
the grant of the first cell's write op.

=============  ==============================================================
Field          Value
=============  ==============================================================
port           PORT_ID
head_cell      first cell of the frame
tail_cell      0
cell_cnt       0
len            0
arrival        ``tb_now`` of cycle F
t_eof          ``tb_now`` of the cycle of beat 15
hdr            parsed header, as in the end-of-frame record
direct, pmac   0
header         1
announced      0
drop           DROP_NONE
=============  ==============================================================

``rx_psfp_last`` is high in the cycle of beat 15, so the merge orders the
header item by that cycle as it orders an end-of-frame record by cycle L.

Write frontier
~~~~~~~~~~~~~~

Every eMAC unit of a network port publishes ``rx_tx_frontier`` from a flop, for
every frame that has at least one cell, whatever its enable. The pMAC units
and the host port drive it to zero.

=========  ===================================================================
Field      Value
=========  ===================================================================
active     1 from the cycle after the first frame's cell 0 is taken
head_cell  cell 0 of the frame shown
cells      write ops of that frame granted up to the cycle before, but the
           frame's last cell only once ``ended`` is set
ended      the frame has ended or stopped being stored, and its last write op
           has been granted
len        the bytes stored while ``ended`` is set, else 0
error      1 while ``ended`` is set and the record's ``drop`` is not DROP_NONE
=========  ===================================================================

A frame that stops being stored before its last beat (it turns oversize, a cell
start finds no spare cell, or the reception bound ends it) is shown ended as
soon as the write op of its last cell has been granted, with ``error`` set and
every cell counted, so that copies already started end at once. Its record still
waits for the last beat or the bound. For a frame stored to its last beat,
``len`` equals the record's ``len``.

A frame is shown from the cycle after its cell 0 is taken, if the frame shown
before has ended and has been shown ended for at least one cycle. Otherwise it
is shown from the cycle after that happens. The ended frame stays shown, with
``cells`` equal to its cell count, until the next frame is shown. Within one
frame ``cells`` never falls, and once ``ended`` is set the frontier does not
change until the next frame is shown. Write ops are granted in order, so the
frame before is always complete by the time the next one's first op is
granted, and the next frame is normally shown within a cycle of that. If a
further frame takes its cell 0 while one is still waiting to be shown, the
waiting frame is never shown and the newer one takes its place. That needs a
whole frame to arrive while a write op waits, and a transmit unit then takes
that frame's end from gg_qm.

Example: a 200-byte frame with ``s_tvalid`` high from cycle 100 takes cell 0
in cycle 100 and cell 1 in cycle 115, and its last beat is in cycle 124. The
frontier shows it from cycle 101 with ``cells`` = 0, if the frame before was
already shown ended. If the write op of cell 0 is granted in cycle 116 and that
of cell 1 in cycle 126, ``cells`` is 1 from cycle 117, and the frontier shows
``ended`` with ``cells`` = 2 and ``len`` = 200 from cycle 127.

Reception bound
~~~~~~~~~~~~~~~

A frame whose enable was sampled set is given the deadline
``tb_now + max_frame_len x tpb + 2,048 x 2^16`` in cycle F, with tpb the
port's ``txsel_rx_tpb``. The product is recomputed in every cycle in two
stages, so a change of ``max_frame_len`` or of the port's rate takes two cycles
to apply, and it is capped at 2^38 local time units. In the first cycle with
``s_tready`` high in which ``tb_now`` has passed the deadline (taken without
wrap, as for the pMAC limit), the unit ends the frame. It queues the record
with DROP_RX_ERROR, ``len`` as the bytes stored so far and every cell the frame
was given, closes the open cell, raises ``rx_psfp_last`` and pulses
``rx_csr_bound_evt`` in the next cycle. A beat accepted in that cycle is
dropped. Every later beat up to and including the one with ``s_tlast`` is
accepted and dropped, with ``s_tready`` as usual, and the next frame starts
after it. A frame that was not cut-through enabled at F is never ended by the
bound.

Preemptable frames
~~~~~~~~~~~~~~~~~~

In the pMAC unit, F is the cycle of the frame's first beat on the pMAC
interface and L the cycle of its last, so ``arrival`` covers the whole
reassembled frame. The length, the maximum frame length, the runt rule and the
cell layout apply to the reassembled frame. A reassembly error is reported by
the MAC as ``s_tuser`` on the last beat, which gives DROP_RX_ERROR.

A link partner can hold a preemptable frame between fragments for as long as it
likes, and a frame whose E derives from a very old arrival would fall outside
the time compare window of gg_ats and gg_qm. The pMAC unit therefore drops a
frame when

``t_eof - arrival > limit x 2^16``

in local time units, taken without wrap, where ``limit`` is the port's
reception time limit in ns. The frame is stored as usual and its record
carries DROP_RX_PMAC_LIMIT, unless an earlier reason of the error table
applies. A frame of one beat is never dropped by the limit.

The limit is bits 37:16 of the port's TBL_PREEMPT entry. The pMAC unit takes
it from every direct WRITE to TBL_PREEMPT with index equal to the port
(``csr_dcmd``). Its reset value is 524,288 ns (0x08_0000), the arrival margin M
of the configuration bounds. A frame is judged by the limit held in cycle F, so
a WRITE whose ``csr_dcmd_valid`` is in cycle F - 1 or earlier applies to it and
a later one only to the next frame.

A frame from the pMAC interface reaches the shaper with ``now - a`` up to
``limit x 2^16`` plus the pipeline margin, for which the arrival margin M is
used. The bound on every instance that such frames reach therefore becomes

``limit x 2^16 + M + max(burst_i, lmax_i) <= H``

with H = 2^38 and M = 2^35 local time units, so the limit must not exceed
3,670,016 ns minus ``max(burst_i, lmax_i)`` in ns. With the tables as they
are after reset (no instance has a burst or rate), the largest legal limit is
3,670,016 ns (0x38_0000). For example, frames that reach an instance with a
160 us burst time and a 1.2 ms L/CIR allow a limit of at most 2,470,016 ns.
The register takes any 22-bit value, and above the legal limit E and discards
are not specified. The reset value leaves ``max(burst_i, lmax_i)`` up to
3.146 ms.

The pMAC unit reports the arrival timestamp of a PTP event frame like the eMAC
unit does, on its own source of gg_tb (time section).

Reset
~~~~~

A reset drops the frame being received, the staged words, the queued records
and the spare cells. After reset ``s_tready`` rises in the cycle after
``init_done``.

Assertions
~~~~~~~~~~

gg_rx_chk is bound into every gg_rx. It checks that the spare, op and record
queues never overflow or underflow, that the ring never takes a word when full,
that grants come only with requests, that every write op has one to four words
and is requested only after the previous op's words are out, that ``s_tready``
stays low before ``init_done``, that a record stays stable while it waits,
that a record without a drop reason has at least one cell, and that only a
pMAC unit sets ``pmac`` or gives DROP_RX_PMAC_LIMIT. For cut-through it checks
that a header item comes only from an enabled frame at beat 15 with one cell
taken, that each header item is followed by its own announced record, both
where records are queued and where they are taken, that ``cells`` never falls
and an ended frontier never changes within one frame, that every frame with a
cell gives the frontier exactly one end no later than its record and queues no
write op after it stops being stored, that an ended frontier never shows more
bytes than its cells hold, that a new frame is shown only after the old one
was shown ended, and that the units that never cut through make no header
item, frontier or bound.
