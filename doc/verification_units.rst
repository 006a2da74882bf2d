Unit testbenches
================

The shaper, the cell buffer, the register block, the stream gates, the
merge, the transmit path, the replication and elimination unit and the cut-through path
of the queue manager each have a testbench of their own, because their corner cases
are hard to reach through the whole switch. Each testbench
drives the unit's ports directly and checks every output, cycle by cycle,
against a model written from the interface specification alone. Expected
values never come from the design. The bound checker of the unit runs in every
test, so a failed assertion fails the test as well.

A test passes when the simulator exits with zero status and prints
``TEST PASSED``. Every testbench has a cycle watchdog (``+watchdog=N``) and
fails a test whose stimulus missed its main cases. ``make test TESTS=unit_ats``
and ``make test TESTS=unit_bm`` run the two suites.

Shaper
------

``dv/unit/ats/tb_ats.sv`` drives one ``gg_item_t`` into ``gg_ats`` in every
cycle and compares the item that leaves five cycles later. The model
(``ats_model.sv``) keeps B and G as unwrapped 64-bit times, applies the
eligibility rule in item order and does not run the sweep. It keeps the sweep
clamp only in separate read-back copies of B and G, because a READ shows the
clamped value while E must not depend on it.

Every frame item is compared bit for bit, so E, the drop reason and all other
fields are checked. Commands and sweeps are compared with ``fwd.elig`` and
``eof.drop`` left out, because the specification gives no value for them
there. NOP items are compared by kind only, because the specification leaves the
other fields of a NOP undefined at the output. Every cycle also checks ``ats_csr_rsp``, which must be
zero except in the cycle a READ leaves. The unused fields of every item carry
random data.

Stimulus stays inside the configuration bounds. A sweep op comes at least every
seventh cycle, the local time increment is at most 2^35 / (8 x NUM_INST), the
arrival margin at most 2^35 units and frames are at most 1,518 bytes. Random
instances keep the L/CIR of the longest frame within 2^35 units and the burst
time within 2^36, and every group keeps R within 2^36. One directed instance
has its own, larger figures, given below.

==========================  ================================================================
Case                        Stimulus
==========================  ================================================================
worked example              The five frames of the shaping example in adjacent cycles, with
                            reads of B and G after the discard and at the end. The model's
                            E, B and G must equal the table as well.
adjacent frames             One instance from two ingress ports in adjacent cycles, three
                            instances of one group in adjacent cycles, with reads between.
commits in flight           tpb, CBS, group and R rewritten between frames of the same
                            instance in adjacent cycles, with and without reset bits.
residence discard           Two discards, reads of B and G, then a frame whose E shows that
                            B was left alone.
upstream drops              Every upstream drop reason on a shaped and an unshaped frame,
                            between frames of the same instance.
default groups              Unshaped frames in an enabled and a disabled port default group
                            between shaped frames of that group.
table edges                 WRITE and READ at and past the end of all three tables, and
                            commands of other tables.
idle past half the wrap     tpb of 800 ns per byte, CBS of 200 bytes (burst time 160 µs)
                            and R of 1 ms. A 1,500-byte frame, 11 ms of sweeps only, then
                            another frame must get E = a and B = a − 160 µs + 1.2 ms. Every
                            entry is read back twice during the idle time.
random                      Frames (a tenth unshaped, a twelfth dropped upstream), commits,
                            reads, sweeps and NOPs, mostly on eight busy instances. The
                            time increment changes every 2,000 items.
reset in mid-traffic        Random traffic, reset, init again, reads of the reset state and
                            random traffic.
==========================  ================================================================

================================  ==================================================  ==========
Test                              Contents                                            Result
================================  ==================================================  ==========
ats_directed                      directed cases, then a reset in mid-traffic         pass
ats_random, _seed2, _seed3        100,000 random items each, seed 3 with a reset      pass
ats_random_inst64                 60,000 random items at NUM_INST = 64                pass
ats_random_inst2048               60,000 random items at NUM_INST = 2,048             pass
ats_randinit                      directed and random from a random start state       pass
ats_ports4                        directed and random at NUM_PORTS = 4                pass
ats_ports16                       30,000 random items at NUM_PORTS = 16               pass
================================  ==================================================  ==========

Each test counts frames of one instance and of one group in adjacent cycles,
and instance or group commits that follow a frame still in the shaper, and
fails when one of them is zero. The init check requires ``ats_init_done`` to
rise at the 4,096th edge after the reset is released. Every test takes less than ten seconds.

Cell buffer
-----------

``dv/unit/bm/tb_bm.sv`` plays all receive ports, all transmit ports, the
discard requests of the queue manager and the register block. Each receive
port builds frames of up to 40 cells, asks for one cell at a time while at
most two are unwritten, and drives the words of each write op in the cycles
the specification gives, with random data in every other cycle. A finished
frame is dropped, or read by one or more transmit ports, some of its copies
flushed through the walker. A frame cut short by a refused allocation is
always discarded. Transmit ports read one copy at a time, with random gaps.

The model (``bm_model.sv``) is checked in every cycle. It predicts the grant
of every allocation and op from the priority order, the turn flag, the four
round-robin pointers and the spacing of each port, and the admission decision
from the formula with the one-cycle-old limit. It records the owner, copy
count and read count of every cell, the data of every word and every link,
and checks read data word by word, links, ``bm_qm_free_cells``, init timing
and table read-back.

Cells come from the never-used counter in ascending order and then from the
free list in the order they were freed. The model predicts every walker
grant, including the slots the walker claims after its full wait, and checks
that ready rises in the cycle after the last one and within 8 cycles per
cell. It still treats a cell that a walker op may free as undecided until the
walker is idle again. Until then the model accepts F in a
range, accepts either admission decision where the two extremes differ, and
lets such a cell be handed out at any point of the free-list order. All other
cells must come out in exact order.

At the end of each test every frame is drained and the model must hold no
cell and F must be NUM_CELLS. Then one port with its reserve raised to the
buffer size takes every cell, each cell exactly once, is refused once the
buffer is empty, and all cells are discarded again.

================================  ==================================================  ==========
Test                              Contents                                            Result
================================  ==================================================  ==========
bm_directed                       multicast copies starting together (adjacent reads  pass
                                  of one cell), a flood with the transmit side
                                  stalled, table traffic, reset in mid-traffic
bm_random                         eight random phases of load, frame size, drops,     pass
                                  flushes, multicast, gaps and stalls
bm_random_seed2                   the same with another seed and a reset              pass
bm_cells1024                      directed and random at NUM_CELLS = 1,024            pass
bm_cells16384                     random at NUM_CELLS = 16,384                        pass
bm_randinit                       directed and random from a random start state       pass
bm_ports4                         directed and random at NUM_PORTS = 4                pass
bm_ports16                        random at NUM_PORTS = 16                            pass
bm_urgent_bound                   every source writing, every reader requesting       longest urgent
                                  urgent reads in the same cycle, short multicast     wait 19 (B = 19)
                                  frames keeping first reads pending, walker due,
                                  17 sources
bm_urgent_bound_s20               the same with 16 ports and 20 sources               22 (B = 22)
================================  ==================================================  ==========

The random phases mark a random share of the continuing reads urgent. The two
bound tests hold the readers to one request in every 24 cycles, all in the same
cycle, so that every source turns urgent at once. On the scheduler of release
1.2, where urgent reads wait behind first reads and take turns with writes, the
same tests measure 45 and 64 cycles and fail.

The model starts the round-robin pointers so that port 0 comes first after
reset, which the specification does not state. Every test takes less than
forty seconds.

Register block
--------------

``dv/unit/csr/tb_csr.sv`` drives ``gg_csr`` together with ``gg_tb``, and plays
every table owner and counter source itself. A bus model follows the slave
rules of the registers section from the port signals alone. In every cycle it
predicts AWREADY, WREADY, ARREADY, BVALID and RVALID, the write cycle of each
write and the cycle in which each read is performed, and it checks every
response code. It also keeps the readable registers that software writes (the
global configuration, IRQ_ENABLE, the staging words) and the busy and error
bits, so every read of them is compared with the value the specification gives
for the cycle of the read. The time base and the counters are checked against
models of their own, and a snapshot must hold exactly the events up to the
write cycle of its start.

The table owners take the issued commands, keep the entries and answer READs
after a random delay, or a chosen one. Every issued command must match the CMD
write and the staging of its write cycle, and a refused command must never be
issued.

==========================  ================================================================
Case                        Stimulus
==========================  ================================================================
first cycle                 A write and a read of one register offered in cycle 0. The
                            handshakes must come in cycle N, the period that starts at
                            edge N + 2.
read and write together     200 pairs with random valid and ready timing, the read value
                            checked against the order rule.
back-to-back writes         64 writes with AW and W together, and with either one a write
                            ahead, at one per cycle. Then the address three cycles ahead.
random bus timing           Six rounds of writes and reads at random rates on all five
                            channels, unmapped and read-only addresses included.
table commands              Random entries of every table, with the merge stalled so that
                            staging writes are held.
range checks                The last index, one past it and 0xFFFF of every table id, with
                            WRITE and READ, and 14 entries at the edges of the checked
                            fields. Then 19 FRER entries whose outcome is written out in
                            the test: history lengths 0, 1, 33 and 63 refused, 2, 17 and
                            32 accepted, recovery and generation functions at NUM_INST / 2
                            and 1,023 with and without their enables, and READs with the
                            same bad fields, which are never refused.
late answers                A direct and an ordered READ answered 3,000 cycles late, each
                            followed by a READ of another entry. Then an answer with no READ
                            waiting, which must change nothing.
counters                    Random and worst-case events, including a gate-dropped copy on
                            every port in every cycle, with snapshots. Ingress events
                            carry every drop code, so the recovery codes reach kind 15.
FRER counters               Recovery events at random, in three cycles of four and in
                            every cycle, most of them on eight functions so that adjacent
                            events meet on one entry. One snapshot is started inside a
                            300-cycle run of events in every cycle. Four live counters are
                            preloaded through the register file model to just below 2^32,
                            2^33 and 2^64, so the counts carry into the high word and wrap.
cut-through masks           CUT_CTRL with every bit set and with the host bit, then 150
                            random steps: TBL_PORT_OUT with rates around the equal and
                            quarter limits, TBL_CBS, TBL_TAS_MAXSDU at MAX_FRAME_LEN and
                            one byte either side, MAX_FRAME_LEN, refused and READ
                            commands, and two commits back to back. A model of the mask
                            rule checks ``csr_cut_cfg`` in every cycle, four cycles
                            behind the writes, and CUT_MASK after every step.
cut-through counters        Random events and then an event on every transmit source and
                            every network port in every cycle, with SENT on a transmitted
                            copy, and a snapshot taken while they run.
interrupt                   CMD_DONE, and a one-cycle pulse of ``frer_csr_latent``, which
                            must set FRER_LATENT and ``irq`` until software clears it.
reset in mid-traffic        Reset under full event load, a read offered in the first cycle.
==========================  ================================================================

The suite runs as ``make test TESTS=csr`` in seven builds: the default
(csr_default), from a random start state (csr_randinit), at 4 ports and 64
instances (csr_small), at 16 ports and 2,048 instances (csr_large), at 10 ports
with one preemption port (csr_pmac_one), without the shaper and the gate
(csr_cut_reduced) and without cut-through (csr_no_cut). All seven pass. In csr_large no checked field is wide enough to name a missing port,
handle, meter, instance, group or function, so only the index and history
length checks refuse there.

Stream gates
------------

``dv/unit/psfp_gate/tb_psfp_gate.sv`` drives ordered items straight into
``gg_psfp_gate`` and reads its view and read-back ports. The reference model
in the testbench keeps the admin tables, both list banks of every gate, the
schedule in force and any pending change with its boundary, found from the
change time with a modulo over the cycle time. For every cycle it gives the
state each gate must show, from gPTP time two cycles earlier, and it checks
in every cycle:

* the state of the gate on ``view_gate``, which is a random gate each cycle;
* the state a frame of that gate gets when it ended 10 to 270 cycles earlier,
  judged from the view as the filter stage does, against the state the model
  gave for the cycle of its last beat (skipped when the gate changed entry
  twice in between);
* every read-back, with the pending, running and state bits of the cycle in
  which it is answered.

Reads of TBL_SGATE_GCL are at least eight cycles apart, as the specification
requires. Frames themselves are not driven, because the view is all a frame
check reads.

================================  ==================================================  ==========
Test                              Contents                                            Result
================================  ==================================================  ==========
psfp_gate_readback                list entries and parameters of five gates read      pass
                                  back, reads of other tables answered with zero
psfp_gate_change                  one gate open 2 us and closed 2 us, every change    pass
                                  shown two cycles after gPTP time reaches it, under
                                  a flood of reads of another table
psfp_gate_lists                   all 32 gates on different lists taken over in one   pass
                                  cycle, gates 0 to 15 changing together every 2 us,
                                  lists cut and stretched by their cycle end, then
                                  half of the gates stopped
psfp_gate_replace                 new lists on all 32 running gates, 100 cycles       pass
                                  apart, from base times in the past, within 8 ns
                                  of the 512 ns lead and in the future
psfp_gate_pending                 a gate that never ran, a stopped one and a running  pass
                                  one, read back while their changes are pending and
                                  after their boundaries
psfp_gate_reset                   reset with every gate running and four changes      pass
                                  pending, reads in the first cycle after clearing,
                                  then every list started again
psfp_gate_randinit                psfp_gate_lists from a random start state           pass
================================  ==================================================  ==========

The longest wait for an entry fetch was 73 cycles, in ``psfp_gate_reset`` and
``psfp_gate_randinit``, against the bound of 192. Every test takes less than
five seconds.

Merge
-----

``dv/unit/psfp_merge/tb_psfp_merge.sv`` drives the record and commit ports of
``gg_psfp`` and loops its lookup and FRER ports back through plain delays, so
the bound checker of the whole unit runs. Each source is modelled as a receive
unit with a record queue of four, which never pulses while that queue is full.
The testbench predicts the merge order from the cycles of the pulses and
commits alone and checks every frame and commit on ``psfp_lkp_item`` against
it by a serial number carried in the record or command. Credits come back only
when the test allows it.

==================  ========================================================  ==========
Test                Contents                                                  Result
==================  ========================================================  ==========
psfp_merge_fill     32 frames spend every credit. Then every source ends      pass
                    eight frames, each in a cycle of its own and in a new
                    random order per round, with four commits in cycles of
                    their own. The test fails unless 140 order entries
                    (NUM_SRC x 8 + 4) are then waiting and every receive
                    queue is full, and after the credits return every item
                    must leave in merge order.
psfp_merge_fill_p4  the same at 4 ports without preemption, 36 entries        pass
==================  ========================================================  ==========

Shared FIFO and arbiter
-----------------------

``dv/unit/common/tb_fifo_arb.sv`` (test ``fifo_arb``) runs ``gg_fifo`` at
depths 1, 3 and 4 and ``gg_rr_arb`` with 1, 3 and 5 requesters for 20,000
cycles, with a reset in the middle. A queue per FIFO checks full, empty,
count and the head word in every cycle. A push to a full FIFO and a pop of an
empty one must change nothing, and a push and a pop together move only one
of them at the limits. The arbiter must grant exactly the lowest requester
above the last winner that an advance took, or the lowest one when there is
none, and reset starts it from requester 0. Phases of 200 cycles alternate
between filling and draining, and the test fails unless each FIFO met at
least 100 pushes when full and 100 pops when empty, and each arbiter of more
than one requester wrapped its priority at least 100 times.

Transmit path
-------------

``dv/unit/tx/tb_tx.sv`` runs one port's ``gg_txsel`` and ``gg_tx`` with a
queue model (the copy 4 cycles after the dequeue), a buffer model (the first
word 3 cycles after the grant, the link 2 cycles after it) and a MAC model
with random or held tready. The MAC model checks every frame byte for byte
against the VLAN and R-TAG edits of the specification, that tvalid never falls
inside a frame, and that no frame starts before its E. Every dropped copy must be the oldest frame not yet started, must be
counted with its L, and every sent or dropped copy must be released once, in
order. The gate tests check each sent frame against the gate list in gPTP
time: its class must be open at the start and stay open, through later
entries and cycles, until the frame time has passed.

================================  ==================================================  ==========
Test                              Contents                                            Result
================================  ==================================================  ==========
tx_random and variants            400 frames of random length and tag edits, with     pass
                                  backpressure, a random start state, and the build
                                  without shaper and gate
tx_line_rate                      64-byte frames at 10 Gb/s, 16 cycles per frame      pass
tx_preselect, tx_preselect_ats    a higher class or an earlier head arriving just     pass
                                  after a head that is not yet eligible
tx_start_at_elig                  preselected head starts within 3 cycles of E        pass
tx_cbs                            class 2 at 250 Mb/s on a 1 Gb/s port, MAC at one    pass
                                  beat per cycle, credit bounds at every start
tx_tas_guard                      class 3 open 3 us of 6 us, every frame fits         pass
tx_tas_late_start                 the same with MAC stalls, late frames dropped       pass
tx_tas_mac_stall                  a frame that just fits misses its latest start and  pass
                                  is dropped, the port goes on
tx_tas_long_span                  class 0 open in all four 8 us entries sends         pass
                                  1,518-byte frames with no latest start
tx_tas_late_drop                  a 1,000-byte frame misses its latest start behind   pass
                                  a held frame, is dropped and counted
tx_tas_protected                  class 7 starts 64 cycles after the port frees,      pass
                                  behind a dropped class 3 frame
tx_tas_maxsdu                     read-back, drops above the limit, a head that fits  pass
                                  no window is dropped and its class goes on
tx_tas_disable                    dequeue of a closed class exactly D + 4             pass
tx_tas_ptp_rate                   gPTP 0.1 % fast, frames within 3 ns of each close   pass
tx_tas_swap                       a new list at its base time and a change held       pass
                                  while it is pending, frames fit each list
tx_tas_swap_waiting               every class waits 3 us before a swap, no frame      pass
                                  runs into a gate the new list closes, a class 7
                                  frame open on both sides crosses it
tx_free_start                     a waiting head starts at most 16 cycles after the   pass
                                  port frees, MAC fast or held
tx_tas_wire                       95-byte class 1 frames back to back at 1 Gb/s with  pass
                                  the MAC taking every beat at once, and on the wire
                                  each frame follows the one ahead and ends in its
                                  window
tx_reset_mid_frame                reset during a frame, a read right after it         pass
tx_rtag_edit and backpressure     600 frames back to back, every R-TAG case (kept,    pass
                                  inserted, rewritten, stripped, stripped for lack
                                  of a number, tagless) with every VLAN edit, a
                                  third of them short, some PTP event frames
tx_rtag_edit_all and              each R-TAG case and VLAN edit at 20 short lengths   pass
backpressure                      (every end alignment) and two long ones
tx_rtag_latency                   copy to first beat on an idle port, the R-TAG edit  pass
                                  at most one cycle over the same VLAN edit
tx_ptp_tail                       an event frame cut just behind its sequenceId,      pass
                                  so that it is sent in the last beat, after an
                                  event frame with another sequenceId, in each
                                  R-TAG case and VLAN edit
tx_rate                           time per byte ceil(8000 × 2^16 / rate) for 31       pass
                                  rates, held for 28 cycles after each write and
                                  loaded within 40, all ones below 2 Mb/s, a write
                                  during a division starts it again
tx_cbs_limits                     class 2 clamped at hi_credit after 24 us behind     pass
                                  class 7 and at lo_credit by each 500-byte frame,
                                  so it restarts 3,925 ns after each estimated end,
                                  then recovers with its queue empty and rests at 0
tx_tas_past_base                  lists from a base 5 s back start at the first       pass
                                  boundary 512 ns ahead and hold every window, and
                                  twelve changes swap two lists while the admin
                                  entries are read back to back at every phase of
                                  the engine's fetches
tx_cut and backpressure           80 cut-through frames of 129 to 1,518 bytes from    pass
                                  10 Gb/s writers on 12 sources, every tag edit,
                                  pending copies completed by the frontier, by the
                                  end broadcast or before handover, writers that
                                  move on, errored frames ended early or flushed. No
                                  read before its cell is written, copies + 1 on
                                  head cells, the start rule's wait, one outcome
                                  per copy, first beat within 48 cycles
tx_cut_quarter                    the same to a 1 Gb/s port at quarter rate           pass
tx_cut_pause                      writers that pause 600 cycles in mid-frame, each    pass
                                  started copy ends with tuser and counts an
                                  underrun, and releases all its cells
tx_cut_empty                      72 frames, a third errored with a last cell that    pass
                                  holds no byte, some reporting up to 200 bytes more
                                  than were stored. The end of most long ones comes
                                  up to 400 cycles after the last full cell, so a
                                  started copy can run out of beats first. Copies
                                  that started end early or underrun, open and
                                  complete ones are flushed, every cell is read
                                  once, and the good frames between them arrive
                                  intact
tx_cut_empty_drop                 72 frames with open copies dropped by the selector  pass
                                  (a class maximum SDU below the pending length) or
                                  at a passed latest start, most of them errored
                                  with an empty last cell whose end comes 150 to 400
                                  cycles later. Every dropped copy counts once as a
                                  drop, every cell is read once, nothing starts
                                  before a dropped copy's last cell is read, and the
                                  good frames arrive intact
================================  ==================================================  ==========

``make test TESTS=tx`` runs the suite in a few seconds, and ``make check`` runs it
with every other unit test.

Frame replication and elimination
---------------------------------

The testbench (``dv/unit/frer``) plays the lookup, the filter and the
millisecond count around gg_frer. Each cycle it offers one item on
``lkp_psfp_item`` and the same item two cycles later on ``psfp_frer_stage``,
where the filter and gate may have marked a frame dropped. Local time advances
by a random step of up to 1/16 ms per cycle, so a millisecond passes about
every 32 cycles, and ``tb_ms_count`` and ``tb_ms_time`` follow it as gg_tb
keeps them. A frame's ``t_eof`` lies up to 1/4 ms before ``now``. The model
(``frer_model.sv``) is written from the specification alone. It takes each
item in the cycle it reaches the unit, computes ms(f) by dividing the unwrapped
time by 1 ms, and predicts the item, the counter event, the latent pulse and
the READ answer that leave three cycles later. Every item except a NOP is
compared bit for bit, and so are the event and the answer in every cycle.

Four compound streams have two member streams each, one per ingress port, and
one recovery function. One of them also numbers its frames afresh, two more
streams only number theirs, and one stream has FRER off. Each stream starts at
a random number, and one starts at 65,520 so that it wraps early. The functions
include 0 and NUM_INST / 2 - 1, and so do the stream handles.

==========================  ================================================================
Case                        Stimulus
==========================  ================================================================
worked cases                With ``+directed``, 33 items before the random traffic whose
                            results we worked out by hand and check besides the model, with
                            local time held at chosen milliseconds (below).
two paths                   Each number is sent on both member streams. A copy is lost one
                            time in 20, and a quarter of the frames are taken from a random
                            place among the copies waiting to be sent.
loss, jumps and rogues      The talker skips 1 to 6 numbers (4 %) or jumps by 40 to 60,000
                            (2 %), and about 3 % of the frames carry no R-TAG.
upstream drops              One frame in 25 is errored at the lookup, and two in 25 are
                            dropped by the filter or gate two cycles later.
timer                       A compound stream pauses for 100 to 600 cycles (3 to 19 ms)
                            about every 300 cycles, past reset timeouts of 1 to 8 ms.
latent errors               Every function has random paths, threshold and periods of a
                            few milliseconds, and one path of a compound stream is cut or
                            restored about every 1,000 cycles.
commits in flight           Rewrites of every table, up to 15 % of them a recovery commit
                            right behind a frame of the same function, random and wrapping
                            generation values, and WRITEs past the end of each table.
sweep                       A sweep op at least every seventh cycle, half of them at a used
                            function, the rest walking all NUM_INST indexes.
read-back                   READs of the used entries and of indexes up to three past the
                            end of each table.
reset in mid-traffic        A reset halfway through, then initialization, fresh
                            configuration and traffic (``+midreset``).
==========================  ================================================================

The worked cases run one vector function with HL = 4, a 3 ms timeout, two
paths, threshold 1 and latent periods of 2 and 5 ms. Its frames 100, 100, 102,
101, 101, 106, 105, 98 give pass, duplicate, pass with two lost, pass out of
order, duplicate, rogue, pass with one lost and rogue. A tagless frame is
dropped, and two copies of 106 dropped upstream, one marked errored on arrival
and one dropped by the gate, leave the number free for a third copy. The latent test at the deadline finds
3 and raises the pulse. At the millisecond the timer runs out, the first of two
adjacent copies resets the function and passes and the second is a duplicate.
A sweep op one millisecond before last pass + timeout + 2 only runs the latent
test and reset, which are both due, and the next one resets the function. A
commit follows a frame directly and a frame follows the commit. A match
function then passes 7, 9, 8, a tagless frame, 10 and 11 and drops the copies of
7 and 8. A generation counter set to 65,535 numbers 65,535 and 0 around a
frame dropped upstream, and takes a new value written right before a frame.

The latent case (``+latent``) gives three functions two paths, threshold 3
and a 2 ms test period. One gets every number on one path only, one gets it
on both paths and again on a spare stream mapped to it, and one gets both
copies. After three numbers the test at 2 ms sees +3, -3 and 0 and finds no
error. After a fourth number the test at 4 ms sees +4, -4 and 0, and the model
must find exactly two errors for each of the first two functions (at 4 and 6
ms, the latent reset at 6 ms coming after the test) and none for the third.
The unit must match the model on every pulse and read-back.

================================  ==================================================  ==========
Test                              Contents                                            Result
================================  ==================================================  ==========
frer_random                       worked cases, then 60,000 random items              pass
frer_random_seed2                 60,000 random items                                 pass
frer_random_seed3                 60,000 random items with a reset in mid-traffic     pass
frer_inst64                       worked cases, then 40,000 random items at           pass
                                  NUM_INST = 64
frer_inst2048                     40,000 random items at NUM_INST = 2,048             pass
frer_disabled                     10,000 items at EN_FRER = 0, a plain delay with     pass
                                  zero READ answers
frer_randinit                     20,000 items from a random start state              pass
frer_latent_signs                 latent errors of both signs, then 20,000 random     pass
                                  items
================================  ==================================================  ==========

Each test with FRER counts passed, duplicate, rogue, out-of-order and tagless
frames (passed and dropped), lost-frame events, resets by a frame and by the
sweep, latent errors and latent resets, generated numbers and their wrap,
upstream drops, frames of one function in adjacent cycles and recovery commits
right behind a frame of their function. It fails when one of them is zero. The
init check requires ``frer_init_done`` to rise at the 4,096th edge after the
reset is released. ``make test TESTS=unit_frer`` runs the suite in a few
seconds. We cut each forwarding path in turn (from the update result just
ahead, from the one before it, and of the generation counter) and made a
latent test wait one millisecond past its deadline, and frer_random failed
each time.

Queue manager cut-through
-------------------------

tb_qm_cut drives gg_qm at four ports and 64 cells with header items and EOF
records as the pipeline delivers them, dequeues like a selector and releases
copies like a transmit unit. It checks the rules of the queues section
(Cut-through frames) directly: the pending heads and their bound length, the
descriptor of each copy against the cycle of its frame's end broadcast, the
returned cells, the refusals at the EOF record, the one-cell discard of the
extra reference and the fallback to store-and-forward. Every class count and
every queue entry must be back at zero at the end.

=====================  ==========================================================
Case                   Contents
=====================  ==========================================================
basic                  Two copies, one dequeued before the end and one after.
refused                A copy refused at the bound counts at the EOF record with
                       the real length.
fallback               No copy fits the bound, so the EOF record is queued as a
                       plain frame.
ignored                A header item that is not cut through.
error                  An errored frame keeps its copies and drops only the extra
                       reference.
release first          A copy's release comes before its EOF record.
late head              A copy behind another frame becomes a head after its end.
walker busy            A header item passes while a discard waits for the walker.
end race               Dequeues from four cycles before to six cycles after the
                       EOF record, so copies leave in every cycle around the
                       broadcast.
late head race         The copy behind becomes a head from three cycles before to
                       five cycles after the EOF record.
random                 200 frames from three ports (plain, cut through and not cut
                       through), tight limits on two egress ports, random
                       dequeues and release delays, and a walker that is ready
                       one cycle in three.
=====================  ==========================================================

The random phase fails unless it hit pending copies, complete copies,
refusals and at least one fallback.

=============  =======================================  ======
Test           Contents                                 Result
=============  =======================================  ======
qm_cut         every case, seed 1                       pass
qm_cut_seed2   every case, seed 2                       pass
qm_cut_seed3   every case, seed 3                       pass
=============  =======================================  ======

``make test TESTS=unit_qm`` runs the suite in a few seconds. Each of these
faults, applied to a copy of the design, failed the suite: no patch of the
descriptor reads in flight, no length fetch for late heads, no return of the
bound, no refusals at the EOF record, the extra reference discarded with the
plain copy count, late heads never seen as open, and header items held back
by a waiting discard. Closing the frame for
the head loads one cycle earlier passed, and is equivalent, because a head
loaded in that cycle is still completed by the broadcast.
