Coverage
========

The tests run on the simulator, which counts no line or branch coverage. We
therefore build the same testbenches under Verilator as well, run the same
tests on them and measure line and branch coverage of the RTL there. The target
is 90 % of the lines and 90 % of the branches of ``rtl/``, in total, after the
exclusions below. ``make coverage`` runs the whole flow and fails when either
figure is below the target, when a build or a test fails, or when a cover point
of the test plan is not met.

Measurement
-----------

``dv/cov/run_cov.py`` reads every ``tests.list`` under ``dv/``, builds each
testbench once per file list, top and parameter set with line and user
coverage on, and runs every selected test on its build with its own seed and
plusargs. Every test of a build runs from its one binary, picked by its
``+test`` plusarg. Only the RTL carries line points: ``dv/cov/testbench.vlt``
turns coverage off for every file under ``dv/``, whose points are never
counted. The cover properties of the checkers and the formal harnesses are
outside ``dv/`` and keep their points. Verilator's run-time library is
compiled with the same flags in every build, so each of its objects is
compiled once per run, in the first build that needs it, and copied into
the others (``build/cov/runtime``). The run merges the data of the passing
tests with ``verilator_coverage``, keeps the points of ``rtl/``, drops the
excluded ones and lets ``verilator_coverage`` count each unit and the total.

The generated C++ is compiled at -O1. The tests run four to five times faster
than at -O0 (``top_smoke`` took 7 s of CPU time instead of 49 s), which pays
for the longer compile even in the smallest top-level build, whose five tests
run 26 s at -O1 and about 115 s at -O0 while its compile takes 315 s against
225 s. Every test task of the top-level testbench carries Verilator's
``no_inline_task`` pragma. Inlined, the tasks made the testbench's initial
block one coroutine of 37 MB, which GCC needed about six minutes for at -O0 and
had not finished after 25 at -O1. Out of line they compile at -O1 with the
rest, the default top-level build compiles in about 560 s of CPU time instead
of 780 s, and the top-level tests run about a quarter faster, with the same
points hit. The tasks read and write the testbench's module variables, which
Verilator reports as IMPURE, so ``dv/cov/testbench.vlt`` turns that message off
for the testbench alone. A file over 8 MB would still be compiled at -O0 and
without the precompiled header, whose flags must match the -O1 files.

A variable with an initializer that is declared inside a loop of a static
block keeps its first value under Verilator, while the simulator runs the
initializer on every pass. The coverage builds therefore stop on Verilator's
IMPLICITSTATIC message, because such a line makes the two simulators check
different things.

Verilator places its points on blocks of statements, not on source lines:

===========  ===============================================================
Figure       Points counted
===========  ===============================================================
lines        One per block of statements: the body of every ``always``
             block and function, every continuous assignment, and every arm
             of an ``if`` or ``case`` that holds statements.
branches     Both outcomes of an ``if`` that has no ``else``, and both arms of
             every ``?:`` operator.
===========  ===============================================================

Verilator keeps one set of points for each copy of a module that it
specializes by parameters. Instances with the same parameters share that set,
and their path shows the generate index as ``[*]``, as for the 13 gate list
engines (``g_tx[*].u_txsel.g_tas.u_tas.u_gcl``), where a point is hit when any
port hits it. Modules that take the port number as a parameter are separate
copies, so the 13 transmit paths of the default build count 13 times. Only
the suffix that Verilator gives a parameterized copy of a module is dropped,
which lets the same instance at other parameters fall on the same point.
Builds at other parameters therefore merge with the default build path by
path: a point is hit when any build hit it, and a path or a generate branch
that only one build has adds points of its own. Examples are ports 13 to 15 at
NUM_PORTS = 16, and the tie-offs that replace the stream gates, shaper and
time-aware gate when EN_SGATE, EN_CBS and EN_TAS are 0. The report gives the number of points that only the other builds
have and of points that only they hit.

The report is written to ``build/cov/summary.txt`` and the annotated RTL to
``build/cov/annotate``, where a line marked ``%000000`` was never reached.

Tests in the run
----------------

There are two runs. ``make coverage``, which ``make check`` runs, builds every
testbench at its default parameters and runs on it every test of ``make
check`` that keeps them, less the tests of ``dv/cov/left_out.list``. It has
one build of the top-level testbench and 130 tests. ``make coverage-regress``,
which ``make regress`` runs, adds every left-out test and the tests of group
``regress`` at the default parameters, and builds the top-level testbench also
at the parameter sets listed in ``dv/cov/corners.txt``, each with its reason:

=========================================  ==================================
Parameter set                              Reason
=========================================  ==================================
EN_SGATE, EN_CBS, EN_TAS and EN_FRER 0     the tie-offs of the reduced build
NUM_PORTS 4, NUM_INST 64, NUM_CELLS 1024   every size at its smallest value
NUM_PORTS 16, NUM_INST 2048,               every size at its largest value
NUM_CELLS 16384
=========================================  ==================================

There the random suite runs on each of these builds (``top_random_small``,
``top_random_classes_small``, ``top_frer_random_small``, the same with
``_large``, and the ``_min`` tests), together with ``top_table_range_small``
and every other test that names exactly one of these sets, so every size
parameter is measured at both of its limits, and the code that only the
reduced build keeps is measured too. It has four top-level builds and 191
tests. A top-level test at any other parameter set, such as ``top_random_p4``
or the release tests that combine corners, runs in ``make test`` or ``make
regress`` only, and the run lists it as left out. The four builds cost about
2,500 CPU-seconds, which ``make check`` cannot spend on two cores, and the
corner builds add only the points of the sizes and tie-offs that the default
build lacks. An earlier coverage run built every parameter set of the test
lists, nine top-level builds in all, and took over 75 minutes on release 1.1.

Of the top-level tests, the 48 in ``dv/cov/left_out.list`` stay out of
``make coverage``, each with its reason, to keep ``make check`` short. The
list comes from a ranking of the tests by the points that only they hit. The
first 41 come from a run with every test of the default and corner builds on
release 1.1 (see Results). Every point that 36 of them hit is also hit by the
tests that stay in. The other five hit 7 points that no other test hits, and
each takes 4 to 12 minutes under Verilator. The last seven come from the data
of the default builds in ``make check`` on release 1.2. We took out the
longest test whose points the rest still hit, one at a time, and kept every
test that a cover point names. Without them the default builds keep the same
points, 4,630 of 5,104 lines (90.7 %) and 7,775 of 8,524 branches (91.2 %),
and the runs need about 840 s less under Verilator. ``make coverage-regress``
runs all 48.

The unit tests at other port, instance or cell counts stay out by default,
because the top-level corners reach the same parameter ranges and each of
them costs a build. ``make coverage`` leaves out every test that overrides a
parameter (``COV_PARAM_BUILDS=none``), ``top`` adds the corner builds as
``make coverage-regress`` does, and ``all`` every parameter set.
``COV_SKIP`` leaves out tests or groups and ``COV_TESTS`` picks tests or
groups, as in ``make coverage COV_TESTS="lkp tx"``.

Builds and runs share the job slots. ``COV_JOBS`` sets their number, and
without it the run takes one slot per core that it may use, as its CPU
affinity gives, so a run under ``taskset`` counts only its own cores. A larger
``COV_JOBS`` is cut to that count. ``make check`` asks for one slot per core
and runs coverage at a lower priority than the proofs, so the proofs keep
their cores. Verilating a build takes one slot and compiling it takes half the
slots, ahead of waiting test runs, so two builds compile side by side while a
third is verilated. Of the jobs that wait for the same kind of slot, the
largest goes first. The four builds of the top-level testbench take far
longer than any unit build, so they start first, the one with the most tests
ahead of the corners, and the unit builds fill the slots that are left. A
waiting test with a higher watchdog limit or item count starts before a
shorter one. A test in the ``long`` group starts first, as soon as its build
is done and a slot is free, without waiting for the other builds.
top_preempt_rx_limit_long simulates 2.36 million cycles and took 917 s under
Verilator in make check on eight cores, against 252 s on the simulator, and
started last among the runs before it was put in that group.

Differences from the simulator
------------------------------

The same seed numbers are passed, but Verilator draws other random numbers
from them, so a random test sees other stimulus than on the simulator.
Verilator cannot give one module a random start state, so a test with
``randinit=`` starts with every variable of the build random, the testbench
included. The synchronized reset can then start low, so it never falls when
``rst_n`` is asserted, and the flops behind it keep their random start values
until the first clock edge. The bound checkers therefore hold their assertions
off while their reset is low, and not only until the cycle after it.
Verilator ends a test at its first ``$error``, so the count of errors in a
failing log is lower than on the simulator. A failed tagged check raises no
``$error`` and does not end the test.

A test that fails in the coverage build fails the run, unless it is listed in
``dv/cov/known_failures.list`` or in ``dv/known_failures.list`` and fails only
the tagged checks that its line names, by the rule of the test plan (section
Running). Every line there needs the tags and a reason after a ``#``, or the
run stops. A listed test still runs and is reported, and the data of a
failing test is never merged.

Exclusions
----------

Exclusions are kept in ``dv/cov/exclusions.txt``, one per line with its reason.
A line selects a file glob, a line or line range (``glob:N-M``), or the points
on lines that contain a text (``glob:"text"``). The run lists every exclusion
that matched nothing.

=============================  ===================================================
Selector                       Reason
=============================  ===================================================
``rtl/*/gg_*_chk.sv``          Bound checkers hold only assertions and cover
                               properties and are never synthesized. Their cover
                               properties are reported with the cover points.
``rtl/models/*.sv``            Simulation models of the PDK's RAM macros. In layout
                               the macro itself is placed.
``gg_ram_1r1w.sv:27-44``       ``macro_count`` and ``best_pack_log2`` only size the
                               packing localparam, so they are evaluated at
                               elaboration and never called in simulation.
``gg_tb_ts_fifo.sv:49-69``     ``place_source`` only sets the ``SOURCE`` localparam
                               of each capture place, likewise.
=============================  ===================================================

Verilator still gives such a function body line and branch points in every
copy of the module, and none of them can be hit, because the compiler has already
folded the function into a constant. In the default build they come to
84 lines and 56 branches of ``common`` (3 lines and 2 branches for each of the
28 paths of a RAM tiled from 1R1W macros) and 2 lines and 6 branches of
``tb``.

Cover points
------------

The cover points of the test plan are listed in the top-level verification
document, section Cover points, each with the test that checks it. Such a test
fails when its stimulus missed the point, so the run counts a cover point as
met when that test ran and passed. A point checked by every top-level test is
met when every top-level test of the run passed. A cover point that names no
test is looked up by label among the cover properties and covergroups in the
data. The run also lists every cover property and covergroup bin it found,
with its count.

Results
-------

``make coverage`` ran inside ``make check`` through ``.ci/run`` on a clean
clone with an empty HOME, on six cores, on 2026-12-22 (release 1.3, with
cut-through). It ran 173 tests on 22 builds, the default one of every
testbench. top_cut_line_rate failed as a listed known issue and was left out
of the data, and every other test passed:

=======  =====================  =====================
Unit     Lines                  Branches
=======  =====================  =====================
ats      164 of 165, 99.4 %     280 of 288, 97.2 %
bm       305 of 306, 99.7 %     487 of 514, 94.7 %
common   937 of 947, 98.9 %     1122 of 1218, 92.1 %
csr      447 of 474, 94.3 %     544 of 552, 98.6 %
frer     144 of 144, 100 %      344 of 348, 98.9 %
lkp      178 of 178, 100 %      197 of 204, 96.6 %
psfp     170 of 180, 94.4 %     321 of 336, 95.5 %
qm       378 of 390, 96.9 %     550 of 592, 92.9 %
rx       750 of 818, 91.7 %     1407 of 1528, 92.1 %
tb       28 of 28, 100 %        40 of 40, 100 %
top      2 of 2, 100 %          0 of 0
tx       1738 of 1892, 91.9 %   3173 of 3504, 90.6 %
total    5241 of 5524, 94.9 %   8465 of 9124, 92.8 %
=======  =====================  =====================

About 60 missed branches of the transmit path come from parameters fixed per
copy (the operands of ``PMAC ? :`` in the selector, the pMAC commit path in
the transmit unit's own testbench), which the default builds cannot reach and
which no exclusion can take out without also hiding the copies that reach
them. The figures of release 1.2, from the same run on eight cores on
2026-12-21, were 95.5 % of lines and 93.8 % of branches.

Every unit meets the target on its own. On release 1.2 ``common`` (79.0 % of
lines, 83.4 % of branches), ``tb`` (87.5 % and 76.9 %) and the branches of
``tx`` (89.8 %) did not. In the default build every missed point of ``tb``,
and most missed points of ``common``, lay in constant function bodies that only
elaboration evaluates, which are now excluded with that reason. The tests
tx_rate, tx_cbs_limits, tx_tas_past_base, fifo_arb and top_tas_past_base_all
were added for the rest: the saturated time per byte, the shaper clamps, and
the remainder path and read port waits of the gate list engine. The 27 cover
points of the test plan were met. The coverage run took 655 s beside the
tests, and the whole ``.ci/run`` 814 s. A two-core run of ``.ci/run`` gave the
same figures, with 2,337 s for coverage.

``make coverage-regress``, with the reduced and corner builds and every test,
merged 204 tests in 1,266 s on six cores to 95.2 % of lines and 93.6 % of
branches, with every unit at 91.4 % or more. It lists top_frer_vector and
top_frer_match as known failures, because under Verilator they miss the end
alignment they check.

Release 1.1 merged to 4,410 of 4,778 lines (92.3 %) and 7,225 of 7,790
branches (92.7 %) over 118 tests on 18 builds.

Running
-------

``make coverage`` runs the flow, and the data, logs and build folders of every
run go to ``build/cov``. The build log of each testbench gives its verilate
and compile times.
