Transmission selection and transmit path
========================================

Each egress port has its own selector (gg_txsel) and transmit path (gg_tx).
The selector watches the eight class heads that gg_qm offers, picks the next
frame and dequeues it. gg_qm then hands the copy to gg_tx, which reads the
frame's cells from the buffer, edits the VLAN tag and the R-TAG and sends the
frame to the MAC. The selector also tells gg_tx the window in which the frame
may start, and gg_tx holds the first beat until that window opens.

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
* its gate is open and the frame ends no later than the time at which the
  gate next closes, counted from J or from the wire end of the frames ahead
  of it if that is later (when the time-aware gate is built and running, see
  Guard band);
* its length is within the maximum SDU of its class.

The highest qualifying class wins and its head is dequeued at once. A head
longer than the maximum SDU of its class also takes part, regardless of E,
credit and gate, and when it wins it is dequeued and dropped (see Dropped
copies). All times are compared as 48-bit epoch-extended local times, modulo
2^48.

A dequeue is committed only in a cycle in which:

* no frame that was dequeued earlier is still waiting in gg_tx for its first
  beat or its drop, and gg_tx asserts tx_txsel_ready;
* the port is idle, or the estimated end of the frame on the wire is at most
  the lead ahead of now;
* at least QM_HEAD_LAT + 2 cycles have passed since the previous dequeue of
  the port, and no frame started or was dropped in the previous two cycles;
* the gate list walk of the current entry is complete (while a list runs).

A head therefore stays in gg_qm until at most 24 cycles before its start, and
every head that is valid and qualifies in the commit cycle competes for it.
A committed frame is never replaced. Heads are registered once in the
selector, together with every compare against J, so a dequeue leaves two
cycles after its head first appears.

On a preemption port the selector has a second channel for the pMAC, and
every class is dequeued on the channel it is bound to. While preemption is
inactive the two channels act as the one selector described here. While it is
active each channel commits on its own, a preemptable class is judged against
the port's wire end and the next hold as well as its own gate, and the
express guard band grows by the piece of a pMAC frame that cannot be cut. The
frame preemption section gives these rules (Modes, Wire model, Express
first-beat bound, Preemptable classes and the hold).

For example, take an idle 1 Gb/s port. At cycle T a 1,518-byte class 5 head X
appears with E at T + 32 cycles. X does not qualify until J = now + 24 cycles
reaches E, at T + 8. If a class 7 head appears at T + 1, it is dequeued at
T + 3 and starts about 16 cycles after it appeared, and X follows it. A class 5
head with an earlier E that becomes the class head before T + 8 is taken the
same way. A class 7 head that appears after X was committed waits for X.

Start window
~~~~~~~~~~~~

With each dequeue the selector sends gg_tx a start window, in the cycle after
txsel_qm_deq_valid:

* not before: the head's E;
* latest start: the time at which the class's gate next closes, minus the
  frame time and the first-beat hold of 16 cycles (see Guard band). It is
  given only while the gate list runs and the class's gate closes somewhere in
  the list (txsel_tx_start_bounded).

gg_tx releases the first beat into its output register once local time has
reached the not-before time, and only while the latest start is at least 4 ns
ahead. If the latest start passes first, for example because the MAC held the
previous frame 100 cycles longer than estimated, the copy is dropped. It never
waits for a later window, so a late frame can never hold the port or the
classes behind it.

Dropped copies
~~~~~~~~~~~~~~

A copy is dropped for one of two reasons:

* it missed its latest start in gg_tx;
* its length L is above the maximum SDU of its class when it wins a commit
  (txsel_tx_start_drop).

A dropped copy goes through the transmit path like a sent one, but none of its
beats reach the MAC. Its cells are read from the buffer in chain order, so the
buffer frees them by the usual read count, and the words are discarded at one
beat per cycle. One cycle after its last word is discarded, gg_tx pulses
tx_qm_release_valid with the class and cell count, exactly as for a sent copy,
and tx_csr_drop_valid with tx_csr_drop_len = L. The copy is counted as
TX_GATE_DROP on its egress port, and never as TX. No timestamp is taken.

The drop starts as soon as the output register is free, that is at once on an
idle port or when the MAC accepts the last beat of the frame before it. From
then on, the port counts as busy for selection until the estimated end of the
drain, now + (ceil(L_sent / 8) + 4) cycles, or until the last word is
discarded if that comes later. The selector goes on judging the other classes
during the drain, and the next frame is committed 24 cycles before the
estimated drain end. A drain charges no shaper credit.

For example, on a 1 Gb/s port the MAC holds tready low for 2 us on a class 0
frame. The class 3 frame committed behind it passes its latest start while it
waits, and is dropped when the class 0 frame ends. Its 1,518 bytes drain in
about 194 cycles (0.6 us), and a class 7 frame that was waiting starts right
after.

Timing of the transmit order
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The order of frames on a port is decided at the commits, and the rules above
decide each commit from the heads and J alone. A reference model sees the
ports but not every internal cycle, so these are the freedoms it must allow,
each with its bound. A commit in cycle C shows as txsel_qm_deq_valid in C + 1.

.. list-table::
   :header-rows: 1

   * - Freedom
     - Bound
   * - Head visibility. A head shown by gg_qm in cycle t is judged in a
       commit from cycle t + 1 and can be dequeued in t + 2. A head shown in
       t + 1 or later is not part of a commit in t + 1.
     - 1 cycle
   * - Lead of the dequeue. In a commit in cycle C, J is now of cycle C - 2
       plus 24 cycles on an idle port, or the estimated end of the frame on
       the wire as seen in C - 2 (or now of C - 2 when that end has passed).
     - J at most 22 cycles after now of the commit cycle on an idle port
   * - Earliest commit after a frame. The next commit is no earlier than three
       cycles after the previous frame's first beat is accepted or its drop
       starts, QM_HEAD_LAT + 2 = 6 cycles after the previous commit, and the
       cycle C in which its estimated end is at most now(C - 2) + 25 cycles.
     - first cycle that meets all three
   * - Gate entry change. A new gate entry is judged in commits from 5 cycles
       after the cycle in which gPTP time reaches its start. While J lies past
       the end of the current entry, no class qualifies, so a commit near a
       gate change can wait up to 29 cycles.
     - 5 cycles
   * - List swap. When a new list becomes oper, no commit is made until the
       walk of its first entry is complete.
     - list_len + 10 cycles after gPTP time reaches the swap, plus two for
       each TBL_TAS_GCL read of the port in that time
   * - gPTP step. From the first entry change that the walk has not reached
       (Gate list walk after a gPTP step), no commit is made until the walk
       of the entry that the engine settles on is complete.
     - list_len + 4 cycles after the engine settles, plus two for each
       TBL_TAS_GCL read of the port in that time and one for the first-entry
       fetch of a list change
   * - List change. A stop or change is judged in commits from D + 3 on
       (Stopping and changing lists), D being the cycle in which it is
       handed to the engine. Earlier commits see the gates and windows of
       before.
     - 3 cycles
   * - Start after the dequeue. The first beat waits for E, the copy, its
       first 8 words and the output register, and is dropped if the latest
       start passes first.
     - 16 cycles after the commit or E, whichever is later, when the port is
       idle and the buffer grants each read within 4 cycles
   * - Start after the port frees. The port frees at the later of the
       estimated end of the frame on the wire and the cycle after its last
       beat is accepted. A head that is valid and qualifies in every cycle
       from 40 cycles before the port frees starts no later than 16 cycles
       after it frees. Its first beat may be offered up to 24 cycles before
       the estimated end, right after the last beat of the frame before it.
     - 16 cycles
   * - Queue entry. A copy that gg_ats hands to gg_qm on ``ats_qm_item`` in
       cycle t, and that is first in its queue, can be part of a commit from
       t + 6. Replication takes one port per cycle, so the copy for a port
       that k lower-numbered ports of the same frame precede waits k cycles
       longer.
     - part of every commit from t + 22 + k
   * - First beat after the commit. The first beat of a frame committed in
       cycle C is never offered before C + 8.
     - 8 cycles
   * - Credit while heads are hidden. gg_qm may hide a port's heads for up to
       QM_HEAD_LAT + NUM_SRC - 1 cycles after a dequeue. In that time the
       credit of the dequeued class may hold instead of rising by the idle
       slope or resting. Every other class whose head was valid before the
       gap waits through it, and its positive credit is never cleared there.
     - QM_HEAD_LAT + NUM_SRC - 1 cycles

A model can therefore compute, for each frame start on a port, the first
cycle at which a commit could be made, and accept as the next frame the
winner among the heads valid in some cycle from that cycle up to the commit
cycle that the bounds allow. Heads that appear later belong to the next
commit.

Frame time
~~~~~~~~~~

The frame time is (max(L, 60) + 24) bytes at the port rate, which covers the
FCS, preamble and inter-frame gap. The selector takes the time per byte from
the rate_mbps field of the port's TBL_PORT_OUT entry. A write to that entry
starts a serial division of 8,000 × 2^16 by the rate, rounded up, which takes
31 cycles. After reset the selector assumes 10,000 Mb/s (0.8 ns per byte), so
software must write TBL_PORT_OUT for every port before traffic. Rates below
2 Mb/s saturate the 28-bit time per byte at 2^28 - 1 units. For the guard
band the selector uses the head length L plus 4 bytes, because a VLAN tag may
be added, and the time per byte rounded up to 8 fraction bits, which keeps the
multiplier short and adds at most 6 ns to a 1,522-byte frame. A time per
byte that would round up past the largest such value (saturated rates) takes
it, 2^28 - 2^8 units. gg_tx uses the exact sent length and time per byte for
the estimated end.

The head length L is the stored frame length, plus 6 bytes for a copy that
gains an R-TAG (queues section, Heads). A copy can grow by 10 bytes only when it
gains both tags, and then L + 4 is exactly its sent length, so L + 4 bounds
every sent copy. L is also the length that the maximum SDU limits and that a
dropped copy counts. The credit-based shaper needs no length, because it
counts the cycles in which its class sends.

Credit-based shaper
-------------------

Each class has a credit in bits with 16 fraction bits. It changes every clock
cycle:

* while the class transmits (from the cycle after its first beat is accepted
  until its estimated end), by the send slope, not below lo_credit;
* while the class waits (its head is valid, its head was valid and has not
  been dequeued since, or its dequeued frame has not started), by the idle
  slope, not above hi_credit;
* for QM_HEAD_LAT + NUM_SRC - 1 cycles after a dequeue of the class, while
  gg_qm may hide the port's heads, the credit holds (20 cycles in the default
  build, where NUM_SRC is 17);
* otherwise a negative credit recovers by the idle slope up to zero, and a
  positive credit is cleared.

A head leaves its queue only when it is dequeued, so a class keeps waiting
while gg_qm hides its head after a dequeue of another class. IEEE 802.1Q
(8.6.8.2) clears a positive credit only when the queue is empty, and a hidden
head is not an empty queue. For example, class 7 sends a burst of 64-byte
frames while class 3 has a backlog and positive credit. After each class 7
dequeue gg_qm hides every head of the port for up to 20 cycles, and class 3
still earns the idle slope through that time, so it can spend the credit
once the burst ends. Only the dequeued class may be empty, and its credit
holds instead.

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

The MAC may take beats faster than the port's line rate, up to one beat per
cycle, and a MAC with a deep FIFO will. Frame starts are still paced by the
estimated end, because the next frame is committed at most the lead before
it, and the credit is charged from the first accepted beat to the estimated
end whatever the MAC does. The shaper therefore keeps its bounds on the
estimated transmission: every frame of a class starts with credit of at least
-24 × idle_slope, counted over the estimated transmissions. The frames may
reach the MAC up to 24 cycles earlier than that, and it is the MAC that spaces
them on the wire. The tx_cbs test runs its MAC at one beat per cycle on a
1 Gb/s port, 20 times the line rate.

A preemptable class on a preemption port keeps these rules with two
readings. It is charged from its first beat on the pMAC interface for its
whole frame time, also when the merge cuts the frame, and it earns the idle
slope while its frame waits behind the hold or the wire. The frame
preemption section states both and the bound they give (Credit-based
shaper).

Time-aware gate
---------------

The gate list runs on gPTP time in the gate list engine (gg_gcl, see Gate
control list engine below), with 64 entries per port in two banks. Writes to TBL_TAS_GCL go to the admin bank.
A TBL_TAS write with change set hands the admin parameters to the engine,
which makes the admin list oper at the base time, or at the first cycle
boundary base + n × cycle_time that is at least 512 ns ahead when the base
time is not. The last entry of a cycle, or any entry that runs past the cycle
time, ends at the cycle boundary. While no list runs, the gates take the
disabled state, which is all open after reset, and no frame has a latest
start.

Guard band
~~~~~~~~~~

A frame is judged against the time at which its class's gate next closes,
not against the end of the current entry. The open window of a class runs
over every consecutive entry in which its gate bit is set, through the cycle
boundary into the next cycle of the list. A class whose gate is open in every
entry of the running list never closes, so the guard band never holds it and
its frames carry no latest start. The frame time and J are those of the
selection above.

For example, a 1 Gb/s port runs four entries of 8 us. Class 0 is open in all
four and class 7 in entries 1 and 3 only. Class 0 never closes, so a
1,518-byte class 0 frame (12.3 us) is sent as soon as it wins, across entry
boundaries. A class 7 frame committed 3 us into entry 1 must end by the end
of entry 1, 5 us later, so class 7 takes frames up to 600 bytes at that
point.

A MAC with a deep FIFO takes the beats of a frame as fast as we offer them,
so the next frame's first beat can be accepted up to the lead before the frame
ahead of it has left the wire. That frame then goes on the wire only at the
wire end of the one ahead, and a chain of such frames drifts later on the wire
than their first beats. The selector therefore keeps the wire end of the
frames it has started, as the wire sends them. On each first beat accepted at
local time t, the wire end becomes the later of t and the previous wire end,
plus the frame time that gg_tx reports in tx_txsel_busy_end. A drop leaves the
wire end alone. The gate is judged from the later of J and the wire end, and
the entry test (J before the end of the current entry) applies to both.

For example, a 1 Gb/s port sends 95-byte class 1 frames back to back to a MAC
that takes every beat at once. Each first beat is accepted some cycles before
the estimated end of the frame ahead, and the wire falls further behind the
beats with every frame. Once it runs 600 ns behind, a class 1 frame whose
first beat would be accepted 900 ns before its gate closes does not fit,
because it would go on the wire 300 ns before the close and needs 952 ns.
The latest start that gg_tx checks stays as it is, because a frame that starts
after the wire end goes on the wire with its first beat.

The MAC must accept the first beat of a frame within 16 cycles (50 ns) of the
later of the cycle in which the beat is offered and the estimated end of the
frame before it (its accepted first beat plus its frame time). A MAC takes a
first beat once its line is free, after at most a few cycles of its own
pipeline, so the bound leaves room. The guard band covers it. The gate is
judged from J plus 16 cycles of local time (and from the wire end as above),
and the latest start is the close minus the frame time minus the same 16
cycles, so a first beat released at the latest start and held for the whole
bound still ends by the close. A MAC that holds a first beat longer can push
the frame past its close, which the gate cannot prevent.

For example, on a 1 Gb/s port a 64-byte untagged class 1 frame waits behind
the frame on the wire, whose estimated end is 780 ns before the class 1 gate
closes. The frame needs 736 ns by the guard band and 50 ns for the hold, so
it does not fit and waits for the next window. Had the frame ahead ended
800 ns before the close, it would fit, and with its first beat held for 16
cycles it would end on the wire 46 ns before the close.

To find the close times without searching the list, a walker (gg_txsel_walk)
runs one entry ahead. It keeps no list of its own. It reads the oper bank of
the engine's list RAM through the engine's read port, which serves software
reads of TBL_TAS_GCL first, then the engine's own fetches, and the walker in
the cycles that are left. While entry n is current, it walks the list from entry n + 1 at one entry per cycle, adding
up the entry times as the engine will run them, until every class that is
open in entry n + 1 has met an entry in which it is closed, or it has gone
once around the cycle. A class still open then never closes. When entry n + 1
becomes current, each of its open classes takes its close time from the walk
(the end of entry n + 1 plus the time the walk added after it). Classes that
stay open across the change get the same close time again. The gate of a
class is judged only while J lies before the end of the current entry, so a
gate that opens between now and J is seen once its entry is current.

The walk of one entry takes at most list_len + 4 cycles, plus two cycles for
each read of the port's TBL_TAS_GCL that falls in it (the read itself and the
engine fetch it delays) and one for the first-entry fetch of a list change.
The engine's own fetch of the next entry is otherwise made in the cycle in
which the walk starts, so it never delays the walker. The walk must be done
before its entry starts, which a 512 ns entry (164 cycles) leaves room for
with a 64-entry list and up to 47 such reads. Because one table command is in
flight at a time, software cannot come near that. When a new list becomes oper, the walker first walks
its entry 0, and no commit is made until that walk is done. Every running list
must therefore meet these configuration bounds:

* every entry, as it runs after the cut at the cycle end, lasts at least
  512 ns;
* cycle_time is at most 2^30 ns (1.07 s), so every close time lies within the
  compare range of local time;
* the admin list is not written while a change is pending (TBL_TAS reads back
  change set until the new list is oper).

A TBL_TAS change with enable set that is written while another change is
pending waits in the selector and is handed to the engine in the cycle after
the pending list becomes oper, so a pending change always names the list that
runs next. A change with enable clear is handed over at once and cancels a
waiting one.

Gate list walk after a gPTP step
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A step of gPTP time can move an entry change ahead of the walk. After a
forward step the engine runs through the entries that have already ended at
one every five cycles, which is faster than we can walk. When the engine
shows an entry whose walk is not done, the walker drops its walk and the
published entry, and no commit is made from then on. The engine has settled
in the first cycle in which it shows an entry that has not ended yet. In that
cycle the walker starts a walk of that entry itself, taking the time left in
the list cycle after it from the engine. The walk is complete at most
list_len + 3 cycles later, and commits resume in the cycle after, so a gated
class is never judged against a stale entry.

For example, a 1 Gb/s port runs eight 4 us entries, class 1 open in entries 0
to 3 and class 7 in entries 4 to 7. A step of +112 us, 2 us into entry 0,
lands 2 us into entry 4 three list cycles on. The engine shows the 28 entries
in between for five cycles each (140 cycles). The walk of entry 4 stops at
entry 0, where class 7 closes, so commits resume 9 cycles after the engine
settles, and a waiting class 7 frame starts within about 21 cycles after
that.

After a backward step the engine holds its entry until the end comes again,
and the walk stays current. A step of less than one entry moves at most one
change, and the walker recovers from it the same way.

The checker of the time-aware gate holds three assertions on the walk:

* a_walk_ahead fails when an entry becomes current before its walk is done,
  except from a step of gPTP time until the walk of the settled entry is
  complete. A step is any change of gPTP time other than 0 to 8 ns in one
  cycle. A smaller step moves an entry change by less than the margin that the
  list bounds leave the walk.
* a_walk_stale_held fails when an entry is published while the walk is stale.
* a_walk_recover fails when the walk of the settled entry takes longer than
  list_len + 3 cycles plus one for every cycle in which a walker read is
  refused.

gPTP and local time
~~~~~~~~~~~~~~~~~~~

The list runs on gPTP time, and J, E and the frame time are local times. The
selector moves every close time and the end of the current entry into local
time once per cycle, as now + (t_gPTP - gPTP now), with gPTP time taken in
whole ns. J and J + frame time are thus placed in the list by the offset
between the two times in the cycle of the judgement, as if both ran at the
same rate from then on. When the two increments differ by a relative rate r,
a frame ends up to (J + frame time - now) × r away from where the judgement
put it, which is below 0.2 ns for a 1,518-byte frame at 1 Gb/s and
r = 10 ppm. Software keeps the rates close by its trim and leaves that
margin in the gate list. The tx_tas_ptp_rate test runs gPTP time 0.1 % fast
and checks every frame against that bound.

Gate control list engine
~~~~~~~~~~~~~~~~~~~~~~~~

gg_gcl runs the gate list of one port. DEPTH sets the list length (64 here)
and STATE_W the width of a gate state (8). The list RAM has two banks. The
oper list runs from one, and writes and reads of TBL_TAS_GCL reach the other,
the admin list. When a change takes effect the banks swap, so the admin bank
then holds the old oper list until software writes it again. A new list must
be written completely before its change, and not while a change is pending.
Reset does not clear the list RAM, so an entry reads as undefined until it has
been written.

The RAM has one read port. Software reads win it, then the engine's fetch of
its next entry, then the fetch of a new list's entry 0, then the walker. Each
reader takes the read data in the cycle after its grant.

================  =========  ==============  ================================================
Signal            Direction  Width           Meaning
================  =========  ==============  ================================================
ptp_now           in         gg_ptp_time_t   gPTP time. Only the whole ns are used.
list_wr_en        in         1               Write admin entry list_wr_index.
list_wr_index     in         log2(DEPTH)
list_wr_state     in         STATE_W
list_wr_interval  in         32              Interval in ns.
list_rd_en        in         1               Read admin entry list_rd_index.
list_rd_index     in         log2(DEPTH)
list_rd_state     out        STATE_W         Read data, valid the cycle after a grant.
list_rd_interval  out        32              Read data, valid the cycle after a grant.
walk_rd_en        in         1               The walker asks to read oper entry
                                             walk_rd_index.
walk_rd_index     in         log2(DEPTH)
walk_rd_grant     out        1               The walker's read is made in this cycle.
config_change     in         1               Take the admin parameters below.
admin_enable      in         1               Run the list. When clear, or when cycle time
                                             or length is zero or length is above DEPTH,
                                             the gate stops at once and shows
                                             admin_init_state.
admin_init_state  in         STATE_W
admin_base_time   in         64              ns.
admin_cycle_time  in         32              ns.
admin_length      in         log2(DEPTH+1)   Entries used.
config_pending    out        1               A change waits for its cycle boundary.
pend_placed       out        1               The swap time of the pending change is known.
pend_from         out        64              Earliest possible swap, t + 512 ns.
pend_swap_time    out        64              Swap time, valid with pend_placed.
pend_first_state  out        STATE_W         Gates of the new entry 0, valid with
                                             pend_placed.
pend_first_end    out        64              End of the new entry 0, valid with
                                             pend_placed.
oper_enable       out        1               The oper list runs.
oper_bank         out        1               Bank of the oper list.
oper_cycle_time   out        32              Cycle time of the oper list.
oper_length       out        log2(DEPTH+1)   Length of the oper list.
oper_index        out        log2(DEPTH)     Current entry.
gate_state        out        STATE_W         Current state.
gate_end_time     out        64              gPTP ns at which the current entry ends,
                                             all ones when not running.
gate_cycle_end    out        64              gPTP ns at which the current list cycle
                                             ends.
gate_behind       out        1               gPTP time has reached gate_end_time.
gate_change       out        1               High in the first cycle a new entry is shown.
================  =========  ==============  ================================================

A change takes effect at the first cycle boundary of the new schedule that is
later than t + 512 ns, where t is the gPTP time (whole ns of ``ptp_now``) one
cycle before config_change. That boundary is admin_base_time when the base is
later, and otherwise base + n x cycle for the smallest such n. The engine
finds n with a serial remainder in about 70 cycles, which the 512 ns lead
covers. For example, with base 1,000 ns, cycle 250 ns and t = 10,000 ns, the
new list starts at 10,750 ns. Within a cycle the entries follow each other by
their intervals. An entry that would run past the cycle end is cut there, and
the last entry is stretched to it.

Every entry is shown for at least five cycles. The engine does not notice a
step of gPTP time, so after a forward step it catches up one entry every five
cycles, and after a backward step it holds the current entry until its end
time comes again. The walker recovers from either by itself (Gate list walk
after a gPTP step). A long backward step holds the gate in one entry for the
length of the step, and software can commit the schedule again to end that
sooner.

Maximum SDU
~~~~~~~~~~~

Each class has a maximum SDU (TBL_TAS_MAXSDU, as queueMaxSDU in IEEE 802.1Q).
A head whose length L is above it is dequeued at the next commit it wins and
dropped as described under Dropped copies, without waiting for E, credit or
its gate. A value of 0 means no limit. The limit applies whether a list runs
or not.

A head that can never fit an open window of its class is the reason for the
limit. The guard band needs (max(L + 4, 60) + 24) bytes of time and the
first-beat hold of 50 ns from J, and J can lie up to 40 cycles (125 ns) after
a gate opens. Software must therefore set, for every class that its list
closes, a maximum SDU such that the frame time of that length is at most the
class's longest open window minus 175 ns.
A head that still does not fit waits for its class only. Lower classes go on,
and the head is sent or dropped once a new list or limit makes room for it.

.. list-table:: TBL_TAS_MAXSDU entry, index port × 8 + class
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 13:0
     - max_sdu
     - bytes of L, 0 for no limit

Stopping and changing lists
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A TBL_TAS write with enable clear and change set stops the list. Let D be the
cycle in which the command is on csr_dcmd_valid. Every commit up to D + 2 is
judged with the gates of before, and every commit from D + 3 on with the
disabled gates, without a latest start. A commit in D + 3 shows as
txsel_qm_deq_valid in D + 4. This holds whether a list runs or not, and a
frame committed before D + 3 keeps the window it was given. A new list becomes
oper at its boundary as above. The walk of its first entry then holds commits
for at most list_len + 10 cycles.

A change with enable set that is written while no list runs brings its own
disabled gates, which hold until its list is oper. With D the cycle in which
its command is on csr_dcmd_valid, commits up to D + 2 are judged with the
gates of before, and commits from D + 3 on with the new disabled gates and the
cut below. For example, if the gates of before open every class and the change
closes class 7 in its disabled gates, a class 7 frame can still be dequeued in
D + 3, and none is dequeued from D + 4 on until the swap.

A frame never runs past a list swap into a gate that the new list closes. Let
D be the cycle in which a change with enable set is handed to the engine (the
cycle of its command, or the cycle after the swap it waited for). Commits up
to D + 2 see the running list uncut. For commits from D + 3 on, until the
swap, the gate is judged as follows:

* a class whose open window under the running list ends before the swap keeps
  that window;
* a class whose window reaches the swap, or that never closes in the running
  list, or that is open while no list runs, has its window end at the swap,
  unless the new list's entry 0 opens it;
* a class that the new list's entry 0 opens, and whose window reaches the
  swap, has its window end where that entry ends (at its interval, or at the
  new cycle end if that comes first). We stop there even when later entries
  keep the class open, because the walker reads the new list only once it is
  oper.

The current entry is taken to end at the swap, so no class qualifies with J
at or after the swap until the new list's entry 0 is current and walked. Every
such frame carries a latest start. Until the engine has placed the swap, about
70 cycles after D, it is only known to lie at or after t + 512 ns (t as in the
placement rule above), and the windows are cut there instead. A swap more than
2^30 ns ahead cuts nothing. A stop cancels the pending change, and with it the
cut, at D + 3 as above.

For example, a 1 Gb/s port runs four 6 us entries with gates 0x0f, 0xf0, 0x55
and 0xaa, and the new list has gates 0xc3, 0x3c and 0xff for 10, 10 and 4 us
with its swap S at a cycle boundary. At S - 3 us entry 3 (0xaa) runs. Class 3
is open there and in the old entry 0, but the new entry 0 closes it, so its
window ends at S and a 600-byte class 3 frame (4.9 us) waits for the new
entry 1 at S + 10 us. Class 7 is closed in the old entry 0 but open in the
new one, so its window runs to S + 10 us and a 1,000-byte class 7 frame
(8.2 us) is sent across the swap.

A frame committed before D + 3 keeps the window of the running list. To keep
such a frame from overrunning the swap, software writes a change at least the
longest frame time before its swap (12.3 us for 1,518 bytes at 1 Gb/s).

Assertions in the gate's checker check the cut in every cycle while a change
is pending: every class then has a close time (a_cut_bounded), and no close
time or entry end lies past the cut (a_cut_close, a_cut_entry).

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

Reads of TBL_CBS, TBL_TAS, TBL_TAS_GCL and TBL_TAS_MAXSDU are answered on
txsel_csr_rsp one cycle after the command, by the addressed port only. In a
build without the shaper or the gate, their tables read as zero, credit never
blocks, the gates are always open and no maximum SDU applies.

Transmit path
-------------

gg_tx takes the copy, reads its cells in chain order and keeps the words in a
FIFO of 16 words (512 bytes). A cell is requested once its index is known (the
copy's head cell, or the link returned with the previous cell) and the FIFO
has room for its words after all words still in flight. The first cell is
requested with first set. Links of a frame's last cell are dropped.

Words are cut into 64-bit beats and the beats into 2-byte units, which pass a
queue of 16 units. Every output beat takes four units. The tag edit works on
the units behind the SA: the stored VLAN tag and, for a frame with FRER, the
stored R-TAG are skipped, and the sent tags are pushed in their place. Because
every tag is a whole number of units, any combination of edits is a shift by an
even number of bytes and costs no extra pass. A source beat that gains more
than seven units (both tags sent, neither stored) is pushed in two cycles.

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
port. m_tuser is raised only on the early end of a cut-through copy (see
Cut-through copies).

The R-TAG edit of a copy on port p follows the descriptor (replication and
elimination section, Transmit):

.. list-table:: R-TAG edit
   :header-rows: 1

   * - desc.frer_en
     - desc.rtag_stored
     - desc.seq_valid, and p in desc.encode_mask
     - Sent
   * - 0
     - either
     - either
     - unchanged, a stored R-TAG is sent as stored
   * - 1
     - 0
     - yes
     - R-TAG inserted, length + 6
   * - 1
     - 1
     - yes
     - R-TAG rewritten
   * - 1
     - 1
     - no
     - R-TAG removed, length − 6
   * - 1
     - 0
     - no
     - unchanged

A sent R-TAG is 0xF1C1, two zero bytes and desc.seq, most significant byte
first, and it follows the sent VLAN tag, or the SA when the copy leaves
untagged. A stored R-TAG that is sent unchanged stays behind the VLAN tag as
edited. The sent length is the stored length plus the VLAN change of 0 or ±4
bytes and the R-TAG change of 0 or ±6 bytes. For example, a 100-byte frame
stored with a VLAN tag and an R-TAG that leaves a port untagged and outside
encode_mask is sent with 90 bytes, and the EtherType that followed the R-TAG
comes directly after the SA.

The first beat of a frame is released when its window is open, at least 8
words of the frame have been granted (or all of them), and either the frame's
last unit is queued or enough units are queued that the frame runs to its end
without a gap while one source beat arrives per cycle. With only source beat 0
pushed, that is 4 units plus the largest shortfall of the next one or two
pushes against four units each. With beats 0 and 1 pushed, it is 4 units plus
the shortfall of the push of beat 2, and after that 4 units. Beat 1 pushes
2 units, the sent tags and whatever of bytes 12 to 15 is not skipped. Beat 2
pushes 4 units less the skipped units that reach past byte 15.

.. list-table:: Release examples, with one source beat pushed per cycle
   :header-rows: 1

   * - Edit
     - Released with
     - Cycles after an unedited frame
   * - none, or only tags inserted or rewritten
     - beat 0 pushed, 4 units
     - 0
   * - VLAN tag stripped, R-TAG kept or rewritten
     - beats 0 and 1 pushed, 6 or 9 units
     - 1
   * - R-TAG stripped, copy sent untagged or tagged
     - beats 0 and 1 pushed, 6 or 8 units
     - 1
   * - VLAN tag and R-TAG stripped
     - beats 0 to 2 pushed, 7 units
     - 2

So the R-TAG edit adds at most one cycle to the same copy's VLAN edit, and only
when it strips a tag. tvalid then stays high to the end of the frame as long as
every later read op is granted in time.

To get the reads in time, gg_tx requests a continuing read (``first`` = 0) with
``urgent`` set while the FIFO holds fewer than U words, counting the words in
flight. The buffer grants an urgent read within B cycles (buffer section, Read
grant bound), and U = ceil((B + 6) / 4) + 1.

=====================================  ===  ==  ==
Build                                  N    B   U
=====================================  ===  ==  ==
13 ports, no preemption                13   14  6
13 ports, preemption on ports 8 to 11  17   19  8
16 ports, preemption on ports 8 to 11  20   22  8
=====================================  ===  ==  ==

These are the builds with EN_CUT = 0. With cut-through the write ops of the
network ports join the bounded class, so B and U follow N_u bounded sources
(Cut-through forwarding, Buffer), for example B = 33 and U = 11 in the default
build.

The level only falls while a read waits, so a read that has turned urgent stays
urgent until its grant. On an idle port the second cell of a frame is urgent
at once, because the FIFO holds only the first cell's four words. A
read that turns urgent at a pop finds U − 1 whole words left, 4(U − 1) beats,
which last B + 6 cycles or more at one beat per cycle. That covers the wait
and the three cycles from the grant to the first word, with three to spare.

At the 10 Gb/s line rate (one beat per 2.05 cycles) tvalid stays high in every
frame, however busy the buffer is. A reader whose reads stay urgent is granted
a cell at least once in every B + 1 cycles, while the line takes one in 33, so
the FIFO never falls below U − 1 words when a read turns urgent, and those
words last 57 cycles in the default build. The pMAC unit follows the same
rule.

The MAC may take beats faster than the line, up to one per cycle. A single
urgent read that waits the whole bound is then still covered, as shown above.
A frame that runs at one beat per cycle needs a cell every 16 cycles, though,
which the buffer can promise only with B + 1 <= 16, that is with at most 14
sources. In the default build, 17 transmit interfaces taking long frames at one
beat per cycle at once would need 17 read ops in 16 cycles, more than the one op
per cycle that the banks allow, so a frame can then have a gap. Each reader
still gets a cell in every B + 1 cycles, 16 beats in 20 cycles in the default
build, which is well above the line rate, so a MAC that buffers the beats stays
ahead of its wire.

On the first accepted beat gg_tx takes tb_ptp_now as the egress timestamp and
sets the frame's estimated end (tx_txsel_busy_end) to now plus its frame time.
One cycle after the last accepted beat it pulses tx_qm_release_valid with the
class and cell count, and tx_csr_evt_valid with the sent length. In the same
cycle it pulses tx_tb_ts_valid for a PTP event frame: the sent EtherType is
0x88F7, the messageType in the low nibble of the next byte is below 8, and the
frame has at least six beats. The sent EtherType is at byte P = 12, plus 4
when a VLAN tag is sent, plus 6 when an R-TAG is sent (inserted, rewritten or
kept as stored). The sequenceId is taken from bytes 30 and 31 of the PTP
header, which are frame bytes P + 32 and P + 33. It is defined only when both
bytes are sent, so from P + 34 bytes. A shorter event frame of at least six
beats is still reported with its timestamp and messageType, but its sequenceId
is undefined. As an example, a tagged event frame of 44 bytes (P = 16) has no
seventh beat, and the event repeats the sequenceId parsed from an earlier frame
of the port.

Until init_done, m_tvalid and tx_txsel_ready stay low.

pMAC transmit unit
~~~~~~~~~~~~~~~~~~

A preemption port has a second gg_tx, built with PMAC = 1, on its pMAC
transmit interface. It is the same unit with its own copy intake, word FIFO,
tag edit and egress timestamp, and it follows every rule of this section. It
takes the copies of the port's preemptable channel, reads cells as buffer
reader NUM_PORTS + i, releases to gg_qm source NUM_PORTS + i and sends its
counter and timestamp events on source NUM_PORTS + i, where i is the index of
the port among the preemption ports. It decodes the port's TBL_PORT_OUT entry
as the eMAC unit does, so both interfaces edit tags the same way.

The merge holds a pMAC frame by keeping tready low, in mid-frame, for as long
as express frames and the hold request last, which can be thousands of cycles.
Nothing in gg_tx times out inside a frame. The beat stays valid and stable,
read ops stop once the word FIFO has no room for the next cell (the room
counts the words still in flight), and the frame goes on without a gap when
tready returns. A copy committed behind the held frame keeps its start window.
If its latest start passes while the held frame is still on the interface, it
is dropped as described under Dropped copies.

The egress timestamp of a pMAC frame is taken when the merge accepts its first
beat on the pMAC interface. When the merge is still sending an express frame
at that moment, the frame starts on the wire later than its timestamp.

The urgent reads keep the pMAC unit's FIFO fed with the same watermark, and a
pMAC frame held by the merge resumes with a full FIFO.

Cut-through copies
~~~~~~~~~~~~~~~~~~

A copy with desc.cut set belongs to a cut-through frame. While desc.pending is
set its length fields are zero and it is open: gg_tx reads it behind the
writer's frontier and learns its end on the way. A pending copy that waits in
the copy intake takes the end from qm_tx_cut_end when the head cells match,
also in the cycle it is handed over, and is then set up as a complete copy.

Reads
^^^^^

From its setup gg_tx follows rx_tx_frontier[desc.in_port]. While the frontier
shows the copy's head cell (``active`` or ``ended`` set), its ``cells`` is the
number of cells written. The read op of cell k goes out only when k is below
that number, so a read never overtakes the write of its cell. Every cell read
while the copy is open is read whole, because a cell counted with ``ended``
clear is full and not the frame's last. The receive unit must therefore count
the last cell of a frame in the same cycle as it sets ``ended``. A full cell
can still hold the last bytes of a frame that stopped being stored on the first
beat of the next cell (cut-through section, Buffer), so the copy may have
passed every stored beat to the tag edit as a middle beat before its end
arrives. gg_tx then closes the frame with one more beat of one 2-byte unit that
reads no word. The end of such a frame is always errored, so that beat is
drained with the rest of the copy and never reaches the MAC. The end is taken
from the frontier (``ended``, ``len``, ``error``, ``cells``) or from
qm_tx_cut_end, whichever comes first. No new read goes out in the cycle the end
arrives, because the words of the last cell are known only in the next cycle. A
read request that was already waiting stays up with the same record until its
grant, as the buffer's read handshake requires. It asks for a cell counted
before the end, which is read whole. From the next cycle on the remaining cells
are read as for a complete copy. When the frontier shows another head cell, the
writer has moved on and the copy waits for qm_tx_cut_end. The read of the head
cell carries copies + 1 and every continuing read of a cut-through copy is
urgent, open or not.

Start rule
^^^^^^^^^^

The first beat of an open copy needs the selector's window
(not-before time and latest start, as for every copy) and the start rule of
the cut-through section, which replaces the 8 granted words. With the egress
port p and the copy's ingress port i, csr_cut_cfg.rate_quarter[p][i] picks the
case. C = 1 cell is needed in the quarter case and C = 2 cells otherwise. In
the first cycle in which gg_tx sees at least C cells on the frontier, it sets
the start time to now + max(0, K x 3.125 ns - 96 x tpb) in the quarter case and
now + max(0, K x 3.125 ns - 128 x tpb) otherwise, with K = 2B + 9 and tpb from
txsel_tx_tpb. The beat may go once local time has reached the start time and
the reads of the first C cells have been granted. A copy that is set up after
its cells were written measures from its setup. If it then sees more cells
than C, the wait is reduced by 128 x tpb for each further cell, up to three.
When the end is known before the first beat goes, the copy starts under the
store-and-forward rule. In the default build K = 75 cycles, so the wait is
42 cycles at 10 Gb/s to 10 Gb/s and none at 1 Gb/s or at quarter rate.

Selector view
^^^^^^^^^^^^^

While an open copy is being read, tx_txsel_ready stays
low, so the selector commits the next copy only once the end of the frame
ahead is known. A copy that starts open shows tx_txsel_busy_end as its start
plus the frame time of MAX_FRAME_LEN + 4 bytes, the length its pending head
showed (gg_tx takes ``max_frame_len`` from the global registers on
``csr_tx_cfg``), and once the end is known, its start plus its real frame
time (or drain time). On a port without
preemption the selector's wire chain follows that change up to the next start
or drain. The wire model of a preemption port keeps the end it took at the
start, which can only make its judgements later.

Outcomes
^^^^^^^^

Every copy of a cut-through frame ends in exactly one of these:

.. list-table::
   :header-rows: 1

   * - Outcome
     - When
     - On the MAC interface
     - Events, one cycle after the last word
   * - sent
     - the frame is not errored, and no beat was missing
     - the whole frame
     - tx_csr_evt_valid and tx_csr_cut_evt = CUT_EVT_SENT in the same cycle
   * - error
     - the frame's error became known after the first beat was released
     - the beats so far, then one beat with tlast and tuser
     - tx_csr_cut_evt = CUT_EVT_ERROR
   * - underrun
     - the next beat of a started copy was not ready
     - the beats so far, then one beat with tlast and tuser
     - tx_csr_cut_evt = CUT_EVT_UNDERRUN
   * - flush
     - the frame's error was known when the copy's window came up
     - nothing
     - tx_csr_cut_evt = CUT_EVT_FLUSH
   * - drop
     - the selector dropped the copy or it missed its latest start
     - nothing
     - tx_csr_drop_valid (TX_GATE_DROP)

The end beat carries tkeep all ones and tdata zero, and it follows the last
accepted beat directly, so tvalid never falls inside a frame. To end early
gg_tx stops loading the output register once the error is known, and sends
the end beat as soon as the register is empty. An underrun is seen exactly
when the output register is empty in mid-frame. A flushed copy still takes its
window from the selector, which sees it as a drop (tx_txsel_dropped), but it
does not wait for the not-before time.

Self-release
^^^^^^^^^^^^

A copy that ended early or was flushed goes on reading its
frame's cells as the frontier shows them written, and discards the words at
one beat per cycle. Its port sets up no other copy until the last cell has
been read. One cycle after the last word is discarded, tx_qm_release_valid
gives the class and the real cell count, once, with the outcome event. On an
early end tx_txsel_busy_end moves to the end beat's acceptance plus 24 bytes at
the port rate, and tx_txsel_busy stays set until the last word is discarded.
The reception bound of the cut-through section limits that wait.

The length of an errored frame can reach past its stored cells, because an
oversize frame or one ended by the reception bound reports every byte it
received. Its copies therefore read and discard no more than
min(len, 128 × cell_cnt) bytes, so a 1,600-byte frame stored in 12 cells is
drained as 1,536 bytes.

For example, take a 1,518-byte frame cut through from 10 Gb/s port 8 to
10 Gb/s port 9, whose receive MAC pauses for 2 us after 600 bytes. Port 9 sends
the bytes it has read, then the end beat, and counts CUT_ERROR and UNDERRUN. It
reads and discards the remaining cells as port 8 writes them, releases all 12
cells, and commits its next copy once the frame's end is known.

A frame can also stop being stored on the first beat of a cell it has just
taken. That cell holds no byte, yet it is counted, so a frame ended by the
reception bound after 1,024 bytes lists 9 cells with a length of 1,024. Every
copy still reads that cell, because its read releases it. We read it as one
word and drop the word as it returns, before the word FIFO, so it never
reaches the MAC side or the next frame. The dropped word counts in the words
in flight but not in the 8 words that a store-and-forward start waits for.

Judging a pending head
^^^^^^^^^^^^^^^^^^^^^^

A head with ``pending`` set shows
L = MAX_FRAME_LEN + 4, and the selector uses that L for the frame time in the
gate guard band, the wire end and the preemption rules. The maximum SDU is
compared with L - 4, the longest stored frame, because a class whose maximum
SDU is below MAX_FRAME_LEN is never in the cut-through mask. When the head
shows the real length, the copy is judged with it. Every sum stays within
14 bits of length and 40 bits of time up to 1,522 bytes plus overheads.

Selector to transmit path signals
---------------------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Meaning
   * - txsel_tx_start_valid
     - to gg_tx
     - one cycle per dequeue, the cycle after txsel_qm_deq_valid
   * - txsel_tx_start_drop
     - to gg_tx
     - the copy is above its maximum SDU and is dropped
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
     - no dequeued frame waits for its first beat or drop, and no open
       cut-through copy is being read
   * - tx_txsel_started
     - to gg_txsel
     - first beat of a frame accepted
   * - tx_txsel_dropped
     - to gg_txsel
     - the waiting copy's drop starts, in place of its first beat
   * - tx_txsel_busy
     - to gg_txsel
     - a frame is on the wire by estimate or still being taken, or a dropped
       copy drains
   * - tx_txsel_busy_class
     - to gg_txsel
     - class of that frame
   * - tx_txsel_busy_end
     - to gg_txsel
     - its estimated end, epoch-extended local time, which a cut-through copy
       moves when its frame's end becomes known or it ends early

The transmit side of each port drives the counters with these signals.

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Meaning
   * - tx_csr_evt_valid, tx_csr_evt_len
     - to gg_csr
     - one cycle per sent copy, with its sent length (TX)
   * - tx_csr_drop_valid, tx_csr_drop_len
     - to gg_csr
     - one cycle per dropped copy, with its L (TX_GATE_DROP)
   * - tx_csr_cut_evt_valid, tx_csr_cut_evt
     - to gg_csr
     - one cycle per copy of a cut-through frame that is not dropped, with its
       outcome (CUT_TX, CUT_ERROR, CUT_ERROR and UNDERRUN, CUT_FLUSH)

Measured results
----------------

The unit testbench drives one port with a queue model (copy 4 cycles after the
dequeue), a buffer model (first word 3 cycles after the grant) and a MAC model.
The figures below come from ``make test`` on the tx group.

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
   * - copy to first beat, 200-byte frame, idle port, by R-TAG case
     - R-TAG edit at most 1 cycle over the same VLAN edit
     - 10 to 11 cycles with the R-TAG inserted, rewritten or kept, 11 to 12
       when it is stripped (tx_rtag_latency)
   * - preselected head, E to first beat
     - 3 cycles
     - at most 3 cycles
   * - class 2 at 250 Mb/s, 1 Gb/s port
     - 250 Mb/s
     - 249.9 Mb/s
   * - head that qualifies behind a busy port, first beat after the port frees
     - 16 cycles
     - at most 0 cycles, the first beat follows the previous frame (tx_free_start)
   * - class 7 behind a dropped 500-byte class 3 frame, first beat after the
       MAC frees the port
     - 67 cycles of drain + 16
     - 64 cycles (tx_tas_protected)
   * - TBL_TAS disable to the dequeue of a head its list kept closed
     - D + 4
     - D + 4 (tx_tas_disable)
   * - continuing reads granted B cycles after they turn urgent, 60 frames of
       up to 1,518 bytes, MAC at 10 Gb/s
     - no gap
     - no gap with B = 19 (tx_urgent_wait) and B = 22 (tx_urgent_wait_s20)
   * - every third continuing read granted 19 cycles after it turns urgent,
       MAC at one beat per cycle
     - no gap
     - no gap (tx_urgent_wait_full_rate)
   * - pMAC unit, MAC holds 24 frames in mid-frame for 2,000 to 6,000 cycles
       each
     - no gap, no drop, no lost word
     - reads stop on a full FIFO or with every copy read, every frame sent
       intact with its timestamp (tx_pmac_stall)
   * - cut-through, 10 Gb/s writer to a 10 Gb/s port, B = 19, first beat after
       the second cell is written, idle port
     - 48 cycles, not before the wait of 14 cycles
     - 17 to 18 cycles (tx_cut, tx_cut_backpressure), and no copy of 80 that
       started before its end underran
   * - cut-through, 10 Gb/s writer to a 1 Gb/s port at quarter rate, first
       beat after the first cell is written
     - 48 cycles
     - 30 cycles (tx_cut_quarter)
   * - cut-through writers that pause 600 cycles in mid-frame, errored frames
     - early end with tuser, one outcome per copy, every cell released
     - 10 underruns, 6 errored copies ended early and 6 flushed of 80
       (tx_cut_pause)

At the top level the switch tests measure an idle store-and-forward latency of
38 cycles (limit 48), at most 2 cycles from E to the first beat for a shaped
multicast frame to 13 idle ports (limit 16), and line rate for 64-byte frames
on every port.
