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
testbench once per file list and top with line and user coverage on, and runs
every selected test with its own seed and plusargs. It merges the data of the
passing tests with ``verilator_coverage``, keeps the points of ``rtl/``, drops
the excluded ones and lets ``verilator_coverage`` count each unit and the
total. Builds and runs share three job slots, and a compile takes all three.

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

Every parameterized copy of a module counts as the module itself, so a point
is hit when any copy or any testbench hit it. Code that no selected build
elaborates has no points at all. In particular, the branches of
``EN_SGATE``, ``EN_CBS`` and ``EN_TAS`` that remove a feature are not
measured, because tests with parameter overrides are left out (below).

The report is written to ``build/cov/summary.txt`` and the annotated RTL to
``build/cov/annotate``, where a line marked ``%000000`` was never reached.

Tests in the run
----------------

Every test of the test lists runs, except those that override a parameter,
because each parameter set needs a build of its own and the large testbench
takes most of the run's time to compile. These are the random suite at the
parameter corners, ``top_policing_min``, ``top_flood_oversubscribed_c1024``
and the unit tests at other port, instance or cell counts. ``COV_SKIP`` leaves
out more tests or groups and ``COV_TESTS`` picks tests or groups, as in
``make coverage COV_TESTS="lkp tx"``.

Differences from the simulator
------------------------------

The same seed numbers are passed, but Verilator draws other random numbers
from them, so a random test sees other stimulus than on the simulator.
Verilator cannot give one module a random start state, so a test with
``randinit=`` starts with every variable of the build random, the testbench
included. Verilator ends a test at its first ``$error``, so the count of
errors in a failing log is lower than on the simulator. Tests listed in
``dv/known_failures.list`` may fail without failing the run, and the data of a
failing test is never merged.

Exclusions
----------

Exclusions are kept in ``dv/cov/exclusions.txt``, one per line with its reason.
A line selects a file glob, a line or line range (``glob:N-M``), or the points
on lines that contain a text (``glob:"text"``). The run lists every exclusion
that matched nothing.

=========================  ===================================================
Selector                   Reason
=========================  ===================================================
``rtl/*/gg_*_chk.sv``      Bound checkers hold only assertions and cover
                           properties and are never synthesized. Their cover
                           properties are reported with the cover points.
``rtl/models/*.sv``        Simulation models of the PDK's RAM macros. In layout
                           the macro itself is placed.
=========================  ===================================================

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

No complete run of ``make coverage`` has been recorded yet. The large
testbench takes long to compile, and its build has not finished on the loaded
build machine, so there are no total figures and no figures for ``gg_top``,
``rx``, ``bm``, ``psfp``, ``qm``, ``ats``, ``tx``, ``tb`` and ``csr``. Until it
has, every one of these units counts as below the target.

One partial run has finished, on the lookup unit tests alone
(``lkp_directed``, ``lkp_random``, ``lkp_aging_window`` and
``lkp_reset_midtraffic``). It measured these figures:

=======  ==================  ==================
Unit     Lines               Branches
=======  ==================  ==================
lkp      89 of 89, 100 %     97 of 100, 97.0 %
common   6 of 6, 100 %       6 of 6, 100 %
=======  ==================  ==================

In that run ``lkp_random_aging`` failed under Verilator although it passes on
the simulator. With the whole start state random, its random run did not reach
every case that the test requires.

Running
-------

``make coverage`` runs the flow. ``COV_JOBS`` sets the number of job slots
(three by default), and the data and logs of every run go to ``build/cov``.
