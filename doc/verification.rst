Top-level verification
======================

The top-level testbench drives every port of ``gg_top`` with bus-functional
models and checks what comes out against a C transaction-level model of the
whole switch, called over DPI-C. The model and the tests are written from the
interface specification alone. Expected values come from the model and never
from the design.

Testbench
---------

==================  ====================================================================
Part                Job
==================  ====================================================================
receive driver      One per port. Sends frames as 64-bit AXI4-Stream beats, paced at the
                    port's line rate (1 Gb/s on ports 0 to NUM_PORTS - 6, 10 Gb/s on the
                    rest and the host port) with 20 bytes of preamble and gap per frame.
                    A frame can carry extra idle cycles before it and a tuser error at
                    its end, and beats can be held back at random. On the host port it
                    drives ``host_rx_tdest``.
receive monitor     Watches the accepted beats of every port and hands each frame to the
                    model in merge order (below).
transmit monitor    One per port. Drives ``tx_tready`` with random backpressure, checks
                    tkeep, tuser, that tvalid stays high inside a frame and that
                    ``host_tx_tid`` names the ingress port. On a cut-through port it
                    takes beats no faster than the line (Cut-through tests).
scoreboard          Compares every transmitted frame byte for byte with the model's
                    expected copy for that port, asks the model whether the frame may
                    start in the cycle of its first beat, and checks at the end that
                    nothing is left over.
register master     AXI4-Lite master with random valid and ready timing.
register layer      Register reads and writes, staged table writes with commit and
                    read-back, time increment, counter snapshot and counter reads.
shaper monitor      Bound into ``gg_top`` on ``ats_qm_item``. Compares every frame item
                    leaving ``gg_ats`` with the model's decision, in order, and tells the
                    model the cycle in which each frame reaches ``gg_qm``.
watchdog            Fails the test after a cycle limit (``+watchdog=N``).
==================  ====================================================================

The testbench counts cycles from the start of simulation. Cycle c is the clock
period that ends at rising edge c + 1, and a handshake belongs to the cycle in
which both valid and ready are high.

Reference model
---------------

The model in ``dv/model`` keeps every table and every piece of ordered state
(FDB, stream tables, filters, ATS instances and groups) and processes frames
and table commits in the merge order of the specification. A frame is placed
by the cycle in which its last beat was accepted, frames that end in one cycle
go in ascending port order, and a commit that enters the merge order in a
cycle goes after that cycle's frames. The testbench knows every one of these
cycles, so the model sees exactly the order the design must use.

Times are kept unwrapped in 64 bits of local time units (2^-16 ns). Local time
is derived from the cycle count, the reset release and every TIME_INCR write,
so the model never reads the design's time. The model does not run the ordered
sweep, since by the specification it changes no result.

For each frame the model decides the drop reason, the destination mask, the
untagged mask, the classified VID and priorities, the stream, the meter color,
the ATS instance and E. The shaper monitor compares all of them. E follows the eligibility rule of the
requirements with L/CIR = ceil(L × tpb) and the burst time rounded down. A
residence-time discard leaves instance and group untouched. Each copy that
will be sent is queued for its egress port under its class and, for the ATS
classes, its shaped queue, after the VLAN edit of that port.

The model also runs frame replication and elimination between the stream
gate and the meter. It parses the R-TAG (the EtherType behind it and the runt
lengths that grow with it), keeps the no-learn flag of the stream entries and
the three FRER tables with their refusals, and runs generation, both recovery
algorithms, the reset timer, the lost count and the eight counters of every
recovery function exactly. A frame's millisecond count is floor(t_eof / 1 ms)
of unwrapped local time, which follows every TIME_INCR write. The tag edits of
every copy are made byte for byte (the R-TAG after the VLAN tag as edited), and
a passed frame of a function with sq_en goes to that function's shaped queue.
The model also checks that E never falls within a shaped queue.

The ordered sweep visits a function at a cycle the ports do not show, so its
two effects are bounded rather than placed. A timer reset by the sweep gives
the same state as the reset that the next frame would make, so the model
applies it when the next frame comes or once the count has passed the
deadline by 3 ms, after which the sweep has surely run. A RESETS count is
compared only then. A latent test or reset is taken to run within one sweep
period after the tick that makes it due. Frames that end near that tick may
fall on either side of it, so the model keeps the latent difference as a
range and gives the flag as set, clear or unknown. The flag is set where the
smallest magnitude in the range is above the threshold and clear where the
largest is not. The flag and FRER_LATENT are compared only where the range
decides them.

Some behaviour is left out of the model, and the tests keep clear of it.
FDB aging is not modeled, because a visit waits for the next idle pipeline
slot, so tests leave AGE_PERIOD at zero. A stream gate is modeled only while
its list is not running (it shows its init_state). The PTP timestamp FIFOs are
not modeled. The gate lists run on gPTP time, which the model follows
through every PTP_INCR write and step, as the testbench reports them with
their write cycles. A judged start J is placed in the list by the offset
between the two times in the cycle of the judgement, as the selector does.
Where the two increments differ, every tolerance on a close time or an entry
end grows by the distance to it times the largest relative rate seen so far.
After a step the list engine leaves the list's grid for a while (it holds the
current entry after a backward step and catches up after a forward one), and
the model takes the gates as unsure until it is back on the grid: after a
backward step until gPTP time reaches the end of the held entry, after a
forward step for five cycles per entry it has to catch up. A frame whose
possible commits and end lie on both sides of a step is not checked against
its gate by the model. The gate monitor follows the engine through both cases.

Admission in the buffer and the queues is not modeled. Tests that avoid
congestion expect every copy. Tests that may congest mark egress ports as
tolerant: a copy missing ahead of a transmitted one in its queue is taken as
refused, and at the end the count of those must equal the port's REFUSED
counter. A frame that the shaper monitor sees dropped with DROP_RX_NOBUF in
such a test is withdrawn from the model and must be counted as such. A port
that runs a gate list is tolerant of copies dropped at their latest start in
the same way, and those are counted against TX_GATE_DROP. A copy above the
maximum SDU of its class is expected as a TX_GATE_DROP on every port.

Transmit order
--------------

The model decides which frame each port may start next, from the rules of
the selector in the transmit specification. Within a FIFO class the head goes
first. Among the shaped queues of an ATS class the head with the earliest E
goes first, and equal E goes to the lower queue index, whether or not that
head is eligible. Across classes the highest class that qualifies wins. A
class qualifies when its E is not later than the judged start J, its shaper
credit projected over the lead is not negative, and its gate is open in the
entry current at the judgement and stays open, through the following open
entries, until the frame ends.

The ports do not show the commit cycle C of a frame, so for a frame whose
first beat is seen in cycle S the model tries every C from the earliest commit
after the previous frame (three cycles after its first beat, and no earlier
than the lead before its estimated end) up to S - 8. The frame is accepted when
some C lets the selector pick it. For each C the model uses the freedoms of
the transmit specification:

* a head may be part of the commit from 6 cycles after its frame left
  ``gg_ats`` (5 cycles to the head, 1 to the selector), and must be part of
  it from 16 cycles later, plus one cycle for each lower port with a copy of
  the same frame. The 16 cycles cover a short wait in the input queue of
  ``gg_qm``, which the specification does not bound;
* J is formed two cycles before C, and the gate is judged from the later of
  J and the wire end. The model keeps the wire end of each port as the
  selector does. At each first beat seen at local time t it becomes the later
  of t and the previous wire end, plus the frame time of the sent length.
  The guard band takes the received length plus 4 bytes, with the time per
  byte rounded up to 8 fraction bits;
* a gate is taken as certain only 10 cycles or more away from an entry
  change, from the close of the class's gate, from a list change and from the
  walk of a new list's first entry;
* the credit of each class is kept as a lower and an upper bound. Each cycle
  the class is sending (from the cycle after its first beat to its estimated
  end), waiting (a head of the class may or must be visible) or resting, and
  both bounds move through every state the class may be in. While heads may
  be hidden after a dequeue, the credit may also hold. A class whose head was
  surely visible before the gap never rests in it, and unless it is the
  class dequeued it waits through the gap and earns the idle slope. A class surely
  qualifies when its lower bound plus 24 times its slope is at least four
  cycles of slope above zero, and may qualify when its upper bound plus 24
  times its slope is no more than that below zero.

A head that surely qualifies from some C on, once the port's heads are up to
date again (NUM_PORTS + 6 cycles after the previous start), must be committed
by then. A frame that starts later than such a winner, or behind a higher
class or an earlier E that surely qualified, fails the test. On a tolerant
port the winner may have been refused or dropped at the gate, so the model
only marks it, and the test fails if the marked frame is sent later. A copy
above its maximum SDU is never a winner in the model, because its drop does
not show at the ports.

For example, on an idle 1 Gb/s port a class 6 head A from queue 3 with E at
cycle 1,000 and a class 6 head B from queue 1 with E at cycle 1,040 have been
visible since cycle 900. A class 2 frame seen starting in cycle 990 passes,
since neither A nor B could qualify before J = C + 23 reached 1,000. B seen
starting in cycle 1,060 fails, because A had the earlier E.

While a list change with enable set is pending, the model cuts the windows of
the running list as the transmit specification does under "Stopping and
changing lists". A window that reaches the cut ends there, or where the new
list's entry 0 ends for a class that entry opens, and J must lie before the
cut. The model sees D as the cycle in which the testbench commits the write,
so it takes the cut as unsure from 10 cycles before D + 3 to 10 cycles after.
It then cuts at the earliest possible swap (t + 512 ns), and from 110 cycles
after D at the swap itself, with either cut allowed from 50 to 110 cycles
because the engine places the swap only in about 70. When the frame starts,
the model checks it against every cut that its possible commit cycles allow,
and against the uncut running list when the commit may have come before the
cut. For example, with the old list 0x0f/0xf0/0x55/0xaa at 6 us and the new
list 0xc3/0x3c/0xff at 10/10/4 us, a class 7 frame may start 3 us before the
swap and run into the new entry 0, while a class 3 frame may not.

Checks
------

======================================  ============================================
Check                                   Where
======================================  ============================================
frame content after VLAN edit           scoreboard, every transmitted frame
order within each class and shaped      scoreboard: a frame must be the head of its
queue of a port                         queue
order across classes and shaped         model, at every frame start
queues, shaper credit, gates
first beat not before E                 scoreboard, local time of the first beat
no frame runs past its gate's close     model, gPTP time of the first beat, and
                                        the gate monitor at every frame
host TID is the ingress port            transmit monitor and scoreboard
E, drop reason, destinations, instance  shaper monitor, every frame, bit for bit
and arrival time
every copy sent or counted              end of test: no copy left, REFUSED and
                                        TX_GATE_DROP counters
drop counters per port and reason       end of test, counter snapshot
TX counter per port                     end of test, against frames seen
stream counters, all eight per stream   end of top_policing, the random suite and
                                        top_meter_bypass, counter snapshot
AXI4-Lite responses                     every access
======================================  ============================================

Tests
-----

Every test ends with the checks above and prints ``TEST PASSED`` only when
all of them ran with no error. The runner also needs a zero exit status, which
the simulator withholds when a bound checker assertion of the design fails.
Tests are listed in ``dv/tb/tests.list`` and run by ``make test``.

==============================  ==============================================================  ======
Test                            What it does                                                    Review
==============================  ==============================================================  ======
top_smoke                       Stations learn from broadcasts, then unicast between ports.
top_flood_learn                 Unknown destinations flood, every pair of stations, a station
                                that moves.
top_vlan_edit                   Tagged, priority-tagged and untagged frames, VLANs with member
                                and untagged masks, a port VID, PCP remap on egress.
top_host_direct                 Host frames with TDEST sent to one port each (its own port and
                                port numbers past NUM_PORTS included), link-local frames to
                                the host from every port.
top_policing                    Maximum SDU with blocking and unblocking, a color-aware
                                coupled meter with yellow frames passed with DEI set, a
                                color-blind meter that drops yellow and marks all red, stream
                                gates held closed and held open with an internal priority.
top_policing_min                The same on the build without gates, shaper and time-aware
                                gate.
top_registers                   Reset values, read-only and unlisted addresses, the local time
                                read through NOW0 and NOW1, table read-back of a written and a
                                learned entry, an unknown table id.
top_random_mixed                Random frames of 60 to 1,518 bytes on every port, untagged or
                                tagged with any priority, with 30 % backpressure on every
                                egress port. Four shaped streams at 1 Gb/s take a quarter more
                                frames. Copies refused by admission must match the counters.
top_rx_errors                   tuser errors, oversize, runt and tagged runt frames on every
                                port between good frames at the length limits.
top_reset_traffic               Reset in mid-traffic, an access in the first cycle after
                                reset, then traffic again.
top_randinit                    Random traffic from a random initial state of ``gg_top``.
top_line_rate                   64-byte frames at line rate on every port, each egress port
                                fed by one ingress port of its speed. Zero loss, no receive
                                beat held by tready, at least 0.999 of line rate on every
                                egress port, and no egress backlog that grows (see below).
                                Run by make check.
top_latency                     Single frames into an idle switch. Last byte in to first byte
                                out must be at most 48 cycles, reports the worst figure.
top_ats_two_ports               One instance fed from two 10 Gb/s ports whose frames end in
                                the same or adjacent cycles. The test checks that both cases
                                occurred.
top_ats_idle_wrap               Instance idle for 10 ms, past half the time wrap, with L/CIR    DR-3
                                of 1.2 ms above a burst time of 160 µs.
top_ats_elig_wrap               Frames whose E and local time lie on either side of the wrap    DR-10
                                when they reach the queue manager. A burst has its later
                                frames in before the wrap with E after it, and a 1,500-byte
                                frame from a 1 Gb/s port starts before the wrap (E is its
                                arrival) and ends after it. No frame may start before E, a
                                burst frame at most 16 cycles after E on its idle port, and
                                the long frame at most 48 cycles after its last beat.
top_ats_residence               A burst overruns the maximum residence time. Discards leave
                                the instance untouched, later frames compare exactly.
top_ats_default_group           Unshaped frames in a port default group between shaped frames
                                of the same group, with residence discards.
top_ats_rewrite                 CIR and CBS rewritten while the instance's frames are in the
                                pipeline.
top_ats_error_multicast         A 1,500-byte frame with tuser broadcast on a shaped stream
                                between good ones.
top_ats_multicast_start         Shaped broadcast to every idle port. E to first beat must be    DR-6
                                at most 16 cycles on each port.
top_learn_in_flight             New stations learned from 1,500-byte frames while short frames  DR-2
                                to them end just before and after, with stream-table commits
                                in flight.
top_flood_oversubscribed        64-byte broadcasts from two 10 Gb/s ports flood eight ports     DR-1
                                that each get twice their rate, while a unicast flow between
                                two other ports loses nothing and its source never sees tready
                                low. The flooded ports run at 10 Gb/s so that their queues
                                drain within the run, and their queue entry limits are cut.
                                Refused copies must occur and must match the REFUSED counters.
top_flood_oversubscribed_c1024  The same with NUM_CELLS = 1,024 and the reset admission         DR-1
                                limits, where the pool of 2,048 queue entries runs short.
top_merge_full_load             Every receive interface (17 in the default build) offers 150
                                frames of 60 to 64 bytes and then 200 one-beat runts back to
                                back at one beat per cycle, to random other ports, while
                                software rewrites a VLAN entry one command at a time. Every
                                frame must be forwarded as the model says or counted as its
                                drop, tvalid must stay high from first beat to last, and
                                tready must hold back the runts on every interface. The
                                egress ports run at 10 Gb/s with admission opened up. The
                                ``_min`` run does the same at 4 ports on the reduced build,
                                with 500 runts on each port.
top_random_*                    The random test at NUM_PORTS 4 and 16, NUM_INST 64 and 2,048,
                                NUM_CELLS 1,024 and 16,384, and with EN_SGATE, EN_CBS and
                                EN_TAS all 0. The ``_small`` and ``_large`` runs take every
                                size parameter to its smallest or its largest value at once.
top_random_classes              Every class on every port from random sources, with 25 %
                                backpressure on every egress port and random gaps between
                                receive beats. Both ATS classes of two ports are fed from
                                every other port, so up to 15 shaped queues compete. Ports 0
                                and 1 shape classes 2 and 4 by credit (30 % and 20 % of the
                                port rate) and take bursts of them. Ports 2 and
                                NUM_PORTS - 2 run a four-entry gate list of 50 µs that closes
                                class 7 for 15 µs and classes 0 to 5 for 5 µs, and take
                                bursts of class 7. Admission is opened up, so no copy may be
                                refused. The test fails unless shaped queues of one class
                                competed at least 10 times, any heads at least 50 times, a
                                frame waited for a closed gate and a class waited for
                                credit (the last two where the features are built).
top_random_classes_*            The same at the corners and on the reduced build, as for
                                top_random.
top_bm_read_wait                Every buffer reader requesting together. In each of four
                                rounds the transmit interfaces are held while 1,518-byte
                                broadcasts of an express and a preemptable class are queued
                                for every interface, every receive interface then takes
                                frames at line rate, with long errored frames for the
                                discard walker, and all transmit interfaces are let go in
                                one cycle, each MAC taking a beat every 2.048 cycles. Eight
                                rounds follow in which two broadcasts that end in one cycle
                                start together on idle ports, so that first reads and
                                urgent second cells meet, and four rounds of the first kind
                                in which every MAC but the merge's express side takes a
                                beat in every cycle once let go. A probe on gg_bm's read
                                ports measures each read's wait from its first eligible
                                cycle (for an urgent read, its first eligible cycle as
                                urgent) to its grant. No urgent read may wait longer than
                                the bound B of the buffer section (19 cycles in the default
                                build), no frame may have a gap while the MACs run at the
                                line rate, all readers must have requested within two
                                cycles of each other and the walker must have taken
                                discards. The longest waits of continuing and first reads,
                                which have no bound of their own, are printed, and so are
                                the gaps at one beat per cycle, which the transmit section
                                allows. Run by make check.
==============================  ==============================================================  ======

The line rate tests measure each egress port on its wire, at 84 bytes of line
time per 64-byte frame. A port with the MAC merge model is measured on the
modeled wire. Elsewhere the frame starts at the MAC interface are replayed on
a wire that sends each frame in its line time after the one before, because
the MAC takes beats faster than the line and would hide a late frame. The rate
runs from the start of frame n/10 to the start of the last frame n, and every
port must reach 0.999 of its line rate. With 200 frames on a 10 Gb/s port the
span is about 3,900 cycles, so one cycle of timing error moves the figure by
less than 0.03 %. The first tenth is left out because an exactly paced
ingress cannot make up a frame that the merge holds back once: records that
end in one cycle are issued in port order, one every two cycles, so a host
port frame that ends just after eight others reaches the queues up to 18
cycles later than the first frame of the run did, and its egress stays that
far behind to the end. The rate over all frames is printed beside it. A port
can still fall a little short of the line while its queue grows, so the tests
also follow each egress port's backlog: the frames whose last byte came in on
the port's ingress and that have not yet been handed over, at the end of every
cycle. The largest backlog in the last quarter of the offered traffic must not
exceed the largest in the first quarter by more than one frame. Every port
prints its rates and both backlogs.

Feature and register bus tests
------------------------------

These tests are listed in ``dv/tb/features/tests.list``. The reference model
runs no gate lists, aging or timestamps, so each test computes those results
itself from the specification: gPTP time from the cycle count and every
PTP_INCR and step write, the FDB visit order from AGE_PERIOD, and gate states
from the lists. Where a frame's fate depends on them, the test hands the
predicted gate state or FDB removal to the model as a table write in the cycle
it takes effect, so the scoreboard still checks every frame.

======================  ========================================================================
Test                    What it does
======================  ========================================================================
top_ptp_timestamps      PTP event and general frames, tagged and untagged, under a trimmed gPTP
                        rate and after a step. Every ingress and egress FIFO entry is compared
                        with the port, messageType, sequenceId and the gPTP time of the first
                        beat, in order, with tags inserted and removed on egress.
top_ptp_ts_overflow     Twenty ingress and 24 egress events overflow both FIFOs. The first 16
                        are kept, the overflow and AVAIL causes set, clear and drive ``irq``.
top_ptp_ts_full_pop     A full ingress FIFO popped in the cycle the next report is written keeps
                        no room for it, and popped one cycle earlier takes it.
top_fdb_aging           AGE_PERIOD of 4 cycles. A passive station is read back just before and
                        after its second visit, an active one never ages, frames flood again.
top_ptp_gates           Local and gPTP rate trims and steps read in the cycles around each
                        write, a stream gate with frames ending on both sides of each entry
                        change, and a time-aware gate opening on the stepped time.
top_regbus_random       Random valid and ready timing on all five channels, back-to-back and
                        AW or W first. The slave's readies, write and read cycles and responses
                        are checked on every cycle, and every read against the writes it must
                        see. Staging writes held behind direct table commands, accesses in the
                        first cycle after reset and after a reset in mid-access. Also at 4
                        ports and 64 instances.
top_commit_order        Ordered FDB commits from one command in flight, with frames ending two
                        cycles before to two cycles after its merge order cycle.
top_table_range         Table commands past every table and entries naming handles, instances,
                        meters, groups or ports the build lacks are refused and change nothing.
                        Port masks past the build read as zero. Also at 4 ports and 64
                        instances, and with 1,024 cells beside that (``_small``).
top_ptp_short_event     A 46-byte event frame after a 64-byte one, then sent lengths of 40 to 58
                        bytes through every tag edit of the build: VLAN tag inserted, kept or
                        stripped, a stored R-TAG kept, and with FRER an R-TAG inserted,
                        rewritten or removed. Each egress entry must carry the sequenceId of
                        bytes P + 32 and P + 33 wherever both are sent, also in the last beat.
                        Shorter copies of six beats are reported with their time and
                        messageType, and copies of five beats not at all. Also on the reduced
                        build (``_min``).
======================  ========================================================================

Time-aware gate
---------------

The gate tests work out their expected times in the test from the
specification, and a gate monitor
(``dv/tb/gg_tas_mon.sv``, instantiated in ``tb_top``) judges every frame on a
port while a gate list runs there or the disabled gates close a class. It
needs nothing from the test. It follows the register writes on the AXI4-Lite
bus in their write cycles (the cycle before each response): TBL_TAS_GCL into
the admin entries, TBL_TAS with change set, TBL_PORT_OUT for the rate and
prio_to_class, TBL_PORT_IN for the default priority, and TIME_INCR, PTP_INCR
and the step registers, from which it keeps local and gPTP time exactly as
the time base section defines them. It passes the gPTP trims and steps on to
the reference model. The class of a frame comes from the test when it names
one for the frame's payload tag, and otherwise from the received priority.

From gPTP time the monitor runs its own copy of the list engine. A change
swaps in at its cycle boundary after t + 512 ns, and one written while
another is pending is handed over a cycle after that one swaps in. An entry
ends once gPTP time in whole ns reaches its end, at most one entry every five
cycles, so after a forward step the engine catches up and after a backward
step it holds the current entry until its end comes again. D is the cycle
after the CMD write of a TBL_TAS command, in which the command is on
csr_dcmd_valid. A stop shows the disabled gates to commits from D + 3 on, and
earlier commits keep the gates they saw. A change with enable set that is
written while no list runs also shows its own disabled gates from D + 3 until
its swap, because TBL_TAS holds the one disabled state that applies while no
list runs. The model reads the specification the same way.

A frame is judged on the wire, as the guard band keeps it. It starts at the
later of the first cycle in which its first beat is offered and the wire end
of the frames before, and lasts its frame time in local time, L being the
sent length. The wire end chains as the selector keeps it: at each accepted
first beat it becomes the later of that beat and the previous wire end, plus
the frame time. We start from the offer rather than the accepted beat,
because a MAC that holds tready low on the first beat delays the frame in a
way that no gate can prevent. The ports do not show the commit C, so the
monitor tries every C from the earliest commit after the frame before (three
cycles after its first beat, and no earlier than 25 cycles before its
estimated end, or 80 cycles before an offer on an idle port) to eight cycles
before the offer. A C passes when the entry shown five
cycles or less before it opens the class (for the disabled gates of a stop or
change, shown from D + 3, from that cycle on), and the frame's end on the wire,
moved into gPTP time by the offset between gPTP time in whole ns and local
time in cycle C, lies no more than 1 ns past the close time that C saw. That
close time is the end of the class's run of open entries from the shown
entry on, cut at a pending swap as under "Stopping and changing lists". When
the two times run at different rates, the monitor also checks the frame end
in real gPTP time against the close plus (end - gPTP time at C) times the
relative rate. A frame that no C allows fails the test.

For example, on the 1 Gb/s port of top_tas_fast_mac the MAC takes a beat
every cycle. Each 95-byte class 1 frame is committed 24 cycles before the
estimated end of the one before and offered about 14 cycles before it, so the
wire falls about 44 ns further behind the estimates with every frame. The
monitor counts the frames whose wire start is later than their estimate
(wire_behind). In ``make test TESTS=tas`` 62 frames went on the wire behind
their estimate, and the last one of a window ended 912 ns before the close on
the wire. That is within the guard band of 1,016 ns, which counts the 99
received bytes plus 4.

The gated port is port 1 (1 Gb/s), fed from the 10 Gb/s ports. Where the test
says paced, its MAC takes beats at line rate with two cycles of buffer, as a
MAC without a deep FIFO does. The other tests stall the MAC by holding
``tx_tready`` low, or let it take a beat every cycle.

==========================  ==============================================================
Test                        What it does
==========================  ==============================================================
top_tas_long_open_span      Paced. Four 8 µs entries, class 0 open in all of them, class 1
                            in the first three, class 7 in entries 1 and 3. Eight
                            1,518-byte class 0 frames, three of class 1 and six 300-byte
                            class 7 frames must all leave. The port may idle at most
                            45 cycles (29 for a commit near an entry change, 16 to the
                            first beat) while class 0 frames wait, and class 0 frames must
                            have run across an entry boundary and a cycle boundary.
top_tas_late_drop           20 µs for class 0, then 20 µs for class 7. The MAC stalls from
                            the first beat of a 1,000-byte class 0 frame until 1.2 µs past
                            the latest start of a second one. TX_GATE_DROP must read one
                            frame of 1,000 octets, the late frame must never leave, and
                            the first class 7 frame must start at most 21 cycles (5 to
                            judge the new entry, 16 to the first beat) after its window
                            opens.
top_tas_protected_window    20 µs for class 3, 20 µs for class 7 alone, then 10 µs for the
                            rest. A 1,518-byte class 3 frame stalls in the MAC until 100 ns
                            past the latest start of a 100-byte class 3 frame, 1 µs before
                            the window closes. The short frame is dropped and counted, and
                            class 7 starts within the same 21 cycles of its opening.
top_tas_admin_swap          Paced. Twelve frames of 64 to 600 bytes in each of the eight
                            classes under four 6 µs entries. A new list of three entries
                            is written while the old one runs and takes over at a cycle
                            boundary of the old list 20 to 44 µs later. TBL_TAS must show
                            the change pending before that boundary and not after it,
                            every class must still have frames left for the new list, and
                            the monitor must judge all 104 frames.
top_tas_fast_mac            MAC taking a beat every cycle. Class 1 open for 40 µs of
                            50 µs, 56 frames of 95 bytes queued while it is closed. All
                            must leave, the first within 21 cycles of the opening, at
                            least half must start before the estimated end of the frame
                            before and at least half must go on the wire after their
                            estimated start. Every frame must end on the wire by the
                            close, and the last one of a window less than its own frame
                            time before it.
top_tas_fast_mac_mixed      The same MAC and class 1 window, with class 0 open in both
                            entries and 40 frames of 95 bytes of it queued behind class 1.
                            All 96 must leave, at least half behind their estimate on the
                            wire. A class 1 frame must be held at the close and sent in
                            the next window, and a class 0 frame must start in its place
                            within two guard bands before the close.
top_tas_ptp_rate            Class 1 open for 20 µs and class 7 for 10 µs of 30 µs, both
                            with frames waiting. gPTP time runs 0.1 % fast from the middle
                            of a class 1 window and 0.1 % slow from the middle of the next
                            class 7 window. Each waiting class starts within 21 cycles of
                            the cycle in which gPTP time reaches its entry, the monitor
                            judges at least 20 frames after the first trim, and the model
                            must take a gate as surely closed after it.
top_tas_ptp_step            The same list and load. A step of -3 µs 5 µs into a class 1
                            window makes the engine hold that entry, and class 7 must start
                            within 21 cycles of gPTP time reaching the old end again. A
                            step of +40 µs 2 µs into the class 7 window lands in a class 1
                            entry two list cycles on, and class 1 must start within 21
                            cycles of the later of the catch-up (three entries of five
                            cycles) and the end of the frame on the wire. The model must
                            take a gate as surely closed after that.
top_tas_disabled_gates      A stop with disabled gates 0x0f, then four class 1 and four
                            class 7 frames. Only class 1 may leave. A list that opens
                            class 7 in its first entry is written with the same disabled
                            gates, and class 7 must start within 33 cycles of its swap
                            (12 for the walk of the first entry, 21 to the first beat).
                            The monitor must judge the four class 1 frames in the
                            disabled state.
top_tas_ptp_step_long       Eight 4 µs entries, class 1 open in the first four and class 7
                            in the last four, with frames of both waiting. A step of
                            +112 µs 2 µs into a class 1 window leaves the engine 29 entries
                            to catch up, one every five cycles, which is faster than a
                            walk of this list (12 cycles). Class 7 must start within
                            21 cycles of the later of the catch-up and the end of the
                            frame on the wire.
top_tas_disabled_change     Classes 1 and 7 flow while no list runs. A change with
                            disabled gates 0x7f is written, then, after its swap, a
                            change that cuts the always-open class 0, a stop of the
                            running list, a stop while no list runs, and a stop and a
                            reopening at every other port. For each write the gate
                            state in the selector (gates, classes that never close,
                            entry bounded) must be the one of before in D to D + 2 and
                            the new one from D + 3, and no class 7 frame may be
                            dequeued from D + 4 to the swap.
top_tas_past_base_all       Every port gets a list of 3 µs all open and 2 µs with class 7
                            closed, from a base time of 777 ns, which lies in the past, so
                            each gate engine places the change by its remainder. TBL_TAS
                            must read the change as done no earlier than the first cycle
                            boundary at least 512 ns after the write and less than a list
                            cycle and 2 µs after it. Each port then takes rate_mbps 1,
                            which saturates its time per byte, and its own rate back.
                            Four frames of classes 0 and 7 then reach every port, and the
                            monitor must judge all four on each port.
==========================  ==============================================================

The first nine pass in the simulator with the monitor and the model, and so do
top_ptp_gates, whose time-aware gate the monitor judges across its steps, and
the eight runs of top_random_classes (``make test TESTS="classes tas
top_ptp_gates"``). Under Verilator (``make coverage COV_TESTS=...``)
top_random_classes_i2048 passes with the wire end in the model and the
monitor, but before the change to the disabled gates of a stop.
top_tas_fast_mac, top_tas_ptp_rate, top_tas_ptp_step and
top_tas_disabled_gates passed there before these changes and were not run
again. The others were not run there.
With the monitor's end tolerance set to -950 ns in a copy, top_tas_fast_mac
fails on the last 95-byte frame before its close, which ends 912 ns before it
on the wire, so the check is live. With the model's wire end left out in a
copy, top_tas_fast_mac_mixed fails because the model expects the held class 1
frame ahead of class 0, while top_random_classes still passes.
top_tas_ptp_step_long failed on the first walker, whose walk waited for an
entry index that the catch-up had passed, so no class 7 frame was committed in
the 13 µs left of the entry that the engine landed in. It passes since the
walker walks the entry that the engine settles on (design review DR-20).
A stop of a running list showed its disabled gates one cycle later than every
other TBL_TAS write, which top_tas_disabled_change finds, until the walker's
running flag was made to follow the engine's. Since then all twelve tests of
``dv/tb/tas/tests.list`` and the thirteen tx_tas unit tests pass in the
simulator. top_tas_past_base_all and the unit tests tx_tas_past_base, tx_rate
and tx_cbs_limits came later for the coverage of the gate list engine, the
rate division and the shaper clamps, and pass there as well. ``make check``
runs them with the other tests of their lists.

Buffer, reset and table tests
-----------------------------

These tests are listed in ``dv/tb/release/tests.list``. Three of them end with
a check of the buffer's capacity, which shows a leaked cell at the ports. Two
10 Gb/s ports send 128-byte frames (one cell each) to the other 10 Gb/s ports
(three of them, or two at NUM_PORTS = 4), whose gates are held closed by their
disabled state, so no copy is read. The sources get a reserve of 16,383 cells
in TBL_BM_ADMIT, so by the admission rule only an empty free list refuses them.
Every other port keeps its two spare cells, and once the sources have used up
their own spares every remaining cell holds one frame. The sources' RX_GOOD
counters must then have grown by exactly NUM_CELLS - 2 × (NUM_PORTS - 2)
frames (4,074 in the default build).

A build without the time-aware gate has no gate to hold the copies, so the
MACs of the destinations are stalled instead. The transmit path of each then
takes a few copies from its queues and frees their cells, at most its FIFO of
four cells and the cell it is sending. The first check of a test therefore
accepts up to five frames more per destination, and every later check must
count exactly as many frames as the first. top_release_ingress_share holds its
copies the same way. There the first port may get up to five cells more per
destination, and the second port must fit the threshold that the cells still
held by the first one leave.

===========================  ====================================================================
Test                         What it does
===========================  ====================================================================
top_release_drop_leak        Every kind of drop between two capacity checks: errored broadcasts
                             of up to 1,500 bytes ending after their cells were allocated,
                             oversize broadcasts with and without tuser, runts, VLAN and
                             no-destination drops, copies refused on two ports with tight
                             TBL_QM_ADMIT limits, class 0 copies above a maximum SDU of 200
                             bytes, a shaped broadcast that overruns its residence time, and a
                             stream above its filter's maximum SDU. The stream counters of the
                             filtered and the shaped stream are compared with counts from the
                             stimulus and the model's residence discards. Also at 1,024 cells.
top_release_flood_all        Every port sends broadcasts and unicasts of every priority at line
                             rate with 20 % backpressure on every egress port, so frames lose
                             their tail for want of a cell. At least one frame must find no
                             cell, every counter must match, and the capacity check must pass
                             afterwards. The model lets a frame wait in the input queue of gg_qm
                             for up to the walker bound of the buffer specification (3,168 cycles
                             for frames of 12 cells) plus its usual 16 cycles, so only the order
                             within each queue stays exact. Also at 1,024 cells.
top_release_flood_ops        Every port sends 129-byte unicasts, two cells each, at line rate,
                             the worst cell op load. One fast port has its MAC stalled and a
                             TBL_QM_ADMIT limit of two entries, and every other port sends it
                             every second frame, so all but at most four of them are refused
                             whole and walked. The other frames go to ports that take them at
                             line rate. The traffic depends on no seed. At least 100 walker ops
                             must be granted after the full wait of W = 6 cycles while another
                             class was asking. No walker op may wait more than 6 cycles and no
                             walk of n cells may take more than 8n cycles, as the buffer
                             specification states. With the walker's wait set to 200 cycles, both
                             checks fail. Frames to the other ports must reach their queues
                             within the walker bound for two cells (528 cycles) plus 16, every
                             counter must match, and the capacity check must pass.
top_release_reset            Five resets in mid-traffic: with most ports receiving, with
                             stalled MACs holding frames half sent, one cycle after an ordered
                             table command, during a counter snapshot, and with read data
                             waiting for RREADY. From rst_n low until init_done, every
                             ``rx_tready``, ``tx_tvalid``, AXI4-Lite ready and valid and ``irq``
                             must stay low. A write offered in the first cycle after each reset
                             must be handshaken in the cycle init_done rises, with BVALID in the
                             next. Registers and the snapshot bank must read their reset values,
                             nothing held before the reset may come out, and the capacity check
                             runs after the last reset.
top_release_table_churn      Forty random commits under tagged random traffic: static FDB
                             entries that move a station, VLAN member and untagged masks, and
                             filters that block a stream above its maximum SDU and unblock it.
                             At least one commit must meet a frame end.
top_release_ingress_share    One 10 Gb/s port floods 128-byte frames into held queues until
                             admission stops it, then a second one does the same while the first
                             keeps its cells. Each must hold the cells that the admission rule
                             of the cell buffer gives it, or one more because the limit trails by
                             a cycle (1,312 and 880 in the default build, as in the buffer
                             example). Every other port must then get a 1,500-byte frame
                             through, and every frame must leave once the gates open. Also at
                             1,024 cells.
top_release_learn_fail       Four stations fill the ways of one FDB set and a fifth must fail to
                             learn. LEARN_FAIL must stay clear for the four, be set for the
                             fifth and drive ``irq`` while enabled, and stay clear for a station
                             seen again after the clear. Frames to the fifth station flood.
===========================  ====================================================================

The same tests also run at the parameter corners and on the reduced build,
listed in ``dv/tb/review17/tests.list``. Each test runs twice more, so that
every corner value meets every test at least once. The runs at 1,024 cells in
the list above count as well.

=============================  ===============================  =================================
Test                           4 ports                          16 ports, reduced build
=============================  ===============================  =================================
top_release_drop_leak          2,048 instances, 16,384 cells    64 instances, 4,096 cells
top_release_flood_all          64 instances, 16,384 cells       2,048 instances, 4,096 cells
top_release_reset              2,048 instances, 16,384 cells    64 instances, 1,024 cells
top_release_table_churn        64 instances, 1,024 cells        2,048 instances, 16,384 cells
top_release_learn_fail         2,048 instances, 16,384 cells    64 instances, 1,024 cells
top_release_ingress_share      64 instances, 16,384 cells       2,048 instances, 4,096 cells
=============================  ===============================  =================================

Sixteen ports with 16,384 cells is left out where a test fills the buffer,
because it runs for many minutes. Table churn at 16 ports needs the larger
buffer, because its bursts on the fast ports run 1,024 cells short and the
model cannot tell which frame the buffer refuses. At 16,384 cells the capacity
check runs only at the end of a test, since one check there takes about
600,000 cycles. The flood of top_release_flood_all fills no more than the
default buffer, so at 16,384 cells each port gets a sixty-fourth of the free
cells (share shift 6 in TBL_BM_ADMIT) while it runs. Without the time-aware
gate no copy is dropped above a maximum SDU, and top_release_drop_leak checks
that instead.

Each of the twelve runs passed with its listed seed, run one or two at a time
on a shared machine. Their wall times add up to 1,591 s, about 3.3 minutes at
eight jobs. The longest is top_release_drop_leak at 4 ports and 16,384 cells
(346 s), then top_release_reset (287 s) and top_release_ingress_share (251 s)
at the same size.

With the gate monitor and the model, each of these tests passes with its
listed seed in ``make test TESTS=release``. Earlier, without the monitor, each
also passed with one other seed. They were run alone and with ``top_smoke``,
not as part of a full ``make test``.

Frame replication and elimination tests
---------------------------------------

These tests are listed in ``dv/tb/frer/tests.list``. Unless stated otherwise
a compound stream is sent by one talker over the first two 10 Gb/s ports
(ports 8 and 9 in the default build), with the two copies of each number going
in together. Their last beats then fall in one cycle, in consecutive cycles or
a few cycles apart. Every frame is compared with the
model on the wire and behind the shaper, where the FRER fields of fwd (frer_en,
the number, the encode mask and the shaped queue) are checked as well. Each
test ends by reading back every recovery function it used, comparing the state
fields with the model where the model knows them exactly, and by comparing the
FRER counter set and RX_FRER_DROP of every port. The review column names the
row of the design review that a test covers.

===========================  ==============================================================  ======
Test                         What it does                                                    Review
===========================  ==============================================================  ======
top_frer_vector              Vector recovery (history length 8) of 300 numbers across
                             65,535 to 0, each path with 8 % loss, 4 % duplicates, 10 %
                             swaps and 2 % rogue numbers, then a second burst after four
                             lost numbers. The stream leaves on two ports, with the R-TAG
                             rewritten on one and stripped on the other, VLAN tag stripped
                             on both. Copies of the two paths must have ended in one cycle
                             and in consecutive cycles.
top_frer_match               The same under the match algorithm, without rogue numbers.
top_frer_generation          Generation for one talker split to three ports, two of them in
                             the encode mask. Untagged, VLAN-tagged and R-TAG frames (a
                             stale number and nonzero reserved bits) get a VLAN insert,
                             strip and PCP rewrite on the same copies as the R-TAG insert,
                             rewrite and strip. The generation entry is rewritten in
                             mid-stream.
top_frer_relay               Recovery followed by generation on one stream, so both egress
                             ports see the tags rewritten with fresh numbers.
top_frer_timer               A 2 ms reset timeout with local time at three quarters of its
                             fastest bound (96 ns per cycle in the default build). A number
                             far ahead arrives on both paths with its last beats from a few
                             cycles before to a few after the tick that ends the timeout,
                             and near the tick two later, when the sweep may reset the
                             function while the frames are in flight (four rounds each).
                             The function is then rewritten eight times with frames of it
                             in flight.
top_frer_errored             An errored copy of each number ends first or in the same cycle
                             on the lower port. The good copy must pass.
top_frer_latent              Two paths with latent detection (threshold 3, test period 4
                             ms, reset period 7 ms): no error while both deliver, an error
                             with FRER_LATENT and ``irq`` once one path is cut, and the
                             flag clear again after the path is back and a latent reset has
                             run.
top_frer_latent_standard     The standard's periods (2,000 ms test, 30,000 ms reset) at      FR-3
                             NUM_INST 64 and four ports, local time at the largest
                             TIME_INCR (just under 256 ns per cycle). One path is cut
                             before the first test, which must find the error. The latent
                             reset at 30 s is beyond the simulated time. A second function
                             with a 1 s reset timeout sees a number far ahead 0.5 ms before
                             its timeout ends (rogue) and 0.5 ms after (reset and passed).
top_frer_latent_signs        Three functions with two paths and threshold 3. A balanced
                             stream runs throughout and never raises the flag. A stream
                             that loses a path (+20) and one that gets a third copy of
                             every number from a third port (-20) each raise the flag,
                             FRER_LATENT and ``irq`` at the first test after their
                             frames. The model must know the flag at each check.
top_frer_shaped_queue        A compound stream in shaped queue 15, which no port maps to,    FR-1
                             and a plain shaped stream from one of its ports, both to one
                             egress port, each instance in a group of its own. E must never
                             fall within a shaped queue, and the buffer capacity check
                             (buffer, reset and table tests) must pass afterwards.
top_frer_meter               A talker sends 1,000-byte frames at 800 Mb/s on both paths to   FR-2
                             a 400 Mb/s meter behind recovery. Between 20 and 40 of 60
                             numbers are dropped red. A burst of the bucket's size then
                             passes whole.
top_frer_tagless             Tagless frames passed by take-no-sequence leave two encoding    FR-4
                             ports without an R-TAG, next to numbered frames that get one.
                             A second stream without take-no-sequence drops them as NOSEQ.
                             R-TAG frames shorter than 20 bytes, or 24 behind a VLAN tag,
                             are runts.
top_frer_history             WRITEs with history length 0, 1 and 33 are refused with the     FR-5
                             CMD error bit and leave the entry as it was. Lengths 2 and 32
                             then carry reordered traffic with rogue numbers. Stream
                             entries naming a function of NUM_INST / 2 are refused.
top_frer_no_learn            A compound stream with the no-learn flag from two ports and a
                             stream without it. Frames to the first talker must flood,
                             frames to the second go to the port it was last seen on.
top_frer_gate_insert         Untagged frames of up to 1,518 bytes gain a VLAN tag and an
                             R-TAG on a 1 Gb/s port whose class 3 is open for 14 us in 20
                             us and shaped by credit. The gate monitor must see no frame
                             overrun a close.
top_frer_line_rate           64-byte R-TAG frames at line rate on every port, each
                             recovered and renumbered with its tag rewritten. Every egress
                             port must run at 0.999 of its line rate or more, with no
                             backlog that grows, as in top_line_rate. Then single tagless
                             frames, passed by take-no-sequence, numbered and given an
                             R-TAG, must leave within 48 cycles. Run by make check.
top_frer_reset_traffic       A reset while a compound stream is running. The FRER tables
                             must read zero with TakeAny set, and the stream runs again
                             once they are written.
top_frer_random              Eight random streams, one or two sources each, with random
                             recovery, generation, take-no-sequence and encode masks.
                             Copies are lost, doubled, tagless and sent out of order, and
                             recovery, generation and stream entries are rewritten with
                             frames in flight.
top_frer_random_*            The same at NUM_INST 64 and 2,048, with every size parameter
                             at its smallest or its largest value (``_small``, ``_large``),
                             and on the reduced build with EN_FRER = 0, where the tables
                             read zero and every frame leaves as it came.
===========================  ==============================================================  ======

Each of these tests was run with its listed seed, two at a time beside other
simulations, and passed. They take 15 to 105 s each on a shared machine, and
top_frer_latent_standard takes 1.5 to 3 minutes for its 7.8 million cycles. In top_frer_line_rate the
lowest egress port ran at 1.000 of its line rate, and the idle latency through
recovery, generation and the R-TAG insert was 41 cycles at most (limit 48).

Frame preemption tests
----------------------

Every preemption port gets a MAC merge model in the testbench. On transmit it
takes beats from the eMAC and pMAC interfaces into small FIFOs and sends them
on one modeled wire at the port rate, byte by byte, with preamble, FCS and
gap. With mm_preempt_active high it cuts a pMAC frame for a waiting express
frame, or for the hold request, at the first legal point: the fragment holds
64 × (1 + addFragSize) bytes with its mCRC and at least 60 bytes of the frame
follow. Each cut costs 24 bytes of wire time. The FIFOs drive tready, so the
pMAC interface stalls while an express frame owns the wire. A frame is handed
to the scoreboard when its last byte leaves the wire, so the order of every
stream is checked on the wire across both interfaces. The model checks each
frame against the selection of its channel (one selection over all classes
while inactive, one per channel while active), and a frame whose first beat
comes within 600 cycles of a change of the active input against either.

The wire checker holds the gate list that the test programmed. Every segment
on the wire, the rest of a cut frame included, must lie in an open window of
its class. A pMAC segment may run past a hold rise only by the piece the merge
cannot cut, within the hold advance. The merge also checks the channel
binding of every class: the frames of one class on the two interfaces never
overlap between first and last beat, and an eMAC frame that follows a pMAC
frame of its class starts no earlier than that frame's uncut estimated end. mm_hold_req is compared in every cycle
with the list hold four cycles after gPTP time reaches each entry, while the
active input (two cycles late) is high, and must stay low otherwise.

On receive a link partner that preempts delivers pMAC frames with random gaps
between fragments, or with one pause at a chosen byte, while express frames
arrive whole on the eMAC interface. The model takes same-cycle ends express
first, and drops a pMAC frame whose t_eof − a exceeds the port's reception
time limit with DROP_RX_PMAC_LIMIT. Each test ends by comparing the
preemption counters (PMAC_RX and PMAC_LIMIT with the model, PMAC_TX with the
pMAC interface, HOLD with the rises of mm_hold_req) besides the port totals.

These tests are listed in ``dv/tb/preempt/tests.list`` and use the first
preemption port (port 8 in the default build) unless stated otherwise.

===============================  ==============================================================  ======
Test                             What it does                                                    Review
===============================  ==============================================================  ======
top_preempt_basic                Express and preemptable frames of every class on every
                                 preemption port, in both directions, pMAC receive with
                                 fragment gaps.
top_preempt_latency              A 1,518-byte class 0 frame on the pMAC wire and a second one    FP-3
                                 queued. A 64-byte class 7 frame arrives at 48 successive
                                 cycles around the pMAC dequeue of the second. Express first
                                 beat offered within 48 cycles of its last byte in, and an
                                 express ATS head within 16 cycles of E. Both figures are
                                 printed.
top_preempt_line_rate            64-byte frames on both interfaces of every preemption port in   FP-2
                                 both directions, every other port loaded as in
                                 top_line_rate. Zero loss, at least 0.999 of line rate on
                                 each wire and no backlog that grows, as in top_line_rate.
                                 ``_afs3`` runs at addFragSize 3. Run by make check.
top_preempt_gated_drift          Class 0 preemptable, open 7 us in 10 us, beside express         FP-2
                                 64-byte frames at line rate for 3,000 frames each. Every
                                 segment checked against the list. ``_afs3`` at addFragSize 3.
top_preempt_hold_release         A hold entry for class 7 directly followed by the release,      FP-1
                                 long frames of classes 0 to 2 throughout. Class 0 frames must
                                 be cut at the hold and finished after the release, frames
                                 taken during the hold must start from the release, and no
                                 class 1 frame (closed at the release) or class 2 frame (open
                                 1 us after it) may run across a hold. Hold request, windows
                                 and the HOLD counter.
top_preempt_hold_inactive        The same list with the active input low. The hold request       FP-1
                                 never rises and the ordinary guard band holds every class.
top_preempt_rx_limit             pMAC frames paused so that t_eof − a falls from six cycles      FP-5
                                 under to six cycles over a 10 us limit, some of them on an
                                 ATS stream whose E the shaper monitor compares bit for bit.
top_preempt_rx_limit_long        One frame held 2 us under and one 2 us over the largest         FP-5
                                 legal limit, 3,670,016 ns.
top_preempt_toggle               The active input toggled 40 times under random traffic on
                                 every preemption port.
top_preempt_status_change        Class 2 switched between preemptable and express six times      FP-4
                                 while long frames of one stream are committed and on the wire.
top_preempt_error_multicast      Errored 1,500-byte pMAC broadcasts that pause after their
                                 cells were allocated, between good frames.
top_preempt_multicast            Broadcasts to express and preemptable classes on every
                                 preemption port.
top_preempt_reset                Reset in mid-frame on both interfaces of a port. A pMAC frame
                                 offered and the active input raised in the first cycle after
                                 reset. pmac_rx_tready, pmac_tx_tvalid and mm_hold_req stay low
                                 until init_done, and the frame is then taken and forwarded.
top_preempt_cbs                  Class 2 preemptable and shaped at 2.5 Gb/s on a 10 Gb/s port,
                                 cut by express frames and closed under a 2.5 us hold every
                                 10 us. The credit rebuilt from the pMAC first beats must be
                                 above -47 cycles of idle slope at every start, and the class
                                 must keep 0.97 to 1.02 of its idle slope. A frame whose first
                                 beat the merge holds past its latest start is dropped at the
                                 gate and counted, at most one for every ten express frames
                                 (5 of the 100).
top_preempt_frer                 The two copies of a compound stream on the eMAC interface of
                                 port 8 and the pMAC interface of port 9, ending in one cycle
                                 and in consecutive cycles, recovered onto the pMAC interfaces
                                 of ports 10 and 11. FRER counters against the model.
top_preempt_express_on_wire      An 800-byte class 0 frame judged while a 1,500-byte express     FP-2
                                 frame is on the wire, 1.4 to 2.6 us before class 0 closes, in
                                 31 steps. It must go before the close exactly when it fits
                                 behind the express frame.
top_preempt_random               top_random_mixed with random status, addFragSize and active
                                 input on every preemption port, and pMAC receive traffic.
                                 Also at 4 ports with one and two preemption ports, 16 ports
                                 with four, and on the reduced build with EN_PREEMPT = 0.
top_preempt_wire_gap             Port 9 with classes 0 to 3 preemptable under an 11 us list
                                 with hold and release. Forty pairs of a 600-byte preemptable
                                 frame and an express frame one byte longer each time walk the
                                 express first beat through the pMAC frame's estimated end,
                                 then 70 random frames of every class follow. Every frame is
                                 checked, express and pMAC counts must match TX, PMAC_TX and
                                 TX_GATE_DROP, and pMAC frames must be preempted, express
                                 starts fall at a pMAC end and the hold request rise and fall.
                                 No checker assertion may fail.
top_preempt_cbs_hidden           Two classes shaped to 2 Gb/s on port 8 with preemption
                                 active, each offered 3 Gb/s of frames of 800 to 1,500 bytes,
                                 beside unshaped class 4 (64-byte express frames at 4 Gb/s,
                                 an express dequeue every 170 ns or so) and class 0 (long
                                 preemptable frames at 5 Gb/s). Each shaped class must send
                                 its idle slope's share of the wire within the tolerance
                                 given below. The shaped classes are 6 (express) and 2
                                 (preemptable), in ``_express`` 6 and 5, in ``_pmac`` 3 and 2.
                                 Run by make check.
===============================  ==============================================================  ======

In top_preempt_cbs_hidden a shaped class waits all along, so over the span
from its first frame's start to its last frame's end its frame times (length
plus 24 bytes at the port rate, whatever the cuts) must add up to the idle
slope's share of that span. The credit-based shaper section lets each frame
fall short by one cycle of sending (whole cycles) and by the hold of its own
credit for QM_HEAD_LAT + NUM_SRC - 1 cycles after its dequeue, and the model
tolerates four cycles of slope at each start. A frame may also start with
credit down to -24 times the idle slope. The test allows these per frame of
the class, and one longest frame for the two ends, and prints each class's
rate beside the allowed range.

The model leaves some preemption rules to the wire checker. It allows a
frame by the release rule but never requires one, and it does not judge the
pMAC channel while a frame cut at a hold is still finishing. A frame checked
behind a later one (after a cut) and a frame whose first beat comes within 600
cycles of a change of the active input are taken as selected. A class whose
status changed is bound to neither channel in the model until its first
frame on the new interface, so it never forces another class to wait.

A preemptable class is judged against two readings of the port's wire end.
The first chains the first beats and frame times of both channels. The
second is the wire model of the preemption section, with the express cuts
and their overhead, replayed in first-beat order. Because an express frame
that cuts a pMAC frame leaves the wire first, the model keeps its event until
that pMAC frame has been checked. A class may qualify when it qualifies under
either reading, and must qualify only when it does under both. The second
reading takes every event whose first beat is before the checked frame's own,
not only those before its commit, so it can be later than the wire end the
selector saw. The model still leaves out two parts of the wire model. A
frame committed by the release rule is not known to the model, so its event
never takes R plus one overhead. Express classes are judged from the chain of
express first beats alone, without the wait behind a pMAC piece that cannot
be cut.

The specification does not bound late preemptable drops (Late preemptable
frames), because they depend on the express frames that start after a
commit. Every such drop needs at least one of them, so the express frame
count of a test is a hard ceiling. top_preempt_cbs allows one drop for every
ten express frames it sends. This is our own margin rather than a figure of
the specification, and it is kept to catch a change that drops far more
frames than the seed's one. The missing copies must still equal TX_GATE_DROP
exactly.

Cut-through tests
-----------------

The model follows the cut-through section of the specification. The receive
monitor counts the beats of every eMAC frame of a network port, and when the
16th beat is taken without ``tlast`` it hands the model a header item in that
cycle's place in the merge order, as it does for a frame end. We take the
header item's place to be the cycle in which the last beat of the first cell
is accepted, because the specification places header items in the one order
FIFO but does not name their cycle. The model makes no header item when
CUT_CTRL of the port was clear in the cycle of the first beat, or when the
maximum frame length is below 128 bytes. A header item reads the tables as
they stand at its place and changes nothing (no learning, no meter, gate,
FRER or ATS state). It decides the frame as the Decision subsection says, with
the priority masks worked out from TBL_PORT_OUT, TBL_CBS, TBL_TAS_MAXSDU and
MAX_FRAME_LEN, and queues every copy of a cut-through frame at once, so later
frames of the same queue go behind it. The EOF record of such a frame learns
and counts as any frame, applies the kept decision and completes the copies
with the edited bytes, or marks them errored.

The shaper monitor checks header items against the model's, in merge order
among themselves: the port, the arrival time, ``cut`` and, for a cut-through
frame, the forwarding fields. In tests that let the buffer refuse cells, a
frame may make no header item, so the monitor passes over header items of the
model that are not cut through and never appear, and withdraws a cut-through
one when its frame's EOF record comes without ``announced``.
The EOF record of a cut-through frame must carry ``announced`` and ``cut``,
its receive drop reason and the kept forwarding fields, and gets no E check.
CUT_CTRL takes effect in the model from the cycle after its write. The
source's enable is taken at the first beat, as the receive unit samples it.
The destinations' enables and masks are taken at the header item's own cycle,
while the design samples them when the item reaches the lookup a few cycles
later, and the masks follow a commit only from cycle H + 4. Tests therefore
keep header items at least 50 cycles away from a CUT_CTRL write or a commit
of TBL_PORT_OUT, TBL_CBS or TBL_TAS_MAXSDU.

A copy that ends with ``tuser`` is matched by the bytes before its last beat,
which must be the start of a cut-through copy at the head of its queue. On an
errored frame it counts as CUT_ERROR. On a frame the model took as good it is
an underrun, which the model cannot predict: it counts in CUT_ERROR and
UNDERRUN, and fails the test at the end unless the test allows underruns on
that port or the frame turns out errored later (a refused cell that only the
EOF record shows). A copy of an errored frame that never comes is taken as
flushed once a later frame of its queue is seen, or at the end. So each copy
is accepted either way, and at the end counter set 4 must match the model
kind by kind, UNDERRUN within the copies of errored frames that may have
counted as one, and CUT_TX + CUT_ERROR + CUT_FLUSH of every port must equal
its admitted cut-through copies. ``tvalid`` dropping inside a copy still fails.

A copy that ended early (``tuser``, for an error or an underrun) reports as
its estimated end the acceptance of its end beat plus 24 bytes at the port
rate (transmit section, Self-release). The selection check takes that end,
and the wire end that follows it, for the next frame of the port, so the next
frame may start long before the frame time of the bytes sent. The port stays
busy until the frame's last cell has been read, which the ports do not show,
so after an early end the check does not require a winner to be committed by
a given cycle. The order within a class and against a surely qualifying
higher class is still checked.

A frame whose header item admitted no copy falls back to store-and-forward
and is queued at its EOF record, which the ports do not show. On a port that
may refuse copies, a cut-through copy taken as refused is therefore kept
aside. If it comes after all, its frame fell back: the refusal is taken back,
and none of the frame's copies counts as cut through. A fallback that leaves
the order unchanged is not seen, so on such ports CUT_TX may read lower than
the model's count, by at most the copies it counted there, and the sum above
is not checked.

On a port with cut-through enabled at its first beat, a frame still running
in the first cycle whose local time has passed its arrival plus
MAX_FRAME_LEN × tpb + 2,048 ns (tpb rounded up to 16 fraction bits from the
port's rate_mbps, as the selector takes it) ends in the model in that cycle as
DROP_RX_ERROR and counts in RX_BOUND. Its length is the bytes taken before
that cycle, or, for a frame already past MAX_FRAME_LEN, those of its beats
that stayed within it (1,512 bytes at 1,518), as the receive unit stores them. The
monitor then leaves out its beats up to ``tlast``. The
receive driver can pause inside a frame at a given byte for a given number of
cycles, or stop for good at a given byte (``hang_at``) until the test lets it
go. CUT_TX counts the length as sent, like TX.

The random suite (top_random_mixed and its corner runs) enables cut-through on
every network port, unless ``+cut=0`` is given, which top_random_mixed_store
does. Its frames of 60 to 1,518 bytes include many above 128 bytes. The tests
below are listed in ``dv/tb/tests.list``.

The start rule holds only for a transmit MAC that keeps to its line rate, so
while a port's cut-through enable is set, its MAC takes a beat no earlier than
one beat time (20.48 cycles at 1 Gb/s, 2.048 cycles at 10 Gb/s) after the
previous one. The test's backpressure comes on top and can only delay a beat.
A late beat restarts the pace, so the MAC never catches up. The MAC merge model
holds both of its client interfaces to the same pace. The host port and every
port with cut-through off keep a MAC that can take a beat in every cycle,
because that finds a late store-and-forward frame sooner. An underrun of a
good copy on a paced port is still an error.

The rate tests (top_cut_line_rate, top_cut_line_rate_long and top_cut_lookup)
feed every egress port from one ingress port of its own speed, as
top_line_rate does, with cut-through on at every network port. Their receive
MACs leave 24 bytes of line time after each frame instead of 20, so a frame of
any length takes exactly its frame time and every ingress offers the line
rate. Each egress port is measured on the wire as in the line rate tests,
from the start of frame n/10 to the start of the last frame n, with the
copies' lengths as sent. The offered rate is measured on the ingress wire in
the same way, from the frames' lengths as received over the span of their
first beats, in their ingress order. We keep the two sides apart because the
tag edits of the test change each length by up to 4 bytes and the classes
may reorder a backlog. Every port must reach 0.999 of the lower of the
offered rate and its line rate.

An egress fed at exactly its line rate never wins back a copy that starts
late once, so the lag of the wire behind the ingress only grows. Frames of
129 to 256 bytes end before they can start cut through and leave as
store-and-forward copies, and the ingress pipeline delays about one frame in
13 by up to 50 ns. We allow 20 cycles of such lag after frame n/10 at one
frame length, and 60 cycles in a mix of lengths, where cut-through and
store-and-forward copies lag their frames by different times. So that this
lag costs at most half of the tolerance, every port is measured over at
least 40,000 cycles (120,000 in a mix), and a shorter span fails the test.
The first frame of a mixed phase is 1,518 bytes, because a store-and-forward
copy lags its frame by its own frame time and the longest frame must set that
lag before the span begins. This matters on the host port, which never cuts
through, and on the 10 Gb/s port that it feeds. Every port prints its lag
at frame n/10, at the end and at most, and any time its wire stood idle after
frame n/10.

The backlog check of these tests counts bytes, at the frames' ingress
lengths, from the last beat in to the last beat of the copy out. In a mix of
lengths a steady lag holds anything from one long frame to a dozen short
ones, so a frame count does not show a growing queue. The largest backlog in
the last quarter of the offered traffic may exceed the largest in the first
quarter by the longest frame of the phase.

========================  ===============================================================  ======
Test                      What it does                                                     Review
========================  ===============================================================  ======
top_cut_line_rate         Line rate on every port, with a stripped, a rewritten and an
                          inserted tag in turn, in phases of 64-, 129- and 256-byte
                          frames (52,000 cycles each) and of random lengths (145,000
                          cycles). Run by make check.
top_cut_line_rate_long    The same with 100 frames of 1,518 bytes and then 100 of random
                          length on each 1 Gb/s port, and ten times as many on each
                          10 Gb/s port. Group regress.
top_cut_lookup            129-byte frames at line rate on every port for 52,000 cycles,
                          so every network port makes a header item and an EOF record for
                          each frame.
top_cut_commit_filter     A 1,500-byte frame of a stream with a plain filter is cut        CT-4
                          through from port 0 to port 1, and while it is received the
                          filter gets an ATS instance, a red meter or a closed stream
                          gate. The frame is sent whole, and the next one of the stream
                          is shaped or dropped on the store-and-forward path.
top_cut_errored_copies    Errored broadcasts (``tuser`` and oversize) in a VLAN of the     CT-4
                          1 Gb/s ports, while two destinations send long frames, so
                          copies end early on idle ports and are flushed on busy ones.
                          Both outcomes must occur. Then every network port sends to the
                          next port of its rate an errored frame, an oversize one, a
                          runt and one paused past the reception bound, and the host
                          port a runt and an oversize frame. Each egress port must count
                          three copies in CUT_ERROR and CUT_FLUSH together, one
                          UNDERRUN and one CUT_TX, each network port one RX_BOUND, every
                          port one runt and one oversize drop, and the buffer must hold
                          all its cells again at the end.
top_cut_mac_stall         Port 0 pauses for 100 cycles (within the gap limit, no           CT-5
                          underrun allowed), for 1,000 cycles (underrun allowed) and
                          past the reception bound. Port 2 stops for good inside a frame
                          and is let go after its bound, and port 11 sends a 9,000-byte
                          frame at 10 Gb/s. Six other ports send discards
                          of every kind at line rate alongside. Every port then forwards
                          again, the counters are exact and no cell is lost.
top_cut_bound_cell        A 1,262-byte frame from port 0 to port 6 at 10 Gb/s pauses       CT-5
                          after 520, 256, 512, 1,024 and 136 bytes until the reception
                          bound ends it, or turns oversize right after 1,024 stored bytes
                          at a MAX_FRAME_LEN of 1,027 (with and without a pause) and
                          1,024. The copy must send every cell shown written, end with
                          tuser and count once in CUT_ERROR (and in UNDERRUN where it
                          paused), or in CUT_FLUSH at 136 bytes, and a good frame from
                          port 0 and one from port 3 must follow it. A last frame ended
                          by the bound after 512 bytes must be counted with no frame
                          behind it, and every cell must be free at the end.
top_cut_admission_return  Cut-through frames of 129 to 1,518 bytes from port 0 to port 1,
                          which may hold only 12 cells in class 0, one at a time, half of
                          them errored in the second round. Each must be admitted, so
                          every frame must give back C_max minus its cells.
top_random_mixed_store    The random suite with cut-through off.
top_random_nocut          The random suite on the build without cut-through and
                          preemption (EN_CUT=0, EN_PREEMPT=0).
========================  ===============================================================  ======

Meter and counter tests
-----------------------

The model keeps the stream counter set of the registers section for every
stream handle, from the drop reason and color it decides for each frame.
top_policing, top_policing_min, the random suite (top_random_mixed, its corner
runs and top_randinit) and top_meter_bypass read every counter of every
stream the model counted, and of the first, the last and four random handles,
from a snapshot at the end. A frame that the buffer refuses before the lookup
carries lookup fields without meaning, so MATCHED may count it or not, and
the check allows both. top_policing must see the blocked, red and yellow
counters, and the gate counter where stream gates are built, above zero.
These two tests are listed in ``dv/tb/review17/tests.list``.

================  ========================================================================
Test              What it does
================  ========================================================================
top_meter_bypass  Frames of one meter in adjacent pipeline slots. Three or four 10 Gb/s
                  ports send equal frames of one metered stream that end in one cycle or
                  a cycle or two apart, with buckets that hold one to three frames, so each
                  color depends on the update of the frame before. In the second burst of
                  each of 28 rounds the meter is written again, with its command placed
                  from three cycles before to three cycles after the first frame end. The
                  scoreboard checks every color through the drops and DEI, and the test
                  fails unless frames ended within a cycle of each other and a commit
                  within a cycle of a frame end.
top_counter_wrap  The live counter RAMs are loaded through the macro models with values
                  just below 2^32 (and one just below 2^64) before traffic: RX_GOOD of
                  port 1, TX of port 2, and MATCHED, PASSED and DROP_SDU of a stream.
                  Frames carry them past the boundary, and every word of those entries is
                  read from a snapshot and compared with the loaded value plus the model's
                  count, before and after the traffic.
================  ========================================================================

A port entry sits at line port × 16 + kind of its counter RAM, with the
octet count in the first macro column and the frame count in the second, and
a stream entry at the line of its handle with counter c in column c. We read
that layout from the macros after traffic. The check before the traffic
confirms it through the registers.

top_meter_bypass was run against copies of the meter with one fault each: the
forward from stage 4 removed, the forward from the older history entry
removed, the forward of a rewritten meter removed, and the history searched
oldest first, so that a frame takes the older of two updates. It failed on
every copy and passes on the design. The last copy passes top_policing and
top_random_mixed, and the copy without the stage 4 forward passes
top_policing, stream counters included.

Targets
-------

``make check`` runs every test of this plan and of the unit testbenches on
every change, except the tests below, which the test lists put in group
``regress``. ``make regress`` runs them for every release, with the same
checkers. They are the long runs and the runs at the parameter corners of
stimulus that ``make check`` also runs on the default build, and most of them
need a simulator build of their own. The random suite on the default build and
on the reduced build (the ``_min`` runs), every directed test, also at other
parameters, and every test that measures a figure of the results stay in
``make check``.

=============================================================  ==============================
Tests in make regress                                          Parameter sets
=============================================================  ==============================
top_preempt_rx_limit_long                                      default
top_frer_latent_standard                                       NUM_PORTS 4, NUM_INST 64
top_random_p4, _p16, _i64, _i2048, _c1024, _c16384             one size at a corner
top_random_small, top_random_large                             every size at its smallest
                                                               or its largest value
top_random_classes_p4, _p16, _i64, _i2048, _c1024, _c16384     one size at a corner
top_random_classes_small, top_random_classes_large             every size at one end
top_frer_random_i64, _i2048                                    one size at a corner
top_frer_random_small, top_frer_random_large                   every size at one end
top_preempt_random_p4_one, _p4_two, _p16                       4 ports with one and two
                                                               preemption ports, 16 ports
top_release_drop_leak_c1024, _flood_all_c1024                  NUM_CELLS 1,024
top_release_ingress_share_c1024                                NUM_CELLS 1,024
top_release_*_p4_* and top_release_*_p16_* (twelve tests)      corners combined, some on the
                                                               reduced build
top_regbus_random_p4                                           NUM_PORTS 4, NUM_INST 64
=============================================================  ==============================

Cover points
------------

Each cover point below is checked by the test that names it, which fails when
the stimulus missed it.

======================================================  ===========================
Cover point                                             Test
======================================================  ===========================
frames of one instance end in one cycle                 top_ats_two_ports
frames of one instance end in adjacent cycles           top_ats_two_ports
residence-time discard                                  top_ats_residence
copy waits for E on an idle port (every port)           top_ats_multicast_start
egress copy refused by admission                        top_flood_oversubscribed
short frame to a new station within three cycles        top_learn_in_flight
shaped queues of one ATS class compete                  top_random_classes
frame waits for a closed gate                           top_random_classes
walker claims an op slot after its full wait            top_release_flood_ops
class waits for shaper credit                           top_random_classes
first access in the first cycle after reset             every test (bring-up)
always-open class frame across entry and cycle ends     top_tas_long_open_span
late copy dropped and counted by the time-aware gate    top_tas_late_drop
wire behind the estimates holds back a frame            top_tas_fast_mac_mixed
gate entry held and caught up across gPTP steps         top_tas_ptp_step
frames of one meter end within a cycle of each other    top_meter_bypass
meter commit within a cycle of a frame of that meter    top_meter_bypass
express ATS head waits for an E during a pMAC frame     top_preempt_latency
pMAC frame cut by an express frame                      top_preempt_cbs
preemptable class starts within 300 ns of a release     top_preempt_cbs
class 0 frame cut at a hold, rest after the release     top_preempt_hold_release
preemptable frame taken while the hold is up            top_preempt_hold_release
class moves between the eMAC and pMAC interfaces        top_preempt_status_change
preemptable frame fits behind an express frame          top_preempt_express_on_wire
preemptable frame waits behind an express frame         top_preempt_express_on_wire
pMAC frames on both sides of the reception limit        top_preempt_rx_limit
eMAC and pMAC copies end in one and adjacent cycles     top_preempt_frer
errored cut-through frame with a started copy           top_cut_errored_copies
errored cut-through frame with a copy not yet started   top_cut_errored_copies
filter with a meter or a gate committed mid-frame       top_cut_commit_filter
======================================================  ===========================

top_cut_reuse fails unless a cut-through copy starts before its frame has
ended and a copy is dequeued after its writer has started the next frame. It
runs at 1,024 cells, a build that make coverage does not make, so these two
points are checked by make test and not listed above.

The short-frame point means a frame to a new station that ends up to three
cycles before or after the frame that teaches it. The first-access point means
an access offered in the first cycle after reset and taken in the cycle
``init_done`` rises.

Results
-------

``make test`` on release 1.2, in a run of ``.ci/run`` on a clean clone limited
to six cores, ran 249 tests, 145 of them top-level tests, and all passed.
``dv/known_failures.list`` holds no test. The figures below were measured in
that run.

================================================  ============  ========================
Figure                                            Limit         Measured
================================================  ============  ========================
idle store-and-forward latency                    48 cycles     41 cycles
idle latency through recovery, generation, R-TAG  48 cycles     41 cycles
E to first beat, shaped multicast, idle ports     16 cycles     2 cycles
64-byte frames on every port, 10 Gb/s ports       line rate     9.973 Gb/s (lowest port)
64-byte frames on every port, 1 Gb/s ports        line rate     1.000 Gb/s (lowest port)
64-byte frames with FRER streams on every port    line rate     0.997 of line rate
loss at line rate                                 none          none
================================================  ============  ========================

The preemption figures below were measured by the preemption tests in the
same run, where every preemption test passed. The line rate tests then required
0.99 of the line rate on each wire.

=====================================================  ============  ==================================
Figure                                                 Limit         Measured
=====================================================  ============  ==================================
express latency, 1,518-byte pMAC frame in progress     48 cycles     46 cycles (top_preempt_latency)
E to first beat, express ATS head, pMAC frame on wire  16 cycles     2 cycles (top_preempt_latency)
64-byte frames on both interfaces, addFragSize 0       line rate     9.998 Gb/s lowest, ports 8 to 11
64-byte frames on both interfaces, addFragSize 3       line rate     9.998 Gb/s lowest, ports 8 to 11
=====================================================  ============  ==================================

Every line rate test fails on release 1.2 at the preemption ports:
top_line_rate at 9.9727 Gb/s and top_frer_line_rate at 0.9973 of the line,
measured then at the MAC interface over all frames. top_preempt_cbs_hidden
fails there too (class 2 at 1.814 Gb/s where 1.897 to 2.102 Gb/s are allowed,
the ``_pmac`` run at 1.840 and 1.777 Gb/s), and so does top_random_classes at
the default parameters and at six of its corners, because the model no longer
lets a class whose head was visible before the gap lose its credit in it. The
``_express`` run passes on both.

On the current RTL every one of them passes. Steady and full-span rates of
the lowest 10 Gb/s port are 9.9992 and 9.9621 Gb/s in top_line_rate and
top_frer_line_rate, and 9.9983 and 9.9578 Gb/s (port 8) in both
top_preempt_line_rate runs. top_preempt_cbs_hidden sends 2.025 and
2.018 Gb/s, the ``_pmac`` run 2.031 and 2.048 Gb/s and the ``_express`` run
2.038 and 2.032 Gb/s.

top_bm_read_wait passes. With urgent reads the longest urgent wait is 1 cycle
with the MACs at the line rate and 3 cycles at one beat per cycle, against
B = 19. At most three readers were urgent within two cycles of each other, so
the test does not reach the bound's case of every source urgent at once.
Continuing reads that are not urgent waited up to 47 cycles and first reads up
to 23, with 8 first reads requested in one cycle. No frame had a gap, also at
one beat per cycle. On release 1.2, before urgent reads, the longest
continuing read waited 29 cycles, against the bound of 105 that the buffer
section then gave.

Running
-------

``make test`` runs every test but those of group ``regress``, and ``make
test TESTS=regress`` those alone. ``make test TESTS="top_smoke"`` runs one
test and ``make test TESTS=top`` every top-level test. ``+watchdog=N`` changes the cycle limit, ``+frames=N`` the length of the
random tests. A log per test is written to ``build/test``. The runner hands
the selected tests to the simulator's batch mode as one list: each testbench is
built once per parameter set (and once per test with a random two-state start)
and every test of that set runs from that build, as many at a time as there
are cores (``TEST_JOBS``), the longest first by the times of the last run in
the same folder (``build/test/times.txt``). A test passes, as before, only
with a zero exit status, ``TEST PASSED`` in its output and within the
wall-clock limit of 900 s for its run; a build has a limit of its own.

A test that fails for a known reason stays in the suite and is listed in
``dv/known_failures.list`` with its reason and the tags of the checks it may
fail. Such a check is written with ``check_tagged``, which prints a failure as
``ERROR [tag] cycle N: ...`` instead of raising ``$error``. A tag names the
check and the phase, so in top_cut_line_rate ``rate:random`` is the rate of
the random-lengths phase, and ``rate:64``, ``rate:129`` and ``rate:256`` are
the fixed lengths, which are not listed and must pass. A listed test that
fails counts as a known issue only when all of the following hold:

- its run ended with exit status 0, so no untagged check, no bound checker
  assertion and no fatal error fired, and no watchdog or time limit ended it,
- the testbench printed its summary line and ``TEST FAILED``,
- the count of errors in the summary equals the number of tagged lines,
- every tag on those lines is named on the test's line of the list.

Anything else fails the run, as it would for a test that is not listed.
