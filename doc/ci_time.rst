CI run time
===========

``bash .ci/run`` runs lint, the tests, elaboration, coverage, the proofs and
the mutants, one stage after the other, and prints the wall time and CPU
time of each stage. Each stage runs its own jobs in parallel, as many as the
machine has cores. The run must finish in under 30 minutes on an idle 8-core
machine and in under 60 minutes on 2 cores, so the CPU time of the whole run
must stay well under 7,200 s. This page says where that time goes, what was
done to cut it, and how each figure was measured.

Where the time goes
-------------------

Most of the time is spent compiling the C++ that Verilator writes, not in
simulation. The top-level testbench is about 21 MB of C++. The design is
about three quarters of it but compiles in about a quarter of the time, and
the test classes take the rest. Verilator joins the files into as many groups as the
build has jobs (``--output-groups``), and a group compiles much faster than
its files one by one, because every file reads the same large header. The
plain testbench takes 169 CPU-seconds in 2 groups and about 450 in 259
files.

Every generated file includes the design's root header, so a change that
removes or adds a variable of the design recompiles every file. Of the
top-level mutant rows, M05, M06, M09, M25 and M30 do that. The others change
only the file that holds the mutated logic.

Most unit testbenches spend more time in the compiler than in their runs.
Verilator unrolls every loop of up to 30,000 statements, and the checking
loops of the benches, which compare every output with the model and format a
message for each, grow into megabytes of C++ that way. The thermal bench is
9.4 MB of C++ for a few hundred lines of design, and its runs take under a
second.

The top-level runs are the largest item of the test stage. A run spends
most of its time in the design and its line coverage counters, and the rest
in the testbench classes and the Verilator scheduler. The shares below come
from a ``perf`` profile of every test of ``dv/tests/top_tests.txt`` on the
coverage build (first seed of each test, 12 seconds each), weighted with the
CPU time of the test over the list.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Part of a run
     - Before (%)
     - After (%)
   * - Design and probe modules, with line coverage
     - 49.2
     - 67.4
   * - Class handle reference counts
     - 17.0
     - 3.3
   * - Environment and plant models
     - 11.8
     - 10.7
   * - Message formatting, string allocation
     - 5.4
     - 1.0
   * - Associative arrays
     - 4.7
     - 1.2
   * - Verilator scheduler and wide operations
     - 4.0
     - 6.7
   * - Register mirror, droop model and cover collector
     - 2.7
     - 3.8
   * - Independent models and test classes
     - 2.5
     - 3.3
   * - Other
     - 2.7
     - 2.5

The coverage counters alone make a run about 40 % slower than on the plain
testbench (``pwr_loop_settle`` 101 against 71 CPU-seconds before the changes
below).

What was changed
----------------

The plain testbench used by the mutant builds is always split into the same
number of groups (``PLAIN_GROUPS`` in the Makefile). It was split by ``JOBS``
before, so the base build of the mutant run (8 jobs on an 8-core machine) and
the row builds (2 jobs each) produced different files, and ccache never found
the test classes of a row. The number was first fixed at 2 and is now 16. At
16 each large file of the design is compiled alone, so a row whose mutation
leaves the root header alone (M26 to M29) recompiles the one or two files
that the mutation changes and takes the rest from ccache.

The plain testbench holds only the tests that the mutant table names.
``make tb-plain`` takes the test names in ``PLAIN_TESTS``, and
``dv/scripts/plain_test_list.py`` writes a copy of
``dv/tests/kpc_test_list.svh`` that maps only these tests and reads only the
test files that they and the environment need. The mutant runner passes the
top-level and model tests of every row of the table, whichever rows you run,
and Verilator reads the copy ahead of ``dv/tests``. The test classes took
about 140 of the 240 CPU-seconds of a whole build, and rows M09, M25 and M30,
which change the root header, rebuilt all of them. Without the
``PLAIN_TESTS`` variable ``make tb-plain`` builds every test as before. The
five catching tests wrote the same logs and the same estimation trace with
the reduced testbench as with the whole one, and so did the seven top-level
rows, apart from the wall and CPU times.

A unit catching test of the mutant run stops at the first of its testbenches
that fails. ``dv/scripts/unit_tb.sh`` skips its build and runs, and reports a
failure, once the marker file named by ``UNIT_FAILED`` exists, and it writes
that file when it fails. Only the allocator's script runs several
testbenches (full size, reduced size and behind the sustained limit), so
rows M16 to M18, which fail at full size, now build one testbench instead of
three. A passing test, such as every base run and row M15, still runs all of
them.

``dv/scripts/unit_tb.sh`` runs Verilator from the top of the tree and names
the sources relative to it. The unit testbenches named their sources by
absolute path, which Verilator writes into the C++ for its messages, so no
object of one mutant copy could be used for another. Unit coverage data now
name the RTL files relative to the tree, as the top-level data already did,
and the coverage report reads both forms.

The same script builds the current-limit, sequencer, PI, estimator and
thermal unit testbenches with ``--unroll-stmts 200``, which leaves the large
checking loops rolled. For each of these benches the coverage data of every
seed were compared with those of the unrolled build and found the same,
counts included, and the report of ``dv/scripts/coverage_report.py`` over
all unit and top-level data came out the same line for line. The allocator,
droop path and droop response benches gave
different counts and stay unrolled. The top-level testbench stays unrolled
as well: with rolled loops its runs took 20 to 60 % longer, and
``ind_seq_rules`` seed 1 failed, because the random initial values came out
in a different order.

The mutant run builds every unit testbench with rolled loops
(``UNIT_ROLLED=all``), the allocator and droop benches included. Its builds
write no coverage, and each catching test is run on the unchanged tree first,
so the verdicts are checked for the build that is used. Every row was run
again after this change and came out as before.

Mutant rows M05, M06 and M07 now try a unit testbench first (the droop path
bench for the first two, the estimator bench for M07), which kills each of
them. Their top-level test stays in the table after it. The estimator bench
does not kill M09, so that row keeps only its top-level test.

The top-level testbench classes do less work in every cycle. Nothing that
a test drives or checks changed.

* Verilator copies a class handle, with an atomic reference count up and
  down, for every field read through it. The environment drove the event
  deltas, strobe, slots and droop code of every core field by field through
  the model handles, which took about a fifth of every run. Each core's pins
  now come from one call to its model, and the plant step reads the ratio,
  the rail minimum and the voltage of each domain once. The test monitors
  that run every cycle read the pins through a local interface handle
  instead of the environment's.
* The register mirror answered each read with three associative lookups,
  and the models read it many times a cycle. It now keeps a flat copy of
  the values, updated wherever the mirror changes.
* A few checks that run every cycle built their message before the test,
  as in ``check(ok, $sformatf(...))``, and the sequencer check formatted a
  message prefix for every domain in every cycle. They now count the check
  and format the message only on a failure. Write any new per-cycle check
  in that form.

Every run of the list was compared with the run of the unchanged testbench.
The logs came out the same apart from Verilator's timing lines and the
output folder that two tests name, and so did the coverage data of every run
and the traces of ``pwr_est_trace`` and ``pwr_pi_scipy``, byte for byte.

These were tried and not kept:

* Hierarchical Verilation (``--hierarchical`` with a ``hier_block`` for each
  unit) stops with an internal error in Verilator 5.052 on the struct-valued
  ``Cfg`` parameter of the units.
* ``-O0`` halves the compile time of the plain top-level testbench (85
  against 169 CPU-seconds) but makes its runs 7 times slower (``slow_telem``
  28.6 against 4.0 CPU-seconds), which costs more than it saves on a row.
* ``-CFLAGS "-O2 -march=x86-64"`` in place of ``-O1`` made the plain runs
  about 9 % faster (14 tests, run in pairs), and the whole list on the
  coverage build took 1,131 against 1,153 CPU-seconds (at a load of 18
  against 10). The cold coverage build took 947 against 485 CPU-seconds,
  and the cold plain build 610 against 250. Every mutant row rebuilds part
  of the plain testbench, so the compile time counts more than once.
* Verilator's ``-O3`` and ``-finline-small-functions`` changed the run time
  by less than the spread between runs (91.2 against 90.3 and 88.2 against
  86.0 CPU-seconds over 10 and 14 tests).
* The one-domain sequencer proof on ``abc pdr`` did not finish in 400 s
  (392 CPU-seconds), against 275 CPU-seconds with k-induction on bitwuzla.
* Compiling every file of the unit testbenches of the mutant run on its own
  (``--output-groups 0``), so that a row would recompile only the files its
  mutation changes. Measured side by side with the 2 groups of
  ``UNIT_BUILD_JOBS``, this made the base builds of the droop path, droop
  response and predictor benches 10 to 16 CPU-seconds dearer and saved
  nothing on their rows (droop path bench and rows 220 against 154
  CPU-seconds). A third of the unit rows change a header that every file
  reads and rebuild every file, which costs more ungrouped, and the other
  rows already took most of their objects from ccache. The other benches
  came out the same either way. 16 groups, measured in a separate run, did
  no better.
* ``--public`` on the plain testbench keeps the variables of the design, so
  that the mutation of M09 changes no header, but M25 and M30 still change
  one. Its build and run times were not measured, because it would spare a
  whole build on one row only.
* Compiling the current-limit and thermal unit testbenches of the mutant
  run at ``-O0``. Measured on the benches before their checks moved into
  class methods, the current-limit bench took 140 CPU-seconds to compile at
  ``-O1`` and 45 at ``-O0``, and its seed-1 run 1.8 and 12.4. After that
  change the bench compiles in about 62 CPU-seconds at ``-O1``, so the
  option was left out and not measured again.

Measured times
--------------

The figures were measured on the 8-core build machine while layout jobs
shared it, at a load of 7 to 15, so they overstate the time on an idle
machine by up to about a third. Each pair of figures was measured at a
similar load. Builds ran with 2 compiler jobs unless the command says
otherwise.

The largest pieces of the test stage:

.. list-table::
   :header-rows: 1
   :widths: 40 14 14 32

   * - Piece
     - CPU before (s)
     - CPU after (s)
     - Command
   * - Top-level runs, all 88
     - 985
     - 985
     - ``TEST_JOBS=2 bash dv/scripts/run_top_tests.sh build/tb/Vkpc_tb dv/tests/top_tests.txt build/top``
   * - Of these, ``pwr_loop_settle_up``, ``pwr_loop_settle``,
       ``pwr_alloc_latency``, ``pwr_pi_scipy``, ``pwr_alloc_return``
     - 98, 94, 43, 41, 33
     - the same
     - as above, from the ``.result`` files
   * - Top-level testbench with coverage, cold
     - 349
     - 349
     - ``make tb COVERAGE=1 JOBS=2``
   * - Unit testbenches, all 8 with coverage
     - 1,079
     - 719
     - ``UNIT_JOBS=2 bash dv/scripts/run_unit_tests.sh build/unit``
       (4 compiler jobs each)
   * - Of these, ``therm``, ``pwr_est``, ``cur_lim``, ``pi``
     - 267, 143, 136, 40
     - 55, 35, 88, 24
     - as above
   * - Of these, ``alloc``, ``droop_resp``, ``droop_path``, ``dvfs_seq``
       (not changed)
     - 208, 122, 110, 54
     - 213, 138, 115, 52
     - as above


The top-level runs before and after the testbench changes, on the coverage
build. The first row was measured with the runner, one list after the other
at a load of about 20 and 10. For the second, each test was run on both
builds at the same time, one on each of 2 cores, at a load of 14 to 20.

.. list-table::
   :header-rows: 1
   :widths: 40 14 14 32

   * - Piece
     - CPU before (s)
     - CPU after (s)
     - Command
   * - Top-level runs, all 164
     - 1,731
     - 1,153
     - ``TEST_JOBS=2 taskset -c 4-7 bash dv/scripts/run_top_tests.sh build/tb/Vkpc_tb dv/tests/top_tests.txt build/top``
   * - Top-level runs, all 164, in pairs
     - 2,075
     - 1,243
     - each run as in the runner, ``taskset -c 6`` and ``taskset -c 7``
   * - Of the first row, ``slow_peak_current`` (32 seeds),
       ``pwr_loop_settle_up``, ``pwr_loop_settle``, ``slow_dvfs_storm`` (2),
       ``slow_sock_false`` (2), ``pwr_alloc_latency``
     - 330, 102, 101, 54, 49, 42
     - 203, 79, 75, 37, 30, 32
     - from the ``.result`` files
   * - Top-level testbench with coverage, cold
     - 375
     - 485
     - ``OBJCACHE= make tb JOBS=2``, at a load of about 4 and 11, the C++ is
       35.8 and 35.6 MB

Each change was measured on the plain testbench, with the builds before and
after it run side by side on 2 cores (``taskset -c 6`` and ``taskset -c 7``)
over the tests it affects.

.. list-table::
   :header-rows: 1
   :widths: 40 14 14 32

   * - Change
     - CPU before (s)
     - CPU after (s)
     - Tests
   * - Pins of a core from one call to its model
     - 117.1
     - 81.4
     - ``pwr_alloc_latency``, ``pred_target_step_20``, ``slow_dvfs_storm``,
       ``slow_sustained``, ``ind_pred_count``, ``ind_alloc_pi_busy``,
       ``slow_peak_current``, ``pwr_alloc_random``, ``kpc_droop_step_test``,
       seed 1 each
   * - Flat copy of the register mirror
     - 82.3
     - 76.8
     - the same
   * - Messages of per-cycle checks formatted only on a failure
     - 80.3
     - 69.9
     - the same
   * - Domain values read once per cycle in the plant step
     - 63.7
     - 60.4
     - the same
   * - Local interface handle in the test monitors, bucket model and
       zero-code checks
     - 52.1
     - 42.9
     - ``ind_droop_count``, ``ind_idle_zero``, ``ind_lim_bucket_short``,
       ``slow_peak_current``, ``slow_sock_late_step``, ``slow_telem``,
       ``ind_lim_vcode0``, ``ind_reset_droop``, ``ind_lim_peak``, seed 1
       each

The model checks passed on the traces of the new list run. The complete
runs at the end of this page include these changes.

The mutant run was measured with ``MUTANTS="<rows>" MUTANT_JOBS=2 taskset -c
6,7 bash dv/mutants/run.sh <dir>``, so on 2 cores, in five runs that
together cover all 30 rows. The CPU time of a row includes its build, its
runs and its equivalence proof. On 2 cores the old runner already found the
test classes of a top-level row in ccache, because its base build also ran
with 2 jobs. On 8 cores it did not, and every top-level row cost a whole
build of 169 CPU-seconds plus its run.

.. list-table::
   :header-rows: 1
   :widths: 40 14 14 32

   * - Piece
     - CPU before (s)
     - CPU after (s)
     - Note
   * - Base build of the plain testbench
     - 159
     - 145 to 206
     - once per run, the spread is the load
   * - Base runs of the unit testbenches
     - 124 (alloc), 40 (dvfs_seq)
     - 95 (alloc), 30 to 46 (dvfs_seq), 360 for all 8
     - once per run
   * - Top-level rows that keep the root header: M26 to M29
     - 46 (M29)
     - 44 to 58
     - 169 each before on 8 cores
   * - Top-level rows that change it: M09, M25, M30
     - 169 and more
     - 140 to 156
     - a whole build
   * - M05, M06 (ramp limiter), M07 (estimator)
     - 169 and more, 48
     - 15, 50, 4.5
     - a unit testbench before the top-level test
   * - Droop rows M01 to M04
     - 35 to 142
     - 14 to 121
     - M03 includes its eqy proof, before: shared objects, loops unrolled
   * - Allocator rows M15 to M18
     - 79 (M17)
     - 25 to 90
     - M15 includes its SymbiYosys proof
   * - Thermal rows M13, M14
     - 225 each
     - 9, 36
     - before: a plain build of the bench alone, 224.5
   * - Estimator, PI and sequencer rows M08, M19 to M24
     - 34 (M22)
     - 4 to 46
     - the other rows were not measured before
   * - Current-limit rows M11, M12, M31
     - not measured
     - 61 to 71
     - the bench itself builds in about a minute
   * - All 30 rows
     - not measured alone
     - 1,492
     - 5,836 for the whole stage before

Summed up, the mutant stage now takes about 2,100 CPU-seconds (base build,
base runs and rows) against 5,836 in the last full CI run, the unit tests
about 360 less than before, and nothing else changed. The last full run took
9,681 CPU-seconds, so a run should now take about 5,600, about 50 minutes
on 2 cores with the stage tails and about 20 minutes on 8 cores. No full run
of ``.ci/run`` was made on this machine, because layout jobs shared it.

The release commit was then run in full from a clean clone, pinned to 2
cores with ``taskset -c 0,1``, while a second full run used the other 6
cores. It passed in 5,351 s and 9,782 CPU-seconds, with the test stage
at 4,740 CPU-seconds against 2,219 on the idle machine, so both runs slowed
each other. That figure is over the aim of 60 minutes, and no undisturbed
2-core run has been made since.

Later the mutant stage was measured again before and after the reduced
plain testbench, its 16 groups, the ``-O0`` unit builds and the stop at the
first failing testbench. Both runs used ``MUTANT_JOBS=2 taskset -c 4-7 bash
dv/mutants/run.sh <dir>`` with an empty ccache and ran at the same time on
the same 4 cores, at a load of about 14, so each had about 2 cores.
Both gave every row its verdict of before (30 killed, M03 and M15 proved
equivalent, M21 waived). The ``-O0`` unit builds measured here were left out
when the one-file unit builds came in (see What was changed), so the
current-limit and thermal rows below are not those of the present runner.
The complete runs at the end of this page are.

.. list-table::
   :header-rows: 1
   :widths: 40 14 14 32

   * - Piece
     - CPU before (s)
     - CPU after (s)
     - Note
   * - Base build of the plain testbench
     - 267
     - 149
     - 5 tests and 16 groups after
   * - Base runs of the 5 top-level tests
     - 25
     - 34
     - the same binaries timed one after the other on one core take
       the same time (``pwr_idle_leak`` 9.1 to 9.4 s each)
   * - Base runs of the 9 unit tests
     - 402
     - 319
     - of these ``cur_lim`` 157 and 64, ``therm`` 29 and 26
   * - Top-level rows that change the root header: M09, M25, M30
     - 223, 218, 221
     - 132, 126, 111
     - a whole build of the reduced testbench
   * - Top-level rows M26 to M29
     - 61, 62, 66, 57
     - 22, 28, 28, 17
     - one or two files of the design
   * - Current-limit rows M12, M31, M32
     - 152, 153, 75
     - 76, 39, 34
     - ``-O0``
   * - Thermal rows M14, M33
     - 32, 16
     - 17, 17
     - ``-O0``
   * - Allocator rows M15 to M18
     - 27, 20, 23, 76
     - 25, 5, 5, 31
     - M16 to M18 stop after the full-size bench
   * - The other 17 unit rows
     - 371
     - 338
     - not changed, M03 includes its eqy proof (67)
   * - All 33 rows
     - 1,852
     - 1,049
     -
   * - Whole stage
     - 2,548
     - 1,553
     - 1,770 and 1,263 s wall time

Order of the jobs
-----------------

With droop prediction the test stage holds about 170 top-level runs and 10
unit testbenches. Both runners now start the longest jobs first, so that the
cores are not left waiting on one long job at the end of a stage. The
top-level runner starts the runs with a cycle budget of 500,000 or more,
largest first, and then the rest in list order, and still reports every
verdict in list order. The unit runner starts the allocator, droop-path,
droop-response and current-limit testbenches first, whose builds take
longest.
Neither change alters what a run does or checks.

Proofs beside the other stages
------------------------------

``.ci/run`` now starts ``make formal`` right after lint, in a session of its
own at low priority (``nice -n 5``), with one proof task at a time for every
4 cores. The proofs need no testbench build and little memory, so they take
the cores that the test and mutant stages leave idle in their tails. The
run waits for them after the mutants, prints their log and fails on any
result but a pass. Their CPU time is reported on a line of its own and
added to the total once. The elaboration and the mutants still run after
the tests, because the mutant stage compiles as many testbenches at once as
the test stage.

Cheaper testbench code
----------------------

The top-level testbench changes are described under What was changed.

The unit testbenches of the current limiter, thermal unit, estimator and
droop response drove, compared and stepped their models in code that
Verilator copied into every call site. That code now sits in class methods,
which are generated once. Every unit testbench is compiled as one C++ file
with its large functions split (``--output-split 0 --output-split-cfuncs
2000``), which needs no precompiled header.

The sequencer proof was split into three groups of checks, each proved at
k = 1 with the groups before it assumed (handshake and state checks first,
then the checks against the active table, then those against an unchanged
table), and each task's solver was chosen by measured CPU time. The proofs
stay unbounded. ``doc/formal.rst`` gives the tasks.

The mutant run builds its top-level testbench with only the tests that the
table names (``PLAIN_TESTS``, list written by
``dv/scripts/plain_test_list.py``), in 16 C++ files so that a row recompiles
only the files its fault changes, and stops a unit catching test at the
first of its testbenches that fails, which is already a kill.

Complete runs
-------------

Each run below is a ``.ci/run`` from a clean clone with an empty HOME and
``CI=true``. The 2-core runs were pinned with ``taskset -c 0,1``, the first
three while other builds ran on the other 6 cores.

.. list-table::
   :header-rows: 1
   :widths: 22 13 13 13 13 13 13

   * - Commit, cores
     - Total
     - Test stage
     - Mutants
     - Proofs
     - Lint, elab, coverage
     - Total CPU
   * - Before these changes (proofs beside the stages only), 2 cores
     - 3,466 s
     - 1,926 s, 2,964 CPU-s
     - 1,526 s, 2,870 CPU-s
     - 715 s, 646 CPU-s
     - 26 CPU-s
     - 6,506 s
   * - Top-level testbench and first unit testbench changes, 2 cores
     - 2,974 s
     - 1,579 s, 2,306 CPU-s
     - 1,368 s, 2,555 CPU-s
     - 670 s, 623 CPU-s
     - 28 CPU-s
     - 5,511 s
   * - Every change above, 8 cores, other builds beside it
     - 1,066 s
     - 706 s, 1,958 CPU-s
     - 338 s, 1,208 CPU-s
     - 235 s, 418 CPU-s
     - 23 CPU-s
     - 3,608 s
   * - Every change above and the last unit testbench changes, 2 cores
     - 1,861 s
     - 1,192 s, 1,821 CPU-s
     - 648 s, 1,223 CPU-s
     - 528 s, 425 CPU-s
     - 21 CPU-s
     - 3,490 s
   * - With the die-to-die exchange and the layout top tests, 8 cores, a
       gate-level simulation beside it
     - 1,015 s
     - 630 s, 2,557 CPU-s
     - 375 s, 2,361 CPU-s
     - 401 s, 869 CPU-s
     - 29 CPU-s
     - 5,816 s
   * - The same code, 2 cores, the other 6 idle
     - 2,906 s
     - 1,643 s, 2,322 CPU-s
     - 1,252 s, 2,428 CPU-s
     - 1,030 s, 864 CPU-s
     - 22 CPU-s
     - 5,635 s

The top-level runs took 1,801 CPU-seconds before the testbench changes and
1,238 after them, on the same 2 cores. The one-file unit builds, the split
sequencer proof and the mutant builds came after the second run. Measured
alone on 6 shared cores, the unit testbenches then took 474 CPU-seconds
(about 760 before) and ``make formal`` 555 (about 640 before). CPU-seconds
on 8 busy cores come out higher than on 2 for the same work, so compare the
totals of runs on the same number of cores only.
