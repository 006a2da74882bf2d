Stream filters, gates and meters
--------------------------------

The back half of gg_psfp takes the items coming back from the lookup on
``lkp_psfp_item`` and passes each one on to the shaper on ``psfp_ats_item``
exactly eight cycles later, in the same order and without stalling. For a
frame it reads the stream filter named by ``fwd.stream``, checks the frame
against the blocked state, the maximum SDU and the stream gate, lets gg_frer
run recovery and generation on it, and then meters it, in that order. It fills
in ``fwd.prio``, ``fwd.ats_en``, ``fwd.ats_inst`` and, for a metered frame,
``fwd.color``. The first check that fails sets ``eof.drop``.
Commits to TBL_FILTER, TBL_SGATE, TBL_SGATE_GCL and TBL_METER take effect in
item order, and sweep ops keep the gates and meters fresh.

A frame that arrives with ``eof.drop`` already set keeps it. Its ATS fields and
priority are filled in as usual, but it is neither checked nor metered, and it
changes no blocked, gate or meter state.

Ports
~~~~~

===================  =========  =============  ===================================================
Signal               Direction  Type           Meaning
===================  =========  =============  ===================================================
lkp_psfp_item        in         gg_item_t      Item from the lookup, every cycle. Frames are at
                                               least two cycles apart.
psfp_ats_item        out        gg_item_t      The same item eight cycles later, from a register.
psfp_frer_stage      out        psfp_stage_t   Filter and gate result of the item two cycles after
                                               it arrived, to gg_frer.
frer_psfp_stage      in         psfp_stage_t   The same record back from gg_frer, three cycles
                                               later.
frer_psfp_stream_en  in         1 bit          The stream of the item that was on
                                               ``lkp_psfp_item`` one cycle earlier uses a FRER
                                               function (below).
csr_cut_cfg          in         gg_cut_cfg_t   Cut-through configuration from gg_csr. Only
                                               ``enable``, ``prio_mask`` and ``rate_ok`` are read.
psfp_csr_rsp         out        gg_rsp_t       Read-back, valid for one cycle, data zero otherwise.
tb_now               in         gg_time_t      Local time.
tb_ptp_now           in         gg_ptp_time_t  gPTP time, read by the stream gates only.
psfp_init_done       out        1 bit          High from cycle 4,096 after reset (below) until
                                               the next reset.
===================  =========  =============  ===================================================

During the 4,096 cycles after reset every filter, gate list, gate parameter and
meter entry is cleared to zero. Cycles are numbered as in the reset section.
Cycle 0 is the first cycle in which the unit's own ``rst_n``, the
synchronized reset, is high, and ``psfp_init_done`` is high from cycle 4,096
on.

Stream filter
~~~~~~~~~~~~~

TBL_FILTER has NUM_INST entries indexed by the stream handle. A frame with
``fwd.stream_hit`` = 0, or with a handle of NUM_INST or more, matches no
filter. It passes with ``fwd.ats_en`` = 0,
``fwd.ats_inst`` = 0 and ``fwd.prio`` = ``fwd.rx_prio``, and its color is left
as it came.

=======  ==========  ===============================================================
Bits     Field       Meaning
=======  ==========  ===============================================================
13:0     max_sdu     Largest allowed frame, in bytes of ``eof.len`` (no FCS).
14       sdu_en      Check max_sdu.
15       block_en    An oversize frame blocks the stream.
16       gate_en     Check stream gate gate_id.
21:17    gate_id     Stream gate.
22       meter_en    Meter with flow meter meter_id.
33:23    meter_id    Flow meter. An id of NUM_INST or more is not metered.
34       ats_en      Copied to ``fwd.ats_en``.
45:35    ats_inst    Copied to ``fwd.ats_inst`` when ats_en is set, zero otherwise.
46       blocked     Read-back only. The stream is blocked.
=======  ==========  ===============================================================

A frame of a blocked stream is dropped with DROP_BLOCKED. Otherwise a frame
with sdu_en set and ``eof.len`` above max_sdu is dropped with DROP_SDU, and if
block_en is set the stream becomes blocked, so every later frame of it is
dropped until the entry is written again. Any write of the entry clears the
blocked state. ``fwd.prio`` is set to ``fwd.rx_prio`` unless an open gate
gives another value.

Stream gates
~~~~~~~~~~~~

There are NUM_SGATES (32) gates when EN_SGATE is set. Each runs a gate control
list of up to SGATE_LIST (16) entries on gPTP time. The lists of all gates sit
in one RAM, and a gate holds in flops only the state it shows, the end of its
current entry, the state of the entry after it and, while a config change
waits, the boundary and first state of the new list. The state of a gate is 5
bits:

=====  ======  ===========================================================
Bit    Field   Meaning
=====  ======  ===========================================================
0      open    The gate passes frames.
1      ipv_en  An open gate sets ``fwd.prio`` to ipv.
4:2    ipv     Internal priority value.
=====  ======  ===========================================================

A frame is judged by the gate state shown in the cycle of its last beat, that
is the cycle whose ``tb_now`` equals ``eof.t_eof``. A closed gate drops it with
DROP_GATE. The gate state follows gPTP time two cycles late. If an entry ends
at gPTP time T and ``tb_ptp_now`` first reaches T in cycle c, the next entry's
state is shown from cycle c + 2 on. Only the whole ns of gPTP time are used.

Each gate remembers its state before the last change and the change time,
which is the ``tb_now`` of the first cycle that shows the new state. A frame
whose ``eof.t_eof`` is earlier than the change time gets the old state, also
when its gate check falls in that first cycle. This is exact as long as no
gate changes twice between a frame's last beat and its gate check, so every
entry must last longer than that delay. We require every entry, as it runs,
to last at least 2 us. That covers 270 cycles of merge backlog and lookup
while gg_qm returns credits at the frame rate, and it applies to an entry cut
short by its cycle end or by a new list as well. A sweep op with index g
below NUM_SGATES marks gate g as settled once its last change is older than
``item.now`` - H (H = 2^38 local time units, 4.19 ms). A settled gate applies
its current state to every frame, so a change time is never compared after
local time has wrapped.

TBL_SGATE has one entry per gate:

=======  =============  ===================================================================
Bits     Field          Meaning
=======  =============  ===================================================================
0        config_change  Write only. Commit the admin parameters and the admin list.
1        enable         Run the list. When clear, the gate shows init_state.
6:2      init_state     State while the gate is not running.
11:7     length         Entries in the list, 1 to 16.
63:32    cycle_time     Cycle time in ns.
127:64   base_time      Base time in ns of gPTP time.
128      pending        Read-back only. A config change is waiting for its cycle boundary.
129      running        Read-back only. The oper list is running.
134:130  state          Read-back only. The state shown now.
=======  =============  ===================================================================

TBL_SGATE_GCL has 16 entries per gate at index gate x 16 + entry. Bits 31:0
hold the interval in ns and bits 36:32 the state. Bits 127:1 of a TBL_SGATE
write are kept for read-back whatever config_change says. The status bits of
a read are those of the cycle before the answer appears on ``psfp_csr_rsp``.
Without EN_SGATE all
four gate tables read as zero and every gate is open.

Lists and config changes
^^^^^^^^^^^^^^^^^^^^^^^^

Each gate has two list banks. The oper list runs from one, and writes and
reads of TBL_SGATE_GCL reach the other, the admin list. When a new list takes
over the banks swap, so the admin bank then holds the old oper list until
software writes it again. A new list must be written completely before its
config change, and not while a change is pending. After reset every entry of
both banks is zero and every gate is stopped and closed.

A TBL_SGATE write with config_change set and enable clear, or with a cycle
time of zero, or a length of zero or above 16, stops the gate at once. If the
write is on ``lkp_psfp_item`` in cycle c, the gate shows init_state from cycle
c + 2 on, and a pending change is dropped.

Any other write with config_change set is a config change. Let t be the whole
ns of ``tb_ptp_now`` in the cycle in which the write is on ``lkp_psfp_item``.
The new list takes over at
the first cycle boundary of the new schedule that is later than t + 512 ns.
That boundary is base_time when the base is later, and otherwise base +
n x cycle_time for the smallest such n. For example, with base 1,000 ns, cycle
250 ns and t = 10,000 ns, the new list starts at 10,750 ns. Within a cycle the
entries follow each other by their intervals. An entry that would run past
the cycle end is cut there, and the last entry is stretched to it, after
which the list starts again at entry 0.

Until the boundary the gate goes on as before, and frames are judged by what
it shows. A running gate runs its old list, and a stopped gate keeps showing
its state, which is closed if it has never run. A TBL_SGATE read returns the
fields of the last write with pending set, running as before and the state
shown. A TBL_SGATE_GCL read returns the admin list, which is the new list.
From the boundary on, pending reads as zero, running as one, and
TBL_SGATE_GCL returns the old oper list. A write without config_change while
a change is pending changes only what is read back, and a second config
change replaces the first and is placed from its own t.

The gate does not notice a step of gPTP time. After a forward step it catches
up one entry per fetch pass (below), and after a backward step it holds the
current entry until its end time comes again, so software commits the
schedule again after every step.

Shared fetch and placement
^^^^^^^^^^^^^^^^^^^^^^^^^^

When a gate shows a new entry, it asks a fetch pipeline shared by all gates
for the end of that entry and the state of its successor. A pass takes four
cycles, one pass starts every other cycle, first entries of new lists go
first, and a read of TBL_SGATE_GCL by software takes the RAM port, after
which the pass it displaced starts again. A config change whose base time is
not later than t + 512 ns goes to one shared serial remainder, which places
it in 71 cycles, and one more change can wait while it works. The first entry
of a placed list is then fetched like any other. The bounds below keep every
gate switching exactly as stated above, and the checker bound into the gate
unit asserts each of them in simulation.

==============================  ================================================  ========================
Bound                           Value                                             Assertion
==============================  ================================================  ========================
TBL_SGATE_GCL reads             at least 8 cycles apart. The command path, with   a_list_read_gap
                                one command in flight, keeps them further apart.
Config changes with a base      at least 80 cycles (250 ns) apart, so each is     a_place_room,
time not later than t + 512 ns  placed and its first entry fetched before         a_first_entry_on_time
                                t + 512 ns.
Entry fetch                     within 192 cycles of a change, even when all      a_fetch_latency,
                                32 gates change in one cycle (64 cycles of        a_fetch_ahead
                                passes plus first entries and displaced passes).
                                The successor is therefore known at least 448
                                cycles (1.4 us) before the end of a 2 us entry.
==============================  ================================================  ========================

Replication and elimination
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Between the stream gate and the meter every item leaves the unit for gg_frer
and comes back. An item that arrives on ``lkp_psfp_item`` in cycle T leaves on
``psfp_frer_stage`` in cycle T + 2 as a ``psfp_stage_t`` record. The record
holds the item with the filter and gate results, ``metered`` (the filter asks
for metering and the frame is not marked drop) and ``meter_id``. gg_frer
returns every record on ``frer_psfp_stage`` in cycle T + 5, in order, with
``metered`` and ``meter_id`` unchanged and only the fields that the
replication and elimination section names filled in. The item then leaves on
``psfp_ats_item`` in cycle T + 8.

The meter reads its RAMs one cycle before the record comes back, in cycle
T + 4. We delay that read by the same three cycles as the record, so the
meter's stages, and the bypass between frames of one meter, see the items
spaced exactly as they would be right behind the gate. A frame is metered only
when it comes back of kind FRAME with ``metered`` set and ``eof.drop`` still
DROP_NONE. A duplicate, rogue or tagless frame that gg_frer drops therefore
changes no meter state and keeps its own drop code.

Flow meters
~~~~~~~~~~~

There are NUM_INST two-rate three-color meters. Each has a committed bucket C
and an excess bucket E, both in bytes with 44 fraction bits, and the local time
of its last update.

=========  ===========  =================================================================
Bits       Field        Meaning
=========  ===========  =================================================================
29:0       cir          Committed rate, bytes per ns with 28 fraction bits.
55:32      cbs          Committed burst, bytes.
93:64      eir          Excess rate, bytes per ns with 28 fraction bits.
119:96     ebs          Excess burst, bytes.
128        coupling     Overflow of C refills E.
129        color_aware  A frame with DEI set enters yellow. Otherwise every frame
                        enters green.
130        drop_yellow  Yellow frames are dropped with DROP_RED.
131        mark_red_en  The first red frame makes every later frame red until the
                        meter is written again.
=========  ===========  =================================================================

A rate r in bit/s is written as round(r x 2^28 / 8e9). For example, 10 Gb/s
is 335,544,320 and 1 Mb/s is 33,554, which is 0.001% slow. A write of the entry
fills both buckets (C = cbs, E = ebs), clears the mark-all-red state and sets
the last update time to the commit's ``eof.t_eof``, the local time at which
gg_csr handed the commit over. A read returns bits 131:0 as written, the
unnamed bits included, and zero above.

A frame with length L and last update time t = ``eof.t_eof`` is metered as
follows. All values are exact integers in units of 2^-44 bytes, and no step
rounds.

#. dt = t - last, in local time units (2^-16 ns). The merge order makes it
   non-negative.
#. C' = C + dt x cir. If C' > cbs, then over = C' - cbs and C' = cbs,
   otherwise over = 0.
#. E' = E + dt x eir, plus over when coupling is set. If E' > ebs, then
   E' = ebs.
#. If the mark-all-red state is set, the frame is red. Otherwise, if it
   enters green and C' >= L, it is green and C' = C' - L. Otherwise, if
   E' >= L, it is yellow and E' = E' - L. Otherwise it is red, and the
   mark-all-red state is set when mark_red_en is set.
#. C = C', E = E', last = t.

A red frame is dropped with DROP_RED, and so is a yellow frame when
drop_yellow is set. ``fwd.color`` is set to the color in every case, and a
yellow frame that is kept leaves with DEI set.

Frames of one meter can follow each other every other cycle, and each sees the
update of the one before. The sweep op with index m below NUM_INST refills
meter m to ``item.now`` - H when its last update is older than that, keeping
every fraction bit. Because the refill is linear and the clamps only cut, two
refills give the same buckets as one, so the sweep never changes a color.
It only keeps dt below 2^39 units, where local time would wrap.

Cut-through decision
~~~~~~~~~~~~~~~~~~~~

In a build with EN_CUT the filter stage decides, for each header item, whether
its frame is cut through (Cut-through forwarding, Decision). A header item
reads its filter entry, and gg_frer reads its FRER stream entry, but it is
never checked against the blocked state, the maximum SDU or its gate and it is
never metered. It leaves with the drop reason the lookup gave it,
``fwd.prio`` = ``fwd.rx_prio``, ``fwd.ats_en`` = 0, ``fwd.elig`` =
``eof.arrival`` and ``fwd.cut`` set to the decision. The frame is cut through
when every rule below holds.

==========================  ================================================================
Rule                        As checked
==========================  ================================================================
Lookup dropped nothing      ``eof.drop`` is DROP_NONE and ``fwd.dst_mask`` is not zero.
No filter function          The stream has no filter entry (a miss, or a handle of NUM_INST
                            or more), or its entry has sdu_en, gate_en, meter_en and ats_en
                            clear. block_en alone does not matter, because only the maximum
                            SDU check can block a stream.
No FRER function            ``frer_psfp_stream_en`` is low, that is, the TBL_FRER_STREAM entry
                            has recov_en and gen_en clear. It is always low without EN_FRER.
No PTP event                Not ``hdr.ptp`` with ``hdr.ptp_msg_type`` below 8.
Source                      ``eof.pmac`` clear and ``eof.port`` below NUM_PORTS - 1.
Every destination e         e is below NUM_PORTS - 1, and ``enable[e]``,
                            ``rate_ok[e][eof.port]`` and ``prio_mask[e][fwd.rx_prio]`` of
                            ``csr_cut_cfg`` are set.
==========================  ================================================================

The configuration is sampled in the cycle the header item is on
``lkp_psfp_item``, and the filter and FRER entries are those in force for the
item in merge order.

The decision and the lookup fields of the header item (``stream_hit``,
``stream``, ``dst_mask``, ``untag_mask``, ``vid`` and ``rx_prio``) are kept in
a register per network port, NUM_PORTS - 1 of them, written in the cycle after
the header item is on ``lkp_psfp_item``. Every EOF record of the port's eMAC
interface consumes the register, so a decision never outlives its frame. A
pMAC record of the port leaves it alone.

An EOF record with ``eof.announced`` set whose register holds a cut decision is
a cut EOF record. It reads no filter or meter entry and leaves with the kept
fields, ``fwd.prio`` = ``rx_prio``, ``fwd.cut`` = 1, ``fwd.elig`` =
``eof.arrival`` and every other ``fwd`` field zero (green, no ATS instance, no
FRER fields). The lookup has handled the record like any frame, so it learns,
but its own forwarding result is dropped here, and of its drop reasons only
those of the receive unit stay (DROP_RX_ERROR, DROP_RX_OVERSIZE, DROP_RX_RUNT
and DROP_RX_NOBUF). Any other EOF record takes the path described above.

For example, a header item from port 0 with destinations 1 and 2 is cut
through. A commit then writes its stream's filter entry with meter_en set, and
the EOF record's own lookup finds port 7 only. The EOF record still leaves
with ports 1 and 2, unmetered and with ``fwd.cut`` set.

A header item and the EOF record of its interface are at least two cycles
apart on ``lkp_psfp_item``, which the register needs, because the record reads
it one cycle after the header item has written it. The bound checker asserts
that a header item is followed by an EOF record of its interface before the
next header item, that ``eof.announced`` agrees with that pairing, that each
EOF record applies and consumes the decision, and that no header item or cut
EOF record changes a blocked state or a meter.

Read-back
~~~~~~~~~

A READ of TBL_FILTER, TBL_SGATE or TBL_SGATE_GCL answers on ``psfp_csr_rsp``
three cycles after the item appears on ``lkp_psfp_item``. A READ of TBL_METER
is answered six cycles after it, because the meter sits behind gg_frer. A READ
of an index past the table is answered with zero data.
