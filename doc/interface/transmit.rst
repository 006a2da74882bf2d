Transmission selection and transmit path
========================================

Each egress port has its own selector (gg_txsel) and transmit path (gg_tx).
The selector watches the eight class heads that gg_qm offers, picks the next
frame and dequeues it. gg_qm then hands the copy to gg_tx, which reads the
frame's cells from the buffer, edits the VLAN tag and sends the frame to the
MAC. The selector also tells gg_tx the window in which the frame may start,
and gg_tx holds the first beat until that window opens.

Selection
---------

Every cycle the selector judges all heads at one instant, the judged start J:

* on an idle port, J is now plus the lead of 24 cycles (75 ns);
* while a frame is on the wire, J is that frame's estimated end, or now once
  the estimate has passed and the MAC is still taking the frame.

A class qualifies when all of these hold at J:

* its head is valid and its eligibility time E is not later than J;
* its shaper credit, projected to J, is not negative (when the shaper is
  built and enabled for the class);
* its gate is open in the gate list entry that holds J, and the frame ends
  before that entry ends (when the time-aware gate is built and running).

The highest qualifying class wins and its head is dequeued at once. All times
are compared as 48-bit epoch-extended local times, modulo 2^48.

A dequeue is committed only in a cycle in which:

* no frame that was dequeued earlier is still waiting in gg_tx for its first
  beat, and gg_tx asserts tx_txsel_ready;
* the port is idle, or the estimated end of the frame on the wire is at most
  the lead ahead of now;
* at least QM_HEAD_LAT + 2 cycles have passed since the previous dequeue of
  the port, and no frame started in the previous cycle.

A head therefore stays in gg_qm until at most 24 cycles before its start, and
every head that is valid and qualifies in the commit cycle competes for it.
A committed frame is never replaced. Heads are registered once in the
selector, so a dequeue leaves two cycles after its head first appears.

For example, take an idle 1 Gb/s port. At cycle T a 1,518-byte class 5 head X
appears with E at T + 32 cycles. X does not qualify until J = now + 24 cycles
reaches E, at T + 8. If a class 7 head appears at T + 1, it is dequeued at
T + 3 and starts about 16 cycles after it appeared, and X follows it. A class 5
head with an earlier E that becomes the class head before T + 8 is taken the
same way. A class 7 head that appears after X was committed waits for X.

Start window
~~~~~~~~~~~~

With each dequeue the selector sends gg_tx a start window:

* not before: the head's E;
* latest start: the end of the gate entry minus the frame time, given only
  while the gate list runs (txsel_tx_start_bounded).

gg_tx releases the first beat into its output register once local time has
reached the not-before time, and only while the latest start is at least 4 ns
ahead. If the latest start passes first, for example because the MAC held the
previous frame 100 cycles longer than estimated, gg_tx pulses tx_txsel_miss
and keeps the frame and its prefetched words. The selector then judges that
frame alone, with its own class and length, until the gate has an entry that
holds it, and sends a new window with txsel_tx_start_retime set and no
dequeue. Frames of other classes wait behind it, because the transmit path is
in order.

Frame time
~~~~~~~~~~

The frame time is (max(L, 60) + 24) bytes at the port rate, which covers the
FCS, preamble and inter-frame gap. The selector takes the time per byte from
the rate_mbps field of the port's TBL_PORT_OUT entry. A write to that entry
starts a serial division of 8,000 × 2^16 by the rate, rounded up, which takes
30 cycles. After reset the selector assumes 10,000 Mb/s (0.8 ns per byte), so
software must write TBL_PORT_OUT for every port before traffic. Rates below
2 Mb/s saturate the time per byte. For the guard band the selector uses the
received length plus 4 bytes, because a tag may be added. gg_tx uses the exact
sent length for the estimated end.

Credit-based shaper
-------------------

Each class has a credit in bits with 16 fraction bits. It changes every clock
cycle:

* while the class transmits (from the cycle after its first beat is accepted
  until its estimated end), by the send slope, not below lo_credit;
* while the class waits (its head is valid, or its dequeued frame has not
  started), by the idle slope, not above hi_credit;
* for 19 cycles (QM_HEAD_LAT + 15) after a dequeue of the class, while gg_qm
  may hide the port's heads, the credit holds;
* otherwise a negative credit recovers by the idle slope up to zero, and a
  positive credit is cleared.

A class qualifies when credit plus 24 times the slope that applies (the send
slope while it transmits, else the idle slope) is not negative. Both products
are formed when the entry is written. Because the dequeue may come up to one
lead before the start, a frame can start with credit down to
-24 × idle_slope. Sending time is counted in whole cycles, so each frame
costs up to one extra cycle of send slope. A disabled class (enable = 0) keeps
zero credit and is never held back. The unit test checks a class at 250 Mb/s
on a 1 Gb/s port against the 802.1Q credit rules within these bounds and
measures 249.9 Mb/s.

.. list-table:: TBL_CBS entry, index port × 8 + class
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 31:0
     - idle_slope
     - unsigned, bits per cycle with 16 fraction bits (idleSlope × 3.125 ns × 2^16)
   * - 63:32
     - send_slope
     - signed, bits per cycle with 16 fraction bits ((idleSlope − port rate) × 3.125 ns × 2^16)
   * - 95:64
     - hi_credit
     - signed, whole bits
   * - 127:96
     - lo_credit
     - signed, whole bits
   * - 128
     - enable
     - shaping on for this class

The cycle is taken as 3.125 ns, so a trim of the local time rate scales the
slopes by the same amount.

Time-aware gate
---------------

The gate list runs on gPTP time in the shared gate list engine, with 64
entries per port in two banks. Writes to TBL_TAS_GCL go to the admin bank.
A TBL_TAS write with change set hands the admin parameters to the engine,
which makes the admin list oper at the base time, or at the first cycle
boundary base + n × cycle_time that is at least 512 ns ahead when the base
time is not. The last entry of a cycle, or any entry that runs past the cycle
time, ends at the cycle boundary. While no list runs, the gates take the
disabled state, which is all open after reset. A TBL_TAS write with enable
clear and change set stops the list.

The guard band is judged within the current entry only. A frame that would
run into the next entry is held even when the next entry keeps its gate open,
so two short open entries in a row never carry a frame longer than either
one. A gate that opens between now and J is seen only once its entry is
current, and a frame then starts about 16 cycles after the opening.

.. list-table:: TBL_TAS entry, index port
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 63:0
     - base_time
     - gPTP time in ns
   * - 95:64
     - cycle_time
     - ns, nonzero
   * - 102:96
     - list_len
     - entries, 1 to 64
   * - 110:103
     - disabled_gates
     - gate bits while no list runs, bit c for class c
   * - 111
     - enable
     - run the list
   * - 112
     - change
     - take the admin parameters; reads back as change pending

.. list-table:: TBL_TAS_GCL entry, index port × 64 + entry
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - gates
     - gate bit c open for class c
   * - 39:8
     - interval
     - ns

Reads of TBL_CBS, TBL_TAS and TBL_TAS_GCL are answered on txsel_csr_rsp one
cycle after the command, by the addressed port only. In a build without the shaper or the gate, the tables read as zero,
credit never blocks and the gates are always open.

Transmit path
-------------

gg_tx takes the copy, reads its cells in chain order and keeps the words in a
FIFO of 16 words (512 bytes). A cell is requested once its index is known (the
copy's head cell, or the link returned with the previous cell) and the FIFO
has room for its words after all words still in flight. The first cell is
requested with first set. Links of a frame's last cell are dropped.

Words are cut into 64-bit beats and the beats into 4-byte halves, which pass
a queue of eight halves. The tag edit works on the half at bytes 12 to 15.

.. list-table:: VLAN edit
   :header-rows: 1

   * - Received
     - Port in desc.untag_mask
     - Sent
   * - untagged
     - yes
     - unchanged
   * - untagged
     - no
     - tag 0x8100 inserted after the SA, length + 4
   * - tagged
     - yes
     - tag removed, length − 4
   * - tagged
     - no
     - tag rewritten

A sent tag carries VID = desc.vid, PCP = pcp_remap[desc.prio] of the port's
TBL_PORT_OUT entry (identity after reset) and DEI = 1 for a yellow frame, else
the received DEI (0 when a tag is inserted). The host port follows the same
rule as every other port, and m_tid carries desc.in_port on every beat of every
port. m_tuser is always 0.

The first beat of a frame is released when its window is open, at least 8
words of the frame have been granted (or all of them), and at least three
halves are queued (two when the frame keeps or gains its tag), or the frame's
last half is queued. tvalid then stays high to the end of the frame as long as
every later read op is granted in time. With 5 cycles from grant to first word
and 2 cycles from grant to link, at the full interface rate of one beat per
cycle this holds when the third cell of a frame is granted within 25 cycles of
its request and every later cell within 43 cycles. At the 10 Gb/s line rate
(one beat per 2.05 cycles) the bounds are 58 and 93 cycles.

On the first accepted beat gg_tx takes tb_ptp_now as the egress timestamp and
sets the frame's estimated end (tx_txsel_busy_end) to now plus its frame time.
One cycle after the last accepted beat it pulses tx_qm_release_valid with the
class and cell count, and tx_csr_evt_valid with the sent length. In the same
cycle it pulses tx_tb_ts_valid for a PTP event frame: the sent EtherType
(bytes 12 and 13, or 16 and 17 when tagged) is 0x88F7, the messageType in the
low nibble of the next byte is below 8, and the frame has at least six beats.
The sequenceId is taken from bytes 30 and 31 of the PTP header.

Until init_done, m_tvalid and tx_txsel_ready stay low.

Selector to transmit path signals
---------------------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Meaning
   * - txsel_tx_start_valid
     - to gg_tx
     - one cycle per dequeue or retimed window
   * - txsel_tx_start_retime
     - to gg_tx
     - the window replaces a missed one, no new frame follows
   * - txsel_tx_start_time
     - to gg_tx
     - not-before time, epoch-extended local time
   * - txsel_tx_start_bounded
     - to gg_tx
     - txsel_tx_start_latest applies
   * - txsel_tx_start_latest
     - to gg_tx
     - latest start, epoch-extended local time
   * - txsel_tx_tpb
     - to gg_tx
     - time per byte, ns with 16 fraction bits
   * - tx_txsel_ready
     - to gg_txsel
     - no dequeued frame waits for its first beat
   * - tx_txsel_started
     - to gg_txsel
     - first beat of a frame accepted
   * - tx_txsel_miss
     - to gg_txsel
     - the waiting frame passed its latest start
   * - tx_txsel_busy
     - to gg_txsel
     - a frame is on the wire by estimate or still being taken
   * - tx_txsel_busy_class
     - to gg_txsel
     - class of that frame
   * - tx_txsel_busy_end
     - to gg_txsel
     - its estimated end, epoch-extended local time

Measured results
----------------

The unit testbench drives one port with a queue model (copy 4 cycles after the
dequeue), a buffer model (first word 3 cycles after the grant) and a MAC model.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
   * - 64-byte frames, tready always high
     - 21.5 cycles per frame (10 Gb/s)
     - 16 to 17 cycles per frame
   * - head valid to first beat, idle port
     - 2 + 3 + 8 cycles in the latency budget
     - 16 cycles (2 selector, 4 queue model, 10 transmit path with 3 in the buffer model)
   * - preselected head, E to first beat
     - 3 cycles
     - at most 3 cycles
   * - class 2 at 250 Mb/s, 1 Gb/s port
     - 250 Mb/s
     - 249.9 Mb/s

At the top level the switch tests measure an idle store-and-forward latency of
38 cycles (limit 48), at most 2 cycles from E to the first beat for a shaped
multicast frame to 13 idle ports (limit 16), and line rate for 64-byte frames
on every port.
