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

Full-size synthesis
-------------------

``make synth`` flattens ``rtl/gg.f`` without the macro simulation models and
synthesizes ``gg_top`` with its default parameters. The run writes the netlist
and its reports into ``build/synth/``:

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
=============  ======

This build still has 428,368 cells and 340 macros, ten times what one layout
run should take. The lookup tables keep their full size in every build. A
quarter of the cells are flops, and many of the rest are the hold multiplexers
in front of them, because ASAP7 has no flip-flop with an enable. We therefore synthesize the whole reduced top for
the gate-level runs and lay out each unit alone, from the same ``syn/config.mk``
and ``syn/constraints.sdc``. A unit's ports then carry the same 40% budgets as
the top, which is stricter than the top itself for a grant that answers a request
in the same cycle.

==========  ====================================
Unit        Parameters
==========  ====================================
gg_rx       PORT_ID=0
gg_tx       PORT_ID=0
gg_txsel    PORT_ID=0, EN_CBS=0, EN_TAS=0
gg_bm       NUM_PORTS=4, NUM_CELLS=1024
gg_tb       NUM_PORTS=4
gg_csr      NUM_PORTS=4, NUM_INST=64, NUM_CELLS=1024
gg_ats      NUM_PORTS=4, NUM_INST=64
gg_lkp      NUM_PORTS=4, NUM_INST=64
gg_psfp     NUM_PORTS=4, NUM_INST=64, EN_SGATE=0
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
  ``gg_top`` around the netlist.
* ``make pnr-gate-reset`` holds reset for eight cycles with idle handshakes and
  unknown payloads, then runs 6,000 cycles. Every control output (``rx_tready``,
  ``tx_tvalid``, the AXI4-Lite valids and readies, ``irq``) must be known from
  the first edge in reset to the end.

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

Synthesis
~~~~~~~~~

=========================================  ==========================  ================
Figure                                     Target                      Value
=========================================  ==========================  ================
cells, full size                           ``make synth``              1,712,237
registers, full size                       ``make synth``              394,288
macros, full size                          ``make synth``              64 fakeram7_256x256,
                                                                       689 fakeregfile_128x64
area, full size                            ``make synth``              630,531
setup slack by the layout estimate (WC)    ``make synth``              +31 ps
setup slack before buffering (WC)          ``make synth``              -5,821 ps
endpoints with negative slack before       ``make synth``              3,235
buffering
synthesis run time                         ``make synth``              20 min
cells, reduced top                         ``make pnr`` (pnr-synth)    428,368
registers, reduced top                     ``make pnr`` (pnr-synth)    111,976
macros, reduced top                        ``make pnr`` (pnr-synth)    16 fakeram7_256x256,
                                                                       324 fakeregfile_128x64
area, reduced top                          ``make pnr`` (pnr-synth)    199,336
setup slack by the layout estimate (WC)    ``make pnr`` (pnr-synth)    +47 ps
=========================================  ==========================  ================

No run needed a longer period for the clock. The closest paths under the layout
estimate of ``make synth`` are these:

=========  ==========================================  ==========================================  =======
Slack      Start                                       End                                         Kind
=========  ==========================================  ==========================================  =======
+31 ps     ``judge_q``, gg_txsel.sv:167                ``txsel_tx_start_latest``, gg_txsel.sv:403  flops
+49 ps     ``now_acc_q``, gg_tb.sv:61                  ``busy_end_q``, gg_tx.sv:470                flops
+113 ps    input ``s_axil_awaddr``                     output ``s_axil_wready``                    ports
+185 ps    input ``tx_tready``                         ``queue_q``, gg_tx_vlan.sv:159              input
+474 ps    ``init_done_q`` of gg_bm                    output ``s_axil_arready``                   output
=========  ==========================================  ==========================================  =======

Before buffering, these units have endpoints with negative slack. The worst
path of each unit is named by the lines that assign its first and last
register. They were found by ``make synth`` and are for the unit designers to
check, because a path that only misses for want of buffers will close in
layout.

========  =========  ===========  ====================================================================
Unit      Ends       Worst        Worst path
========  =========  ===========  ====================================================================
gg_qm     919        -5,821 ps    ``s1_frame_q`` gg_qm.sv:230 to ``used_q`` gg_qm_admit.sv:114
gg_bm     674        -1,202 ps    ``bank_op_q`` gg_bm.sv:503 to ``unused_q`` gg_bm.sv:359
gg_txsel  1,151      -306 ps      ``judge_q`` gg_txsel.sv:167 to ``txsel_tx_start_latest`` gg_txsel.sv:403
gg_psfp   415        -208 ps      ``remainder_q`` gg_gcl.sv:218 to ``change_time_q`` gg_gcl.sv:207
gg_csr    64         -196 ps      ``port_s2_q`` gg_csr_cnt.sv:393 to a counter macro
gg_ats    4          -132 ps      ``item_s1`` gg_ats.sv:325 to ``partial_low_s1`` gg_ats_mul.sv:31
gg_tx     8          -73 ps       ``rd_ptr_q`` gg_fifo.sv:54 to ``mem_q`` gg_fifo.sv:40
========  =========  ===========  ====================================================================

The gg_qm path passes an adder output that drives 33 readers unbuffered, which
alone costs 5.3 ns in this report.

Layout of the units
~~~~~~~~~~~~~~~~~~~

Each row was measured by ``make pnr-unit UNIT=<unit>``, the layout step of
``make pnr``. Cells are the standard cells of the final layout without fill,
area is that of all instances in square micrometers, slacks are from the
extracted parasitics of the routed layout, DRC is the count of the router's
final report, and the layout time is the flow's own sum over its steps. The
units with macros were run with ``JOBS=2`` and the others with the default of
four. The rows of the four units without macros come from the run before
``syn/macro_place.tcl`` was added, which changes nothing in a layout without
macros.

========  =======  ======  ======  ========  =======  =========  =======  ===  ======  ===========
Unit      Cells    Macros  Area    WC setup  WC hold  BC setup   BC hold  DRC  Layout  Equivalence
========  =======  ======  ======  ========  =======  =========  =======  ===  ======  ===========
gg_txsel  5,229    0       625     +270 ps   +15 ps   +1,075 ps  +9 ps    0    144 s   proved
gg_rx     18,981   0       2,592   +275 ps   +26 ps   +411 ps    +14 ps   0    301 s   proved
gg_tx     25,806   0       3,510   +107 ps   +20 ps   +431 ps    +11 ps   0    466 s   proved
gg_tb     23,653   0       3,248   +250 ps   +16 ps   +1,053 ps  +8 ps    0    372 s   proved
gg_ats    49,376   2       7,282   +431 ps   +17 ps   +1,277 ps  +9 ps    0    156 s   proved
gg_bm     39,551   40      54,622  +149 ps   +26 ps   +360 ps    +11 ps   0    218 s   proved
gg_psfp   68,906   6       11,142  +466 ps   +24 ps   +1,309 ps  +8 ps    0    178 s   proved
gg_csr    27,130   20      8,595   +236 ps   +21 ps   +409 ps    +11 ps   0    93 s    proved
gg_lkp    106,467  208     68,159  +797 ps   +13 ps   +1,329 ps  +8 ps    0    598 s   proved
gg_qm     149,600  72      39,663  +254 ps   +25 ps   +1,003 ps  +9 ps    0    648 s   proved
========  =======  ======  ======  ========  =======  =========  =======  ===  ======  ===========

Every unit passes every check: every net is routed, the router reports no DRC
violation, setup and hold slack are positive at WC and BC, and the routed
netlist is proved equal to the RTL. Each unit was run on its own with
``make pnr-unit``, and ``make pnr`` as a whole, with its synthesis of the
reduced top and the gate-level runs, was not run again after the change.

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

=============================================  ==========================  ============================
Run                                            Target                      Result
=============================================  ==========================  ============================
``top_smoke``, 4 ports, 20 frames, 28 copies   ``make pnr-gate-test``      passed, 1,901 checks, 0 errors
reset from unknown state, 6,008 cycles         ``make pnr-gate-reset``     passed, every control output
                                                                           known
=============================================  ==========================  ============================

Each run took under two minutes, compilation included.

Known issues
------------

* The reduced build has 428,368 cells, far above the 40,000 that one layout run
  should take, so no layout of the whole top exists. Even alone, gg_qm, gg_psfp,
  gg_lkp and gg_ats are above 40,000 cells at the smallest parameters.
* The one-read one-write wrapper puts one word in each 64-bit row of
  ``fakeregfile_128x64``. A 4,096-word array of 12 bits therefore takes 32
  macros and uses 12 of their 64 bits. The full-size build holds 689 of these
  macros, 30% of its area. Packing several words into a row under the macro's
  write mask would cut this by up to four times, and it has not been done.
* The figures before buffering name 3,235 endpoints that miss the clock in
  ``make synth``. The layout estimate meets the clock with 31 ps to spare, so we
  expect buffering to close most of them. Only a layout of the full-size design
  can settle this, and none has been run.
* Units are laid out against the same 40% port budgets as the top. A grant that
  answers a request in the same cycle gets 20% of the period at unit level,
  where the top gives it most of a cycle.
* In the gate-level runs, bits of ``ats_qm_item`` that synthesis folded to a
  constant read as zero for the shaper monitor. A bit that is really constant
  one would make the monitor fail, not pass.
* Each unit now passes ``make pnr-unit``, but ``make pnr`` as a whole has not
  been run since ``syn/macro_place.tcl`` was added.
