Frame preemption
----------------

A preemption port sends frames through the MAC merge sublayer of IEEE Std
802.3br-2016 (Clause 99, MAC Merge sublayer), which sits in the MAC below the
client interfaces. The merge has an express MAC (eMAC) and a preemptable MAC
(pMAC), each with its own pair of client interfaces, and it may cut a pMAC
frame to let eMAC frames through. The port's gg_txsel therefore runs two
selection channels. The express channel feeds the existing gg_tx and the eMAC
interface, and the preemptable channel feeds a second gg_tx and the pMAC
interface. The class state stays one per class and port: the heads, the
shaper credits, the gate list and its walker are shared by both channels, and
so is one wire model per port.

The preemption ports are set by the PMAC_PORTS build parameter (ports 8 to 11
by default, never the host port, at most four). On every other port, and in a
build with EN_PREEMPT = 0, the second channel is not built, its outputs and
mm_hold_req are held low, and the selector behaves as described in the
transmission selection section.

Frame preemption status
~~~~~~~~~~~~~~~~~~~~~~~

Each class of a preemption port is express or preemptable, as the frame
preemption status of IEEE Std 802.1Q. The status and the addFragSize of the
port are held by the port's gg_txsel in TBL_PREEMPT. After reset every class
is express, so nothing changes until software sets the status.

.. list-table:: TBL_PREEMPT entry, index port
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - preemptable
     - bit c set: class c is preemptable; reset 0
   * - 9:8
     - add_frag_size
     - addFragSize of the link partner, 0 to 3; reset 0
   * - 15:10
     - reserved
     - written as zero, read as zero
   * - 37:16
     - rx_limit_ns
     - pMAC reception time limit, see the ingress section

A read of the entry returns all of it, the limit included. A write to a port
that is not a preemption port is accepted and the entry reads back as zero.
A write takes effect in the cycle after the command, subject to the channel
binding below. The add_frag_size field must match the value that the link
partner announced (the Additional Ethernet Capabilities TLV of IEEE Std 802.3,
Clause 79), because the merge cuts frames by it and the selector's wire model
assumes the same cuts.

Ports
~~~~~

On a preemption port gg_txsel has a second copy of every channel port, with
the suffix ``_p``, connected to the pMAC transmit source of the port in gg_qm
and gg_tx. Each copy has exactly the meaning that the transmission selection
section gives its express twin. The ports below are new.

==========================  =========  ==========================================================
Signal                      Direction  Meaning
==========================  =========  ==========================================================
PMAC                        parameter  The port is a preemption port.
PMAC_SRC                    parameter  Source number of the pMAC channel (NUM_PORTS + index).
mm_preempt_active           in         Preemption active from the merge (verification done and
                                       preemption enabled), a level that can change at any time.
mm_hold_req                 out        Hold request to the merge (MM_CTL hold of IEEE 802.3br).
txsel_csr_hold_evt          out        One cycle in which mm_hold_req rises, for the HOLD counter.
==========================  =========  ==========================================================

Channels and class binding
~~~~~~~~~~~~~~~~~~~~~~~~~~

Every class is bound to one channel, and its frames are dequeued on that
channel only (txsel_qm_deq_valid for the express channel, txsel_qm_deq_valid_p
for the preemptable one). After reset all classes are bound to the express
channel.

A class follows a change of its status only once it has nothing left on its
old channel. We count a class as busy on a channel while:

* a frame of the class is committed on that channel and has not started or
  been dropped, or
* the channel's gg_tx reports a frame of the class busy (tx_txsel_busy with
  tx_txsel_busy_class equal to the class), or
* for the preemptable channel, the wire model still holds a preemptable frame
  of the class on the wire.

In the first cycle in which the class is not busy on its old channel, it is
bound to the new one and can be committed there from the second cycle after.
While it waits, the class is not committed on either channel, so a class
with a backlog still moves within one frame on the wire. This keeps every
stream in order on the wire, because a frame on the new channel can only be
committed after the last frame on the old one has left the wire by
estimate.

For example, class 2 is preemptable and has a 1,500-byte frame F1 on the wire
at 10 Gb/s and F2 committed behind it. Software sets class 2 express. F2 still
goes on the pMAC interface, and a third frame F3 of class 2, already waiting
at the head, is not committed behind F2 on the pMAC. It is committed on the
express channel once F2 has left the wire model, about 2.4 us later.

Modes
~~~~~

How the channels share the wire depends on mm_preempt_active. A commit in
cycle C uses the input as it was in C - 1, and a change of the input takes
effect for the next commit of each channel. Frames already committed go out
as committed.

Inactive. The merge sends pMAC frames whole, in turn with eMAC frames, so the
two channels act as one selector. All eight classes are judged together by
the rules of the transmission selection section, the highest qualifying class
wins, and it is dequeued on the channel it is bound to. At most one frame is
committed and not started across both channels, so a commit waits until the
frame committed on either channel has started or been dropped. The judged
start J is taken from the channel whose frame started last (or from the other
channel while that one reports no busy frame), and the gate is judged from the
later of J and the port's wire end. The hold request stays low.

Active. The channels run independently, and each commits its own winner among
the classes bound to it, in the same cycle if both have one. The express
channel never waits for the preemptable one. An express class is judged at
the express channel's J and against the express wire end, and a preemptable
class at the preemptable channel's J and against the port's wire end, which
contains every express frame already started. When the input drops while both
channels have a frame committed, both go out as committed, and the next commit
waits until neither channel has a frame committed and not started.

Wire model
~~~~~~~~~~

The port keeps one wire model for both channels. It holds the express wire
end X (the estimated end on the wire of the express frames started so far)
and, on a preemption port, the preemptable frame end P with an on-the-wire
flag. The port's wire end is the later of X and P. Every first beat accepted
on either channel is one event for the model. Its start time t is the local
time of the cycle in which the beat is accepted, and its frame time T is the
frame time that its gg_tx reports (tx_txsel_busy_end minus t). A drop is no
event.

An event is held from the cycle after its first beat and enters the model in
the next cycle in which the model is free, express events first. The model
takes one event every three cycles, so an event waits at most three cycles,
and its result is in the judged values of the eighth cycle after the first
beat, or of the eleventh when an event of the other channel went first.

Most events set X or P to the later of t and the port's wire end, plus T.
That holds for every inactive event, for a preemptable event that was not
committed by the release rule, and for an express event unless a cuttable
preemptable frame is on the wire past t. When the model was idle in the
cycle of the first beat and the event has this form, the selector forms the
sum in the next cycle, as a port without preemption does, and judges from it
until the model has taken the event. Its result is then in the judged values
of the third cycle after the first beat, and the channel can commit in that
cycle, as on other ports. A 64-byte frame at 10 Gb/s lasts 21.5 cycles and
the next frame reaches the MAC about 13 cycles after its commit, so a commit
eight cycles after the first beat would leave it half a cycle to spare. Any
other event, a second first beat before the model has taken the first, and a
change of mm_preempt_active before the model takes the event keep the timing
above.

* Inactive, any event: X becomes max(t, X, P) + T, where P counts only while
  it is later than t.
* Active, preemptable event: P becomes max(t, X, P) + T, and the frame is
  cuttable when T is at least (80 + 64 × (1 + addFragSize)) byte times.
* Active, express event: let s = max(t, X). When P is on the wire, cuttable
  and later than s plus 76 byte times, the express frame cuts it: X becomes
  s + T and P becomes P + T + 24 byte times. When P is on the wire and later
  than s but cannot be cut any more, the express frame waits for it: X
  becomes P + T and P stays. Otherwise X becomes s + T.

The rule for an express event counts one overhead for every express frame
that finds P cuttable and far enough ahead, also for the second and later
frames of a run that the merge sends inside one cut, where the wire spends
only one. We keep the simpler rule because it can only make P later than the
wire. In every event, X and P are taken as they stand when the event enters
the model, compared with the event's own t, even when local time has passed
them in the cycles the event waited.

A preemptable class is judged against the port's wire end, so the entry test
of the guard band section applies to the later of X and P. While that end
lies at or past the end of the current entry, which is the swap while a list
change is pending, no preemptable class qualifies, however long ago the last
frame started. For example, express frames that cut a pMAC frame have pushed
P to 46,987 ns, and a list change swaps at 46,000 ns. The preemptable channel
commits nothing until entry 0 of the new list is current and walked, and its
first commit then takes the highest class that qualifies, which can be a
class 2 head that arrived just before the swap rather than the class 1 head
that had waited since long before it.

A preemptable frame committed by the release rule (Preemptable classes and
the hold) is cuttable, and the maximum in its event also takes R plus one
overhead, in either mode. Byte times here use the port's exact time per
byte. On a port that is not a
preemption port, the wire model is the express chain alone, as the guard band
section describes.

The figures come from the merge's rules. IEEE 802.3br cuts a pMAC frame only
after a fragment of at least 64 × (1 + addFragSize) bytes including its mCRC,
and only when at least 64 bytes of the frame, FCS included, remain for the
final fragment. A continuation fragment adds 8 bytes of preamble, SMD-C and
fragment count, and the cut adds the mCRC of 4 bytes and one interpacket gap
of 12 bytes, 24 bytes in all. Those numbers are the standard's. The byte
times of the model are ours: 76 bytes is the final fragment plus its gap, and
80 + 64 × (1 + addFragSize) is the first fragment less its mCRC plus the
preamble, the final fragment and the gap. At the border we count a frame as
cuttable, which can only make P later than the wire.

.. list-table:: Figures of the wire model
   :header-rows: 1

   * - Figure
     - Bytes
     - Source
   * - smallest non-final fragment, mCRC included
     - 64 × (1 + addFragSize)
     - IEEE 802.3br
   * - smallest final fragment, FCS included
     - 64
     - IEEE 802.3br
   * - overhead of one preemption (mCRC, preamble with SMD-C and fragment
       count, interpacket gap)
     - 4 + 8 + 12 = 24
     - IEEE 802.3br, counted by us
   * - latest cut before a frame's end (final fragment and gap)
     - 76
     - ours
   * - shortest cuttable frame time
     - 80 + 64 × (1 + addFragSize)
     - ours
   * - piece an express frame may wait for
     - 64 × (1 + addFragSize) + 63
     - ours, from the two fragment minimums

For example, a 10 Gb/s port with addFragSize 0 sends a 1,500-byte preemptable
frame from t = 0, so P = 1,524 × 0.8 = 1,219.2 ns. An 84-byte express frame
(86.4 ns) starts at 400 ns and cuts it, so X = 486.4 ns and
P = 1,219.2 + 86.4 + 19.2 = 1,324.8 ns. A second express frame at 1,280 ns
finds P only 44.8 ns ahead, less than 76 byte times (60.8 ns), so it waits
behind the final fragment: X = 1,324.8 + 86.4 = 1,411.2 ns and P stays. Two 64-byte preemptable
frames are never cut, because 88 byte times is below 144, so express frames
between them never move P.

Express first-beat bound
~~~~~~~~~~~~~~~~~~~~~~~~

With preemption active an express frame can wait at the merge for the piece
of a pMAC frame that cannot be cut: up to 64 × (1 + addFragSize) + 63 bytes at
the port rate, which is 101.6 ns at 10 Gb/s with addFragSize 0 and 255.2 ns
with addFragSize 3. The MAC's bound on accepting an express first beat is
therefore the 16 cycles of the guard band section plus that piece. The guard
band of every express class on an active preemption port grows by the same
piece: its gate is judged from J plus 16 cycles plus the piece, and its
latest start is the close minus the frame time, the 16 cycles and the piece.
The piece is computed from add_frag_size and the time per byte rounded up to
8 fraction bits, as the frame time of the guard band is. Preemptable classes,
and every class while preemption is inactive, keep the guard band of 16
cycles.

Late preemptable frames
~~~~~~~~~~~~~~~~~~~~~~~

A preemptable frame is judged against the express frames that have started
by its commit, never against those that start later, because the express
channel does not wait for the preemptable one. Express frames that start
after the commit can keep the pMAC frame ahead of it on the interface, or its
own first beat at the merge, for as long as they last, and a hold can follow
them. A copy that is still waiting in its gg_tx when its latest start passes
is dropped and counted as TX_GATE_DROP, as the transmission selection section
describes (Dropped copies). The number of such drops depends on the express
load alone, and the selector does not bound it.

A first beat that gg_tx has already offered to the merge is never taken back.
If express frames then hold it past its latest start, the frame goes out when
the merge takes it and can end after its class closes. A gate list can
prevent this only by closing the express classes ahead of that close.

Gate list operations
~~~~~~~~~~~~~~~~~~~~

Each TBL_TAS_GCL entry of a preemption port carries the operation of IEEE
802.1Q in bits 41:40. On other ports these bits are not stored and read as
zero.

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
   * - 41:40
     - operation
     - 0 SetGateStates, 1 Set-And-Hold-MAC, 2 Set-And-Release-MAC,
       3 reserved and taken as SetGateStates

The list hold is raised by a Set-And-Hold-MAC entry and dropped by a
Set-And-Release-MAC entry, when the entry takes effect. SetGateStates leaves
it as it is, also across a list swap. It drops when the list stops (a TBL_TAS
change with enable clear). mm_hold_req is the list hold while preemption is
active, because IEEE 802.1Q treats both operations as SetGateStates when
preemption is not active.

Let k be the cycle in which gPTP time (whole ns of tb_ptp_now) reaches the
start of an entry. mm_hold_req shows that entry's operation from cycle k + 4,
the cycle in which the selector first sees its gates. For a stop written in
cycle D, mm_hold_req is low from D + 3. A change of mm_preempt_active shows on
mm_hold_req two cycles later. txsel_csr_hold_evt is high in every cycle in
which mm_hold_req rises, so the HOLD counter counts rises, including a rise
that follows a change of the input.

Software places the hold entry the merge's holdAdvance ahead of the express
window, and the release entry at its end.

Preemptable classes and the hold
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With preemption active, a preemptable class treats the next rise of the list
hold as a close. It qualifies by the plain rule when its frame also fits
before the start of the next Set-And-Hold-MAC entry, by the same guard band
rule as for its own close (from J plus 16 cycles, and from the port's wire
end). Its latest start is then taken from the earlier of its close and that
hold start.

A frame that does not fit before the hold may still start before it, because
the merge cuts it at the hold and sends the rest after the release. We allow
this only when the entry directly after the hold entry is a
Set-And-Release-MAC entry, and we call the end of the hold entry the release
R. A preemptable class then also qualifies, by the release rule, when all
of these hold:

* the walker shows the class open in the release entry;
* the class stays open from R for at least its whole frame time plus one
  preemption overhead (24 byte times) plus the first-beat hold of 16 cycles,
  or never closes after R;
* before the hold rises, the class is open at J, its own gate does not close
  before the hold start, and J lies in the current entry (so J is before the
  hold start);
* while mm_hold_req is high, the current entry is the hold entry itself, and
  J lies in it. The frame is then judged from R, which is the end of the
  current entry.

Every other preemptable frame waits while mm_hold_req is high, for example
when the hold spans several entries or the release does not follow the hold
entry. A frame that qualifies by the plain rule takes the plain start window.
A frame that qualifies only by the release rule gets the latest start
R + S - T - 16 cycles, where S is the time for which the class stays open
from R and T the frame time, and is unbounded when the class never closes
after R. Its wire model event counts the frame as cuttable and as ending no
earlier than R plus one overhead plus T (Wire model). The byte times of the
overhead use the time per byte rounded up to 8 fraction bits, as the frame
time does.

The walker finds the next hold start as it finds closes. It counts a
Set-And-Hold-MAC entry as closing a pseudo-class that every other entry
opens, so a list without hold entries never closes it. In the same walk it
reads on past the first hold entry: when the entry after it releases, it
follows each class that the release entry opens until the class closes. A
class that is still open when the walk has gone once around is given the
time up to the end of the walk, or counts as never closing when it was open
in every entry. The walk bound of the transmission selection section is
therefore unchanged. While a list change is pending, the hold start is cut
at the swap like a close, and the new list's entry 0 keeps it open unless it
is a Set-And-Hold-MAC entry. The release rule is off while a change is
pending, so a preemptable frame must then fit before the hold.

For example, a 10 Gb/s port runs a 100 us cycle with class 7 express and
classes 0 to 3 preemptable. Entry 1 opens classes 0 to 3 until 60 us, entry 2
is Set-And-Hold-MAC at 60 us with class 7 open, and entry 3 is
Set-And-Release-MAC at 70 us with classes 0 to 3 open until 95 us. A
1,500-byte class 0 frame (1,219 ns) judged at 59.5 us does not fit before
60 us, but 1,219 + 19.2 + 50 ns fits between 70 and 95 us, so it is
committed. The merge cuts it at the hold, and its rest goes out after 70 us.
The same frame judged at 58.5 us fits before the hold and takes the plain
window. If entry 3 opened only class 1, the class 0 frame would wait for the
next cycle's entry 1, and if entry 3 were a SetGateStates entry, it would
wait while the hold is up and be judged by the plain rule after the release.

Credit-based shaper
~~~~~~~~~~~~~~~~~~~

The shaper of a preemptable class keeps the rules of the credit-based shaper
section, with these readings:

* the class sends from the cycle after its first beat is accepted on the pMAC
  interface until the estimated end that its gg_tx reports, which is the frame
  time without any cut. It is charged the send slope for exactly that time;
* the class waits while its head is valid or its frame is committed on either
  channel and has not started, so a frame held by the hold, or waiting behind
  the wire, earns the idle slope;
* the credit of a dequeued class holds while gg_qm may hide its head after
  the dequeue, on either channel, and a class whose head was valid before
  gg_qm hid it keeps waiting (Credit-based shaper of the transmission
  selection section).

IEEE 802.1Q charges the send slope only while the frame's bytes are on the
wire, and gives the idle slope while a preempted frame waits. We charge the
same send time but as one block from the first beat, so a cut frame is
charged earlier than the standard charges it, by at most the express time
that cut it. The credit at the start of every frame therefore matches the
standard's within that time times the send slope, on top of the bounds of the
credit-based shaper section. A credit never goes below lo_credit and never
above hi_credit.

Commit timing per channel
~~~~~~~~~~~~~~~~~~~~~~~~~

Each channel has its own commit pacing. A channel commits only when:

* its own rules of the transmission selection section hold: no frame of its
  own committed and not started, its gg_tx ready, its J within the lead, at
  least QM_HEAD_LAT + 2 cycles since its previous dequeue, and no start or
  drop on it in the previous two cycles;
* the gate list walk is complete;
* in inactive mode, the other channel has no frame committed and not started
  and no start or drop in the previous two cycles;
* no event is waiting in the wire model or in it, for the preemptable
  channel and in inactive mode; the express channel of an active port waits
  only for express events. An event whose sum the selector has formed
  already (Wire model) does not hold a commit, except that in inactive mode
  an express winner still waits for the model after a pMAC first beat. The
  merge sends an express frame that it already holds ahead of a pMAC frame
  that is not yet on the wire, and the later commit makes that rarer.

After an express dequeue gg_qm hides every head of the port, and after a
preemptable dequeue only the head of the dequeued class, so a preemptable
dequeue never hides an express class. It serves the express dequeue first
when both channels of a port dequeue in one cycle (queues section). On every port the
selector holds the credit of a dequeued class for QM_HEAD_LAT + NUM_SRC - 1
cycles, which covers gg_qm's worst case with NUM_SRC dequeue sources (20
cycles in the default build, 23 with sixteen ports and four preemption
ports).

Timing freedoms
~~~~~~~~~~~~~~~

The freedoms of the transmission selection section hold for each channel,
with these additions.

.. list-table::
   :header-rows: 1

   * - Freedom
     - Bound
   * - Wire model. A commit that depends on the wire model waits until the
       model has taken every first beat, or the selector has formed the
       event's sum (Wire model, Commit timing per channel).
     - 3 cycles after a first beat whose sum is formed at once, otherwise 8,
       or 11 behind an event of the other channel
   * - Mode change. A commit in C uses mm_preempt_active of C - 1. A class
       bound to the preemptable channel is not committed in the first cycle
       after the change takes effect.
     - 2 cycles
   * - Binding. A class whose status changed is not committed until it is
       bound to its new channel, and is committed there from the second
       cycle after it stops being busy on the old one.
     - 2 cycles
   * - Hold. mm_hold_req follows an entry at k + 4 and a stop at D + 3.
     - exact
   * - List swap. The walk of the new list's entry 0 also reads past the
       first hold entry to the release entry and the classes it opens, within
       the walk bound of the transmission selection section. Neither channel
       commits until the walk is complete.
     - list_len + 10 cycles after gPTP time reaches the swap, plus two for
       each TBL_TAS_GCL read of the port in that time

Assertions
~~~~~~~~~~

The selector's checker holds these properties on a preemption port:

* a_one_committed: with preemption inactive, no commit is made while a frame
  is committed and not started on either channel, and the channels never
  commit in the same cycle;
* a_class_one_channel: a class never has a frame committed, or reported busy
  by gg_tx, on both channels at once;
* a_hold_inactive: mm_hold_req is low whenever preemption has been inactive
  for two cycles;
* a_hold_evt: txsel_csr_hold_evt is high exactly in the cycles in which
  mm_hold_req rises;
* a_hold_commit: while preemption is active and mm_hold_req is high, the
  preemptable channel commits only in the hold entry and only when the
  release entry directly follows it.

It also covers both channels committed at once while active, a rise of the
hold, a commit by the release rule before and during the hold, and a status
change that had to wait for its class.
