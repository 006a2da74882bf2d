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
data input drive                  ``BUFx4_ASAP7_75t_R``
output load                       4 fF
``rst_n``                         false path
================================  ============================================

There is one timing exception. The reset input is asynchronous and reaches the
registers only through the reset synchronizer, so no timed path starts at it.
Hold keeps a smaller margin than setup because clock jitter does not apply to a
check on a single edge.

Every data input is driven by a BUFx4 buffer, a mid-strength driver such as
the neighbouring unit would have, and every output carries a load of 4 fF,
which stands for a few cell inputs of about 0.6 fF and some 10 um of wire at
about 0.17 fF/um. The inputs then see real transitions, and the repair step
sizes the port drivers. The reset and clock inputs get no driving cell.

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
EN_PREEMPT     0
EN_CUT         0
=============  ======

This build is more than ten times the 40,000 cells that one layout run should
take (see "Reduced top" under Results). The lookup tables keep their full size
in every build. A quarter of the cells are flops, and many of the rest are the
hold multiplexers in front of them, because ASAP7 has no flip-flop with an
enable. We therefore synthesize the whole reduced top for the gate-level runs
and lay out each unit alone, from the same ``syn/config.mk`` and ``syn/constraints.sdc``. A unit's
ports then carry the same 40% budgets as the top, which is stricter than the
top itself for a grant that answers a request in the same cycle.

Each unit is laid out with its optional features on, at the reduced sizes. The
reduced top leaves the credit-based shaper, the time-aware gate, the stream
gates, FRER, preemption and cut-through out, and a layout of that build alone
would never place them. So gg_txsel is laid out with ``EN_CBS=1 EN_TAS=1`` as
the selector of a preemption port (``PMAC=1``), gg_psfp with ``EN_SGATE=1`` and
gg_frer with ``EN_FRER=1``. gg_bm, gg_tb, gg_qm, gg_psfp and gg_csr have port 1
as the one preemption port among four (``PMAC_PORTS=2``), so they serve five
sources. Parameters not in the table keep their defaults, so cut-through is
built in every unit that has it, and gg_rx and gg_tx are the units of a network
port with cut-through. The table follows the ``unit_params_*`` lines of the
Makefile.

==========  ==========================================================
Unit        Parameters
==========  ==========================================================
gg_rx       PORT_ID=1
gg_tx       PORT_ID=0
gg_txsel    PORT_ID=1, EN_CBS=1, EN_TAS=1, PMAC=1, PMAC_SRC=4, NUM_SRC=5
gg_bm       NUM_PORTS=4, NUM_SRC=5, PMAC_PORTS=2, NUM_CELLS=1024
gg_tb       NUM_PORTS=4, NUM_SRC=5, PMAC_PORTS=2
gg_csr      NUM_PORTS=4, NUM_INST=64, NUM_CELLS=1024, PMAC_PORTS=2
gg_ats      NUM_PORTS=4, NUM_INST=64
gg_lkp      NUM_PORTS=4, NUM_INST=64
gg_psfp     NUM_PORTS=4, NUM_SRC=5, PMAC_PORTS=2, NUM_INST=64, EN_SGATE=1
gg_frer     NUM_INST=64, EN_FRER=1
gg_qm       NUM_PORTS=4, NUM_SRC=5, PMAC_PORTS=2, NUM_CELLS=1024
==========  ==========================================================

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
  ``tx_tvalid``, ``pmac_rx_tready``, ``pmac_tx_tvalid``, ``mm_hold_req``, the
  AXI4-Lite valids and readies, ``irq``) must be known from the first edge in
  reset to the end.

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
via from an M3 track. The violations therefore gather at the macro edges that
have an M5 or M3 track on which such a via would stick out of its pin by 1 to
16 nm, and an edge without such a track has next to none. An edge with one can
still route clean where the router has no need to drop a via onto a pin.

The macro placer puts macros on any x, so whether an edge fails would be a
matter of chance. ``syn/macro_place.tcl`` therefore shifts every macro that has
its signal pins on a side edge by the smallest amount (less than 0.15 um) that
puts an M5 track 1 nm inside the inner edge of its pins. This also fixes the M3
tracks, because the two pitches repeat every 144 nm, and the place is chosen so
that a via from either layer sticks out by 22 nm or more. Such a via comes
within 2 nm of the rails and is never chosen, and the router enters every pin
in plane from outside. The script takes the pitches and offsets from the track grid of the
design, so the same script serves every unit. The halo stays at 2 um, because
a wider halo only moves the macros, and where the tracks then fall on their
pin edges is again a matter of chance. The router's via-in-pin limits do not
change the violations.

Results
-------

The figures below come from one run of ``make synth`` and one of
``make -j3 pnr JOBS=2`` on release 1.3 with the fixes of its code review (the
PTP stamp of the transmit unit, the depth of the order FIFO in the merge of the
policing unit, and the port drive and load given under "Constraints") and with
the transmit unit's wordless close of an open cut-through copy. Each
table names the make target that measured its rows. Areas are in square
micrometers and include the macros. Times are wall-clock times on an
eight-core machine shared with other jobs, so they only show the order of
magnitude.

Synthesis
~~~~~~~~~

``make synth`` gives these figures for the full-size default build, which has
frame preemption on ports 8 to 11. The two setup figures are read as explained
under "Full-size synthesis". The last row counts the paths of
``port_paths.rpt``, which run from an input port to an output port without a
register between them.

==========================================  ==============  ===========
Figure                                      Target          Release 1.3
==========================================  ==============  ===========
cells                                       ``make synth``  2,140,375
registers                                   ``make synth``  470,508
fakeram7_256x256 macros                     ``make synth``  64
fakeregfile_128x64 macros                   ``make synth``  592
area                                        ``make synth``  671,628
setup slack by the layout estimate (WC)     ``make synth``  +19.4 ps
setup slack before buffering (WC)           ``make synth``  -512.0 ps
endpoints below zero before buffering       ``make synth``  1,098
paths from an input port to an output port  ``make synth``  none
synthesis CPU time, flat run                ``make synth``  381.0 s
==========================================  ==============  ===========

The whole of ``make synth``, both runs with two threads each, took 11 min 19 s.
The layout estimate meets the clock with 19.4 ps to spare. Its latest path
runs from the local time of gg_tb (``now_acc_q``) into the estimated frame end
of gg_tx of port 9 (``busy_end_q``), which is the local time plus the frame
time, one chain of full adders. No path missed by so much that synthesis aimed
at a longer period.

The worst path before buffering ends at the entry free list of gg_qm. The
entry that a waiting dequeue of the selector of port 2 (``wait_q`` of
gg_qm_queues) frees is written into every slot of every macro of the packed
list, so each of its bits reaches 64 macro pins through one cell, and that
unbuffered net alone costs 2,237 ps. Layout buffers such a net.

The other long paths follow from what the logic computes. The release walk
of the time-aware gate (gg_txsel_walk in gg_txsel) adds the interval that it
reads from the gate list RAM to the open time summed so far (``open_time_q``)
in the cycle of the read, so its path starts at the clock of the macro. Most
endpoints of gg_txsel are the credits of the credit-based shaper
(``credit_q``), and the list engine (gg_gcl) still forms the 64-bit difference
of the earliest start of a new list and its base time (``pend_from_q`` less
``change_time_q``, into ``dividend_q``) as one ripple chain before it divides
it by the cycle time. The meter of gg_psfp takes the time since a meter's last
update from the item that the FRER stage ahead of it holds (``body_s5`` of
gg_frer) and forms the partial products of the refill from it in the same
cycle. In gg_tx a cut-through copy gets its start deadline (``deadline_q`` of
gg_tx_cut), the local time plus a wait from a table, in the cycle in which it
is set up, which the count of the edit FIFO decides. The estimated end of a
frame in gg_tx (``busy_end_q``) is loaded when the first beat is accepted,
which ``tx_tready`` decides at 40% of the period, with the local time plus the
frame time, one 48-bit carry chain. In gg_rx the byte count of a frame's last
beat depends on ``rx_tkeep``, which also arrives at 40% of the period, and
reaches the length of the write frontier (``frontier_q`` of gg_rx_cut) in the
same cycle. A register stage there would show the end of every frame at the
frontier one cycle later.

``timing_by_unit.txt`` counts the endpoints below zero before buffering in each
unit and names the worst path of each unit by the lines that assign its first
and last register. A path from a port starts at the port, and the macros have
no such line:

========  =========  =========  ==============================================
Unit      Endpoints  Worst      Worst path
========  =========  =========  ==============================================
gg_qm     128        -512.0 ps  ``wait_q`` gg_qm_queues.sv:190 to the write
                                data of the free list macros
gg_psfp   27         -131.5 ps  ``body_s5`` gg_frer.sv:569 to
                                ``s3_cir_part_q`` gg_psfp_meter.sv:273
gg_lkp    none
gg_txsel  401        -165.1 ps  the gate list macros to ``open_time_q``
                                gg_txsel_walk.sv:318
gg_bm     none
gg_ats    none
gg_csr    none
gg_frer   none
gg_tb     none
gg_tx     254        -196.5 ps  ``count_q`` gg_fifo.sv:32 of the edit FIFO to
                                ``deadline_q`` gg_tx_cut.sv:136
gg_rx     288        -308.3 ps  input ``rx_tkeep`` to ``frontier_q``
                                gg_rx_cut.sv:268
========  =========  =========  ==============================================

The figures before buffering move by a few hundred picoseconds between runs
whose RTL differs little, and those of the layout estimate by tens of
picoseconds. A path that close to the limit can therefore show in one run and
be gone in the next.

Paths mended in the RTL
~~~~~~~~~~~~~~~~~~~~~~~

The structures below keep long paths inside the cycle. Each keeps the decisions
of its unit and the cycle in which they are made, except where the transmit
specification says otherwise.

* In gg_bm the read count pipeline keeps its own copies of the cell index,
  loaded only for count ops, because the index in the op register also drives
  the address pins of a data bank and about fifty other readers. The two ops ahead
  are compared with the op one cycle early, so the free decision in stage 3
  starts from single flops.
* In the admission of gg_bm every port compares its own count with its reserve
  and works out how a table write would move its unused reserve, as
  max(n, U) − max(r, U) for a reserve changed from r to n. One-hot selects then
  pick the results of the granted, freeing or written port.
* In gg_rx the byte count of a frame is a carry-select add. Its high part, the
  increment of that part and their compares with the maximum length come from
  registers, so ``rx_tkeep`` only meets a three-bit add and two selects.
* In gg_qm each stage of the minimum tree of the shaped queues compares all six
  pairs of its four heads at once and takes the head that wins all three of its
  compares. Multicast replication keeps the lowest port still to be served in a
  register of its own. The descriptor is written one cycle after admission, and
  the cell threshold is kept less the cell count of the frame that the next
  cycle checks, so no adder sits in front of ``used_q``.
* In gg_psfp the meter compares the meter of a frame with the history and the
  command one stage ahead a cycle early, against the entries that will sit
  there at the bucket update, so the bucket sums start from single flops.
* In gg_txsel the guard band multiplies the length by a time per byte rounded up
  to 8 fraction bits, the port state that J is formed from is registered, and
  the latest start of a committed frame is formed in the cycle after the
  commit. These moves of a cycle are written into the transmit specification.
  The list engine compares the base time of a change one cycle after the
  command, off the command bus.
* In gg_txsel the times left to a gate close and the 48-bit sums and
  differences of the wire end and the wire model are split adds whose upper
  half is formed for both carries. The wire end keeps the gap from now to the
  wire end in a register loaded every cycle (``wire_gap_q``), so the new end is
  one split add of the busy end and that gap. The register lags the wire end
  only when the port goes idle in the cycle before a start, and then neither
  gap is added, so the checker of gg_txsel asserts that both give the same end.
* The gate walker of gg_txsel forms its close-time sum both with the time to
  the cycle end and with the interval read, beside the compare that picks one.
* The wire model of gg_txsel (gg_txsel_wire) forms T in the cycle that takes
  the event, P + T in stage 1 and P + T + overhead in stage 2, so the cycle
  that applies the event only selects.
* In gg_csr the counter copy decodes the accumulator index of its entry one
  stage early, so only the selected accumulator is added in the last stage.
* In gg_ats the update stage runs twice, once on the state forwarded from the
  frame just ahead and once on the older state, and the forward hit selects the
  result. The multiplier of L and tpb cuts its multiplicand into four slices and
  sums their products in its second stage.

Area by unit
~~~~~~~~~~~~

``make synth-units``, the second run of ``make synth``, keeps every unit whole
and counts its cells, area, macros and registers. A unit with one instance per
port counts all of them, so gg_rx and gg_tx count 17 instances (13 ports and
the pMAC units of ports 8 to 11) and gg_txsel 13. The top level includes the
reset synchronizer. Keeping the units whole stops the merging of equal
registers across units, so the totals differ a little from the flat figures.

=========  ======  =======  =========  =========
Unit       Macros  Area     Registers  Cells
=========  ======  =======  =========  =========
gg_qm      204     114,386  84,393     379,242
gg_psfp    29      33,647   42,509     165,283
gg_lkp     188     57,973   10,517     40,706
gg_txsel   13      103,678  119,027    622,321
gg_bm      84      186,840  2,362      36,316
gg_ats     13      5,959    3,656      15,901
gg_csr     112     41,790   14,774     71,367
gg_frer    13      7,432    6,945      26,555
gg_tb      0       7,432    7,002      51,924
gg_tx      0       70,793   105,756    488,134
gg_rx      0       44,062   78,489     291,760
top level  0       353      2          2,406
total      656     674,346  475,432    2,191,915
=========  ======  =======  =========  =========

At full size gg_frer keeps its stream entries, recovery configuration and
recovery state in register files, and the next sequence numbers of its 256
generation functions in 4,096 flops.

The largest flop arrays are these (``units.txt`` lists 15). An array of a
per-port unit is summed over the instances of the 13 network ports, and over
the four pMAC units apart from them:

====================================================================  ======
Array                                                                 Bits
====================================================================  ======
gg_tx word FIFO, network ports (``u_word_fifo.g_ring.mem_q``)         53,248
gg_qm queue heads (``u_queues.head_q``)                               45,448
gg_rx input ring, network ports (``ring_q``)                          26,624
gg_tx word FIFO, pMAC units (``u_word_fifo.g_ring.mem_q``)            16,384
gg_rx end-of-frame queue, network ports (``u_eofq.g_ring.mem_q``)     14,208
gg_txsel shaper entries (``u_credit.g_cbs.u_cbs.entry_q``)            13,416
gg_rx input ring, pMAC units (``ring_q``)                             8,192
gg_qm queue tails (``u_queues.tail_q``)                               6,916
gg_tx frame size records (``u_size.size_q``)                          5,200
gg_txsel heads (``u_judge.head_q``)                                   5,200
====================================================================  ======

The word FIFO of gg_tx holds 16 words of 256 bits in every instance, and the
queue heads of gg_qm are flops because every head of every port is offered to
transmission selection in every cycle.

Reduced top
~~~~~~~~~~~

``make pnr-part-top`` synthesizes the reduced top (its part pnr-synth) before
the gate-level runs.

=======================================  =====================  ===========
Figure, reduced top                      Target                 Release 1.3
=======================================  =====================  ===========
cells                                    ``make pnr-part-top``  464,333
registers                                ``make pnr-part-top``  120,275
fakeram7_256x256 macros                  ``make pnr-part-top``  16
fakeregfile_128x64 macros                ``make pnr-part-top``  286
area                                     ``make pnr-part-top``  195,179
setup slack by the layout estimate (WC)  ``make pnr-part-top``  +8.4 ps
=======================================  =====================  ===========

Layout of the units
~~~~~~~~~~~~~~~~~~~

Every unit is built with its parameters from "Reduced build for layout" and
taken through the steps listed there by its part of ``make -j3 pnr JOBS=2``,
which runs ``make pnr-unit UNIT=<name>``. Cells are the standard cells of the
final layout without fill, and area is that of all instances. The slacks come
from the extracted parasitics of the routed layout, DRC is the count of the
router's final report, and the layout time is the flow's own sum over its
steps. The run passed as a whole and took 14 min 36 s.

========  =======  ======  ======  =========  ========  ===========  ========  ===  ===========  ===========
Unit      Cells    Macros  Area    WC setup   WC hold   BC setup     BC hold   DRC  Layout time  Equivalence
========  =======  ======  ======  =========  ========  ===========  ========  ===  ===========  ===========
gg_qm     160,624  51      36,423  +249.3 ps  +36.7 ps  +1,029.4 ps  +8.7 ps   0    378 s        proved
gg_psfp   156,184  11      25,148  +118.3 ps  +21.1 ps  +983.4 ps    +8.8 ps   0    215 s        proved
gg_lkp    101,523  188     62,512  +893.7 ps  +12.3 ps  +1,372.8 ps  +8.3 ps   0    189 s        proved
gg_txsel  77,913   1       11,296  +114.2 ps  +29.6 ps  +1,016.6 ps  +10.6 ps  0    218 s        proved
gg_bm     40,852   21      49,397  +103.7 ps  +23.4 ps  +343.4 ps    +11.3 ps  0    169 s        proved
gg_ats    50,883   2       7,451   +521.4 ps  +15.5 ps  +1,302.5 ps  +9.2 ps   0    51 s         proved
gg_csr    98,463   36      22,986  +413.3 ps  +12.9 ps  +489.8 ps    +9.5 ps   0    111 s        proved
gg_frer   49,802   3       7,564   +187.2 ps  +21.0 ps  +1,028.5 ps  +10.5 ps  0    46 s         proved
gg_tb     26,272   0       3,632   +547.8 ps  +18.9 ps  +1,202.6 ps  +10.8 ps  0    38 s         proved
gg_tx     33,201   0       4,459   +108.0 ps  +19.4 ps  +470.1 ps    +11.9 ps  0    44 s         proved
gg_rx     21,616   0       2,991   +67.5 ps   +25.5 ps  +321.8 ps    +12.9 ps  0    30 s         proved
========  =======  ======  ======  =========  ========  ===========  ========  ===  ===========  ===========

The equivalence checker takes an unknown value of the reference as free, never
as don't-care, so it cannot pair the registers behind a read past the end of an
array. The reads of gg_tx are indexed within range for this reason: the bytes
of the PTP fields that gg_tx_stamp takes from the beat, and the unit list of
gg_tx_vlan, which is sized so that every index the second push can form lies
in it.

Gate-level runs
~~~~~~~~~~~~~~~

Both runs simulate the netlist of the reduced top, and ``make pnr-part-top``
runs them after its synthesis.

============================================  =======================  ==================================
Run                                           Target                   Result
============================================  =======================  ==================================
``top_smoke``, 4 ports, 20 frames, 28 copies  ``make pnr-gate-test``   passed, 1,952 checks, 0 errors
reset from unknown state, 6,008 cycles        ``make pnr-gate-reset``  passed, every control output known
============================================  =======================  ==================================

The testbench's probes and the tests that reach into gg_bm, gg_csr or gg_txsel
by hierarchical name sit behind ``GG_GATE_LEVEL``, because the stand-in of
gg_top has no such hierarchy. The shaper monitor reads the kept bits of
``ats_qm_item``. Note that ``top_smoke`` sends no shaped frame, so the
eligibility arithmetic of gg_ats is not exercised at gate level.

Known issues
------------

* No layout of the whole top exists. The reduced top has 464,333 cells, far
  above the 40,000 that one layout run should take, and several units are above
  that size alone. Only a layout of the full-size design can settle the setup
  figures of ``make synth`` before buffering.
* The reduced build stays large, because the lookup tables keep their full size
  in every build (see "Reduced build for layout").
* The register files are packed, but they still take 162,911 of the 671,628
  square micrometers of the full-size area. Most of the remaining macros hold
  wide words that fill their rows already (counters, FDB rows, link words and
  descriptors).
* Units are laid out against the same 40% port budgets as the top. A grant that
  answers a request in the same cycle gets 20% of the period at unit level,
  where the top gives it most of a cycle. The stage inputs of gg_frer
  (``psfp_frer_stage``) and gg_psfp (``frer_psfp_stage``) get the same budget,
  although in gg_top each comes from a register of the other unit.
* The layout builds of gg_rx and gg_tx are the units of a network port, so no
  layout covers their pMAC form (``PMAC=1``). The reduced top of the gate-level
  runs leaves every optional feature out, preemption and cut-through included.
* In the gate-level runs, bits of ``ats_qm_item`` that synthesis folded to a
  constant read as zero for the shaper monitor. A bit that is really constant
  one would make the monitor fail, not pass.
