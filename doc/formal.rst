Formal proofs
=============

We check seven invariants of the switch with SymbiYosys at a small build: four
ports, 16 cells and 64 shaper instances (the smallest instance count the
shaper takes), eight instances with a short history for frame replication
and elimination, the selector of one preemption port, and the cell op
scheduler with five and eight sources. Each proof has a harness that instantiates one unit, drives
every input with free values that only the interface rules constrain, keeps a
shadow model of what the unit must do and states the properties as immediate
assertions. Next to the assertions, each harness has cover statements for the
scenarios that make its properties bite, such as two copies leaving one queue
or a cell freed by the last of its copies. The same shadow model, properties
and covers, written as concurrent assertions and cover properties, also run in
the simulator under random legal stimulus, so ``make test`` exercises them on
every change.

====================  ========  ===================================  ========================
Proof                 Unit      Property                             Folder
====================  ========  ===================================  ========================
cell conservation     gg_bm     every cell free or held by its       formal/cell_conservation
                                copies, nothing freed twice
queue order           gg_qm     copies leave each queue in order,    formal/queue_order
                                once, with rising E, and a dequeue
                                is served within its bound
shaper conformance    gg_ats    E of one instance follows the        formal/ats_conformance
                                eligibility rule
frer recovery         gg_frer   no number passes twice while it      formal/frer_recovery
                                stays in the history window, and a
                                dropped frame changes no state
txsel preemption      gg_txsel  one frame committed across both      formal/txsel_preempt
                                channels while inactive, no class
                                on both channels, no hold while
                                inactive
urgent read bound     gg_bm     an urgent read is granted within     formal/read_bound
                                its bound, one op per cycle, grants
                                only to eligible requests
cut read order        gg_bm     a read of a cut-through copy never   formal/cut_read_order
                                overtakes the write of its cell,
                                and returns the data written
====================  ========  ===================================  ========================

Running
-------

``make formal`` runs ``formal/run.py``, which builds each proof's file list
from the unit's own list (bound checkers left out), runs every ``.sby`` task,
one per core that the runner may use (its CPU affinity, so ``taskset`` limits
it), and fails unless every task reports PASS. Tasks start longest first, by
the process time of their last run, which the runner keeps in
``times.json`` in the build folder. Tasks without a record go first, in the
order of the proofs and of each ``.sby`` file. Each harness has
tasks in bmc mode for its assertions, and for each of them a task in cover
mode, which reports FAIL when any cover statement is not reached within the
task's depth. An undecided proof, an unreached cover, a timeout or an error
counts as a failure. Every task has a wall-clock limit of 1,200 s. Logs and
traces go to ``build/formal``. One proof runs alone with
``python3 formal/run.py queue_order``. In ``make check`` the proofs run beside
the coverage flow and the mutants, which run at a lower priority (nice 19), so
the proofs keep their cores while the machine is full. The simulation runs are listed in
``formal/tests.list`` in group ``formal``. Each simulation run prints how often
every cover was hit and fails when one that its stimulus aims at was never hit.

Starting state
--------------

Every unit spends at least 4,096 cycles on initialization, far beyond any
bounded depth. The harnesses therefore offer nothing until the unit's
``*_init_done`` is high, which the interfaces require anyway, and the proof
script simulates reset and initialization with Yosys and takes the final state
as the initial state of the proof (``sim -w``). The proofs cover every
behaviour from the first cycle after initialization.

For the cell buffer the script simulates all 4,097 cycles, which takes about
20 seconds. Yosys needs most of an hour for the queue manager and minutes for
the shaper, so their scripts simulate only until the RAM clearing is over (16
and 80 cycles) and then set the initialization counter and done flag to the
values they have at the end. While the inputs are idle, nothing else in either
unit changes in the remaining cycles, so the resulting state is the one the
unit reaches. The queue block has no initialization of its own, so its script
simulates only the reset cycle. Note that a tracked choice of the solver (an
instance, a frame, a port or a time base) is a free input that the harness
holds with an assumption, because ``sim -w`` turns an ``anyconst`` into an
undefined constant.

The cell buffer hands out its 16 never-used cells before it reads the free
list, and at one allocation per cycle a cold start reaches a reused cell only
at step 16. The bounded check does not get that deep within the time budget
(abc bmc3 took six minutes to reach step 16). The ``reuse``
tasks therefore build the harness with ``WARM_START``. Port 0 then allocates,
writes and reads every cell once, one cell at a time, and the harness hands
the requests to the solver 128 cycles after initialization. The script
simulates those cycles as well (4,222 in all), so the proof starts with every
cell on the free list and the never-used counter run out. From there every
allocation reuses a cell.

Cell conservation
-----------------

The shadow model records for every cell whether it is held, its owner, its
copy count (chosen freely at allocation, 1 to NUM_PORTS), the ops claimed and
granted on it, its link and whether it sits on the free list. A freeing op
granted in cycle T is expected to push its cell in cycle T + 3 and raise F in
cycle T + 4, as the buffer specification states.

At allocation the solver also decides whether the cell is the head cell of a
cut-through frame. Such a cell has a count target of copies + 1, so with four
ports it can need five ops before it is freed. The copies read it with
copies + 1 in their ops, and the extra reference is dropped by a one-cell
discard (head cell, one cell, copies + 1), as the cut-through section of the
specification describes. The harness builds gg_bm with EN_CUT = 1, so the
write ops, which carry a free ``urgent`` bit, are in the bounded class.

=====================  ====================================================================
Property               Holds that
=====================  ====================================================================
p_alloc_free           An allocated cell is in range, not held, and either never used or
                       on the free list.
p_alloc_count_zero     The read count of an allocated cell is zero.
p_free_count           ``bm_qm_free_cells`` equals NUM_CELLS minus the cells held,
                       with the stated latency.
p_free_exact           The free list is written exactly when the shadow's last copy
                       of a cell was granted three cycles before.
p_free_cell            That write carries the same cell.
p_list_once            A cell pushed onto the free list is neither held nor on it already.
p_list_no_underflow    The free list is never read while empty.
p_list_bound           The free list never counts more than NUM_CELLS cells.
p_walker_path          The discard walker visits the head cell and then its link.
=====================  ====================================================================

=====================  ====================================================================
Cover                  Reached when
=====================  ====================================================================
c_alloc_beside_held    A cell is allocated while another cell is held.
c_count_rise           A freed cell returns to the free count in a cycle with no allocation.
c_last_of_copies       A cell with two or more copies is pushed onto the free list by
                       the read of its last copy.
c_walker_second        The discard walker follows a link to the second cell of a frame.
c_alloc_reused         A cell that was allocated and freed before is allocated again
                       (``reuse`` tasks and simulation only).
c_cut_freed            A cut-through head with a target of three or more is pushed onto
                       the free list.
c_read_meets_discard   A read op and the walker op of the extra reference act on one
                       cut-through head one or two cycles apart, so the count of one
                       is forwarded to the other.
c_read_behind_write    A cell is read while the cell its link names has not been
                       written yet, as a cut-through copy reads behind the writer.
=====================  ====================================================================

The environment may allocate on any port in any cycle and write the
admission table at any time. A write op names a cell its port holds that no
reader has claimed. With ``link_en`` it writes link[cell] = ``next_cell``,
and the next cell must be another such cell. A read op names a written cell
with copies still unclaimed and gives that cell's copy count (zero for one
copy) and owner. Because the link is written with the cell, a cell can be read
while the cells behind it are still being written, and the environment allows
that. On a cut-through head the reads leave one claim for the discard of the
extra reference. That discard names the head alone, comes once, and may be
offered in the same cycle as reads of the head. Any other discard names a
written frame of one or two linked cells with the same copy count and owner,
none of them a cut-through head, and no read or write touches its cells in
the cycle it is offered, because such a frame is complete before it is
discarded. Data words are tied to zero, because no property depends on them.
Frames of more than two cells in the walker are left out.

To check that the cut-through part of the proof can fail, we ran the
``prove`` task on two copies of gg_bm outside the tree. A count target capped
at four fails at step 8, and only a cut-through head of four copies can reach
it, because the other cells have at most NUM_PORTS copies. Taking the count
forwarding from the op two stages ahead away fails at step 7.

==========================================================  ==================  ============
Fault                                                       Property            Step
==========================================================  ==================  ============
count target of an op capped at four                        p_free_exact        8
no forwarding of the count from the op two stages ahead     p_free_exact        7
==========================================================  ==================  ============

Queue order
-----------

The queue order proof has two harnesses. The first drives the whole queue
manager and checks admission, replication, descriptors, the minimum trees and
the dequeue bound. It cannot reach a second copy out of one queue: a frame
offered in the first cycle reaches its head five cycles later, the next head
of that port is up to date four cycles after the dequeue, and its copy leaves
two cycles after that, so the second copy of a queue leaves in cycle 11 at the
earliest. At depths 10 and 12 neither bitwuzla nor yices had finished step 8
after four to ten minutes on the loaded machine, so we stopped them. The second
harness therefore drives the queue block ``gg_qm_queues`` alone, where a copy
enqueued in the first cycle after reset is a head three cycles later and the
second dequeue of the same queue is granted in cycle 7. That harness carries
the order properties and the dequeue bound under contention.

Whole queue manager (tasks ``prove``, ``tree0`` to ``tree3`` and ``cover``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The harness numbers frames in arrival order and gives frame n head cell n, so
at most 15 frames enter one run. The solver picks two frame numbers (first
below second) and one egress port and holds them. The shadow records each
frame's destinations, drop, class, shaped queue (from its own copy of
TBL_SQ_MAP) and E, and learns the admitted ports from the counter event and
``qm_csr_drop_valid`` of each frame.

=====================  ====================================================================
Property               Holds that
=====================  ====================================================================
p_copy_admitted        A copy leaves the watched port only for a frame admitted there.
p_first_once,          Each tracked copy leaves at most once.
p_second_once
p_order                When both tracked copies sit in one queue, the second never
                       leaves before the first.
p_elig_order           In a shaped queue, when the first frame's E is not later than the
                       second's, the second copy leaves with an extended E no smaller.
p_desc                 A copy carries its frame's length and the admitted copy count.
p_tree                 An ATS class head equals the minimum extended E over the valid
                       shaped queue heads two cycles earlier, ties to the lower index
                       (tasks ``tree0`` to ``tree3``).
p_leaf_range           Every valid shaped queue head carries an E below 512 units.
p_deq_bound            A dequeue of the watched port gives its copy on
                       ``qm_tx_copy_valid`` within NUM_PORTS + 1 cycles, the worst case
                       that the queue specification states. Within depth 9 only the
                       idle case (two cycles) is reached.
p_deq_copy             A copy leaves only for a dequeue that has not had one yet.
p_deq_one              A new dequeue of the port comes only once the previous copy left.
=====================  ====================================================================

=====================  ====================================================================
Cover                  Reached when
=====================  ====================================================================
c_multicast_copy       A copy of a frame admitted on two or more ports leaves.
c_two_heads            An ATS class of the watched port has two valid shaped queue heads,
                       so the tree picks between them.
=====================  ====================================================================

The simulation runs also count c_second_shaped and c_second_fifo (the tracked
pair leaves one queue in turn), c_refused (admission refuses a copy for the
watched port) and c_deq_waited (a copy leaves late because another port held
the link read). The proof does not reach these within its depth.

Dequeues name a valid head of the port, the offered shaped queue for ATS
classes, and come at least three cycles apart on one port. Frames come at
most one every two cycles, the rate at which the merge issues them. TBL_SQ_MAP
is written only before the first frame, and no other table is written, so
every priority maps to its own class. The free cell count is any value up to
NUM_CELLS and the discard ready is free. Transmit releases are tied off, so
admission runs against rising counts only. Frames have one to four cells, a
length below 64 bytes and an E up to 255 units after now, with epoch zero.
The fields that gg_qm only passes on (tail cell, header, stream, untag mask,
VID and color) are zero in the proof and random in simulation.

The ``prove`` task checks every property of the table but p_tree. The trees
are checked in four tasks of their own, one per port (``tree0`` for port 0 and
so on). Each builds the same harness with the head records and head valid
bits of ``gg_qm_queues`` cut free (Yosys ``cutpoint``), so the 16 leaves of
each tree take any value in every cycle, and assumes p_leaf_range. The trees,
their hide input and the rest of the unit stay as they are. A head two cycles
later depends only on the leaves and the hide bit of that cycle, so each task
checks its two trees against any leaves with an E below 512, which includes
every state that the ``prove`` task reaches, where p_leaf_range is asserted.
In the proof E stays below 512 units to depth 18, because now moves by at most
15 units a cycle and E lies at most 255 units ahead of it. The simulation runs
check p_leaf_range with a bound of 2^24 units, as their E lie up to 2^20 units
ahead.

We split the trees off because they set the cost of the whole proof. An
extended E has 48 bits, and the solver needs far longer to show the minimum
of 16 leaves of any width than of leaves known to lie below 512. In a
four-step check of ``gg_qm_mintree`` alone with free leaves, one tree took
136 s with E below 2^47 and 9 s with E below 512. The trees of all four ports
in one task took far longer than four times the trees of one port, which is
why each port has a task of its own.

Queue block (tasks ``fifo`` and ``fifo_cover``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The harness enqueues at most one copy per cycle into any port and into eight
queues of each port: the queues of classes 0 and 7, and shaped queues 0, 1 and
15 of both ATS classes. The other queues are further instances of the same
generate loops, and dequeues name the same eight queues, because any other
queue never has a head. Copy n takes entry n, as the entry free list hands out
its never-used entries in order after reset, and carries n as its cell index,
a length below 64 bytes and an E of base plus now plus 0 to 15. Now is an 8-bit
time that advances by 0 to 3 per cycle. In the proof the base is fixed 256
units below the epoch wrap (epoch 255 and time 0xFF_FFFF_FF00), so E can lie
on both sides of the wrap of local time and of the epoch (for example epoch
255 and time 0xFF_FFFF_FFF8 against epoch 0 and time 0x00_0000_0005). E is
therefore compared modulo 2^48 in the properties, as the transmit selection
compares it. The queue block only stores and passes on E, so one base is
enough, and it keeps a 48-bit free input away from the solver. The simulation runs take the base as an input, one unit short of the
epoch wrap. The solver also picks two copy numbers (first below second).
Because they may be any two copies, checking the two covers every grant.

Dequeues come at least three cycles apart on one port and name one of the
eight queues whose head the selection stage would show, that is a queue with
a head two cycles earlier on a port that was not loading a head then. For a
shaped queue this is more than the selector does, which only dequeues the
shaped queue that the minimum tree offers. Allowing every shown shaped queue
keeps the 16-leaf trees and their 48-bit compares out of the proof, and the
whole queue manager harness checks the trees (p_tree). The simulation runs
dequeue only what the trees offer. The script simulates the one reset cycle
and starts the proof after it.

=====================  ====================================================================
Property               Holds that
=====================  ====================================================================
p_fifo_once            Each tracked copy is granted at most once.
p_fifo_order           When both tracked copies sit in one queue, the second is never
                       granted before the first.
p_fifo_queue           A granted tracked copy was enqueued on the granted port, into the
                       queue that the dequeue named, and carries the E it was enqueued
                       with.
p_fifo_elig_order      In a shaped queue, when the first copy's E is not later than the
                       second's, the second is granted with an E not earlier.
p_fifo_grant_bound     A dequeue is granted within NUM_PORTS - 1 cycles.
=====================  ====================================================================

=====================  ====================================================================
Cover                  Reached when
=====================  ====================================================================
c_second_shaped        The second tracked copy is granted from the shaped queue it shares
                       with the first, after the first, with E in order.
c_second_fifo          The same for a FIFO queue.
c_enq_to_leaving       A copy is enqueued into a queue in the cycle its last entry is
                       dequeued, so the new copy becomes the head at once.
c_deq_waited           A dequeue is granted after waiting for the link read.
c_epoch_wrap           c_second_shaped with the first copy's E in epoch 255 and the
                       second's in epoch 0.
=====================  ====================================================================

Next to the properties, the harness keeps every copy in flight (whether it is
live, its port, queue and record) and asserts how the queue block holds them.
A live copy is one that was enqueued and not yet granted. A queue holds its
live copies as a chain in enqueue order, so for copies 2, 5 and 9 in one queue
the head record names copy 2, the link word at entry 2 names copy 5, the link
word at entry 5 names copy 9 and the tail is entry 9. These invariants are
what an induction proof needs on top of the properties. None is assumed.
Every simulation run of the harness checks them as concurrent assertions, and
a build with ``CHAIN_INVARIANTS`` asserts them in the proof as well.

=====================  ====================================================================
Invariant              Holds that
=====================  ====================================================================
i_live_issued          Only copies already numbered are live.
i_rec_cell             A live copy's record carries its own number as cell index.
i_queue_valid          A queue's head is valid exactly when the queue has a live copy.
i_queue_head           The head record is the oldest live copy of the queue, except in the
                       cycle of its head load.
i_queue_reload         In that cycle the link read data is the oldest live copy.
i_queue_tail           The tail is the newest live copy of the queue.
i_link                 The link word at a live copy names the next live copy of its queue.
i_unused_empty         Queues outside the eight never have a head.
i_tracked              The harness records of the tracked pair match the copies.
i_fresh                Nothing is tracked or live before the pair is held.
i_deq_open             An open dequeue of the harness is the waiting request of the block,
                       and its age is one less than its wait.
i_pend                 A port's head is pending from its request to its head load.
i_load_quiet           While a port loads its head, it has no waiting request, and its
                       heads are hidden once its dequeue age would allow a new one.
=====================  ====================================================================

We tried to close the queue block proof by k-induction (sby mode prove,
smtbmc with bitwuzla, ``CHAIN_INVARIANTS`` defined) and did not reach a
result within the time budget. The first attempts failed the induction step,
at depth 4, on harness records the invariants did not yet tie down (the
tracked pair before the hold, and a tracked copy seen before it was enqueued).
We added i_fresh and i_tracked for them, and i_pend and i_load_quiet so that
a dequeue can never meet a head load of its own port. With the set in the
table, the base case of depth 4 passed in three minutes, and the induction
step was still undecided after 17 minutes at depth 4 (step 1) and after 20
minutes at depth 6 (step 3), on the loaded machine, when we stopped both. The
bounded ``fifo`` task with the invariants asserted had passed step 4 after 13
minutes. ``make formal`` therefore keeps the bounded ``fifo`` task without
them, and the order properties of the queue block remain bounded at 8 cycles.

Together the two harnesses carry the requirement that eligibility times never
decrease within a shaped queue as far as the queue manager can break it: the
whole-unit harness shows that E reaches the queue and the copy unchanged
(p_desc, p_tree and the first copy of p_elig_order), and the queue block
harness shows that a shaped queue releases its copies in enqueue order with
their own E (p_fifo_order, p_fifo_queue and p_fifo_elig_order). That E rises
within a shaped queue in the first place is the shaper's job, because the
frames of one queue come from one upstream source through one scheduler group.

Shaper conformance
------------------

The solver picks one instance i and one group g (not zero) and holds them.
The shadow keeps tpb, CBS, the burst time, B of i and G and R of g, applies
commits and sweeps of them in item order, and computes E, the discard and the
new state for every frame of i with the eligibility rule, using
``gg_time_after`` for every compare. Results are compared with the item that
leaves five cycles later.

=====================  ====================================================================
Property               Holds that
=====================  ====================================================================
p_elig                 Every frame of i leaves with the shadow's E.
p_discard              It carries DROP_RESIDENCE exactly when the shadow discards it.
p_after_bucket         A passed frame has E not earlier than B + L x tpb.
p_window               Over the passed frames since a freely chosen passed frame s, the
                       sum of L x tpb is at most burst + E − E(s).
p_bucket_read          A READ of i returns the shadow's B and burst time (task
                       readback).
p_group_read           A READ of g returns the shadow's G (task readback).
=====================  ====================================================================

======================  ===================================================================
Cover                   Reached when a frame of i leaves, or a read of i or g is answered
======================  ===================================================================
c_bucket_wait           The frame passes with E set by B + L x tpb, later than both its
                        arrival and G.
c_excess                The frame passes with E beyond B + burst, so B takes the excess.
c_discard               The frame is discarded for its residence time.
c_pass_after_discard    A frame passes after an earlier frame of i was discarded.
c_window_two            A second frame passes inside an open p_window window.
c_inst_read             A READ of i is answered.
c_group_read            A READ of g is answered.
======================  ===================================================================

One cover task, built without ``READBACK``, reaches the scenarios of both
shaper tasks.

Because a discard leaves the shadow unchanged and every later frame and read
is compared with the shadow, a discard that changed state would show as a
mismatch. p_window is the rate bound of the requirements in local time units:
L x tpb is the time the bucket needs for L bytes at the rounded rate, so the
bytes made eligible over a window of length t stay within CBS + CIR t. It
holds for frames no longer than CBS, and the window closes when i or g is
written.

Only i uses group g: writes of other instances and of the port default
groups never name g. Frames of i arrive only after i was written and are no
longer than its CBS. To keep the products narrow for the solver, the harness
builds every item with lengths below 64 bytes, tpb below 16, CBS below 64
bytes and R below 2^20 units. Local time starts at zero and advances by 0 to 15
units per cycle, and every arrival lies 0 to 255 units before ``item.now``.
Sweeps come in any order, which is more than the merge issues. The simulation
run uses wider values: lengths to 255 bytes, tpb to 1,023, CBS to 255 bytes and
sweeps in the specified order.

Frame replication and elimination
---------------------------------

The harness builds gg_frer with NUM_INST = 8, so four recovery functions and
generation counters. That is below the smallest build of the switch and keeps
every table in flops, and the unit does not depend on the size otherwise. The
harness offers free items on ``lkp_psfp_item`` and the same items two cycles
later on ``psfp_frer_stage`` with a free drop code, as the filter and gate
may drop any frame. ``tb_ms_count`` and ``tb_ms_time`` are free inputs in every
cycle, because neither property depends on the millisecond count being right.
The solver picks one function f and one sequence number s and holds them.

The shadow watches the items and events that leave the unit. It keeps f's
algorithm and history length from its last commit, whether a frame passed
since f's last reset (a commit, or an event with ``reset`` set), the newest
number passed since then, and whether s passed and is still in the window,
which it leaves once the newest number passed is HL or more ahead of it. A
reset counted with a frame clears the shadow before that frame is judged.

=====================  ====================================================================
Property               Holds that
=====================  ====================================================================
p_pass_once            With the vector algorithm, a frame of f with number s does not pass
                       while an earlier pass of s since the last reset of f is still in
                       the history window.
p_drop_no_update       A frame marked drop on input is no update of any function's state
                       in the update stage, so no later item is forwarded its result.
p_drop_no_write        Such a frame writes neither the recovery state nor a generation
                       counter and makes no counter event.
=====================  ====================================================================

======================  ===================================================================
Cover                   Reached when
======================  ===================================================================
c_pass                  s passes f with the vector algorithm.
c_duplicate             A copy of s is dropped as a duplicate while s is in the window.
c_pass_after_reset      s passes again after a reset of f, or after it left the window.
c_adjacent              Frames of f leave in two adjacent cycles.
c_out_of_order          A frame of f passes out of order.
c_dropped               A frame of a stream with recovery reaches the write-back stage
                        marked drop.
======================  ===================================================================

Frames name a stream in range, stream entries name functions in range and a
commit of a recovery function has a history length of 2 to 4, which keeps the
windows short for the solver. Every other field is free, sweep ops come in any
order and at any rate, and commits of every table may come between any two
frames. The simulation run (``formal_frer_recovery``) uses history lengths up
to 32 and steers the frame numbers around s so that the covers are hit. It
passes under both simulators, and so does the unit testbench.

Both tasks run smtbmc with yices to depth 12. An item leaves five cycles after
it enters, so depth 12 checks what leaves for the items of the first seven
cycles. The covers are reached at steps 5 to 8. On the loaded machine the
``prove`` task took 118 s and the ``cover`` task 52 s. Depth 15 is out of
reach: step 12 alone took the solver four minutes. With the forwarding from
the update result just ahead cut in a copy of the unit outside the tree, the
``prove`` task failed at step 8.

Transmission selection with preemption
--------------------------------------

The harness builds gg_txsel as port 8 with PMAC = 1, the shaper and the
time-aware gate, so it holds both selection channels of one preemption port,
the class binding, the wire model and the list hold. NUM_SRC keeps its
default of 20, the largest build. Time widths and the list depth are package
constants, so they are used at full size. The selector has no initialization,
so the harness holds reset in the first cycle and the proof starts there.

=====================  ====================================================================
Property               Holds that
=====================  ====================================================================
p_one_committed        While preemption is inactive, no commit is made while a frame is
                       committed and not started on either channel, and the two channels
                       never commit in the same cycle.
p_class_one_channel    No class has a frame committed, or reported busy by its gg_tx, on
                       both channels at once.
p_hold_inactive        mm_hold_req is low whenever mm_preempt_active was low two cycles
                       before.
=====================  ====================================================================

======================  ===================================================================
Cover                   Reached when
======================  ===================================================================
c_both_committed        Both channels hold a committed frame while preemption is active.
c_hold_rise             mm_hold_req rises (txsel_csr_hold_evt).
c_status_deferred       A class whose status differs from its channel still has a frame
                        committed or busy on its old channel, so its binding waits.
======================  ===================================================================

Each property is the selector checker's assertion a_one_committed,
a_class_one_channel or a_hold_inactive, which runs in every simulation that
contains gg_txsel. c_status_deferred is the checker's cover taken per class,
so the class that waits is the one whose status changed.

The environment is free in every cycle within these rules:

- Local time is zero in the first cycle after reset and grows by 0 to 2^24
  units of 2^-16 ns a cycle, the range of TIME_INCR (Time base, Local time).
- gPTP time is free, which contains every increment and step that software
  can make (Time base, gPTP time). mm_preempt_active is free.
- Register commands are free. They may break the configuration bounds of the
  gate list, and the list RAM holds free values until it is written, so the
  proof does not rely on those bounds.
- Heads are free, except that after a dequeue in cycle D the solver picks the
  serving cycle G from D to D + NUM_SRC - 1, and the heads read as not valid
  from D + 3 to G + 3: every class after an express dequeue, the dequeued
  class after a preemptable one (Queue manager, Dequeue).
- Each channel's gg_tx is a small model. tx_txsel_ready is low until a free
  init flag rises, and from the cycle after txsel_tx_start_valid until the
  copy's first beat or drop. That comes in any later cycle, never both, and
  never with a new start window. The unit is then busy from the next cycle
  with the class of the dequeued copy and a free estimated end, stays busy at
  least until that end, and drops busy in any cycle after it (Transmission
  selection and transmit path, Selector to transmit path signals).

Both tasks run smtbmc with yices to depth 20, counted from the reset cycle. A
commit comes at step 7 at the earliest and its first beat at step 11, so the
depth takes a class through a frame on one channel, a status change and a
commit on the other. The covers are reached at steps 8 and 9. Depth 30 was
out of reach, because step 24 came after 3.2 minutes of solver time.

To check that the proof can fail, we planted three faults in a copy of
gg_txsel outside the tree. A commit rule without the preemptable channel's
pending flag failed p_one_committed at step 8. A class binding that ignores
the pMAC unit's busy class failed p_class_one_channel at step 14, and the
simulation run failed a_class_one_channel. A hold request taken from
mm_preempt_active without its register failed p_hold_inactive at step 9.

The simulation runs (``formal_txsel_preempt``, and ``formal_txsel_preempt_s2``
from a random initial state of gg_txsel) take 60,000 cycles. Heads stay until
they are dequeued, estimated ends come from the head length and the time per
byte, and a gate list with a Set-And-Hold-MAC and a Set-And-Release-MAC entry
keeps the configuration bounds. The mode, the preemption status and the list
change every 200 to 600 cycles. Every assertion of the selector and gate
checkers runs. Each run prints how often every cover was hit and fails on a
zero.

The proof does not show the hold event, the commit rule under the hold, the
release rule, the wire model figures or the start windows, and it sees no
state deeper than 20 cycles.

Urgent read bound
-----------------

The harness builds the cell op scheduler ``gg_bm_sched`` alone, with five
sources in the ``prove``, ``pdr`` and ``cover`` tasks, eight in ``pdr8`` and
``cover8`` and 13 in ``pdr13``, and holds reset in the first cycle. Every
input is free in every cycle within the environment rules below: the write and read requests
of every source with any record, ``init_done`` and the walker request. The
harness keeps the spacing window of every source as the buffer specification
states it (Cell buffer, Cell ops), so a request is eligible when it is high,
``init_done`` is high and the source's last op of that kind has run out. An
urgent read is an eligible read with ``urgent`` = 1 and ``first`` = 0. Its wait
starts at zero in its first eligible cycle and grows by one in every cycle in
which it is not granted. A dropped request or a changed record ends the wait,
and a new record starts a new one.

The scheduler is built with EN_CUT = 1, so the urgent writes of sources 0 to
NUM_PORTS − 2 share the bounded class with the urgent reads, and the harness
tracks their waits the same way (p_urgent_bound covers both, and the covers
c_write_wait_bound and c_write_ahead reach a write granted after exactly B
cycles and ahead of a first read). The tasks take NUM_PORTS = NUM_SRC, so the
class has N_u = 2N − 1 sources. The bound is B = floor((8 N_u − 1) / 7)
(Cell buffer, Read grant bound), which is 10 at five sources and 17 at eight.
The simulation run with 17 sources takes 13 ports, the default build with
B = 33. ``pdr13`` and ``cover8`` build the scheduler with EN_CUT = 0, as before
cut-through: with the urgent writes, ``cover8`` does not reach a wait of B = 17
within its 24 steps, and ``pdr13`` (N_u = 25, B = 28) had not finished after
six minutes, beyond the time budget of a task. So the bound with urgent writes
is proved in full at five and eight sources (``pdr``, ``pdr8``), reached by a
cover at five (``cover``), and checked at the default build's 29 bounded
sources by the simulation runs and gg_bm_chk in every top-level test. The step
and time figures below were measured before the urgent writes joined the
class, except where the results table says otherwise.

=====================  ====================================================================
Property               Holds that
=====================  ====================================================================
p_urgent_bound         An urgent read that has waited B cycles is granted in that cycle.
p_read_eligible        A read is granted only to a source with an eligible read request.
p_write_eligible       The same for writes.
p_walker_requested     The walker is granted only while it requests.
p_one_op               At most one op (read, write or walker) is granted per cycle.
p_read_select          ``sel_read`` is high exactly with a read grant, and
                       ``read_source`` and ``read_sel`` name the granted source and its
                       record.
p_write_select         The same for writes.
=====================  ====================================================================

=====================  ====================================================================
Cover                  Reached when
=====================  ====================================================================
c_wait_bound           An urgent read is granted after a wait of exactly B cycles.
c_walker_ahead         The walker takes the slot while an urgent read waits.
c_first_behind         An urgent read is granted while a first read is eligible.
c_write_behind         An urgent read is granted while a write is eligible.
=====================  ====================================================================

The environment rules are those of the interfaces. A request has 1 to 4 words,
``init_done`` rises once and stays high, and the walker asks only once
``init_done`` is high. The walker never asks in the cycle after its grant,
because it asks for its next op two cycles after the grant of the one before
and for the first op of a new request one cycle after it takes the request,
which comes at the earliest in the cycle after the grant (Cell buffer, Discard
walker). The bound depends on this rule, and the buffer checker asserts it
(a_walker_pause) in every simulation. A walker that asked again at once
would be due every W + 1 = 7 cycles instead of every 8 (W = 6). Without the
rule the ``pdr`` and ``pdr8`` tasks still pass, as both periods give the same
B at five and at eight sources, but at 13 sources a bounded check found a wait of 15
cycles, one more than B, at step 21 with the walker due at steps 7, 14
and 21.

The ``prove`` task runs smtbmc with yices to depth 24, counted from the reset
cycle. That is more than twice B plus the reset cycle, and it spans three
slots of a due walker, which comes at step 7 at the earliest. The ``pdr``,
``pdr8`` and ``pdr13`` tasks prove every property with abc pdr in prove mode,
so at five, eight and 13 sources they hold in every reachable state and not
only to a depth. c_wait_bound is reached at step 8 with five sources and at
step 16 with eight, so B is the longest wait at both sizes. At 17 sources,
the default build, abc pdr proved the same properties in one run outside
``make formal`` (the ``pdr13`` task with NUM_SRC = 17), in 659 s of process
time, which is beyond the time budget of a task. ``make formal`` therefore
stops at 13 sources, and the simulation runs check 17 on every change.

To check that the proof can fail, we planted faults in copies of the
scheduler outside the tree and ran the ``prove`` and ``pdr`` tasks on them.
Each failed:

==========================================================  ==================  ============
Fault                                                       Property            Step
==========================================================  ==================  ============
scheduler of release 1.2, which has no urgent class         p_urgent_bound      6
urgent round-robin pointer never advances                   p_urgent_bound      6
first reads ahead of urgent reads                           p_urgent_bound      6
walker wait count grows by two                              p_urgent_bound      9
``read_source`` without the urgent class                    p_read_select       1
writes eligible inside their spacing window                 p_write_eligible    2
==========================================================  ==================  ============

The step is that of the ``prove`` task. The last two faults ran only in the
``prove`` task. The simulation runs failed a_urgent_bound on the first two
faults and a_read_select on the fifth.

The simulation runs (``formal_read_bound`` with five sources and
``formal_read_bound_s2`` with 17 and 13 ports, the default build) take 40,000 cycles in
phases of 400. In every third phase each source asks for urgent reads of one
word as soon as its last one is granted and the walker asks whenever it may,
so the round robin and the walker share set the wait. The other phases use a
random load, records with random ``first``, ``urgent`` and words, and now and
then drop a waiting request or change its record. The property runs as a
sequence, a_urgent_bound: from any cycle in which an urgent read is eligible
and not granted, it is granted, dropped or changed within B more cycles. The
longest wait was exactly B in both runs (5 and 19 cycles).

The proof covers the scheduler alone. It does not show that gg_tx sets
``urgent`` while its word FIFO is low, nor that gg_bm's walker keeps the rule
above, and it says nothing about first reads, writes or the other continuing
reads, which have no bound of their own.

Cut-through read order
----------------------

A cut-through copy reads the cells of its frame while the receive unit is
still writing them, so the buffer has to keep every read behind the write of
its cell although the frame record no longer orders them. The harness
``formal_bm_cut`` builds gg_bm with four ports, 16 cells and EN_CUT = 1 and
puts a writer and two readers around it that follow the cut-through section
of the specification.

Port 0 is the writer. Like a receive unit it keeps two spare cells, the one
being filled and the next, starts a frame on the first spare, and issues one
write op per cell in order with ``urgent`` set. Every cell but the last has
four words and writes link[cell] = next cell, and the last has one to four
words and no link. A frame has at most four cells. The writer publishes its
frontier from a flop: ``active`` and the head cell from the cycle after the
frame starts, ``cells`` counting the granted write ops, and ``ended`` from the
cycle after the grant of the last write op, held until the next frame starts.
Once the frame has ended, a one-cell discard (head cell, one cell, copies + 1)
drops the extra reference of the head.

Ports 1 and 2 are the readers, one copy each. A reader takes every frame it
sees start on the frontier, reads the head cell with ``first`` set and then
the cell named by the link that each read returns. It asks for cell k only
while the frontier, or the end it latched from the frontier, shows more than k
cells written. Its ops carry copies + 1 on the head cell and copies on the
others, and always read four words. The solver chooses when every request is
made, the frame lengths, the words of the last cell, the ``urgent`` bit of
every read and the data of every written word.

The shadow records for every cell the frame number and position of its write
op at the grant, for every word the data on the write data in the cycle the
word is written, and for every bank whether the bank has written the cell. An
allocation clears all three for its cell.

=====================  ====================================================================
Property               Holds that
=====================  ====================================================================
p_read_after_write     A granted read op names a cell whose write op was granted earlier,
                       for the reader's own frame and at the reader's position in it.
p_bank_after_write     Every bank read of a cell comes after that bank wrote the cell
                       since its allocation (words beyond the write op's ``words`` are
                       not checked).
p_read_valid           A reader gets a word exactly in cycles T + 3 to T + 6 of a read
                       op granted in cycle T.
p_read_data            Every word read that the write op wrote equals the data written.
=====================  ====================================================================

=====================  ====================================================================
Cover                  Reached when
=====================  ====================================================================
c_read_at_frontier     A read of cell k > 0 is granted in the cycle after the write op of
                       cell k, the first cycle the frontier shows it.
c_read_in_frame        A read of cell k > 0 is granted before the frame has ended.
c_data_later_cell      A word of a cell after the head is read back and compared.
c_copies_adjacent      The two readers are granted the same cell in adjacent cycles.
c_frame_read           A reader finishes a frame of two or more cells.
=====================  ====================================================================

The proof writes and compares only the low four bits of every word, because
every bit of a word takes the same path through the banks. That keeps the
banks small enough for the solver. The simulation runs write random 256-bit
words and compare them whole.

The ``prove`` task runs abc bmc3 to depth 16 and the ``cover`` task smtbmc
with yices to depth 12, counted from the end of initialization. The covers
are reached at steps 4 (c_copies_adjacent), 7 (c_read_at_frontier and
c_read_in_frame), 10 (c_data_later_cell) and 11 (c_frame_read). At depth 20,
abc bmc3 needed about 80 s for step 17 alone and twice that for each further
step, beyond the time budget of a task.

To check that the proof can fail, we ran the ``prove`` task on two copies of
gg_bm outside the tree. Both failed p_read_after_write at step 7:

==========================================================  ==================  ============
Fault                                                       Property            Step
==========================================================  ==================  ============
buffer of release 1.2, which ignores ``next_cell``          p_read_after_write  7
link RAM written one cycle late                             p_read_after_write  7
==========================================================  ==================  ============

The simulation runs (``formal_cut_read_order`` and ``formal_cut_read_order_s2``)
take 30,000 cycles, in which the writer and the readers change their pace
every 500 cycles, so the readers sometimes wait on the frontier and sometimes
lag behind it. A new frame starts only once both readers have taken the one
before, so every copy is read, every cell comes back, and cells are used many
times over (about 1,600 frames in a run). A run fails below 500 frames.

The proof covers the buffer only. It takes a frontier and readers that keep
the rules of the specification, and it does not show that gg_rx publishes its
frontier that way or that gg_tx waits for it (gg_rx_chk and the top-level
tests check those). It has one writer, no traffic of other ports, no walker op
beside the one-cell discard, no errored frame and no reused cell, because a
cold start hands out 16 never-used cells first and the depth ends before they
run out. The simulation runs reuse cells.

Results
-------

The table gives every task of one run of ``taskset -c 2,3 make formal`` on
the shared eight-core machine, so two tasks ran at a time on two cores, while
other jobs kept the machine's load average between 40 and 100. The figures
are therefore on the high side. The whole run took 18 minutes. Process time
is what sby reports for the task, both times including the Yosys steps before
the solver. ``make check`` was not run on two cores.

==================================  ===============  =========  ============  ==========  ==========
Task                                Engine           Depth      Result        Wall time   Process
==================================  ===============  =========  ============  ==========  ==========
queue_order_prove                   smtbmc bitwuzla  9 cycles   pass          332 s       247 s
queue_order_fifo                    smtbmc bitwuzla  8 cycles   pass          395 s       305 s
queue_order_tree0                   smtbmc bitwuzla  9 cycles   pass          235 s       197 s
queue_order_tree1                   smtbmc bitwuzla  9 cycles   pass          231 s       195 s
queue_order_tree2                   smtbmc bitwuzla  9 cycles   pass          213 s       181 s
queue_order_tree3                   smtbmc bitwuzla  9 cycles   pass          228 s       193 s
queue_order_cover                   smtbmc bitwuzla  9 cycles   all reached   127 s       106 s
queue_order_fifo_cover              smtbmc bitwuzla  8 cycles   all reached   129 s       103 s
ats_conformance_rule                smtbmc yices     9 cycles   pass          86 s        70 s
ats_conformance_readback            smtbmc yices     9 cycles   pass          51 s        46 s
ats_conformance_cover               smtbmc yices     9 cycles   all reached   22 s        18 s
cell_conservation_prove             abc bmc3         12 cycles  pass          21 s        18 s
cell_conservation_cover             smtbmc yices     12 cycles  all reached   8 s         6 s
cell_conservation_reuse             abc bmc3         16 cycles  pass          28 s        25 s
cell_conservation_reuse_cover       smtbmc yices     12 cycles  all reached   10 s        8 s
frer_recovery_prove                 smtbmc yices     12 cycles  pass          47 s        45 s
frer_recovery_cover                 smtbmc yices     12 cycles  all reached   16 s        13 s
txsel_preempt_prove                 smtbmc yices     20 cycles  pass          71 s        48 s
txsel_preempt_cover                 smtbmc yices     20 cycles  all reached   33 s        15 s
read_bound_prove                    smtbmc yices     24 cycles  pass          22 s        20 s
read_bound_pdr                      abc pdr          unbounded  pass          6 s         4 s
read_bound_pdr8                     abc pdr          unbounded  pass          29 s        26 s
read_bound_pdr13                    abc pdr          unbounded  pass          227 s       215 s
read_bound_cover                    smtbmc yices     24 cycles  all reached   1 s         1 s
read_bound_cover8                   smtbmc yices     24 cycles  all reached   8 s         7 s
cut_read_order_prove                abc bmc3         16 cycles  pass          64 s        66 s
cut_read_order_cover                smtbmc yices     12 cycles  all reached   35 s        34 s
==================================  ===============  =========  ============  ==========  ==========

The two txsel_preempt rows were measured apart from the rest, through
``formal/run.py`` two tasks at a time on the loaded machine, before the
selector was split into modules. The split changed no behaviour, and the
``prove`` task passed again at depth 20 after it. The read_bound rows were
measured through ``formal/run.py`` one task at a time, at a load average near
25. The six tasks took 293 s together.

Inside ``make check`` on release 1.2 every task passed. Limited to two cores
(``taskset``), one task at a time beside the tests at the lowest priority, the
longest took 561 s wall (``queue_order_fifo``) while the other six cores of
the machine were busy with other jobs. On all eight cores, three at a time,
the longest took 367 s (``queue_order_fifo`` again). In a two-core run
of ``make check`` on the tree before preemption, ``queue_order_tree0`` took
627 s wall for 215 s of process time, over half its limit. That was the only
task over 600 s in any of these runs.

Run alone, with at most two other proof tasks on the loaded machine, the
``prove`` task of the queue order proof took 259 s of process time (920 s
wall at a load average near 90) and ``tree0`` 183 s (246 s wall at about 60).
Before the trees were split off, the ``prove`` task with p_tree took 654 s of
process time (1,693 s wall) in the same conditions, 851 s in the last
``make check`` of release 1.1 and about 500 s on a quieter machine. Together
the five bounded tasks of the whole queue manager now take more solver time
than the one task did, but none of them took more than 340 s in the
two-core run.

In ``make check`` under ``taskset -c 6,7`` on 2026-12-21, one task at a time
beside the tests and coverage, every one of the 25 tasks passed, and the
longest took 273 s wall (``queue_order_fifo``), under a quarter of its limit.

The cell conservation and cut read order tasks were last run through
``formal/run.py`` with one job, beside other jobs on the machine, after the
cut-through heads and the link at the write op went in. The cell conservation
tasks took 16 s (``prove``), 8 s (``cover``), 20 s (``reuse``) and 10 s
(``reuse_cover``) wall, and the cut read order rows are in the table. The
cell conservation rows of the table are from the run before.

Every task but the three ``pdr`` tasks of the urgent read bound is bounded.
The queue block induction and abc pdr on the cell buffer did not close within
the time budget (see Queue block above and the paragraph below). The
scheduler alone is small enough for abc pdr.

Depth counts cycles from the end of initialization (from the end of reset for
the queue block, and from three cycles before the end of the warm start for
the ``reuse`` tasks). The depths are the deepest we found to finish near the
time budget. On the cold harness, abc bmc3 took six minutes to reach step 16,
while the ``reuse`` task gets to depth 16 in seconds. With
abc pdr in prove mode, the cell conservation proof stayed undecided after 14
minutes (frame 9). A shaper item leaves five cycles after it enters, so depth 9 checks
the frames and reads of the first four cycles against every combination of
commits and sweeps ahead of them. Every cover of every task was reached, and
the step at which each was reached is in the task's log. The last covers come
at step 7 of the queue tasks (c_epoch_wrap among them), step 8 of the shaper
task and step 9 of the ``reuse`` cover task, where c_alloc_reused comes at step
3, so the depths leave little room.

To check that the deeper queue proof can fail, we planted a fault in a copy of
``gg_qm_queues`` outside the tree (a head loaded from the link word keeps its
old record) and ran the ``fifo`` task on it. It failed p_fifo_once at step 7,
where the first copy is granted a second time, and the simulation runs of both
queue harnesses failed as well. The harness as it is now, without the trees
and with one time base, fails the same way at step 7 (in a run where, in
addition, only the tracked pair carried a length and an E ahead of the base,
which can only remove traces).

The simulation runs (``formal_*`` in ``formal/tests.list``) take one to three
seconds each and pass on every listed seed. The cell buffer run makes about
7,800 allocations and frees in 30,000 cycles, the shaper run passes about
3,400 frames of the tracked instance in 40,000 cycles, each queue manager run
sends 15 frames and checks at the end that every admitted copy left exactly
once, and each queue block run enqueues 15 copies and checks every grant.
Queue runs with ``+hold`` hold back dequeues until every frame is in, so the
watched class fills and admission refuses copies (queue manager) or every port
with a head asks at once and the ports meet at the link read (queue block).

The stimulus steers each run to the scenarios its cover check requires, so
that the runs pass under both simulators and not only with one simulator's
random numbers. In the queue manager runs the second tracked frame gets an E
no earlier than the first's, so c_second_shaped can be reached. In the queue
block runs the time base sits one unit short of the epoch wrap and local time
stands still until the first tracked copy is in, so the tracked pair always
lies on both sides of the wrap (c_epoch_wrap). The runs pass under Verilator
as well (``make coverage``).

What the proofs do not show
---------------------------

A bounded proof says nothing about a state that needs more cycles to reach
than its depth. In particular:

- The cold cell conservation tasks never reach a reused cell. The ``reuse``
  tasks do, but they start from one warm state (every cell freed in order by
  port 0), not from every state that traffic can leave behind. The simulation
  runs reuse every cell many times. An unbounded proof of cell conservation
  was not reached: abc pdr stayed undecided after 15 minutes, and we did not
  write the invariants that k-induction on the cell buffer would need.
- The whole queue manager proof sees one copy leave each queue, no refused
  copy and no dequeue that waits. The queue block proof sees two copies leave
  one queue and dequeues that wait, but not three copies, a queue that fills or
  an entry that is used again. The simulation runs cover these.
- The shaper proof uses narrow lengths, rates and bursts, and the cell
  conservation proof walks discards of at most two cells. The simulation runs
  use wider values.
- The cut read order proof has one writer and two readers on a cold buffer,
  so it never reuses a cell, and it compares four bits of every word. The
  simulation runs reuse cells and compare whole words.
- The whole queue manager harness uses epoch zero and a local time that
  starts at zero, so the epoch extension of E in its decode stage is not
  proved across a wrap. The queue block harness crosses both wraps.
- The tree tasks check p_tree against free heads with an E below 512 units,
  a bound that the ``prove`` task shows only to its depth of 9 cycles. They
  have no cover of their own, and no planted fault was run against them. The
  ``cover`` task reaches a choice between two heads (c_two_heads) on the whole
  harness.
- No proof covers a reset in mid-traffic or the admission thresholds of either
  unit (they are driven freely, not checked).
- The dequeue bound is proved for what gg_qm offers (a dequeue answered within
  NUM_PORTS + 1 cycles, and granted within NUM_PORTS - 1 cycles in the queue
  block). The bound of 16 cycles from E to the first beat spans gg_txsel and
  gg_tx, which no harness contains. The top-level tests measure it.
