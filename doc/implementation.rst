Implementation
==============

Gongga-ATS is built for ASAP7 with one clock of 3,125 ps (320 MHz). We
synthesize at the slow corner (SS, RVT cells) with the PDK's RAM macros, and we
lay the design out with OpenROAD-flow-scripts. Two make targets cover this work.
``make synth`` synthesizes and times the full-size default build, and
``make pnr`` takes a reduced build through synthesis, layout, equivalence and
gate-level simulation. The tools behind each step and their versions are listed
in ``tools/README.rst``.

Constraints
-----------

Every run reads ``syn/constraints.sdc``. It sets the clock on ``clk`` and
budgets every data port at 40% of the period. The port delays count from the
clock at the first register of the design (``-reference_pin``), because the
logic on the other side of a port sits on the same clock tree. Counted from the
clock port instead, every input would miss hold by the insertion delay of the
tree, which reached 600 ps in the layout of gg_bm.

================================  ============================================
Constraint                        Value
================================  ============================================
clock period                      3,125 ps
setup uncertainty                 60 ps
hold uncertainty                  20 ps
input delay, max and min          1,250 ps and 30 ps
output delay, max and min         1,250 ps and 30 ps
``rst_n``                         false path
================================  ============================================

There is one timing exception. The reset input is asynchronous and reaches the
registers only through the reset synchronizer, so no timed path starts at it.
Hold keeps a smaller margin than setup because clock jitter does not apply to a
check on a single edge.

RAM macros
----------

The wrappers ``gg_ram_1p`` and ``gg_ram_1r1w`` keep arrays of up to 4,096 bits in
flops and tile larger ones from ASAP7 macros. One-port arrays use
``fakeram7_256x256`` for words of 128 bits and more, ``fakeram7_2048x39`` for
2,048 words and more, and ``fakeram_256x64`` for the rest. One-read one-write
arrays use ``fakeregfile_128x64``. A tile row that the depth does not need reads
as zero, so the registered row select never points past the array.

The register file has a write mask with one bit per data bit, so
``gg_ram_1r1w`` packs several words into each macro row. A row here is the
64-bit row of one macro, or of several macros side by side when the words are
wide. The wrapper packs 1, 2, 4 or 8 words into a row, whichever needs the
fewest macros, and takes the smaller packing on a tie. A power of two keeps the
address split into plain bit fields (word in the row, row in the macro, tile),
so no divide is needed. A write drives its word into every slot of the row and
sets the mask on its own slot only, so the other words of the row keep their
data without a read-modify-write. A read registers its slot next to the tile
select and picks the word out of the row, so the read latency stays one cycle.
A read and a write that meet on one row in the same cycle read the old row, as
the macro model does, so a read of the word being written still returns the old
data and a read of a neighbouring word is not disturbed. Note that the macro's
Liberty file does not state what a read of a row written in the same cycle
returns. The unpacked wrapper relied on the same behaviour.

The mask is decoded for each tile row (the macros that hold the same 128 lines)
from the tile select and the slot together. When it was decoded from the slot
alone, the mask of one slot was a single net to that slot's mask pins in every
tile row. In the VLAN table of gg_lkp that is 512 pins over 16 macros. The
layout's repair could not meet the slew limit on such a net and left it behind
one buffer, so the write missed setup by 1,635 ps. With the tile select in the
decode, each mask net of the VLAN table reaches the 32 pins of its own macro.
The write itself is unchanged, because a tile row that is not written has its
write enable low and ignores its mask. Unpacked arrays keep the mask tied high,
and a packed array of one tile row gets the same logic as before.

As an example, the buffer's 4,096 cell links of 12 bits go four to a row, so
they fill 1,024 rows in 8 macros where they took 32. The queue descriptors of
165 bits go eight to a row of 21 macros side by side. These are the packings
of the full-size build:

====================================  ============  ===========  ===============
Array                                 Words x bits  Words a row  Macros (before)
====================================  ============  ===========  ===============
gg_bm cell links, free list           4,096 x 12    4            8 each (32)
gg_bm read counts                     4,096 x 5     8            4 (32)
gg_qm entry free list                 8,192 x 13    4            16 (64)
gg_qm link words                      8,192 x 91    2            96 (128)
gg_qm descriptors                     4,096 x 165   8            84 (96)
gg_lkp VLAN table                     4,096 x 32    2            16 (32)
gg_lkp stream table, each way         256 x 76      2            3 (4)
gg_ats instance state                 512 x 80      4            5 (8)
gg_psfp filters                       512 x 46      4            3 (4)
gg_psfp meter settings                512 x 132     4            9 (12)
gg_frer stream entries                512 x 48      4            3 (4)
====================================  ============  ===========  ===============

The counts are those the wrapper instantiates. Synthesis removes a macro whose
outputs nothing reads, so its counts under Results can be lower. The other
one-read one-write arrays keep one word a row, because packing would not save a
macro. The model ``rtl/models/fakeregfile_128x64.sv`` has the pins of the LEF
(separate read and write ports and the 64-bit ``wmask_in``) and writes only the
bits whose mask bit is set. The testbench ``ram_wrappers`` runs the wrapper at
the sizes above for each packing, at an odd depth and at flop size, against a
reference array, and draws half its addresses from the rows on either side of
each tile edge.

Full-size synthesis
-------------------

``make synth`` flattens ``rtl/gg.f`` without the macro simulation models and
synthesizes ``gg_top`` with its default parameters. The run writes the netlist
and its reports into ``build/synth/``. A second run of the same build
(``make synth-units``) keeps the eleven units whole, so that every cell of its
netlist carries the path of its unit, and writes cells, area, macros and
registers by unit into ``build/synth/units/units.txt``. The timing figures are
those of the flat run.

============================  ==================================================
File                          Contents
============================  ==================================================
``gg_top.v``                  flat gate netlist
``results.rpt``               cells, registers, area, worst and total slack
``cells.txt``, ``area.rpt``   cell and macro counts, area
``estimate.rpt``              latest paths under the layout estimate
``violators.rpt``             every endpoint with negative slack before buffering
``paths.rpt``                 the 40 worst of these paths in full
``timing_by_unit.txt``        the violators by unit, with the RTL lines
``port_paths.rpt``            every path from an input port to an output port
``registers.txt``             every register bit with its source and fate
``units/units.txt``           cells, area, macros and registers by unit, and the
                              largest register arrays (second run)
``synth.log``                 messages of the run
============================  ==================================================

Synthesis gives two setup figures, and they must be read together. The layout
estimate buffers wide nets as layout will and adds wires and the clock tree.
The path report times the netlist as written, where an unbuffered net with a
few dozen readers costs several nanoseconds. Note that synthesis aims at a longer
period for the whole clock when one path misses by far. ``timing_by_unit.txt``
says so in its first lines when that happened, and the figures of such a run
must not be taken as a result.

Reduced build for layout
------------------------

``make pnr`` uses the smallest build that the parameters allow, with every
optional feature left out:

=============  ======
Parameter      Value
=============  ======
NUM_PORTS      4
NUM_INST       64
NUM_CELLS      1,024
EN_SGATE       0
EN_CBS         0
EN_TAS         0
EN_FRER        0
=============  ======

In release 1.1 this build has 462,995 cells and 302 macros, more than ten
times what one layout run should take. The lookup tables keep their full size
in every build. A quarter of the cells are flops, and many of the rest are the
hold multiplexers in front of them, because ASAP7 has no flip-flop with an
enable. We therefore synthesize the whole reduced top for the gate-level runs
and lay out each unit alone, from the same ``syn/config.mk`` and ``syn/constraints.sdc``. A unit's
ports then carry the same 40% budgets as the top, which is stricter than the
top itself for a grant that answers a request in the same cycle.

Each unit is laid out with its optional features on, at the reduced sizes. The
reduced top leaves the credit-based shaper, the time-aware gate, the stream
gates and FRER out, and a layout of that build alone would never place them. So
gg_txsel is laid out with ``EN_CBS=1 EN_TAS=1``, gg_psfp with ``EN_SGATE=1``
and gg_frer with ``EN_FRER=1``.

==========  ====================================
Unit        Parameters
==========  ====================================
gg_rx       PORT_ID=0
gg_tx       PORT_ID=0
gg_txsel    PORT_ID=0, EN_CBS=1, EN_TAS=1
gg_bm       NUM_PORTS=4, NUM_CELLS=1024
gg_tb       NUM_PORTS=4
gg_csr      NUM_PORTS=4, NUM_INST=64, NUM_CELLS=1024
gg_ats      NUM_PORTS=4, NUM_INST=64
gg_lkp      NUM_PORTS=4, NUM_INST=64
gg_psfp     NUM_PORTS=4, NUM_INST=64, EN_SGATE=1
gg_frer     NUM_INST=64, EN_FRER=1
gg_qm       NUM_PORTS=4, NUM_CELLS=1024
==========  ====================================

For each unit, ``make pnr-unit UNIT=<name>`` runs these steps in
``build/pnr/units/<name>/``, and the first step that fails stops the target:

#. Synthesis of the unit at the slow corner, with its inner stages kept to guide
   the equivalence proof.
#. The stock flow from floorplan to GDS, with the netlist handed in as
   ``SYNTH_NETLIST_FILES``. Macros get a halo of 2 um, and right after the
   macro placer ``syn/macro_place.tcl`` moves each of them sideways onto the
   routing grid (below). The timing repair sees the WC and BC corners.
#. ``syn/signoff.tcl`` reads the final layout with its extracted parasitics and
   checks that every net is routed, that the router reports no DRC violation,
   and that setup and hold slack are not negative at WC and at BC.
#. The equivalence checker proves the routed netlist equal to the RTL of the
   unit with the same parameters.

The reduced top also runs at gate level in the simulator, with the ASAP7 cell
models and our macro models, from unknown register values:

* ``make pnr-gate-test`` runs the top-level test ``top_smoke`` with the reduced
  parameters on the synthesized netlist. The netlist keeps ``rst_n_sync`` and
  the bits of ``ats_qm_item`` by name, so the testbench's shaper monitor can
  still check every frame item. ``dv/gate/gg_top_gates.sv`` stands in for
  ``gg_top`` around the netlist. Its compile defines ``GG_GATE_LEVEL``, which
  leaves out every probe of the testbench into the design's internals. A test
  that needs such a probe fails at gate level rather than passing without it,
  so only ``top_smoke`` is run there.
* ``make pnr-gate-reset`` holds reset for eight cycles with idle handshakes and
  unknown payloads, then runs 6,000 cycles. Every control output (``rx_tready``,
  ``tx_tvalid``, the AXI4-Lite valids and readies, ``irq``) must be known from
  the first edge in reset to the end.

``make pnr`` runs all of this in parts: the reduced top (synthesis, then the
two gate-level runs) and one part for each unit. Each part starts from an
empty folder and writes its own log and exit status (``build/pnr/pnr-*.log``
and ``build/pnr/units/<name>/pnr-unit.log``), so a failing unit never stops
the others. When every part has ended, ``syn/pnr_summary.py`` prints one
summary of the top and every unit into ``build/pnr/summary.txt`` and fails the
target if any part failed, never ended or left a figure of its checks out. The
parts are independent, so make can run them side by side:

.. code-block:: sh

   make -j3 pnr JOBS=2

This runs three parts at a time with two threads each. The units start
longest first, so the large layouts of gg_qm, gg_psfp and gg_lkp do not end up
last. Inside a part the steps stay in order, and the stock flow always runs
with ``-j1``. A run without ``-j`` takes the parts one after the other.

Macro pins and the routing grid
-------------------------------

The ASAP7 RAM macros have their signal pins on M4 along one vertical edge, as
squares of 24 nm. Their VDD and VSS rails, also on M4 and 96 nm wide, start only
24 nm inside that edge and run in line with some of the pins. Wide metal needs
72 nm of space, so any routed M4 that sticks out of a pin toward the rails is a
violation, and the router cannot move the rails to mend it. This happens when a
via is dropped straight onto a pin. The M4 part of a via from M5 is 46 nm long,
so where an M5 track lies a few nanometres inside the pin, the via fits the pin
all but a few nanometres on the inner side and is taken. The same holds for a
via from an M3 track. In the first layouts of gg_ats, gg_psfp and gg_bm, six of
the 48 macro edges carried nearly all of the violations, and each of them had an
M5 or M3 track on which such a via would stick out of its pin by 1 to 16 nm. No
edge without such a track had more than two violations near it. Many edges with
one routed clean as well, where the router had no need to drop a via onto a pin.

The macro placer puts macros on any x, so whether an edge fails was a matter of
chance. ``syn/macro_place.tcl`` therefore shifts every macro that has its signal
pins on a side edge by the smallest amount (less than 0.15 um) that puts an M5
track 1 nm inside the inner edge of its pins. This also fixes the M3 tracks,
because the two pitches repeat every 144 nm, and the place is chosen so that a
via from either layer sticks out by 22 nm or more. Such a via comes within 2 nm
of the rails and is never chosen, and the router enters every pin in plane from
outside. As an example, gg_ats keeps the macro placement of the first attempt,
and one of its two macros moves by 17 nm. The script takes the pitches and
offsets from the track grid of the design, so the same script serves every unit.
The halo stays at 2 um, because a wider halo alone did not help (see Results).

Results
-------

All figures below were measured on this machine with the make target named in
each row. Areas are in square micrometers and include the macros. Times are
wall-clock times on a machine shared with other jobs, so they only show the
order of magnitude.

Release 1.2 adds frame preemption, which changes gg_rx, gg_psfp (the merge),
gg_bm, gg_qm, gg_txsel, gg_tx, gg_tb and gg_csr. For this release we ran
``make synth`` once, and ``make -j2 pnr JOBS=2`` with the layout builds of the
units changed to carry one preemption port (see the Makefile's
``unit_params_*`` lines). In that run every unit was laid out and proved, and
the reduced top was synthesized, but both gate-level runs failed to compile,
because the gate-level stand-in of gg_top lacked the new parameters and ports.
After the stand-in was mended we ran ``make pnr-gate-test`` and
``make pnr-gate-reset`` on the same netlist, and, after a last change to the
wire model of gg_txsel, ``make pnr-part-gg_txsel`` and ``make pnr-summary``.
Every unit's layout is therefore of the final RTL of release 1.2. The reduced
top was synthesized before that last change, which does not reach it, because
the reduced build has no preemption port. The full-size synthesis also
predates it.

The fixes of the code review of release 1.2 changed gg_bm (urgent reads in
the op scheduler), gg_tx (the urgent flag of its read requests) and gg_txsel
(the fast wire end of a preemption port, the credit of hidden heads and the
staged sums of the wire model). On that RTL we ran ``make synth`` and
``make pnr-unit`` for those three units, whose figures are marked "after 1.2"
below. No other unit was laid out again, because the changes do not reach
them.

Release 1.1 added frame replication and elimination (gg_frer) and changed gg_rx,
gg_lkp, gg_tb, gg_psfp, gg_qm, gg_tx and gg_csr for it. It also splits gg_bm
and gg_ats into more modules and gives the discard walker of gg_bm a guaranteed
op slot. For this release we ran ``make synth`` again, which includes
``make synth-units``, and laid out every unit again, each with
``make pnr-unit``. That first run of ``make synth`` missed the layout estimate
in the wire end of gg_txsel. After the wire end was mended (see Paths mended
in the RTL), we ran ``make synth`` and ``make pnr-unit UNIT=gg_txsel`` once
more on the RTL of release 1.1 with the guard band change of gg_txsel. The
synthesis figures and the gg_txsel layout below come from these last runs.
The other units were laid out before the mend, which does not touch them, and
were not laid out again. The reduced top was synthesized again and run at
gate level on release 1.1 with the guard band change, before the mend. The
last change of gg_txsel's gate walk, which shows a stopped list's disabled
gates one cycle earlier, came after all of these runs. Each table says which
release or run it belongs to.

Synthesis
~~~~~~~~~

``make synth`` gives these figures for the full-size default build. The
release 1.2 column is one run on the RTL of release 1.2 with frame preemption
on ports 8 to 11 (four pMAC receive and transmit units, the second selection
channel and its wire model in four selectors, 17 buffer readers and writers,
the preemption counter set). The release 1.1 column is the last run of that
release. The first run of release 1.1 had gg_frer and every other change of
the release except the guard band change and the mended wire end of gg_txsel.

===========================================  ===========  ===========  ===========  ===========  ===========
Figure                                       After 1.2    Release 1.2  Release 1.1  First run    Release 1.0
                                                                                    of 1.1
===========================================  ===========  ===========  ===========  ===========  ===========
cells                                        1,995,864    1,988,075    1,707,997    1,695,089    1,608,443
registers                                    451,124      450,595      388,387      387,313      372,520
fakeram7_256x256 macros                      64           64           64           64           64
fakeregfile_128x64 macros                    580          580          576          576          515
area                                         646,278      645,216      601,095      599,164      570,259
setup slack by the layout estimate (WC)      +39 ps       +36 ps       +34 ps       -93 ps       +54 ps
setup slack before buffering (WC)            -164 ps      -121 ps      -220 ps      -352 ps      -204 ps
endpoints with negative slack before         445          343          514          575          375
buffering
synthesis CPU time                           not kept     not kept     722 s        701 s        251 s
===========================================  ===========  ===========  ===========  ===========  ===========

On release 1.2 the latest path of the layout estimate (+36 ps) is the wire
model of the selector of port 10, from the end of the preemptable frame
(``p_end_q``) to the express wire end (``x_end_q``), a 48-bit sum that
synthesis built as one ripple chain. Before buffering, 338 endpoints of
gg_txsel miss (worst -121 ps, ``p_end_q`` back into itself in the wire model),
4 of gg_ats (-75 ps, the read row of the instance RAM into the first partial
product) and 1 of gg_psfp (-13 ps, the stream gate placement). The list engine
path that was worst on release 1.1 no longer shows among the misses.

After 1.2 the layout estimate meets the clock by 39 ps. Its latest path runs
from the local time of gg_tb into the estimated end of a frame in gg_tx
(``busy_end_q`` of port 3, the local time plus the frame time), one 48-bit
carry chain. The wire model no longer appears among the latest paths. Before
buffering 445 endpoints miss: 397 of gg_txsel (worst -164 ps, ``pend_from_q``
into ``dividend_q`` of the list engine), 21 of gg_psfp (-73 ps, the FRER body
into the meter), 18 of gg_tx (-27 ps, a FIFO pointer) and 9 of gg_rx (-26 ps,
``rx_tkeep`` into a FIFO). Runs of the wire model change alone had given
+85 ps and +86 ps by the estimate, with 546 and 366 endpoints below zero
before buffering and the worst of them in the meter of gg_psfp and in the
shaper credit, so these figures move by tens of picoseconds, and by hundreds
before buffering, between runs whose RTL differs little. The first of those
runs, with only the moved sums split, still had 16 endpoints of the wire
model below zero (worst -69 ps, ``ev_time_q`` into ``sum_after_all_q``), so
the sum stage was made split adds too.

Of the 61 new macros, gg_frer holds 13, the FRER counter set of gg_csr 32 and
the wider queue descriptors of gg_qm 16. No path missed by so much that
synthesis aimed at a longer period. On release 1.1 the layout estimate meets
the clock with 34 ps to spare, and these are its latest paths:

========  ===============================================  =========================================  ======
Slack     Start                                            End                                        Kind
========  ===============================================  =========================================  ======
+34 ps    ``change_time_q`` of the list engine             ``dividend_q`` of the same, bit 62         flops
          (gg_gcl) of gg_txsel, port 1
+50 ps    the same                                         ``dividend_q`` of the same, bit 63         flops
+260 ps   input ``rx_tkeep``                               ``ring_q`` of gg_rx, port 0                input
+506 ps   ``clear_q`` of the counters of gg_csr            output ``s_axil_wready``                   output
========  ===============================================  =========================================  ======

The latest path is the 64-bit difference of the start of a new list and its
base time, which the list engine of the time-aware gate forms in one cycle
before it divides that by the cycle time. Synthesis built it as one ripple
chain. The wire end of gg_txsel has no endpoint
with negative slack before buffering any more.

In the first run of release 1.1 the layout estimate missed the clock by 93 ps.
The two missing paths (-93 ps and -69 ps, ports 2 and 0) ended in the wire end
of the selector (``wire_end_q`` of gg_txsel), which then added the busy end
reported by gg_tx to the old wire end and subtracted the local time in one
cycle. Synthesis built that 48-bit sum as one ripple chain of 38 full adders.
It also merged the local time copies of the 13 selectors into one register,
which it named after the item time of gg_psfp, so the start bit drove more
than 200 loads before the chain began. The source of gg_txsel in that run was
that of release 1.0, in which this path met the estimate.

Before buffering, these units have endpoints with negative slack on
release 1.1. The worst path of each unit is named by the lines that assign its
first and last register. gg_qm, gg_bm, gg_rx, gg_lkp, gg_csr, gg_tb, gg_frer,
gg_ats and gg_tx have none.

========  =====  =========  ================================================================
Unit      Ends   Worst      Worst path
========  =====  =========  ================================================================
gg_txsel  511    -220 ps    ``change_time_q`` gg_gcl.sv:237 to ``dividend_q``
                            gg_gcl.sv:244
gg_psfp   3      -32 ps     ``job_q`` gg_psfp_gate_place.sv:93 to ``dividend_q``
                            gg_psfp_gate_place.sv:104
========  =====  =========  ================================================================

Of the 511 endpoints of gg_txsel, 259 are in the list engine, 222 in the
credit of the shaper and 24 in the close-time sum of the gate walker. The
worst of the walker (-87 ps) now starts at the read register of the list RAM.
In the first run of release 1.1 these units had negative endpoints: gg_txsel
(532, worst -352 ps from ``first_q`` to ``acc_q`` of the walker), gg_psfp (27,
worst -127 ps from the stage record of gg_frer into the bucket update of the
meter), gg_ats (4, worst -84 ps) and gg_tx (12, worst -27 ps). In release 1.0
these units had negative endpoints: gg_psfp (95, worst -204 ps), gg_txsel
(279, worst -148 ps) and gg_ats (1, worst -1 ps).

The figures before buffering move by up to about 300 ps between runs when
unrelated parts of the netlist change, so a path that is that close to the
limit can appear in one run and be gone in the next. As an example, a run
before the last change to gg_txsel missed the layout estimate by 87 ps on the
48-bit difference of a gate close and the wire end, which synthesis had built
as one ripple chain, and showed gg_qm without a miss where an earlier run had
-422 ps. That difference and the other times left to a close are now split
subtracts (gg_txsel), and the run of release 1.0 above met the estimate.

Paths mended in the RTL
~~~~~~~~~~~~~~~~~~~~~~~

These changes were made for release 1.0. Every change below keeps the decisions
of its unit and the cycles in which they are made. The unit tests of gg_bm,
gg_ats and gg_csr and the top-level tests that use the changed units passed on
the RTL of release 1.0, and ``top_latency`` still measured 38 cycles. Note that
no test makes the meter bypass of gg_psfp matter, so that change is checked by
review only.

In gg_bm the read count path started at the cell index of the op register. That
index also drives the address pins of a data bank and about fifty other
readers, and the net alone cost 1.7 ns before buffering. The count pipeline now
keeps its own copies of the index, loaded only for count ops, so synthesis
cannot merge them back. The two ops ahead are compared with the op one cycle
early, so the free decision in stage 3 starts from single flops. The admission
counters no longer select the count of the granted, freeing or written port
before they compare it. Every port compares its own count with its reserve and
works out how a table write would move its unused reserve, as
max(n, U) − max(r, U) for a reserve changed from r to n, and one-hot selects
pick the results. V + 1 and V − 1 are formed beside V and chosen last.

In gg_rx the byte count of the frame is a carry-select add. Its high part, the
increment of that part and their compares with the maximum length come from
registers, so ``rx_tkeep``, which arrives at 40% of the period, only meets a
three-bit add and two selects. The end-of-frame record also tests whether the
frame has a cell from the cells before this beat and the new cell, not from
their sum.

In gg_qm the minimum tree of the shaped queues compared two pairs of heads and
then the two winners. Each stage now compares all six pairs of its four heads
at once and takes the head that wins all three of its compares. The order of
the heads (valid first, then E, then queue index) is total, so the same head
wins, also when none is valid. Multicast replication keeps the lowest port
still to be served in a register of its own, loaded with the lowest bit of the
next set of remaining ports, so the head write no longer waits for a priority
pick. The admission logic of gg_qm writes the descriptor one cycle after
admission from a register of its own, and keeps the cell threshold less the
cell count of the frame that the next cycle checks, so that neither the copy
sum nor an adder sits in front of ``used_q``.

In gg_psfp the meter compares the meter of a frame with the history and with
the command one stage ahead a cycle early, against the entries that will sit
there when the frame reaches the bucket update. The bucket sums then start from
single flops.

In gg_txsel the guard band multiplies the length by a time per byte rounded
up to 8 fraction bits, the port state that J is formed from is registered, and
the latest start of a committed frame is formed in the cycle after the commit.
These moves of a cycle are written into the transmit specification. The times
left to a gate close are split subtracts whose upper half is formed for both
borrows, which changes no result. The list engine compares the base time of a
change one cycle after the command, off the command bus.

In gg_csr the counter copy decodes the accumulator index of its entry one
stage early, so only the selected accumulator is added in the last stage.

In gg_ats the update stage runs twice, once on the state forwarded from the
frame just ahead and once on the older state (from the RAM or the frame two
ahead), and the forward hit selects the result. Frames of one instance in
adjacent cycles still go through at one per cycle. The multiplier of L and tpb
cuts L into four slices of six bits, and the slices are summed in its second
stage.

After the first synthesis run of release 1.1, two more changes were made in
gg_txsel. The wire end no longer subtracts the local time in the cycle of its
sum. A register loaded in every cycle from the time base holds the gap from
now to the wire end (``wire_gap_q``). In the cycle after a start the new wire
end is then one split add of the busy end and that gap, and the test whether
the old end is still ahead is the sign of the gap. The gap is formed a cycle
early, but the wire end changes only in the cycle after a start, and two
starts are at least a frame apart, so the gap equals the wire end less
``now_q`` in every cycle where it is used. The checker of gg_txsel asserts
both. In the gate walker the close-time sum is formed both with the time to
the cycle end and with the interval read, beside the compare that picks one of
them. The first step of a walk, in which the interval counts as zero, never
writes that sum. Both changes keep every result and the cycle in which it is
made. The unit tests of the transmit path, the top-level tests of the gate and
of the shaper (``top_tas_*`` and ``top_cbs_back_to_back``) and
``top_random_classes`` passed on them.

After release 1.2 the wire model of gg_txsel (gg_txsel_wire) no longer adds
in the cycle that applies an event. That cycle used to form P + T + overhead
for an express frame that cuts P and P + T for one that waits behind it, which
was the latest path of release 1.2. X and P change only when an event is
applied, so P + T is now formed in stage 1, P + T + overhead in stage 2, and
the apply cycle only selects. To free stage 1 for that sum, T is formed in the
cycle that takes the event. Every 48-bit sum and difference of the model is a
split add. Outputs and their cycles are unchanged. We proved this by
sequential equivalence of the old and the new module side by side, every input
free and reset free after the first cycle (SymbiYosys, k-induction with the
moved registers related to the old ones), and a fault planted in a copy of the
new module made the same proof fail. The unit tests of the selector and the
preemption tests ``top_preempt_line_rate``, ``top_preempt_line_rate_afs3``,
``top_preempt_cbs`` and ``top_preempt_latency`` passed on it.

The cut-through logic of gg_rx (the header item, the reception bound with its
multiply and the write frontier) moved into a module of its own, gg_rx_cut,
when gg_rx grew past the split guide. The move changed no behaviour. We
synthesized the new gg_rx and proved the netlist equal to the old RTL and to
the new one with the equivalence step of ``make pnr``, for a network port with
cut-through built (PORT_ID 0, EN_CUT 1), the host port (PORT_ID 12), a pMAC
unit (PORT_ID 1) and the default parameters. A fault planted in a copy of the
old RTL, once in the deadline of the reception bound and once in the error flag
of the frontier, made the proof against the network-port netlist fail. The
network port synthesizes to the same cells, registers and slack estimate as
before, and ``top_smoke`` and ``top_latency`` passed on the new module.

gg_tx and gg_txsel grew past the split guide with cut-through, so each gave two
parts to modules of their own. The cell reader of gg_tx went to gg_tx_read and
its egress timestamp with the PTP parse to gg_tx_stamp. The wire end of
gg_txsel went to gg_txsel_wire_end and the class state that its shaper works on
(hidden heads, waiting and charge) to gg_txsel_credit. The moves changed no
behaviour, and every net that the bound checkers and the testbenches read kept
its name in the parent. We synthesized the new gg_tx and gg_txsel with the
default parameters, and gg_txsel also for a preemption port (PORT_ID 8), and
proved each netlist equal to the new RTL with the equivalence step of ``make
pnr``. Against the old RTL that step ended without an answer, because the moved
registers now sit under their instance names and the checker paired none of
them. So we proved the old and the new RTL equal in Yosys instead (flattened,
the moved names mapped back, ``equiv_simple`` and ``equiv_induct``). For gg_tx
this covers the default parameters, the host port (PORT_ID 12), a preemption
port (PORT_ID 8) and a build without cut-through, and for gg_txsel the default
parameters. A fault planted in a copy of the new cell reader, in the bytes left
after a cell, made both the netlist proof and the RTL proof fail. The unit tests of the transmit path and the selector that
we ran and ``top_smoke`` passed on the new modules.

Paths from inputs to outputs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``port_paths.rpt`` of ``make synth`` on release 1.1 finds no path from an input
port to an output port without a register between them. Every output of gg_top comes from
a flop.

Registers and area by unit
~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth-units``, the second run of ``make synth``, keeps every unit whole,
so it can count cells, area, macros and registers by unit. A unit with one
instance per port (gg_rx, gg_tx, gg_txsel) counts all 13 of them, and the top
level includes the reset synchronizer. Keeping the units whole stops the
merging of equal registers across units, so the totals differ a little from the
flat figures. These are the figures of the run of release 1.2, in which gg_rx and gg_tx
count 17 instances (13 ports and four pMAC units) and gg_txsel 13:

=========  ======  =======  =========  =========
Unit       Macros  Area     Registers  Cells
=========  ======  =======  =========  =========
gg_bm          84  186,772      2,329     35,630
gg_qm         196  107,054     81,353    337,805
gg_txsel       13  102,157    118,057    609,701
gg_tx           0   62,781     99,585    435,624
gg_lkp        188   57,960     10,493     40,603
gg_rx           0   40,282     74,536    267,582
gg_csr        108   37,040      9,990     48,184
gg_psfp        29   32,927     41,357    161,488
gg_tb           0    7,549      7,002     52,336
gg_frer        13    7,401      6,861     26,386
gg_ats         13    5,963      3,646     15,880
top level       0      304          2      2,222
total         644  648,191    455,211  2,033,441
=========  ======  =======  =========  =========

Against release 1.1 the total area grew by 45,733 square micrometers (8%),
nearly all of it in the units that preemption adds or widens: gg_txsel
13,296 (the second channel, the wire model and the release rule on four
ports), gg_tx 14,810 and gg_rx 9,528 (four more instances each), gg_psfp
2,572 (the merge of 17 sources), gg_csr 1,904 (the preemption counter set,
four register file macros) and gg_qm 1,515 (the dequeue sources).

The run after 1.2 gives gg_txsel 614,377 cells, 102,796 square micrometers and
118,586 registers, gg_tx 436,482 cells and 62,820 square micrometers, gg_bm
35,719 cells and 186,809 square micrometers, and in total 2,039,918 cells and
648,872 square micrometers.

These were the figures of the last run of release 1.1:

=========  ======  =======  =========  =========
Unit       Macros  Area     Registers  Cells
=========  ======  =======  =========  =========
gg_bm          84  186,210      2,282     32,129
gg_qm         196  105,539     81,229    327,747
gg_txsel       13   88,861    103,636    524,879
gg_lkp        188   57,971     10,481     40,954
gg_tx           0   47,971     76,157    333,598
gg_csr        104   35,136      8,903     42,802
gg_rx           0   30,754     56,848    204,152
gg_psfp        29   30,355     36,653    144,123
gg_frer        13    7,388      6,858     26,309
gg_tb           0    6,089      6,194     41,267
gg_ats         13    5,964      3,641     16,023
top level       0      220          2      1,481
total         640  602,458    392,884  1,735,464
=========  ======  =======  =========  =========

Against release 1.0 the total area grew by 30,836 square micrometers (5%).
gg_frer takes 7,388 of them, gg_csr 9,907 for the FRER counter set and the
tables, gg_qm 5,019 for the replication fields of its descriptors, and gg_tx
4,814 for the R-TAG edit. Against the first run of release 1.1, gg_txsel grew
by 1,687 square micrometers and 1,794 registers with the guard band change and
the wire gap, and no other unit moved by more than 120. At full size gg_frer keeps its stream entries,
recovery configuration and recovery state in 13 register files, and the next
sequence numbers of its 256 generation functions in 4,096 flops.

The largest flop arrays are these (``units.txt`` lists 15, with the arrays of
per-port units summed over the 13 ports):

==================================================  ========
Array                                               Bits
==================================================  ========
gg_tx word FIFO (``u_word_fifo.mem_q``)               53,248
gg_qm queue heads (``u_queues.head_q``)               43,966
gg_rx input ring (``ring_q``)                         26,624
gg_rx end-of-frame queue (``u_eofq.mem_q``)           13,748
gg_txsel shaper entries (``u_cbs.entry_q``)           13,416
gg_qm queue tails (``u_queues.tail_q``)                6,916
gg_txsel heads (``head_q``)                            5,200
==================================================  ========

The word FIFO of gg_tx is a flop FIFO of 16 words of 256 bits in each port,
and the queue heads of gg_qm are flops because every head of every port is
offered to transmission selection in every cycle.

Reduced top
~~~~~~~~~~~

The release 1.2 column comes from the run of ``make -j2 pnr JOBS=2`` above,
with EN_PREEMPT=0 in the reduced build. The release 1.1 column was measured
with ``make pnr-part-top JOBS=4``, which synthesizes the reduced top (its part
pnr-synth) before the gate-level runs. The release 1.0 column comes from a run
of ``make -j3 pnr JOBS=2`` and predates gg_frer and the parameter EN_FRER.

===========================================  ===========  ===========  ===========
Figure, reduced top                          Release 1.2  Release 1.1  Release 1.0
===========================================  ===========  ===========  ===========
cells                                        465,233      462,995      435,735
registers                                    120,003      119,998      113,464
fakeram7_256x256 macros                      16           16           16
fakeregfile_128x64 macros                    286          286          266
area                                         194,992      194,840      184,875
setup slack by the layout estimate (WC)      +65 ps       +59 ps       +71 ps
===========================================  ===========  ===========  ===========

Before buffering, 11,635 endpoints of the release 1.1 run miss. Of these,
11,345 are bits of the queue heads of gg_qm (``head_q``) on paths from one bit
of ``wait_q`` in gg_qm_queues, the worst by 1,483 ps. An unbuffered inverter
with 41 loads takes 1.4 ns of that path, which is the case the layout estimate
buffers, and the estimate meets the clock. The layout of gg_qm at the same
sizes meets setup with 229 ps to spare (see below).

Layout of the units
~~~~~~~~~~~~~~~~~~~

On release 1.3, ``make -j3 pnr JOBS=2`` laid out every unit again from the
current RTL on 2026-12-22, with gg_rx as the receive unit of a network port
with cut-through (PORT_ID=1, EN_CUT=1) and every other unit as below. Every
unit passed: no DRC violation, setup and hold met at both corners, and the
routed netlist proved equivalent to its RTL.

========  =======  ======  ======  =========  =======  =========  =======  ===  ======
Unit      Cells    Macros  Area    WC setup   WC hold  BC setup   BC hold  DRC  Layout
========  =======  ======  ======  =========  =======  =========  =======  ===  ======
gg_qm     160,767  51      36,502  +279 ps    +15 ps   +1,065 ps  +9 ps    0    826 s
gg_psfp   159,223  11      25,494  +79 ps     +10 ps   +972 ps    +8 ps    0    279 s
gg_lkp    96,952   188     62,348  +743 ps    +32 ps   +1,298 ps  +8 ps    0    510 s
gg_txsel  77,420   1       11,280  +165 ps    +18 ps   +1,027 ps  +11 ps   0    415 s
gg_bm     37,492   21      49,399  +71 ps     +24 ps   +327 ps    +11 ps   0    219 s
gg_ats    51,153   2       7,498   +516 ps    +24 ps   +1,305 ps  +10 ps   0    63 s
gg_csr    101,751  36      23,170  +414 ps    +17 ps   +485 ps    +8 ps    0    127 s
gg_frer   49,888   3       7,550   +211 ps    +13 ps   +1,039 ps  +11 ps   0    61 s
gg_tb     25,811   0       3,618   +185 ps    +10 ps   +1,012 ps  +8 ps    0    47 s
gg_tx     33,352   0       4,465   +86 ps     +15 ps   +441 ps    +11 ps   0    49 s
gg_rx     21,839   0       3,007   +92 ps     +21 ps   +332 ps    +11 ps   0    23 s
========  =======  ======  ======  =========  =======  =========  =======  ===  ======

The reduced top of that run (464,206 cells, layout estimate +20 ps) passed the
gate-level top_smoke (1,951 checks) and the reset from X (6,008 cycles) when
the two gate-level runs were repeated on the same netlist, after the gate-level
testbench got the EN_CUT parameter that it lacked in the first run.

The table below is of release 1.2.

Each row of the first table was measured on release 1.2 by the parts of
``make -j2 pnr JOBS=2`` (``make pnr-unit`` of each unit, two at a time with
two threads each), gg_txsel again alone after its last change. The selector is
that of a preemption port (PMAC=1, with the shaper and the time-aware gate),
gg_rx is a pMAC receive unit, and gg_bm, gg_qm, gg_tb, gg_psfp and gg_csr have
one preemption port among four ports, so five sources.

========  =======  ======  ======  =========  =======  =========  =======  ===  ======  ===========
Unit      Cells    Macros  Area    WC setup   WC hold  BC setup   BC hold  DRC  Layout  Equivalence
========  =======  ======  ======  =========  =======  =========  =======  ===  ======  ===========
gg_qm     146,078  49      34,259  +211 ps    +14 ps   +1,011 ps  +8 ps    0    530 s   proved
gg_psfp   157,326  11      25,156  +92 ps     +15 ps   +981 ps    +7 ps    0    382 s   proved
gg_lkp    97,770   188     62,522  +779 ps    +27 ps   +1,325 ps  +8 ps    0    418 s   proved
gg_txsel  75,390   1       11,078  +213 ps    +16 ps   +1,037 ps  +10 ps   0    223 s   proved
gg_bm     36,347   21      49,307  +168 ps    +17 ps   +367 ps    +11 ps   0    225 s   proved
gg_ats    50,759   2       7,469   +459 ps    +11 ps   +1,304 ps  +8 ps    0    97 s    proved
gg_csr    60,147   36      17,341  +434 ps    +16 ps   +501 ps    +9 ps    0    132 s   proved
gg_frer   49,926   3       7,520   +187 ps    +16 ps   +1,034 ps  +10 ps   0    97 s    proved
gg_tb     25,811   0       3,618   +185 ps    +10 ps   +1,012 ps  +8 ps    0    105 s   proved
gg_tx     29,252   0       3,937   +174 ps    +20 ps   +409 ps    +11 ps   0    99 s    proved
gg_rx     19,636   0       2,698   +417 ps    +29 ps   +488 ps    +14 ps   0    70 s    proved
========  =======  ======  ======  =========  =======  =========  =======  ===  ======  ===========

Every unit of release 1.2 passes every check. The first layout of the
preemption selector in that run, before its last change, had 76,074 cells and
+199 ps of setup slack at WC.

After 1.2, ``make pnr-unit UNIT=<name> JOBS=2`` laid out the three changed
units again, and each passes every check with its routed netlist proved equal
to its RTL:

=========  ======  ======  =========  ========  =======  ========  =======  ===  ========
Unit       Cells   Macros  Area um2   WC setup  WC hold  BC setup  BC hold  DRC  Layout
=========  ======  ======  =========  ========  =======  ========  =======  ===  ========
gg_txsel   76,991  1       11,208     +124 ps   +12 ps   +1016 ps  +10 ps   0    127 s
gg_bm      37,673  21      49,382     +116 ps   +18 ps   +347 ps   +10 ps   0    201 s
gg_tx      29,786  0       3,977      +221 ps   +22 ps   +471 ps   +12 ps   0    82 s
=========  ======  ======  =========  ========  =======  ========  =======  ===  ========

``make pnr-part-top`` synthesized the reduced top of the same RTL again
(466,761 cells, +140 ps by the layout estimate), and its gate-level top_smoke
(1,949 checks, 0 errors) and reset from X (6,008 cycles) passed.

A layout of gg_txsel with the staged wire sums alone had +159.5 ps of setup
slack at WC, with its latest path from the input ``qm_txsel_head`` into
``elig_ok_q`` of the judge.

The second table gives the layouts of release 1.1, each measured by
``make pnr-unit UNIT=<name> JOBS=2``, one unit at a time. Cells are the standard cells of the final layout without
fill, area is that of all instances in square micrometers, slacks are from the
extracted parasitics of the routed layout, DRC is the count of the router's
final report, and the layout time is the flow's own sum over its steps.
gg_txsel has the shaper and the time-aware gate, gg_psfp the stream gates, and
gg_frer has 64 stream entries and 32 recovery and generation functions. The
gg_txsel row is the layout of the final RTL of release 1.1, and the other rows
were laid out before the wire end of gg_txsel was mended.

========  =======  ======  ======  =========  =======  =========  =======  ===  ======  ===========
Unit      Cells    Macros  Area    WC setup   WC hold  BC setup   BC hold  DRC  Layout  Equivalence
========  =======  ======  ======  =========  =======  =========  =======  ===  ======  ===========
gg_qm     145,099  49      34,155  +229 ps    +11 ps   +1,016 ps  +8 ps    0    764 s   proved
gg_psfp   149,641  11      24,146  +154 ps    +6 ps    +1,004 ps  +6 ps    0    530 s   proved
gg_lkp    98,025   188     62,429  +794 ps    +33 ps   +1,315 ps  +9 ps    0    537 s   proved
gg_txsel  49,616   1       7,445   +166 ps    +15 ps   +1,015 ps  +11 ps   0    406 s   proved
gg_bm     38,067   21      49,424  +143 ps    +27 ps   +358 ps    +11 ps   0    242 s   proved
gg_ats    50,979   2       7,511   +475 ps    +17 ps   +1,298 ps  +9 ps    0    143 s   proved
gg_csr    43,255   36      14,659  +371 ps    +16 ps   +504 ps    +10 ps   0    164 s   proved
gg_frer   49,201   3       7,491   +197 ps    +17 ps   +1,033 ps  +11 ps   0    165 s   proved
gg_tb     23,785   0       3,281   +211 ps    +14 ps   +1,032 ps  +9 ps    0    107 s   proved
gg_tx     29,252   0       3,937   +174 ps    +20 ps   +409 ps    +11 ps   0    132 s   proved
gg_rx     19,413   0       2,656   +406 ps    +21 ps   +489 ps    +11 ps   0    65 s    proved
========  =======  ======  ======  =========  =======  =========  =======  ===  ======  ===========

Every unit passes every check: every net is routed, the router reports no DRC
violation, setup and hold slack are not negative at WC and BC, and the routed
netlist is proved equal to its RTL, with unknown values of the reference taken
as free, never as don't-care. On release 1.0 one run of ``make -j3 pnr JOBS=2``
laid out every unit and took 18 minutes with the reduced top's synthesis and
gate-level runs. In that run gg_qm met hold at WC with only 0.6 ps to spare,
where its layout of release 1.1 has 11 ps. Before its guard band change,
gg_txsel gave the same layout figures on both releases. With the guard band
change and before the wire end was mended, its layout had 49,101 cells and
+242 ps of setup slack at WC. In the layout of the final RTL the latest path
at WC runs from the input ``qm_txsel_head`` (the length of a head) through the
guard band product into ``duration_q`` of class 7, with the input arriving at
40% of the period as the unit's budget allows.

In gg_frer the latest path at WC starts at the input ``psfp_frer_stage``, which
the unit's budget lets arrive at 40% of the period. The item kind selects the
reference time, which is compared with the time of the last millisecond tick,
and the millisecond count that results feeds the latent deadlines and the timer
limit of the update terms (``terms_s3`` of gg_frer_recov). In gg_top this input
comes from a register of gg_psfp, so the path has most of a cycle there. The
unit's own synthesis put it at -162 ps before buffering, and the full-size run
has no negative endpoint in gg_frer.

gg_psfp has the mirror case. Its latest path at WC runs from the input
``frer_psfp_stage`` (the meter id) into the bucket update of the meter
(``s3_eir_part_q``) and was at -371 ps before buffering, while in gg_top that
input comes from a register of gg_frer. gg_psfp also has the smallest hold
margin of the layouts of release 1.1, 6 ps at both corners.

The first layout of gg_tx on release 1.1 routed clean and met timing, but its
equivalence proof ended inconclusive after 19 minutes. The checker could not
pair the registers behind two reads past the end of an array, where the
reference has an unknown value: the bytes of the PTP fields taken from
``m_tdata`` in gg_tx and the unit list of gg_tx_vlan. Both reads are now
indexed within range, and the layout in the table was proved in half a minute.

The first layout of gg_lkp with packed register files missed setup by
1,635 ps at WC, on the write mask of the VLAN table. The wrapper decoded the
mask from the slot bit alone, so one net per slot reached 512 mask pins over 16
macros, and the repair step could not meet the slew limit on it. The mask is
now decoded by tile row and slot together (see "RAM macros"), and each mask net
reaches one macro.

Before ``syn/macro_place.tcl``, every unit with macros failed in detailed
routing, and the violations sat on M4 along macro pin edges, as described under
"Macro pins and the routing grid". The counts were 376 for gg_ats, 415 for
gg_bm, 671 for gg_psfp, 1,155 for gg_csr (run stopped after 12 router
iterations), 4,938 for gg_qm (stopped after six) and 25,386 for gg_lkp, which
also had unrouted nets. We tried the halo and the router's via-in-pin limits on
gg_ats before finding the cause. These runs were the flow of
``make pnr-layout UNIT=gg_ats`` on the netlist of the first run, with
``MACRO_PLACE_HALO`` and, where the table says so, ``VIA_IN_PIN_MIN_LAYER`` and
``VIA_IN_PIN_MAX_LAYER`` set to M4 on the command line:

==========  ===========  ===========  ==================
Halo        Via in pin   Macro shift  DRC
==========  ===========  ===========  ==================
2 um        no           no           376
2 um        M4           no           376
6 um        no           no           0
6 um        M4           no           0
10 um       no           no           193
10 um       M4           no           193
2 um        no           yes          0
10 um       no           yes          0 (routing only)
==========  ===========  ===========  ==================

A wider halo moves the macros, and with 6 um both macros landed by chance where
the M5 track sits 1 nm inside the pins, which is the place that
``syn/macro_place.tcl`` now chooses on purpose. With 10 um one macro again had a
track that lets a via poke out of its pins, and 193 violations were left at its
edge. The via-in-pin limits changed no count.

Gate-level runs
~~~~~~~~~~~~~~~

Both runs were measured with the targets in the table on the netlist of the
reduced top of release 1.2 from the run of ``make -j2 pnr JOBS=2``, after the
stand-in of gg_top gained the preemption parameters and ports. The reset run
now also requires the pMAC receive tready, the pMAC transmit tvalid and the
hold request of every port to be known. Release 1.1 and release 1.0 gave the
same 1,949 and 1,929 checks with 0 errors, and the same 6,008 cycles.

=============================================  ==========================  ==============================
Run                                            Target                      Result, release 1.2
=============================================  ==========================  ==============================
``top_smoke``, 4 ports, 20 frames, 28 copies   ``make pnr-gate-test``      passed, 1,949 checks, 0 errors
reset from unknown state, 6,008 cycles         ``make pnr-gate-reset``     passed, every control output
                                                                           known
=============================================  ==========================  ==============================

The gate-level test took 47 s and the reset run 35 s, compilation included,
each run alone. Inside ``make pnr-part-top`` the reset run passed, but the
testbench of the gate-level test did not compile. Some tests and the gate
probes of ``tb_top`` reach into gg_bm, gg_csr and gg_txsel by hierarchical
name, and the stand-in has no such hierarchy. Those references now sit behind
``GG_GATE_LEVEL`` (see above), and the run in the table was made after that
change.

Note that ``top_smoke`` sends no shaped frame, so the eligibility arithmetic of
gg_ats is not exercised at gate level.

Known issues
------------

* Before buffering, 514 endpoints of ``make synth`` miss on release 1.1, the
  worst by 220 ps in the list engine of gg_txsel's time-aware gate and by
  32 ps in gg_psfp (see Synthesis). The layout estimate meets the clock by
  34 ps. Only a layout of the full-size design can settle these figures, and
  none has been run.
* The reduced build of release 1.1 has 462,995 cells, far above the 40,000 that
  one layout run should take, so no layout of the whole top exists. Even alone,
  gg_qm, gg_psfp, gg_lkp, gg_ats, gg_frer, gg_csr and gg_txsel (with its
  shaper and gate) are above 40,000 cells at the smallest parameters.
* The register files are packed, but they still take 26% of the full-size
  area (158,508 of 599,164 square micrometers in the first synthesis of
  release 1.1, which had the same 576 macros as the last). Most of the
  remaining macros hold wide words that fill their rows already (counters,
  FDB rows, link words and descriptors).
* Units are laid out against the same 40% port budgets as the top. A grant that
  answers a request in the same cycle gets 20% of the period at unit level,
  where the top gives it most of a cycle.
* The full-size synthesis of release 1.1 ran before the guard band change of
  gg_txsel and was not repeated after it.
* In the gate-level runs, bits of ``ats_qm_item`` that synthesis folded to a
  constant read as zero for the shaper monitor. A bit that is really constant
  one would make the monitor fail, not pass.
* gg_psfp meets hold with 6 ps to spare at WC and BC in its layout of
  release 1.1, the smallest hold margin of that release.
