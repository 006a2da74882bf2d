Frame replication and elimination
---------------------------------

The core implements the sequence generation, sequence recovery and sequence
encode and decode functions of IEEE 802.1CB (FRER) for streams identified by the
lookup. A talker-side switch numbers each frame of a stream and sends copies
over disjoint paths. Replication is the multicast that the switch already does,
so a stream is split simply by giving it a destination mask with two or more
ports. A listener-side or relay switch passes the first copy of each number and
drops the others. Recovery and generation run in gg_frer, a unit of the ordered
ingress pipeline between the stream gate and the flow meter, so the order of
checks for a frame is filter, gate, recovery, generation, meter, shaper.

This section uses the 802.1CB names where they exist (RecovSeqNum,
SequenceHistory, TakeAny) and gives every rule that the core implements. It is
complete for verification. Where it differs from the standard it says so.

R-TAG
~~~~~

The R-TAG is six bytes: the EtherType 0xF1C1, 16 reserved bits and a 16-bit
sequence number, most significant byte first. gg_rx recognizes it directly
after the SA (bytes 12 and 13 hold 0xF1C1) or directly after the one 0x8100
tag (bytes 16 and 17). It then records ``hdr.rtag`` = 1 and
``hdr.rtag_seq`` from the last two bytes of the tag, and parses the two bytes
behind the tag as the frame's EtherType, so a PTP event frame behind an R-TAG
is still recognized. The reserved bits are ignored. Only one R-TAG is
recognized, and a second 0xF1C1 is taken as the EtherType. The frame is stored
as received, tag included.

The header that a frame must hold grows with the tag. A frame shorter than its
header is dropped with DROP_RX_RUNT:

==================================  ==========================
Frame starts with                   Shortest accepted length
==================================  ==========================
DA, SA, EtherType                   14 bytes
DA, SA, VLAN tag, EtherType         18 bytes
DA, SA, R-TAG, EtherType            20 bytes
DA, SA, VLAN tag, R-TAG, EtherType  24 bytes
==================================  ==========================

Tables
~~~~~~

Three ordered tables configure FRER. They are committed in merge order like the
other ordered tables, and their READs are answered by gg_frer. In a build
without FRER (EN_FRER = 0) the tables keep their sizes and range checks, a
WRITE changes nothing, a READ returns zero and every frame passes gg_frer
unchanged.

TBL_FRER_STREAM (id 12) has NUM_INST entries indexed by the stream handle. A
frame with ``fwd.stream_hit`` = 0 uses no entry.

=======  ============  ===============================================================
Bits     Field         Meaning
=======  ============  ===============================================================
9:0      recov_func    Sequence recovery function.
15       recov_en      Run recovery on the stream's frames.
25:16    gen_func      Sequence generation function.
31       gen_en        Number the stream's frames.
47:32    encode_mask   Ports on which a copy leaves with an R-TAG.
=======  ============  ===============================================================

Bits 14:10 and 30:26 are stored and read back as written, and bits above 47
read as zero.

FRER applies to a frame when its stream entry has recov_en or gen_en set. A
WRITE is refused when recov_en is set and recov_func is NUM_INST / 2 or more,
or gen_en is set and gen_func is NUM_INST / 2 or more. Several streams may
share one recovery function (the member streams of one compound stream, each
identified on its own ingress port) or one generation function.

TBL_FRER_GEN (id 13) has NUM_INST / 2 entries. Bits 15:0 hold the next
sequence number. A WRITE sets it, which is the standard's generation reset, and
a READ returns the number the next frame will take.

TBL_FRER_RECOV (id 14) has NUM_INST / 2 entries. Bits 127:0 are written and
read back as written, and bits 255:128 read back the function's state.

=========  ===================  ==================================================================
Bits       Field                Meaning
=========  ===================  ==================================================================
0          match_alg            0 vector recovery algorithm, 1 match recovery algorithm.
1          take_no_seq          Pass frames that carry no sequence number.
2          latent_en            Run latent error detection.
3          sq_en                Queue passed frames in shaped queue sq.
7:4        sq                   Shaped queue of the function's passed frames.
13:8       history_len          Length of SequenceHistory, 2 to 32. Used by the vector
                                algorithm only, but checked for both.
31:16      reset_timeout        Recovery reset timeout in ms, 0 for no timeout.
39:32      latent_paths         Number of paths, for latent error detection.
95:64      latent_threshold     Signed threshold. A test finds a latent error when the magnitude
                                of latent_diff is above it.
111:96     latent_test_period   Latent error test period in ms (2,000 in the standard).
127:112    latent_reset_period  Latent error reset period in ms (30,000 in the standard).
143:128    recov_seq            Read-back. RecovSeqNum.
144        take_any             Read-back. TakeAny.
145        latent_error         Read-back. The last latent error test found an error.
191:160    history              Read-back. SequenceHistory, bit k stands for RecovSeqNum - k.
223:192    last_pass_ms         Read-back. Millisecond count of the last passed frame.
255:224    latent_diff          Read-back. Signed latent difference since the last latent reset.
=========  ===================  ==================================================================

A WRITE is refused when history_len is below 2 or above 32. An accepted WRITE
resets the function: TakeAny is set, SequenceHistory, RecovSeqNum, last_pass_ms
and latent_diff are cleared, the latent error flag is cleared, and both latent
deadlines start from the commit (below). The write itself counts no reset.
After reset every entry of the three tables is zero, so every stream has FRER
off and every recovery function has TakeAny set.

Millisecond count
~~~~~~~~~~~~~~~~~

The reset timer and the latent periods count milliseconds of local time. gg_tb
keeps a 32-bit count ``tb_ms_count`` and the local time ``tb_ms_time`` of its
last tick. Both are zero after reset, and whenever local time reaches
``tb_ms_time`` + 1 ms (10^6 ns, 0x0F_4240_0000 units) the count advances by
one and ``tb_ms_time`` by 1 ms, modulo 2^40. Ignoring the wrap of local time,
the count in force at local time t is floor(t / 1 ms), measured from the end of
reset. A trim of TIME_INCR changes the length of a millisecond in cycles like
every other local time.

A frame's millisecond count ms(f) is the count in force at its ``eof.t_eof``.
gg_frer forms it as ``tb_ms_count`` - 1 when ``eof.t_eof`` is earlier than
``tb_ms_time``, and as ``tb_ms_count`` otherwise. That is exact because a frame
reaches gg_frer well within 1 ms of its last beat (arrival margin, configuration
bounds). Millisecond counts and deadlines are compared modulo 2^32: a count c
is at or past a deadline d when (c - d) mod 2^32 is below 2^31.

Recovery
~~~~~~~~

For a frame that is not marked drop when it reaches gg_frer, and whose stream
entry has recov_en set, recovery function r = recov_func acts in three steps.
A frame that is already marked drop (errored, no destination, oversize, blocked
or gate closed) changes no FRER state and counts nothing here, so it never uses
up a sequence number or eliminates its twin.

First the timer, for every such frame, tagless or not. When TakeAny is clear, reset_timeout is not zero and ms(f) is
at or past last_pass_ms + reset_timeout, the function is reset before the frame
is judged: TakeAny is set, SequenceHistory is cleared and one reset is counted.

Then the frame is judged. Let seq be ``hdr.rtag_seq`` and HL the history
length. A frame without an R-TAG is tagless. It is counted as tagless, and it
passes if take_no_seq is set and is dropped with DROP_FRER_NOSEQ otherwise. A
tagless frame changes no other state. For a frame with an R-TAG, let delta be
(seq - RecovSeqNum) mod 2^16 taken as a signed number from -32,768 to 32,767.

Vector algorithm (match_alg = 0):

=====================================  ============================================================
Case                                   Action
=====================================  ============================================================
TakeAny set                            Pass. TakeAny is cleared, RecovSeqNum = seq,
                                       SequenceHistory = 1 (bit 0 only).
delta >= HL or delta <= -HL            Rogue. Dropped with DROP_FRER_ROGUE, counted rogue.
                                       No state changes.
-HL < delta < 0, bit -delta clear      Pass, counted out of order. Bit -delta is set.
-HL < delta <= 0, bit -delta set       Duplicate. Dropped with DROP_FRER_DUP, counted discarded.
0 < delta < HL                         Pass. SequenceHistory is shifted up by delta with zeros
                                       coming in, bit 0 is set and RecovSeqNum = seq. Counted
                                       out of order when delta is not 1. The zero bits shifted
                                       out of the HL-bit history are counted lost.
=====================================  ============================================================

Only bits 0 to HL - 1 of SequenceHistory take part. Bits at and above HL are
always zero. A shift by delta moves bits HL - delta to HL - 1 out, and each of
those that is zero is one lost frame. After a reset the history holds bit 0
only, so the first shifts also count the numbers just before the first frame
passed after the reset as lost. The standard counts them the same way.

Match algorithm (match_alg = 1): with TakeAny set the frame passes, TakeAny is
cleared and RecovSeqNum = seq. Otherwise a frame with delta = 0 is a duplicate
and is dropped with DROP_FRER_DUP and counted discarded. Every other frame
passes, sets RecovSeqNum = seq and is counted out of order when delta is not 1.
The match algorithm counts no rogue or lost frames. It neither reads nor
changes SequenceHistory, which only a reset clears.

Every passed frame, tagless ones included, is counted passed. A frame that
passes with an R-TAG sets last_pass_ms = ms(f), which restarts the reset timer.
A tagless frame passed by take_no_seq does not restart it.

Last, for a passed frame whose function has sq_en set, ``fwd.sq_en`` = 1 and
``fwd.sq`` = sq are set, so gg_qm queues it in that shaped queue (queues
section).

Frames of one function in adjacent frame slots, for example the two copies of
one number arriving on two ports with their last beats in one cycle, are judged
one after the other in merge order, each seeing the state the one before left.
A commit or sweep op next to a frame of its function is exact in the same way.

Generation
~~~~~~~~~~

After recovery, for a frame that is still not marked drop and whose stream
entry has gen_en set, generation function g = gen_func gives the frame its
next sequence number, which then advances by one modulo 2^16. A stream may use
both functions. Recovery then comes first, and the frames it passes are
numbered afresh, so a relay can renumber a compound stream.

Result of a frame
~~~~~~~~~~~~~~~~~

gg_frer fills these fields of every item of kind FRAME, whatever its drop
state, and leaves them zero for other items and for frames of streams without
FRER:

==================  ================================================================
Field               Value
==================  ================================================================
fwd.frer_en         FRER applies (recov_en or gen_en).
fwd.seq_valid       The frame has a number: generated here, or received in an R-TAG.
fwd.seq             The generated number, or ``hdr.rtag_seq``.
fwd.encode_mask     encode_mask of the stream entry.
fwd.sq_en, fwd.sq   Shaped queue of the recovery function, for a passed frame.
eof.drop            DROP_FRER_DUP, DROP_FRER_ROGUE or DROP_FRER_NOSEQ for a frame
                    dropped here, unchanged otherwise.
==================  ================================================================

A frame dropped here goes on to the meter, which does not meter it, and to the
shaper, which gives it no eligibility time. gg_qm sends its cells to the
discard walker like every other dropped frame. Because elimination comes before
the meter, the meter sees one frame per sequence number and is set for the
compound stream's own contract. A frame that recovery passes and the meter
then drops as red is lost, because its twins were already eliminated. Because
elimination comes before the shaper, a duplicate never uses ATS bucket state.

gg_frer adds FRER_LAT = 3 cycles to the ingress pipeline, so ``lkp_psfp_item``
reaches ``psfp_ats_item`` eight cycles later instead of five, and the idle
latency of the switch grows by three cycles.

Cut-through
~~~~~~~~~~~

Header items and the EOF records of cut-through frames (``eof.header`` or
``fwd.cut`` set, Cut-through forwarding) pass gg_frer unchanged. They run no
recovery or generation function, count nothing and leave every FRER field as
it came, which is zero. gg_frer still reads the stream entry of every frame,
header items included, and tells the filter stage on ``frer_psfp_stream_en``,
one cycle after the item was on ``lkp_psfp_item``, whether the stream's entry
has recov_en or gen_en set. The filter stage needs that for its cut-through
decision. The entry read for a cut EOF record is not used.

Sweep
~~~~~

A sweep op with index r below NUM_INST / 2 visits recovery function r. Let
n be the millisecond count in force at the op's ``now``.

The visit resets a function whose timer has run out long enough ago that no
frame in flight can still see it running: TakeAny is clear, reset_timeout is
not zero and n is at or past last_pass_ms + reset_timeout + 2. It then counts
one reset, exactly as a frame would have. A frame still in flight has ms(f) at
n - 1 or later, so it would have reset the function itself, and no frame's
result changes.

With latent_en set the visit also runs latent error detection. A test runs
when n is at or past the test deadline, and a latent reset runs when n is at
or past the reset deadline. When both are due the test runs first. A commit of
the function sets the test deadline to c + latent_test_period and the reset
deadline to c + latent_reset_period, with c the count at the commit's ``now``.

Latent error detection
~~~~~~~~~~~~~~~~~~~~~~

With P = latent_paths, each passed frame with an R-TAG adds P - 1 to
latent_diff and each frame counted discarded subtracts one, so latent_diff is
(P - 1) x passed - discarded since the last latent reset. While every path
delivers every frame it stays near zero. When a path is cut it grows by P - 1
for every number that reaches the function over the other paths. When copies
arrive that the paths do not explain (a loop, or a path left out of P), it
falls by one for every extra copy.

latent_diff is kept whether latent_en is set or not, and only a latent reset
or a WRITE of the function clears it. A test sets the latent error flag when
the magnitude of latent_diff is above latent_threshold, both taken as signed
32-bit numbers, and clears it otherwise. Every test that finds an error
asserts ``frer_csr_latent`` for one cycle, which sets the sticky status bit
FRER_LATENT (IRQ_STATUS bit 7). The test deadline then becomes
n + latent_test_period. A latent reset sets latent_diff to zero, counts one
latent reset and sets the reset deadline to n + latent_reset_period.

This is the LatentErrorTest and LatentErrorReset pair of IEEE 802.1CB, Frame
Replication and Elimination for Reliability, clause "Latent error detection
function". LatentErrorReset stores the base difference
(P - 1) x passed - discarded, and LatentErrorTest compares the absolute value
of its change since then with frerSeqRcvyLatentErrorDifference. We keep that
change itself in latent_diff, so the test looks at one signed value. The
magnitude matters in both directions. With threshold 3 and two paths, a cut
path takes latent_diff to +4 after four numbers, and a loop that delivers a
third copy of every number takes it to -4, because each number then passes
once and is discarded twice. Both are errors, while +3 and -3 are not. The
magnitude of -2^31 is 2^31, so that value is always an error, and a negative
threshold makes every test find an error.

A test or reset that is due runs at the first visit of its function after the
deadline, which comes within one sweep period S of the millisecond tick that
makes it due (configuration bounds). A test therefore runs within 1 ms of the
time its deadline names, and the periods drift later by up to one sweep period
each time.

Counters
~~~~~~~~

Each recovery function has eight 64-bit counters, in the FRER counter set
(registers section). They count what the table below says, once per event, and
are zero after reset. A WRITE of the function does not clear them.

=======  ===============  ===============================================================
Counter  Name             Counts
=======  ===============  ===============================================================
0        PASSED           frames passed, tagless ones included
1        DISCARDED        duplicates (DROP_FRER_DUP)
2        OUT_OF_ORDER     passed frames counted out of order
3        ROGUE            rogue frames (DROP_FRER_ROGUE)
4        LOST             lost frames, from the history shifts
5        TAGLESS          frames without an R-TAG, passed or dropped
6        RESETS           resets by the timer, from a frame or the sweep
7        LATENT_RESETS    latent resets
=======  ===============  ===============================================================

The events leave gg_frer on ``frer_csr_evt`` (type ``gg_frer_evt_t``), at most
one per cycle. A frame dropped here is also an ingress event with its drop code,
counted in port counter kind 15 (RX_FRER_DROP) of its ingress port for all three
codes, and in MATCHED of its stream counters.

Queues and groups
~~~~~~~~~~~~~~~~~

The frames of a compound stream come from two or more ingress ports, but the
shaped queue is chosen by ingress port and received priority, and frames from
different upstream sources must never share a shaped queue. A recovery
function with sq_en set therefore names a shaped queue of its own, which gg_qm
uses in place of the map's choice for every frame the function passes, on every
egress port. Software must keep these rules, and the result is not specified
otherwise:

* no ingress port and priority maps (TBL_SQ_MAP) to a shaped queue that a
  recovery function names, on any egress port that the compound stream uses,
* two recovery functions whose streams share an egress port name different
  shaped queues,
* the ATS instance of a compound stream is in a scheduler group of its own.

The descriptor keeps the real ingress port, which admission accounting and the
host port's TID use.

Transmit
~~~~~~~~

The descriptor carries ``frer_en``, ``rtag_stored`` (the stored frame has an
R-TAG), ``seq_valid``, ``seq`` and ``encode_mask``. For a copy of a frame to
which FRER applies, gg_tx sends an R-TAG with ``seq`` when the copy's port is in
``encode_mask`` and ``seq_valid`` is set. It inserts the tag when the stored
frame has none and rewrites the stored one otherwise. In every other case it
sends the copy without an R-TAG, stripping a stored one. A tagless frame that
take_no_seq passes therefore never leaves with a made-up number. A frame to
which FRER does not apply leaves as it was stored, with any R-TAG it carried.

The R-TAG goes directly after the VLAN tag as edited, or after the SA when the
copy leaves untagged. Its reserved bits are sent as zero. The VLAN edit and the
R-TAG edit together change a copy's length by -10 to +10 bytes. The transmit
section gives how each egress use of a length takes the edits into account.

Not provided
~~~~~~~~~~~~

The core does not provide individual recovery (recovery per member stream),
the HSR, PRP or redundancy-tag formats other than the R-TAG, stream
identification by the R-TAG or by IP fields, the sequence decode function
without recovery, or the SIGNAL_LATENT_ERROR event of the standard as anything
but the sticky status bit.
