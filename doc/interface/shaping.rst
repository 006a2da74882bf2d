Asynchronous traffic shaping
----------------------------

The shaper (gg_ats) gives each frame its eligibility time E and discards
frames that would wait longer than their group allows. It sits between the
policing stage and the queue manager and takes one item of the ingress pipeline
every cycle. Each item leaves five cycles after it arrives, in the same order,
and the shaper does not stall. Frames, table commits and sweep ops all
take effect in this order, which is the merge order.

The shaper holds 512 instances (NUM_INST) and 256 scheduler groups
(NUM_INST / 2). An instance keeps its bucket empty time B and its burst time,
and a group keeps its group eligibility time G. A frame names its instance in
``fwd.ats_en`` and ``fwd.ats_inst``, and the instance's table entry names the
group.

Frame preemption does not change the shaper. A frame that arrives on a pMAC
interface gets its arrival time a from its first beat there (Receive ports,
Preemptable frames), and its E holds on both transmit channels of its port,
so a preemptable frame never starts before E either (Frame preemption,
Modes).

Ports
~~~~~

=============  =========  ==========  ===================================================
Signal         Direction  Type        Meaning
=============  =========  ==========  ===================================================
psfp_ats_item  in         gg_item_t   Item from the policing stage, every cycle. Kind NOP
                                      when empty. It should come from a register, because
                                      the instance table is addressed from it directly.
ats_qm_item    out        gg_item_t   The same item five cycles later, with ``fwd.elig``
                                      and ``eof.drop`` filled in for frames.
ats_csr_rsp    out        gg_rsp_t    Read-back of one table entry. Valid for one cycle,
                                      data zero otherwise.
ats_init_done  out        1 bit       State initialized. Stays high until the next reset.
=============  =========  ==========  ===================================================

Times and rates
~~~~~~~~~~~~~~~

Times are 40-bit local times with 16 fraction bits. One unit is 2^-16 ns and
the count wraps after 2^24 ns (16.78 ms). Two times are compared
modulo 2^40 as in ``gg_time_after``. The bounds in Configuration bounds keep
all live times within 2^39 units of each other, so each compare
agrees with the unwrapped one.

The rate of an instance is given as its time per byte (tpb), an unsigned
28-bit fixed-point number with 16 fraction bits, in ns per byte. Because tpb
and local time have the same 16 fraction bits, the products we form are exact
in local time units:

=================  =========================  ==========================================
Quantity           Value                      Formed
=================  =========================  ==========================================
L/CIR              L x tpb                    For each shaped frame, L = ``eof.len``
burst time         CBS x tpb                  When the instance entry is written
=================  =========================  ==========================================

Both products are kept modulo 2^40. Software rounds tpb up when it derives it
from a rate, tpb = ceil(8000 x 2^16 / CIR), with CIR in Mb/s. The shaper then
behaves as one with rate 2^16 / tpb bytes per ns and burst CBS bytes. That rate
is not above the configured CIR, so all rounding goes toward later
eligibility. For example, 100 Mb/s gives tpb = 5,242,880 (80 ns per
byte) and 1 Gb/s gives tpb = 524,288 (8 ns per byte).

Eligibility rule
~~~~~~~~~~~~~~~~

A frame of length L that arrived at a (``eof.arrival``) on instance i with group
g = group(i) gets

   E = latest of a, G[g] and B[i] + L x tpb[i]

If E is later than a + R[g], where R[g] is the group's maximum residence time,
the frame is discarded with ``eof.drop`` = DROP_RESIDENCE and no state changes.
Otherwise the state is updated as

   G[g] = E

   B[i] = B[i] + L x tpb[i] + max(0, E - (B[i] + burst[i]))

where B[i] on the right is the old value. ``fwd.elig`` is set to E in both
cases. "Later than" is ``gg_time_after``, so E equal to a + R[g] passes.

Frames that name no instance (``fwd.ats_en`` = 0) use the port default group
table, indexed by ``eof.port`` x 8 + ``fwd.rx_prio``. We need it because such a
frame can share a shaped queue with shaped frames, and with E = a it could get
an eligibility time earlier than the shaped frame ahead of it. Software must
therefore give all instances fed from one ingress port and priority the same
group as that port and priority's default entry. The outcome for each kind of
frame is as follows.

=============================  ==================  ====================  =================
Frame                          ``fwd.elig``        Discard test          State written
=============================  ==================  ====================  =================
``eof.drop`` not DROP_NONE     unchanged           none                  none
``eof.header`` or ``fwd.cut``  unchanged           none                  none
set
``fwd.ats_en`` = 1             E (rule above)      E later than a + R    B[i] and G[g]
``ats_en`` = 0, default group  max(a, G[g])        E later than a + R    G[g]
enabled
``ats_en`` = 0, default group  a                   none                  none
disabled
=============================  ==================  ====================  =================

The first two rows take precedence, in that order. A header item or the EOF
record of a cut-through frame (Cut-through forwarding) names no instance and
goes to a class that is not an ATS class, so it passes like a dropped frame
and touches no group, even when its port and priority have a default group.
The filter stage has already given it ``fwd.elig`` = a.

A frame dropped upstream passes with all its fields unchanged. Fields other
than ``fwd.elig`` and ``eof.drop`` are passed on unchanged for frames, commands
and sweeps. A NOP item carries only its kind: its other fields are undefined at
the output, because the pipeline registers do not load on NOP cycles.

Example
~~~~~~~

Instance 3 runs at 1 Gb/s (tpb = 524,288, 8 ns per byte) with CBS = 3,000
bytes, so its burst time is 24,000 ns. Its group 1 has R = 20,000 ns. Both
were written with their reset bits well before the frames below, so the bucket
is full and G is in the past. Times are in ns here, and the local time value is
the ns value times 65,536 (100,000 ns is 0x01_86A0_0000).

=====  =========  =====  =======  ==========  ========  =========  =========
Frame  a (ns)     L      L/CIR    E (ns)      Result    B after    G after
=====  =========  =====  =======  ==========  ========  =========  =========
1      100,000    1,500  12,000   100,000     pass      88,000     100,000
2      100,100    1,500  12,000   100,100     pass      100,000    100,100
3      100,200    1,500  12,000   112,000     pass      112,000    112,000
4      100,300    1,500  12,000   124,000     discard   112,000    112,000
5      100,400    64     512      112,512     pass      112,512    112,512
=====  =========  =====  =======  ==========  ========  =========  =========

Frame 1 finds the bucket full, so E = a and the excess term sets
B = E - 24,000 + 12,000. Frames 1 and 2 together use the 3,000-byte burst, and
frame 3 waits for B + L/CIR. Frame 4 would be eligible at 124,000 ns, which is
later than a + R = 120,300 ns, so it leaves with E = 124,000 ns and
DROP_RESIDENCE and leaves B and G alone. Frame 5 is short enough to pass.

Tables
~~~~~~

The shaper owns three ordered tables. A WRITE or READ arrives as an ITEM_CMD
item with ``cmd.index`` and ``cmd.data``. A WRITE to an index beyond the table
is ignored. A READ beyond the table answers with valid set and data zero. Bits
not listed are ignored on WRITE and read as zero.

TBL_ATS_INST (id 9), NUM_INST entries:

===========  ===============  =============================================================
Bits         Field            Meaning
===========  ===============  =============================================================
27:0         tpb              Time per byte, ns with 16 fraction bits.
55:32        cbs              Committed burst size in bytes.
73:64        group            Scheduler group. Bits above log2(NUM_INST / 2) are ignored.
80           reset            WRITE only. Sets B to the full state (see Commit timing).
167:128      burst            READ only. The burst time, CBS x tpb modulo 2^40.
231:192      bucket           READ only. The current B.
===========  ===============  =============================================================

TBL_ATS_GROUP (id 10), NUM_INST / 2 entries:

===========  ===============  =============================================================
Bits         Field            Meaning
===========  ===============  =============================================================
39:0         max_residence    Maximum residence time R, in local time units.
64           reset            WRITE only. Sets G to now - H (see Commit timing).
231:192      group_time       READ only. The current G.
===========  ===============  =============================================================

TBL_ATS_PORT_GROUP (id 11), NUM_PORTS x 8 entries, index ingress port x 8 +
received priority:

===========  ===============  =============================================================
Bits         Field            Meaning
===========  ===============  =============================================================
9:0          group            Default group for frames without an instance.
16           enable           Use the default group. Zero gives E = a.
===========  ===============  =============================================================

Commit timing
~~~~~~~~~~~~~

A commit acts between two frames in merge order. Frames ahead of it use the old
entry and state, and frames behind it use the new ones, even when frames of the
same instance or group are still inside the shaper. This holds
for tpb, CBS, the group of an instance, R and the default groups alike.

Writing an instance entry sets tpb, CBS and group and recomputes the burst
time. B keeps its value, so a rate change does not refill the bucket. With the
reset bit set, B becomes now - H, where now is ``item.now`` of the commit item
and H = 2^38 units. Under the configuration bounds the next frame then sees a
full bucket. B + L x tpb is not later than a and the excess term applies, so E
is the later of a and G, and a passed frame leaves B = E - burst + L x tpb.
A model that keeps unwrapped times can hold this state as
"full" or as now - H with the same results. Software sets the reset bit when it
brings a new instance into use.

Writing a group entry sets R. G keeps its value unless the reset bit is set,
in which case G becomes now - H, earlier than every later arrival.

A READ returns the entry as it stands at that point of the merge order. The
response is on ``ats_csr_rsp`` in the cycle the READ item leaves on
``ats_qm_item``, five cycles after it arrived. The bucket and group times read
back include the sweep clamp below, so a model that compares them must apply
the clamp too.

Sweep
~~~~~

An ITEM_SWEEP with ``sweep_index`` k clamps instance k, if k < NUM_INST, and
group k, if k < NUM_INST / 2. A B or G earlier than now - H is raised to
now - H, where now is ``item.now`` of the sweep item. The merge must issue sweep
indices in ascending order from 0 and return to 0 only after NUM_INST - 1, at
least one sweep op every eight cycles, and within the sweep period given in
Configuration bounds. Under those bounds the clamp changes no E and no discard,
and a model with unwrapped times does not need to model it. A frame on an
instance idle for longer than half the time wrap gets the E of the unwrapped
rule. For example, an instance with a burst time of 160 us and L/CIR of 1.2 ms
whose group was idle with it for 10 ms gets E = a and B = a - 160 us + 1.2 ms.

Reset and initialization
~~~~~~~~~~~~~~~~~~~~~~~~

After reset the shaper writes its state RAMs for INIT_MIN_CYCLES (4,096)
cycles and raises ``ats_init_done`` at the 4,096th rising edge after the
synchronized reset is released. The reset state is:

===============================  ===================================================
State                            Value after reset
===============================  ===================================================
tpb, CBS, group, burst time      zero
B of every instance              2^40 - 2^38 (0xC0_0000_0000), which is now - H at
                                 local time zero, so every bucket starts full
G of every group                 2^40 - 2^38, earlier than every arrival
R of every group                 zero
port default groups              disabled, group zero
===============================  ===================================================

In unwrapped terms B and G start at -2^38, and local time starts at zero. Items
that arrive before ``ats_init_done`` pass through unchanged (NOPs by kind only)
and change no state. Frames and commits must not arrive then, and sweeps are ignored.

Assertions
~~~~~~~~~~

The bound checker gg_ats_chk checks the following in every simulation.

===========================  ============================================================
Assertion                    Holds that
===========================  ============================================================
a_order_kind, a_order_item   Every item leaves five cycles after it arrived, unchanged
                             apart from ``fwd.elig`` and ``eof.drop``.
a_upstream_drop              A frame dropped upstream keeps its drop reason and E.
a_own_drop                   The shaper adds no drop reason other than DROP_RESIDENCE.
a_elig_after_arrival         A passed frame has E not earlier than a.
a_elig_within_residence      A passed frame with a group has E not later than a + R.
a_discard_late               A discarded frame has E later than a + R.
a_inst_range                 A frame names an instance below NUM_INST.
a_busy_before_init           No frame or commit arrives before ``ats_init_done``.
a_rsp_idle_zero              The response data is zero when not valid.
a_sweep_gap, a_sweep_next    Sweep ops come at least every eight cycles, in index order.
a_sweep_period               A sweep pass takes at most 2^35 units of local time.
===========================  ============================================================
