Formal proofs
=============

We check three invariants of the switch with SymbiYosys at a small build: four
ports, 16 cells and 64 shaper instances (the smallest instance count the
shaper takes). Each proof has a harness that instantiates one unit, drives
every input with free values that only the interface rules constrain, keeps a
shadow model of what the unit must do and states the properties as immediate
assertions. The same shadow model and properties, written as concurrent
assertions, also run in the simulator under random legal stimulus, so
``make test`` exercises them on every change.

====================  ========  ===================================  ========================
Proof                 Unit      Property                             Folder
====================  ========  ===================================  ========================
cell conservation     gg_bm     every cell free or held by its       formal/cell_conservation
                                copies, nothing freed twice
queue order           gg_qm     copies leave each queue in order,    formal/queue_order
                                once, with rising E
shaper conformance    gg_ats    E of one instance follows the        formal/ats_conformance
                                eligibility rule
====================  ========  ===================================  ========================

Running
-------

``make formal`` runs ``formal/run.py``, which builds each proof's file list
from the unit's own list (bound checkers left out), runs every ``.sby`` task
and fails unless every task reports PASS. An undecided proof, a timeout or an
error counts as a failure. Logs and traces go to ``build/formal``. One proof
runs alone with ``python3 formal/run.py queue_order``. The simulation runs are
listed in ``formal/tests.list`` in group ``formal``.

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
unit reaches. Note that a tracked choice of the solver (an instance, a frame
or a port) is a free input that the harness holds with an assumption, because
``sim -w`` turns an ``anyconst`` into an undefined constant.

Cell conservation
-----------------

The shadow model records for every cell whether it is held, its owner, its
copy count (chosen freely at allocation, 1 to NUM_PORTS), the ops claimed and
granted on it, its link and whether it sits on the free list. A freeing op
granted in cycle T is expected to push its cell in cycle T + 3 and raise F in
cycle T + 4, as the buffer specification states.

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

The environment may allocate on any port in any cycle and write the
admission table at any time. A write op names a cell its port holds that no
reader has claimed, and a link write names two such cells. A read op names a
written cell with copies still unclaimed and gives that cell's copy count
(zero for one copy) and owner. A discard names a written frame of one or two
linked cells with the same copy count and owner. No read or write touches a
cell that is offered for discard in the same cycle, because a frame is
complete before it is discarded. Data words are tied to zero, because no
property depends on them. Frames of more than two cells in the walker are
left out.

Queue order
-----------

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
                       shaped queue heads two cycles earlier, ties to the lower index.
=====================  ====================================================================

Dequeues name a valid head of the port, the offered shaped queue for ATS
classes, and come at least three cycles apart on one port. TBL_SQ_MAP is
written only before the first frame, and no other table is written, so every
priority maps to its own class. The free cell count is any value up to
NUM_CELLS and the discard ready is free. Transmit releases are tied off, so
admission runs against rising counts only. Frames have one to four cells and
an E within 2^20 units of now, with epoch zero.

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

Results
-------

All runs below were made on one machine with several proofs in parallel, so a
run alone on two cores can take somewhat longer. Run time is wall time of the
whole task, including the Yosys steps before the solver.

=========================  ===============  =========  ============  ========
Task                       Engine           Depth      Result        Run time
=========================  ===============  =========  ============  ========
cell_conservation          abc bmc3         12 cycles  pass          128 s
ats_conformance_rule       smtbmc yices     9 cycles   pass          113 s
ats_conformance_readback   smtbmc yices     9 cycles   pass          130 s
queue_order                smtbmc bitwuzla  9 cycles   pass          466 s
=========================  ===============  =========  ============  ========

Every proof is bounded. Depth counts cycles from the end of initialization.
With abc pdr the cell conservation proof stayed undecided after ten minutes.
The depths above are the deepest we found to finish near the five-minute
budget. A shaper item leaves five cycles after it enters, so depth 9 checks
the frames and reads of the first four cycles against every combination of
commits and sweeps ahead of them.

The simulation runs (``formal_*`` in ``formal/tests.list``) take one to two
seconds each and pass on every listed seed. Each runs the unit's own bound
checker too. The cell buffer run makes about 7,800 allocations and frees in
30,000 cycles, the shaper run passes about 3,400 frames of the tracked
instance in 40,000 cycles, and each queue manager run sends 15 frames and
checks at the end that every admitted copy left exactly once.

Known issues
------------

The proofs are bounded, and the queue manager proof is shallow and slow. It
takes about eight minutes, above the five-minute budget, of which Yosys needs
two before the solver starts. A frame offered in the first cycle reaches its
head five cycles later, and its copy leaves two cycles after the dequeue, so
within nine cycles at most one copy leaves each port. The proof therefore
shows that the first copy out of a queue is its oldest, that no copy leaves
unadmitted or twice and that the class heads follow the minimum tree rule, but
a second copy out of the same queue, and with it p_elig_order, lies beyond its
depth. The simulation runs check both with many dequeues per queue.

The shaper proof uses narrow lengths, rates and bursts, and the cell
conservation proof walks discards of at most two cells. Neither limit is
needed by the simulation runs, which use wider values.

No proof covers a reset in mid-traffic, the admission thresholds of either
unit (they are driven freely, not checked) or progress within a bound.
