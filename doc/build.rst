==============================
Goderich-DBF build and run
==============================

Every check of the design is a make target of the repository root. The
simulations are built with Verilator against the C reference model, the proofs
run in SymbiYosys, and synthesis, timing and layout use Yosys, OpenSTA and the
OpenROAD flow on ASAP7. The test command is

.. code-block:: text

   make venv && make -j$(nproc) test lint elab formal formal-sva mutants coverage

1. Test command
===============

The targets of the test command are listed in the following table.

.. list-table:: Targets of the test command
   :header-rows: 1

   * - Target
     - Action
   * - venv
     - puts NumPy and SciPy into ``build/venv``
   * - lint
     - Verilator ``-Wall`` and slang on the shipped build and on every
       testbench, with the testbench waivers and their reasons in ``dv/lint``
   * - test
     - every unit and top-level test, each printing its own figures
   * - elab
     - reads the design into Yosys and fails on a latch, a combinational
       loop, or an undriven or multiply driven net
   * - formal
     - the SymbiYosys proofs in ``formal/``
   * - formal-sva
     - the concurrent-assertion twins of the proofs in Verilator
   * - mutants
     - the 51 rows of ``dv/mutants/mutants.tsv`` (deliberate test bugs in the
       RTL, applied to copies of the tree) against their tests
   * - coverage
     - the unit and top-level tests of ``COV_RUNS`` in ``dv/cov/cov.mk``
       (Goderich-DBF test plan, section 4), with the coverage file that each
       run writes merged by verilator_coverage, failing when a unit of ``rtl/``
       is below 90% of lines or of branches (section 1.1) or on a cover
       point of the test plan without a hit

The report of make coverage, ``build/cov/report.txt``, gives the figures per
unit (section 1.1) and the tests that hit each point. Every simulation build
carries ``COV_FLAGS``, so make test and make coverage share one build and one
run of each test. The 64-frame run, the reduced configuration, the proof
twins, the netlist testbench and the mutant copies are built without it, and
``make COV_FLAGS= test`` builds everything without it.

The unit tests are listed in the test plan (section 1) and the top-level tests
in its section 2. make test-plan, part of make test, fails when a test target,
formal task, assertion twin, check or cover point has no line in the test
plan, or when a test of TOP_KNOWN or a task of FORMAL_KNOWN is not named in
the known issues of the README.

A new top-level test is a task in a ``dv/tb/gdb_tests_*.svh`` file, started
through ``GDB_TB_TEST`` in the dispatch of ``dv/tb/gdb_tb_top.sv`` and named in
``TOP_NAMES`` of ``dv/tb/top.mk``.

1.1 Coverage per unit
---------------------

make coverage merges the coverage files of the runs into
``build/cov/merged.dat``, and ``dv/cov/cov_report.py`` sums that file per
unit. A unit is a folder of ``rtl/`` (the shared cells of ``rtl/common`` form
one), or a file at the top of ``rtl/`` with records of its own. A new folder
is a unit without a change to the report, and it fails until a test with
coverage reaches it. Every unit must reach 90% of lines and 90% of branches
(COV_MIN) after the exclusions below.

Lines and branches are counted once per source location, not per instance.
A line is covered when any instance executes it in any run, as in the lcov
output of verilator_coverage. The branches are both arms of every ``if`` and
conditional operator and every case item, and a branch is covered when any
instance takes it in any run. A unit's figure therefore does not depend on
how many copies of it a testbench holds (three tiles in the chain
testbench), and a branch that is constant in one parameter set of a module
counts once with the instances that take it. The lcov file
``build/cov/merged.info`` is still written for viewers, but it counts every
point of a line that has more than one point as a branch, once per instance,
and its branch figures are not those of the report.

The run fails when a unit is below the limit, when a folder of ``rtl/`` with
a SystemVerilog file has no records, when a coverage file is missing or a
record does not parse, or when an exclusion matches no point or its point is
hit. The report prints one row per unit with its lines, branches and
exclusions, then the design as a whole.

Testbenches, cover modules and the memory macro models are not instrumented
(``coverage_off`` lines of ``dv/cov/gdb_cov.vlt``). A line or branch of
``rtl/`` that no stimulus can reach is excluded in ``dv/cov/cov_exclude.txt``,
one block of four fields per exclusion. The fields are the file, a text found
on exactly one of its lines, the branch comment (``if``, ``else``,
``cond_then``, ``cond_else`` or ``case``) or nothing for the whole line with
every branch on it, and the reason. Because the line is found by its text, an
exclusion follows its line when the file is edited, and it fails when the text
goes. The following table lists the exclusions.

.. list-table:: Coverage exclusions
   :header-rows: 1

   * - File
     - Point
     - Reason
   * - ``rtl/cmd/gdb_cmd_exec.sv``
     - default item of the state case
     - reset and every transition assign one of the eleven named states, so
       the codes 11 to 15 of the four-bit state never occur

Verilator 5.052 leaves out the counter of an ``if`` arm that ends in a
``return``, so that arm reads zero however often it runs. The bank wrap of
``next_row`` in ``rtl/cmd/gdb_cmd_scrub.sv``, which every scrubber sweep of
test-scrub takes, is such an arm. It is left as a miss and not excluded,
because it is reachable.

The analysis twiddle ROM holds only the 127 exponents that the 256-point
transform forms (31 at the reduced configuration), so no line of fft_a is
unreachable.

2. Make variables
=================

The variables below change how the targets build and run. Each can be set on
the make command line.

.. list-table:: Make variables
   :header-rows: 1

   * - Variable
     - Default
     - Use
   * - FLOW_HOME
     - taken from the environment, and set by ``.ci/run`` to the flow's
       install folder when the environment has none
     - the OpenROAD flow folder holding ``platforms/asap7``, read for the
       ASAP7 Liberty files by make elab, synth, pnr and the netlist targets
   * - COV_FLAGS
     - line and user coverage with the configuration and cover modules of
       ``dv/cov``
     - coverage of every simulation build, empty for none
   * - VSIM_JOBS
     - unset
     - compile jobs of each Verilator build, in place of the job slots of
       make
   * - VSIM_OPT
     - ``-O1``, and ``-O0`` for the builds of ``VSIM_QUICK`` and the reduced
       top-level build
     - C++ optimisation of the simulation builds
   * - VSIM_OPT_SLOW
     - ``-O0``
     - C++ optimisation of their slow-path code (constructors and the
       coverage registration)
   * - VSIM_CPP_LIMIT
     - 12 MB
     - largest generated C++ file of the full-size top-level and chain
       builds
   * - CCACHE
     - ccache when make finds it
     - compiler cache of the simulation builds, kept in ``build/ccache``
   * - CHAIN1_THREADS
     - 1
     - Verilator threads of the 64-frame build
   * - FORMAL_JOBS
     - one per core
     - proof files run at once
   * - FORMAL_EXCLUDE
     - empty
     - proof files left out of make formal
   * - MUTANT_JOBS
     - one per core, at most four
     - mutant tests run at once
   * - MUTANT_TESTS
     - the unit tests listed in ``dv/mutants/mutants.mk``
     - tests whose mutant rows run
   * - SYNTH_DEFINES
     - empty
     - defines for synthesis (GDB_REDUCED for the layout configuration)
   * - NETLIST_TEST
     - single
     - test of make netlist-single
   * - NETLIST_TESTS
     - single, commit and sched-driver
     - tests of make netlist-test after netlist-x
   * - NETLIST_TB_SRC
     - the package and the converted netlist
     - design sources of the netlist testbench
   * - NETLIST_TB_BLD
     - ``build/netlist/top``
     - build folder of the netlist testbench
   * - NETLIST_CELLS_IN
     - ``build/netlist/synth/gdb_top.v``
     - netlist whose cell types make netlist-cells checks

3. CI script
============

``bash .ci/run`` runs the test command from a clean clone. It stops when a
tool of the machine image is missing, and it installs the Python venv module
and ccache where the machine lacks them. A machine without ccache and without
a package source still runs every check, with every build compiled without
the cache. The test command runs as ``make -k -O``, so every target still
runs after one fails and the output of each job is kept together. At the end
the script prints each make error line of ``build/ci.log`` with the 25 lines
before it.

The 64-frame run is the longest job of CI and sets its length on a small
machine, so ``.ci/run`` names test as the first goal, test names
test-top-hitless first, and test-top-hitless builds its testbench inside its
own recipe. make starts the recipe of a target whose prerequisite it has just
built only on its next pass over the goals, after it has started every other
job it can reach. With the build as a prerequisite the 64-frame run started
last.

3.1 CI runs
-----------

The runs of ``bash .ci/run`` on a clean clone are listed in the following
table. CPU time is that of the whole run, and the load column names the jobs
that shared the machine with it.

.. list-table:: CI runs
   :header-rows: 1

   * - Commit
     - Cores
     - Wall time
     - CPU time, user and system
     - Load beside it
     - Result
   * - ca733a6
     - 8
     - 43.1 minutes (2,584 s)
     - 12,760 s (213 minutes) user, system not recorded
     - one layout, and a second for the first 13 minutes
     - passed, exit status 0
   * - e6acca1
     - 2
     - 64.0 minutes
     - 7,283 s user and 301 s system
     - not recorded
     - every target passed but test-plan and coverage, which failed because
       the test plan then lacked the covariance names
   * - b925360
     - 2
     - 61.5 minutes (3,687 s)
     - not recorded
     - one layout on two other cores, and builds and flows of other jobs on
       the remaining four, at a load of 9 to 15
     - passed
   * - 2b9def3
     - 8
     - 36.3 minutes (2,178 s)
     - 8,016 s user and 468 s system
     - one layout, an eqy run, the netlist X check and two flows up to global
       routing, at a load of 13 to 22
     - passed
   * - f2a0161
     - 2
     - 67.4 minutes (4,046 s)
     - 7,577 s user and 486 s system
     - one layout on two other cores, and for the first minutes a layout and
       a netlist build of other jobs, at a load of 4 to 10
     - passed
The run of ca733a6 was timed with ``/usr/bin/time`` and an empty HOME. Its
largest process peaked at 5.2 GB. make mutants killed 41 of the 42 rows of
that tree in 1,705 s, and the waived m38 survived. make formal passed its 16
tasks, none of them known failures. make coverage passed with 99.7% of the
lines and 99.5% of the branches of the design, the lowest units being bfm at
96.7% of lines and csc at 95.7% of branches, and with 114 of 114 cover points
hit. Commit e6acca1 holds gdb_covar and its unit test but comes before the
top-level and chain covariance tests.

Every run since b925360 used a clean clone and an empty HOME, the two-core
runs pinned to cores 0 and 1 with ``taskset -c 0,1`` on the eight-core
machine, so the jobs beside them ran on the other six cores. The run of
2b9def3 peaked at 5.2 GB in one process, killed 49 of the 51 mutant rows in
1,460 s with m38 and m49 surviving as waived, passed the 16 proof tasks, and
reached 99.6% of the lines and 99.5% of the branches with all 140 cover
points hit. Commit 2b9def3 adds the covariance review edits of gdb_covar and
four top-level covariance tests to b925360, which added about 150 s of CPU
time. Commit f2a0161 runs the same tests and RTL as 2b9def3, and its run gave
the same mutant, proof and coverage figures, with make mutants at 1,321 s.
The commits after it change only documents and layout scripts.

3.2 CPU time by part
--------------------

The CPU time of a CI run is split by part in the following table. The
simulation runs are those of the log of the run of ca733a6 (section 3.1),
where Verilator prints the CPU time of each run. Every other part was run
again on commits 9cfa877 to e6acca1, one make target or script at a time under
``/usr/bin/time``, each in a build folder of its own with an empty object
cache, on the shared machine at a load of 9 to 19 on eight cores. CPU time is
user and system time together.

.. list-table:: CPU time of the parts of a CI run
   :header-rows: 1

   * - Part
     - Jobs
     - CPU time
   * - Top-level tests, coverage build
     - 50 runs
     - 2,338 s (log)
   * - Three-tile chain tests, coverage build
     - 5 runs
     - 1,361 s (log)
   * - 64-frame run
     - 1 run
     - 1,088 s (log)
   * - Unit and reduced tests
     - 20 runs
     - 112 s (log)
   * - Mutants (make mutants, two tests at once)
     - 12 base runs and 42 rows
     - 1,440 s, 1,050 s of wall time
   * - Proofs (make formal, one file at a time)
     - 10 files, 16 tasks
     - 499 s
   * - Top-level testbench build
     - 1 build
     - 325 s
   * - Three-tile chain build
     - 1 build
     - 654 s
   * - One-tile chain build
     - 1 build
     - 280 s (section 9)
   * - Reduced top-level build and its three runs
     - 1 build
     - 318 s (section 3.3)
   * - Unit builds and runs, without test-cmd, test-fft_s and test-mon
     - 12 builds
     - 631 s (earlier timing)
   * - Assertion twins (make formal-sva)
     - 8 builds
     - 273 s (section 3.3)
   * - Testbench lint (make lint-tb)
     - 16 Verilator and 16 slang runs
     - 224 s
   * - Model and Python checks (test-model, test-py, test-py-fdly,
       test-plan, test-regs, test-fdly-tables)
     - 6 targets
     - 56 s (earlier timing)

The simulation runs take about half of the CPU time and the mutants about a
seventh. Mutant m23 took 941 s of wall time in the run of ca733a6 and now
takes 181 s, because the mutant builds keep the RAM cells out of line (section
4.5). Timed alone, the mutant group of test-fft_a (base run and five rows)
took 282 s of CPU time, against 558 s with the cells inline.

Every top-level test runs once. make test and make coverage name the same test
targets in one make, and the coverage file that the test run writes is the one
that make coverage merges, so the log holds one PASS line per test. make test
and make coverage build the top-level testbench with coverage and at the
reduced size, the three-tile and one-tile chains and every unit testbench.
make formal-sva builds one model per twin and make mutants one per base run
and row, and no two of these models share their sources and flags. The mutant
base runs build the unit testbenches of ``MUTANT_TESTS`` that have rows a
second time, without coverage and from a copy of the tree. The copy's paths
are written into the generated C++, so no object of the main builds can serve
them. A mutant row runs Verilator over its whole unit testbench and compiles
the generated files whose text changed. It never builds a top-level model.

The base runs repeat tests that make test runs on the same sources, and they
took 763 s of wall time of the mutant run in the table. With them left out,
make mutants took 1,335 s of CPU time (7% less) and 1,032 s of wall time.
The first row of each test then compiled its whole model, and the rows of
test-cmd whose mutated line leaves the model's class header alone found no
unmutated objects in the cache, so m30 took 160 s in place of 17 s. The base
runs also check each test in the build configuration of its rows, so they
stay.

The proofs were timed one file at a time. gdb_fifo (124 s, most of it in its
two RAM tasks with bitwuzla), gdb_csc_progress (120 s), gdb_own (62 s),
gdb_csc_order (59 s) and gdb_sw (58 s) take the most. With yices in place of
bitwuzla, the RAM tasks of gdb_fifo and the proof of gdb_own were still open
at a limit of 400 s and the induction of gdb_csc_progress after 5 minutes, so
the engines stay. Induction at depth 2 in place of 3 passed for
gdb_csc_progress, gdb_csc_order and the RAM tasks of gdb_fifo, but took 128 s,
60 s and 142 s, no less than at depth 3, so the depths stay as well. Of the
testbench lint, the chain testbench takes 137 s (89 s of it in Verilator,
which elaborates three tiles), the top-level testbench 42 s and each unit
testbench 1 to 8 s.

The object cache served 950 of the 2,677 compiles of the run of ca733a6
(``ccache -s``), mostly the runtime library and C model objects of builds
with the same flags and the unchanged files of the mutant rows. A cache kept
from one CI run to the next would serve every unchanged file, but then a CI
run would no longer show the cost of a clean build, so it is not used.

3.3 Build optimisation of the short runs
----------------------------------------

The builds whose runs take a second or two now compile at ``-O0`` (section
4.2). Each target of the following table was timed at ``-O1`` (the tree
before the change) and at ``-O0`` as in section 3.2, with both runs side by
side, and the CPU time is user and system time together. Every test printed
the same PASS lines in both, and the coverage files of test-fdly, test-sw,
test-cmd-cal, test-bfm and test-scrub were the same apart from their paths.

.. list-table:: CPU time at -O1 and -O0
   :header-rows: 1

   * - Target
     - ``-O1``
     - ``-O0``
   * - test-fdly (two builds)
     - 123.9 s
     - 83.8 s
   * - test-sw
     - 45.1 s
     - 36.9 s
   * - test-cmd-cal
     - 10.3 s
     - 7.4 s
   * - formal-sva (eight builds)
     - 293.5 s
     - 273.3 s
   * - Reduced top-level build and test-top-reduced-single, -commit and
       -sched-driver
     - 535.8 s
     - 318.4 s
   * - Total
     - 1,008.6 s
     - 719.8 s

test-top-reduced-commit and -sched-driver went from 0.8 s and 3.5 s to 8.6 s
and 18.9 s, and the runs of the twins from 1.3 s to 10.9 s in all. The other
unit testbenches were timed the same way and stay at ``-O1``. At ``-O0``,
test-bfm went from 82.3 s to 70.4 s, test-csc from 60.6 s to 49.8 s,
test-pfb_a from 42.6 s to 36.6 s and test-pfb_s from 67.6 s to 55.7 s, but
their mutant rows (16 of them) run the test again after a build that compiles
only a few files, and their runs took 4 to 11 s longer. test-fft_a went from
81.5 s to 84.4 s, test-ingress from 39.1 s to 50.3 s and test-scrub from
67.2 s to 89.3 s, and test-ctrn stayed at 10.2 s. The mutant group of test-fft_a
took 840.5 s at ``-O1`` and 832.4 s at ``-O0``, because the slow-path files of
m23 compile at ``-O0`` either way. The change saves about 290 s of a CI run,
or about 2%, plus the base runs of the fine delay and switch mutants.

4. Simulation builds
====================

The Verilator build of each testbench takes its compile jobs from the job
slots of the make that runs it, so ``-j`` bounds every compile at once.
``VSIM_JOBS`` gives each build a job count of its own instead.

4.1 Generated file size
-----------------------

The top-level testbench starts every test through ``GDB_TB_TEST``, which runs
it in a fork of its own. Verilator emits a fork branch as a function of its
own and then splits the generated C++ into files that compile in parallel. A
test called directly is inlined into the main block, and with every test
inlined there one 11 MB file compiled on one core for about 30 minutes.
Without coverage, the largest generated file now holds 1.5 MB. The whole build
of ``build/top/Vgdb_tb_top`` (the prerequisite of every ``test-top-*``
target) takes 325 s of CPU time with coverage (section 3.2).

The full-size top-level build and the chain builds fail when a generated C++
file is larger than ``VSIM_CPP_LIMIT``. The reduced top-level build is not
checked. With coverage, the coverage registration fills slow-path files of
7.6 MB (top testbench) and 11 MB (three tiles).

4.2 Optimisation
----------------

Every simulation build compiles its slow-path code at ``-O0``
(``VSIM_OPT_SLOW``) and the rest at ``-O1`` (``VSIM_OPT``). The 64-frame build
(``build/chain/chain1``) sets ``VSIM_OPT := -O2`` for itself, because its run
takes far longer than its build. The top-level testbench stays at ``-O1``.
Timed as in section 3.2, its build took 881 s of CPU time at ``-O2`` against
589 s at ``-O1``, and test-top-sched-edge-head (87.8 s against 85.9 s),
test-top-fdly-settle (94.9 s against 95.2 s) and test-top-mid (10.8 s against
11.6 s) ran no faster, with the same PASS lines. In a profile of test-top-mid
(``perf record``), 12% of the run went to two assertion control queries of
the Verilator runtime library (``VerilatedContext::assertCtlGet`` and
``assertOnMask``), which every assertion calls and which the compiler cannot
inline into the model, because they sit in ``verilated.cpp``. With the
runtime library alone compiled again at ``-O2`` their share stayed at 12%,
and at ``-O3`` it fell to 8.7%. That gain of about 3% of a run is smaller than
the spread of repeated timings of test-top-mid on the loaded machine (8.6 s to
11.9 s), so the library stays at ``VSIM_OPT``.

The command unit testbench builds at ``-O0`` (``dv/unit/cmd/unit.mk``),
because its model compiles for minutes and its test runs for seconds. Its
cycle watchdog ends a hung mutant at ten times the length of a passing run.

The builds whose runs take a second or two compile at ``-O0`` throughout as
well. These are the targets of ``VSIM_QUICK`` in the Makefile (test-fdly,
test-sw, test-cmd-cal and the assertion twins of make formal-sva) and the
reduced top-level build. A model at ``-O0`` compiled in 7 to 45% less CPU
time than at ``-O1`` but ran about ten times slower (section 3.3), so the
other unit testbenches stay at ``-O1``. Their runs take longer, or their
mutant rows run the test again after every build. The mutant rows run the
same targets on their copies of the tree and therefore build the same way.

4.3 Object cache
----------------

Every simulation build compiles through ccache when make finds it, with the
cache in ``build/ccache``. A clean clone starts with it empty, and builds with
the same compiler flags share the objects of the runtime library and the C
model.

The rows of one mutant test run in turn on the copy of the tree of its base
run and in the same build folder. The generated C++ then carries the same
paths, and only the files that the mutated line changes are compiled again
(section 9). In the command unit a mutated line usually renumbers temporaries
in the model's class header, which every file includes, so its rows still
compile most of the model. Before each row the simulator binaries of the
folder are removed, so a row whose build fails is still no kill. The runner
prints the wall time of every base run and row.

4.4 SECDED table
----------------

Verilator evaluated the SECDED column table again at every reference inside
``check_table`` of ``gdb_secded_pkg``. This took about 40 s of CPU time in the
elaboration of every build and lint holding a SECDED encoder or decoder (the
beamformer, command and scrubber units, the top-level, reduced and chain
builds, three proof twins and every mutant row of those units). The function
now reads a local copy of the table, which holds the same value, and the
Verilator step of the command unit build (test-cmd) went from 43 s to 12 s.

4.5 Memory cells in mutant builds
---------------------------------

Every mutant build, base runs included, reads a Verilator configuration that
keeps the RAM cell wrappers gdb_ram_rf_cell and gdb_ram_sp_cell out of line.
``run_mutants.sh`` writes it into its build folder and passes it as
``VSIM_EXTRA``, so the mutant builds stay without coverage. Row m23 shifts the
delay of each butterfly stage of gdb_fft_a left instead of right, and its
delay lines hold 130,560 words in place of 255, nearly all of them in macro
cells. With every cell inlined, the Verilator step of the row wrote 278 MB of
C++ in 222 files in 121 s, and the row took 941 s in the CI run of ca733a6.
With the cells out of line it writes 25 MB in 65 files, and the row is
killed at time 0 by the assertion DelayPow2 of gdb_fft_a_bf after a build of
about three minutes.

The main builds keep the cells inline. With them out of line, the top-level
testbench (coverage build) compiled 60 MB of C++ in place of 88 MB in 316 s
of CPU time against 325 s, but test-top-single took 18.4 s against 13.6 s.

5. Proofs and mutants
=====================

make formal runs at most one proof file per core (``FORMAL_JOBS``) and make
mutants one test per core (``MUTANT_JOBS``, at most four). make formal-<name>
runs every task of one proof file, ``formal/gdb_<name>.sby``, and fails unless
each task passes. The cascade progress, bank change, ownership and calibration
proofs close in the times given in the following table.

.. list-table:: Proof times (make formal)
   :header-rows: 1

   * - Proof
     - Method
     - Time
   * - cascade progress (``formal/gdb_csc_progress.sby``)
     - induction at depth 3
     - about seven minutes
   * - bank change (``formal/gdb_bank.sby``)
     - induction at depth 3
     - under a minute
   * - feeder bin ownership (``formal/gdb_own.sby``)
     - induction at depth 2 with bitwuzla, at the reduced configuration
     - two to four minutes
   * - calibration adoption (``formal/gdb_cal.sby``)
     - induction at depth 2, and a cover task to depth 24 that reaches every
       outcome within 7 cycles
     - about 10 s and 20 s (16 s for make formal-cal)

The proofs' wall-clock limits (20 to 50 minutes) and the mutants' limit of an
hour per build and run are set far above these times, because CI can run on
two busy cores. make formal-eqy proves the two waived mutants equal to the
original with eqy and is not part of CI. With ``JOBS=4`` on four cores, m38
took 382 s for 547 partitions and m49 698 s for 968 partitions (make
formal-eqy, commit 47ef6c3). On commit 2c023db, which holds the later edits of
gdb_covar, both were proved again with ``JOBS=2`` beside other jobs, m38 in
306 s and m49 in 1,488 s, 30 minutes of wall time in all.

6. Synthesis and timing
=======================

make synth and make synth-<unit> synthesize and time the design on ASAP7
outside CI, before placement and at the slow corner. OpenSTA first times the
netlist as synthesized (``sta.log``). ``syn/repair.tcl`` then runs the
pre-placement round of OpenROAD's ``repair_design`` on it, which buffers
high-fanout nets by gain and resizes their drivers with the dont_use list of
the flow, and writes ``<top>_repaired.v`` beside it. The same timing script
then reports that netlist (``sta_repaired.log``), and both summaries are
printed. make sta-<unit> repeats the timing, the repair and the second timing
on the netlist already in ``build/synth/<unit>``.

The whole tile is mapped one unit at a time, so a net that crosses a unit
boundary reaches the first report without a buffer tree, and the second shows
it buffered as a layout would. Without placement the repair works from the
gain of each net alone (on gdb_csc at full size it inserts 992 buffers), and
neither figure holds wire delay.

6.1 Full-size results
---------------------

The latest runs at full size are listed in the following table, all at
3.125 ns at the slow corner before placement. Each unit run is make
synth-<unit>, and the whole tile is make synth with the reset tree cut. The
RTL of each design is the shipped RTL on the commit given, except that
gdb_covar on commit 3abd7b5 differs in the form of one assertion, and
gdb_csc and gdb_sw on commit a00daaf come before the upstream beat fixes of
gdb_csc and the disable fix of gdb_sw.

.. list-table:: Full-size synthesis and timing
   :header-rows: 1

   * - Design
     - Commit
     - Cells as synthesized
     - Worst setup slack as synthesized
     - After the pre-placement repair
   * - gdb_top
     - e6acca1
     - 1,369,032
     - +1,146 ps
     - +1,032 ps
   * - gdb_bfm
     - a00daaf
     - 254,822
     - +396 ps
     - +397 ps
   * - gdb_cmd
     - 753c3a9
     - not recorded
     - +246 ps
     - +163 ps
   * - gdb_covar
     - 3abd7b5
     - 30,769
     - +1,030 ps
     - not recorded
   * - gdb_csc
     - a00daaf
     - 8,299
     - +777 ps
     - +809 ps
   * - gdb_fdly
     - a00daaf
     - 58,850
     - +926 ps
     - +880 ps with 66,166 cells
   * - gdb_fdly at GDB_REDUCED
     - a00daaf
     - 15,178
     - +1,021 ps
     - +948 ps with 16,975 cells
   * - gdb_mon
     - a00daaf
     - 8,894
     - +880 ps
     - +855 ps
   * - gdb_sw
     - a00daaf
     - 105,799
     - +1,597 ps
     - +1,417 ps

Hierarchical synthesis builds no buffer tree for a net that leaves one module
and fans out in others, and no figure of the table holds wire delay. A scan
of the netlist of commit 876d307 found such nets left with positive slack: the
flush of gdb_fft_s (69 loads) and of gdb_fft_a (32), the sign bits of the
monitor sums (57 loads in gdb_cmd_wr), and the history write words of
gdb_pfb_s and gdb_pfb_a (104 and 52 macro pins). ENABLED, which then drove 33
loads in 12 modules from one flop, now leaves gdb_cmd_regs as one flop copy
per unit. Each copy loads the next value of ENABLED, so every unit still sees
it in the cycle of datasheet section 2.2. A register at each receiving unit
would make the flushes a cycle late against that section, so the other nets
were not changed. On commit 9b28977 the synthesis of the whole tile took
5,984 s and its timing 276 s on the loaded machine, and on earlier RTL the
repair took 20 minutes at 6.2 GB.

The worst path of gdb_cmd starts at input port ``bfm_pos_i`` (frame bit 0)
with the 1,040 ps input delay of the unit constraints. It runs through the
32-bit frame subtraction of the scheduler's late check and the commit
decision into the frame register of the armed commit (``sched_o``). The
margin varies between runs, and another run on the same RTL gave +106 ps. No
RTL fix was made. Registering ``bfm_pos_i`` at the unit would need the late
decision one cycle ahead, to keep the cycles of interface section 2.4 that the
cycle tests check. The layout piece gdb_cmd.sched meets the clock at the
reduced configuration (section 7.2). make synth-gdb_bfm takes about 20 minutes
at 1.3 GB, and the other units 1 to 6 minutes.

The worst path of gdb_fdly runs from the sample input through the delay
select and the ``c x d`` product into the phase register of a rotator, the
first pipeline register. The full-size run took 4.6 minutes at 0.5 GB.

The written flags of the switch buffer (datasheet section 3.6) are 8,192 flops
with their decoders and read multiplexers, and they add 8,192 loads to the
reset net. They take gdb_sw from 64,978 to 105,799 cells and from 30,603 to
36,664 um2 on commit a00daaf. The smaller figures come from a copy whose read
data select ignores the flags, so that synthesis removes them.

7. Layout
=========

make pnr lays out the reduced configuration (``GDB_REDUCED`` in ``gdb_pkg``)
with the stock OpenROAD flow on ASAP7 at 3.125 ns, from ``syn/config.mk`` and
``syn/gdb_top.sdc``, outside CI. Even reduced, gdb_top holds about a hundred
real multipliers and is far past the 40,000 cells the flow can route here.
Each unit under that limit is therefore laid out whole as its own top, and
gdb_cmd, gdb_pfb_s, gdb_bfm and gdb_fft_s, which are over it, are laid out by
their sub-modules (section 7.1). The list ``PNR_UNITS`` holds every unit and
piece. Those of ``PNR_ALONE``, gdb_pfb_s.core and gdb_bfm.tables, run first
and one at a time, because their detailed routers take most of the memory of
the machine (section 7.4). The others follow two at a time (``PNR_JOBS``) in
the order of the gdb_cmd pieces, gdb_csc, gdb_sw, gdb_mon, gdb_ctrn,
gdb_ingress, gdb_fft_a, gdb_pfb_a, the other gdb_pfb_s pieces, gdb_bfm.dot,
the gdb_fft_s pieces, gdb_fdly and gdb_covar. Every layout runs even when
another misses, and make pnr fails when any one of them fails. make pnr-<name>
runs one unit or piece into ``build/pnr/<name>``. The flow goes on from the
last step it finished there and redoes a step only when its inputs are newer,
so a layout whose settings change needs its folder removed first. make
pnr-synth-<name> runs only its synthesis, times the netlist before placement
with ``syn/sta.tcl`` and prints the cell count and the worst setup slack. make
pnr-grt-<name> runs the flow through global routing only and prints the wall
time and peak memory of each step. A unit or piece over 40,000 cells is
synthesized and timed before placement instead of laid out, and counts as a
miss. The core utilization is 40% but where ``PNR_UTILIZATION_<name>`` sets it
lower: for gdb_ctrn, gdb_bfm.tables (35%) and gdb_pfb_s.core, whose many
macros and their halos would fill most of the core, for gdb_fft_s.comm7, whose
register file macros are taller than that core, for gdb_pfb_s.rot and three
gdb_cmd pieces with more port bits than pin slots on the edge of that die, and
for gdb_cmd.sweep, which is too small for it. gdb_sw takes 50%, above the
default, because its rows were 30% full at 40% and a smaller die holds fewer
power grid cuts for the detailed router (section 7.4).

The hold repair after clock tree synthesis and global routing keeps the flow's
default margin, except where ``PNR_HOLD_MARGIN_<name>`` in ``syn/pnr.mk`` gives
one in ps (``HOLD_SLACK_MARGIN`` of the flow). gdb_fft_s.comm7 takes 20 ps,
because the write address of one of its register file macros, whose clock pin
sits late in the tree and which needs 50 ps of hold, missed by 7.4 ps at the
fast corner after detailed routing without a margin. gdb_pfb_s.core takes the
same margin, because the address pins of its coefficient RAMs need the same
hold and are the last to meet it at the fast corner, and so does
gdb_bfm.tables, which ended global routing with -0.7 ps on the write data of a
map RAM without it.

The flow places the macros itself, except where ``PNR_MACROS_<name>`` names a
placement script (``MACRO_PLACEMENT_TCL`` of the flow). Every pin of the
macros of gdb_pfb_s.core is on one long edge, on M4, so its script puts them
in two rows with a channel of 12 um in front of each pin edge. The clock,
address and write data pins of both rows face the band between them, and the
read data pins face the die edge. ``PNR_PIN_DISTANCE_<name>`` spaces the ports
of a piece at least that many um apart (``-min_distance`` of the pin placer),
and gdb_pfb_s.core takes 0.4 um for its 1,165 ports.

``PNR_HALO_<name>`` gives the macro halo of the flow's own placement
(``MACRO_PLACE_HALO``), in um left and right, then top and bottom. The flow
stacks the 60 macros of gdb_bfm.tables in columns, and with the default of 2
um the pin edge of one column faced the back of the next 4 um away. At 25%
utilization the clock tree then reached its macros 210 to 770 ps after the
clock port, and the hold repair of the paths from the input ports stopped at
its buffer limit with -328 ps. With a 6 um halo every pin edge has a 12 um
channel, and at 35% the die is 255 um square instead of 302 um, so the macros
meet their clock 225 to 425 ps after the port and the hold repair after clock
tree synthesis closes.

The constraints give separate minimum and maximum delays to every port of the
laid-out top but the clock. A unit's reset port is timed like its other
inputs, buffered after placement and checked for recovery and removal at both
corners. Only the timing before placement by ``syn/sta.tcl`` (make synth and
make pnr-synth-<name>) cuts the synchronized reset, because there it is one
unbuffered net.

The flow does not time through the asynchronous clear pins of the flops, so
the path from a unit's reset port through them to a cascade or feeder output,
which starts at the clock edge that moves the tile's synchronizer, is timed
only by ``syn/sta.tcl`` before placement. It times that path in every unit or
piece with such outputs, and in gdb_cmd.regs, whose enable copies gate the
cascade TREADY, and prints its slack after the summary. On commit 125ce7e the
slack was +810 ps in gdb_csc, +802 ps in gdb_pfb_s.core and +917 ps in
gdb_cmd.regs, with an ideal reset net and no wire delay.

``syn/pnr_check.py`` reads the flow reports of each unit and fails on any of
the following:

- an unrouted net or a router DRC violation
- negative setup, hold, recovery or removal slack at the slow (WC) or the
  fast (BC) corner
- a writable array left in flops past 4,096 bits
- a missing report or section
- no netlist from the flow's synthesis, which is what a failed synthesis
  leaves
- a signoff, routing or finish report older than that netlist, which an
  earlier layout left

7.1 Layout by sub-module
------------------------

A piece is one sub-module instance of a unit, laid out as a top of its own and
named ``<unit>.<instance>``. The flow reads the whole RTL with the piece's
module as ``DESIGN_NAME`` and, through ``VERILOG_TOP_PARAMS``, the parameters
that the unit gives that instance at the reduced configuration
(``PNR_TOP_<piece>`` in ``syn/pnr.mk``). A module synthesized as top takes its
declared defaults, so these values must follow ``gdb_pkg``, ``gdb_pfb_s_pkg``
and ``gdb_fft_s_pkg`` when the reduced dimensions change. The ports of a piece
are constrained like those of a unit.

The pieces of the four split units are listed in the following table.

.. list-table:: Pieces of the units laid out by sub-module
   :header-rows: 1

   * - Unit
     - Pieces
     - Module
     - Parameters
   * - gdb_cmd
     - gdb_cmd.regs, .cnt, .scrub, .sweep, .shadow, .ring, .wr, .exec,
       .sched, .fetch
     - gdb_cmd_<piece>
     - none
   * - gdb_pfb_s
     - gdb_pfb_s.core
     - gdb_pfb_s_core
     - none
   * - gdb_pfb_s
     - gdb_pfb_s.rot
     - gdb_pfb_s_rot
     - none
   * - gdb_pfb_s
     - gdb_pfb_s.sum_re, gdb_pfb_s.sum_im
     - gdb_pfb_s_sum
     - Imag 0, Imag 1
   * - gdb_bfm
     - gdb_bfm.tables
     - gdb_bfm_tables
     - none
   * - gdb_bfm
     - gdb_bfm.dot
     - gdb_bfm_dot
     - none
   * - gdb_fft_s
     - gdb_fft_s.in
     - gdb_fft_in
     - Stages 9, PosW 8, DataW 72, TagDepth 3
   * - gdb_fft_s
     - gdb_fft_s.bf0 to gdb_fft_s.bf8
     - gdb_fft_s_bf
     - Stage 0 to 8
   * - gdb_fft_s
     - gdb_fft_s.comm0 to gdb_fft_s.comm7
     - gdb_fft_s_comm
     - Delay 2^s for comm<s>, 1 to 128

The two dot products of gdb_bfm are the same netlist, so gdb_bfm.dot stands
for both. gdb_cmd.wr sits one level further down than the other pieces, as
the instance u_wr of gdb_cmd_axi (``u_cmd.u_axi.u_wr`` in gdb_top).
gdb_pfb_s_core holds every register, RAM and FIFO of gdb_pfb_s outside the
tap rotation and the two sums, so the file of gdb_pfb_s contains only the
wiring between its pieces and the flush inverter. Note that the history RAM
outputs leave gdb_pfb_s.core unregistered on their way to gdb_pfb_s.rot.

Some logic of the other split units is in no piece and is not laid out: the
logic of the unit's own file (pipeline and output registers, event and status
wiring), and the modules there without a clock, which are the SECDED decoders
of gdb_bfm and the table port arbiter of gdb_cmd. Two clocked modules of
gdb_cmd are in no piece either. gdb_cmd_axi is the memory port, with the read
arbitration, the read-data routing and the timing of the stats block write,
and only its instance of gdb_cmd_wr is laid out (gdb_cmd.wr). gdb_cmd_cal
keeps CAL_STATUS and sends the adoption requests to the ingress. Timing
across a piece boundary rests on the port constraints, as it does across a
unit boundary.

7.2 Layout results
------------------

The 43 layouts of ``PNR_UNITS`` are listed in the following table: nine units
whole, and 10 pieces of gdb_cmd, 4 of gdb_pfb_s, 2 of gdb_bfm and 18 of
gdb_fft_s. Every one passed every check that ``syn/pnr_check.py`` made at the
time of its run, with no unrouted net and no router DRC violation. Each row
gives the cells after the flow's synthesis, the worst slacks in ps at the slow
(WC) and fast (BC) corner, and the commit, wall time and router memory of the
latest run.

make pnr as a whole was not run here. Each layout ran as make pnr-<name>, one
to five at a time beside other jobs. The rows of commit 1dbd9b2 ran with the
RTL and the layout settings of that commit, which the later commits keep: they
change only how make pnr treats a failed synthesis and an empty list, and the
documents. The RTL has not changed since commit e5deb33, and the layout
settings changed at 1dbd9b2 for gdb_bfm.tables only (its halo, utilization and
hold margin). The other rows were not laid out again after that change. For
those marked "same netlist", the flow's synthesis of the unit or piece on
commit 6e7a414, whose RTL is the shipped RTL, gave the same netlist as on the
commit of its run. "Earlier" stands for one of commits 5ff6173, 44d0c82,
9b28977, 4963759, f5ba1fd and c8ccc54, which recorded these runs together, and
the commit of the gdb_fft_s.bf3 run was not recorded. A memory figure is the
peak resident size of the detailed router, in GiB for the runs of 1dbd9b2 and
in GB as recorded for the earlier ones.

.. list-table:: Layouts of make pnr
   :header-rows: 1

   * - Layout
     - Cells
     - Setup WC, BC
     - Hold WC, BC
     - Run
   * - gdb_cmd.regs
     - 4,496
     - +563.4, +821.7
     - +30.6, +34.2
     - 1dbd9b2, 19 minutes, 2.8 GiB
   * - gdb_cmd.cnt
     - 36,445
     - +262.1, +613.7
     - +69.6, +44.7
     - b925360, 76 minutes; same netlist
   * - gdb_cmd.scrub
     - 6,204
     - +471.3, +788.6
     - +24.4, +38.2
     - 1dbd9b2, 24 minutes, 3.5 GiB
   * - gdb_cmd.sweep
     - 123
     - +1,732.3, +1,921.7
     - +82.6, +42.4
     - earlier, same netlist
   * - gdb_cmd.shadow
     - 7,522 and 4 macros
     - +195.8, +625.3
     - +14.8, +37.2
     - 546f825, 21 minutes; same netlist
   * - gdb_cmd.ring
     - 17,062
     - +69.5, +947.9
     - +39.4, +36.3
     - 1dbd9b2, 48 minutes, 6.0 GiB, in a second router run after the kernel stopped the first for memory
   * - gdb_cmd.wr
     - 6,508
     - +817.3, +940.6
     - +82.9, +37.7
     - 1dbd9b2, 60 minutes, 11.6 GiB
   * - gdb_cmd.exec
     - 3,604
     - +356.5, +722.6
     - +39.5, +37.1
     - 1dbd9b2, 15 minutes, 2.7 GiB
   * - gdb_cmd.sched
     - 604
     - +374.6, +726.9
     - +69.7, +42.5
     - earlier, same netlist
   * - gdb_cmd.fetch
     - 6,667
     - +814.5, +941.3
     - +27.4, +37.0
     - 1dbd9b2, 23 minutes, 2.9 GiB
   * - gdb_csc
     - 8,216 and 8 macros
     - +766.7, +918.7
     - +15.5, +8.2
     - 5f64d93, 18 minutes; same netlist
   * - gdb_sw
     - 38,554 and 8 macros
     - +1,096.2, +1,608.9
     - +53.8, +11.5
     - 65c4408, 65 minutes, 9.3 GB; same netlist
   * - gdb_mon
     - 9,519
     - +759.6, +1,491.5
     - +22.9, +37.9
     - 1dbd9b2, 30 minutes, 3.3 GiB
   * - gdb_ctrn
     - 1,388 and 32 macros
     - +1,313.5, +1,634.5
     - +34.8, +1.7
     - earlier, 31 minutes; same netlist
   * - gdb_ingress
     - 27,579 and 2 macros
     - +579.2, +1,431.0
     - +45.8, +18.2
     - 1dbd9b2, 60 minutes, 8.9 GiB
   * - gdb_fft_a
     - 34,207
     - +1,274.4, +1,861.7
     - +63.8, +28.9
     - 1dbd9b2, 67 minutes, 9.6 GiB
   * - gdb_pfb_a
     - 21,051 and 14 macros
     - +1,445.1, +1,842.1
     - +57.1, +1.9
     - 1a16e40, 77 minutes; same netlist
   * - gdb_pfb_s.core
     - 3,307 and 19 macros
     - +1,237.9, +1,579.5
     - +60.1, +6.3
     - 1dbd9b2, 50 minutes, 17.1 GiB
   * - gdb_pfb_s.rot
     - 3,391
     - +1,403.5, +1,776.7
     - +33.1, +55.8
     - earlier, same netlist
   * - gdb_pfb_s.sum_re
     - 19,458
     - +614.9, +1,416.5
     - +27.4, +46.6
     - 1dbd9b2, 48 minutes, 5.5 GiB
   * - gdb_pfb_s.sum_im
     - 19,458
     - +607.1, +1,414.0
     - +32.0, +45.5
     - 1dbd9b2, 46 minutes, 5.7 GiB
   * - gdb_bfm.tables
     - 7,329 and 60 macros
     - +358.0, +859.1
     - +81.7, +36.5
     - 1dbd9b2, 84 minutes, 20.4 GiB
   * - gdb_bfm.dot
     - 33,437
     - +559.8, +1,376.7
     - +47.6, +27.8
     - 1dbd9b2, 66 minutes, 9.2 GiB
   * - gdb_fft_s.in
     - 891
     - +858.7, +958.1
     - +25.6, +51.5
     - earlier, same netlist
   * - gdb_fft_s.bf0
     - 1,627
     - +991.5, +1,593.2
     - +72.3, +43.8
     - earlier, same netlist
   * - gdb_fft_s.bf1
     - 2,232
     - +1,277.6, +1,718.2
     - +12.2, +29.8
     - earlier, same netlist
   * - gdb_fft_s.bf2
     - 8,691
     - +1,041.4, +1,617.5
     - +20.2, +27.3
     - 01724ba, 35 minutes; same netlist
   * - gdb_fft_s.bf3
     - 10,027
     - +1,178.5, +1,686.9
     - +28.7, +29.8
     - not recorded, 16 minutes; same netlist
   * - gdb_fft_s.bf4
     - 10,624
     - +1,150.6, +1,659.7
     - +27.1, +32.3
     - 1dbd9b2, 18 minutes, 3.7 GiB
   * - gdb_fft_s.bf5
     - 10,586
     - +1,084.2, +1,627.4
     - +24.9, +28.4
     - 1dbd9b2, 25 minutes, 3.7 GiB
   * - gdb_fft_s.bf6
     - 10,749
     - +1,133.5, +1,646.3
     - +27.8, +26.7
     - 1dbd9b2, 30 minutes, 4.1 GiB
   * - gdb_fft_s.bf7
     - 11,188
     - +1,025.4, +1,579.9
     - +26.1, +27.0
     - 1dbd9b2, 36 minutes, 4.0 GiB
   * - gdb_fft_s.bf8
     - 11,477
     - +1,081.1, +1,635.5
     - +14.3, +28.2
     - 1dbd9b2, 38 minutes, 6.4 GiB
   * - gdb_fft_s.comm0
     - 355
     - +1,829.7, +1,968.3
     - +27.6, +34.2
     - earlier, same netlist
   * - gdb_fft_s.comm1
     - 448
     - +1,811.7, +1,955.6
     - +17.2, +31.9
     - earlier, same netlist
   * - gdb_fft_s.comm2
     - 601
     - +1,810.4, +1,955.1
     - +22.1, +33.1
     - earlier, same netlist
   * - gdb_fft_s.comm3
     - 897
     - +1,817.1, +1,954.9
     - +18.0, +30.7
     - earlier, same netlist
   * - gdb_fft_s.comm4
     - 1,485
     - +1,786.4, +1,943.2
     - +19.1, +28.7
     - earlier, same netlist
   * - gdb_fft_s.comm5
     - 2,652
     - +1,800.7, +1,945.9
     - +30.1, +28.7
     - earlier, same netlist
   * - gdb_fft_s.comm6
     - 4,961
     - +1,763.1, +1,924.4
     - +30.0, +26.6
     - earlier, 27 minutes; same netlist
   * - gdb_fft_s.comm7
     - 412 and 2 macros
     - +1,776.1, +1,931.8
     - +40.3, +9.6
     - earlier, same netlist
   * - gdb_fdly
     - 16,009
     - +785.6, +1,517.0
     - +35.7, +22.7
     - d0c65bc, 72 minutes, 5.4 GB; same netlist
   * - gdb_covar
     - 29,107 and 4 macros
     - +603.0, +1,456.4
     - +69.4, +4.1
     - 546f825, 67 minutes; same netlist

The layout of gdb_bfm.tables leaves a slew of up to 420 ps at the inputs of
four leaf buffers of its clock tree, and of 324 ps at one data buffer, over
the 320 ps limit of the platform (``6_finish.rpt``). One buffer drives the
leaf buffers of the macros across the 255 um die. The timing of the reports
includes that slew, and ``syn/pnr_check.py`` does not check slew.

7.3 Logic without a layout
--------------------------

The reduced gdb_top cannot be laid out whole. Before technology mapping it
holds 524,155 generic gates (make synth-gdb_top SYNTH_DEFINES=GDB_REDUCED, in
the design hierarchy of ``synth.log``), because 109 real multipliers remain:
32 in gdb_bfm, 32 in gdb_fft_s, 16 in gdb_pfb_s, 8 each in gdb_pfb_a,
gdb_fft_a and gdb_ingress, 4 in gdb_sw and 1 in gdb_mon. These counts come
from the RTL before gdb_fdly and gdb_covar, and the rotators of gdb_fdly add
nine multiplications at this configuration. The inverse FFT alone needs four
multipliers per stage after the first, so no set of dimensions that keeps
every unit comes under 40,000 cells. Mapped onto ASAP7 by make netlist-synth
on commit 52aed5a, before gdb_covar, the reduced tile is 482,816 cells
(section 8.5).

Four taps per branch is the smallest count the tap adder trees take, and every
tap costs two real multipliers in gdb_pfb_a and four in gdb_pfb_s. The 16
corner-turn RAMs (64 x 36 bits) and the four analysis coefficient RAMs (64 x
18 bits) of this configuration are under 3,072 bits but sit on macros, because
in flops they took gdb_ctrn to 156,615 cells and gdb_pfb_a to 41,047. The
define ``GDB_REDUCED`` selects the dimensions in ``rtl/gdb_pkg.sv``, the
twiddle tables, the C model (``dv/model/gdb_dims.h``, compiled with
``-DGDB_REDUCED``) and the testbench, and ``SYNTH_DEFINES=GDB_REDUCED`` passes
it to synthesis. The prototypes of the reduced configuration are in
``dv/tests/cases/reduced``, written by ``dv/py/design_prototypes.py
--reduced``.

gdb_cmd is 78,040 cells at the reduced configuration, so it is laid out by
sub-module. Synthesized whole by the flow on commit af6655c, with the
registered counter inputs, it meets 3.125 ns before placement by +111 ps
(make pnr-synth-gdb_cmd). The RTL before those registers missed by -294 ps,
from input port ``bfm_pos_i`` through a chain of 34 buffers into the counters.
That whole-unit synthesis is the only timing of a path that crosses from one
gdb_cmd piece into another.

By the difference of the cell counts, the logic of gdb_bfm outside its pieces
(section 7.1) is 2,777 cells: stage registers, output logic and the SECDED
decoders of the tables. The pieces of gdb_cmd and gdb_fft_s add up to more
cells than the unit synthesized whole, and gdb_pfb_s leaves only wiring and
the flush inverter out of its pieces.

The minimum input delay of a unit (150 ps) assumes that the partner flop sits
behind a clock tree of about 100 ps insertion delay, as in most of these
layouts, while the tree of gdb_bfm.tables reaches its macros 225 to 425 ps
after the clock port. Hold across a unit boundary is only as good as that
assumption until the units are placed together. The fakeram and fakeregfile macros have one timing
view, which the slow and the fast corner both use.

One path crosses a unit boundary with more logic behind it than the port
constraints assume. The beat valid that gdb_covar takes from gdb_csc depends
through two gates on the tile input ``casc_out_tready_i`` and drives the
window control and the capture enables of the 768 sample flops of
gdb_covar_seq, and only the whole-tile synthesis of make synth times it from
the tile port. Registering the beat at the input of gdb_covar would cut it,
and was not done.

gdb_cmd.sv holds 631 lines of logic, past the split point of about 600 lines
that the house style sets.

7.4 Detailed router memory
--------------------------

The detailed router divides the die into workers of 7 by 7 GCells, about
4 um square at the 0.57 um GCell of ASAP7, and routes them in four
interleaved sets. A worker keeps the design rule data of its area and of a
margin around it until every worker of its set is done, so one set holds the
fixed shapes of about the whole die at once. Most of these shapes are the V1
cuts of the platform power grid, which joins the M1 and M2 followpins at the
minimum cut pitch of 36 nm, about 100 cuts per um2 of rows. The memory of the
first iteration therefore follows the area of the rows as much as the cell
count, and a small piece at low utilization needs about as much as a large
unit.

``PNR_RAIL_CUT_PITCH_<name>`` in ``syn/pnr.mk`` gives the pitch in um of these
V1 cuts for one unit or piece. ``syn/pdn_rail_vias.tcl`` sources the platform
grid unchanged and passes the pitch to its M1-M2 connection only. gdb_sw
takes 0.54 um, a tenth of the M5 stripe pitch, and a utilization of 50%.

The two runs of gdb_sw on the shipped RTL are compared in the following
table. The first ran the flow of make pnr-gdb_sw through global routing, as
make pnr-grt-gdb_sw now does, with the settings of commit b925360. The second
is make pnr-gdb_sw on commit 8f6016b. Both ran at ``PNR_CORES=2`` on two
cores beside other jobs, and times are wall times.

.. list-table:: gdb_sw at the default settings and at those of syn/pnr.mk
   :header-rows: 1

   * - Figure
     - 40%, platform grid
     - 50%, rail cuts at 0.54 um
   * - Die
     - 165.9 um square
     - 148.6 um square
   * - GCell grid
     - 291 by 291
     - 261 by 261
   * - V1 cuts of the power grid
     - 1,976,824
     - 95,067
   * - Hold repair after clock tree synthesis
     - unfinished at -193 ps (RSZ-0066)
     - met with 1,284 hold buffers
   * - Global route usage of M2, M3 and all layers
     - 20.1%, 19.2% and 9.2%, no overflow
     - 27.1%, 23.7% and 12.0%, no overflow
   * - Worst slack after global routing
     - +1,222 ps setup at WC, +5.1 ps hold at BC
     - +1,089 ps setup at WC, +12.3 ps hold at BC
   * - Floorplan
     - 3.5 minutes, 0.5 GB
     - 3.7 minutes, 0.5 GB
   * - Placement
     - 6.8 minutes, 1.0 GB
     - 10.3 minutes, 1.0 GB
   * - Clock tree synthesis
     - 2.2 minutes, 0.8 GB
     - 2.1 minutes, 0.8 GB
   * - Global routing
     - 9.5 minutes, 1.4 GB
     - 9.1 minutes, 1.4 GB
   * - First detailed routing iteration
     - not run here
     - 24.9 minutes, 8.9 GB peak, 8,233 violations

The second run was stopped in its second iteration, when the free memory of
the machine had fallen to 5.5 GB beside other jobs. make pnr-gdb_sw on commit
65c4408, with the same settings, passed in 65 minutes with a peak of 9.3 GB
(section 7.2).

What remains of the router's memory grows with the cells and their wires.
About 5,000 of the cells of gdb_sw are flops, 4,096 of them the written flags
of the switch buffer and the bits of the bin table. gdb_pfb_s.core and
gdb_bfm.tables keep the platform's rail cuts, and at the peak their routers
held 17.1 GiB (121,349 um of wire) and 20.4 GiB (658,655 um of wire, the
64-bit buses of 60 macros). Beside each other, or beside gdb_fft_a at
9.6 GiB, they would exceed the 24 GiB of the machine, so make pnr runs them
alone (``PNR_ALONE``).

8. Netlist checks
=================

make netlist-test checks the gate-level netlist of the whole reduced gdb_top,
in Icarus with the ASAP7 cell models of the platform and in Verilator with the
cells' Liberty functions, and in both with the macro models of ``dv/macros``.
It runs netlist-x and then the single, commit and sched-driver tests, which
need no RTL probe (``NETLIST_TESTS``). None of these targets is part of CI.

8.1 Netlist synthesis
---------------------

make netlist-synth writes the netlist with ``syn/synth.tcl`` at
``GDB_REDUCED``, module hierarchy kept, into ``build/netlist/synth``, where a
synthesis of the full-size tile cannot overwrite it. The flow's own synthesis
reads the same RTL onto the same libraries but flattens the whole tile first.
On the reduced tile it did not finish in the time of an earlier release, so it
is not used here.

8.2 X check
-----------

make netlist-x starts the netlist from X in Icarus, with the platform's cell
models. Every word of the macro models starts at X as well (the plusarg
``+gdb_sram_x_fill``, which only this target passes), so a read of a word that
was never written returns X. The RTL simulations keep their random fill.

The testbench ``dv/tb/netlist/gdb_tb_xreset.sv`` holds reset for 8 cycles and
leaves every input idle for the 400 cycles after it. It then waits for
STATUS.READY and loads the analysis prototype through the ring with one pfb
load descriptor, which a memory model in the testbench serves one read burst
at a time. RING_CONS must advance within 4,000 cycles, and IRQ_STATUS must
then show CMD_DONE without CMD_ERROR. The testbench then writes 0x1FFF to
IRQ_ENABLE and sets CTRL.ENABLE, and every other register keeps its reset
value. Once STATUS.ENABLED is set, each element lane shows a random sample
every 10 cycles, the first with the frame strobe, while the testbench reads
STATUS, FRAME_COUNT, IRQ_STATUS and the 48 counters in turn and writes
IRQ_STATUS back to clear it. The feeder and cascade output TREADY inputs are
high in three cycles of four at random. The traffic ends with the first round
of reads that finishes at least 3,400 cycles after reset (``+traffic_cycles``
gives the cycles after the idle ones, 3,000 by default). The enable is then
cleared in mid-step and 200 more cycles run.

The outputs that must be known in every cycle from the last reset cycle on
are listed in the following table.

.. list-table:: Outputs checked in every cycle
   :header-rows: 1

   * - Group
     - Outputs
   * - Element lanes
     - ``elem_tready_o`` (every lane)
   * - Cascade
     - ``casc_in_tready_o``, ``casc_out_tvalid_o``
   * - Feeder
     - ``feed_tvalid_o``
   * - Control port
     - ``s_axil_awready_o``, ``s_axil_wready_o``, ``s_axil_bvalid_o``,
       ``s_axil_arready_o``, ``s_axil_rvalid_o``
   * - Memory port
     - ``m_axi_awvalid_o``, ``m_axi_wvalid_o``, ``m_axi_bready_o``,
       ``m_axi_arvalid_o``, ``m_axi_rready_o``
   * - Interrupt
     - ``irq_o``

The check also fails on an unknown register read or response, on an unknown
memory port request or write beat, on an unknown ``feed_tuser_o`` or
``feed_tlast_o`` with TVALID high, on a register access that is refused or
not answered within 2,000 cycles, when STATUS does not show ACQUIRED at the
end of the traffic and when no feeder sample is taken.

The synthesis prototype is not loaded, because its 2,048 table words would
add about 2,000 cycles to the run. Its coefficient store is therefore never
written, so feeder data is X, and so is the saturation counter of that
filter (counter 36). Both are counted and printed when they read X, and fail
nothing. Every other counter must read known. The check does not cover the
following:

- the memory port under traffic, because the ring holds only the one
  descriptor and no weight load, stats or mon block is run
- the cascade ports of a head or mid tile, because the tile is the tail of a
  chain of one and the cascade input is never driven
- commits, adoptions, preset frames, ECC injection and lane masks
- any frame strobe after the first, and any cycle after the 200 that follow
  the disable

The runs of this testbench are given in the following table. The first used
the netlist of commit 52aed5a, with a compile of about 80 s at 5.4 GB and a
run of 2.0 GB on the loaded machine. The second used the netlist of commit
b925360, with a compile of 61 s at 5.4 GB and a run of 2.1 GB.

.. list-table:: X check runs
   :header-rows: 1

   * - Commit
     - Cycles
     - Run time
     - Result
   * - 52aed5a
     - 3,655
     - 26 min 21 s
     - passed, 54,720 control output samples and 4,693 data samples,
       counter 36 (11 reads) and all 839 feeder samples X
   * - b925360
     - 3,655
     - 19 min 57 s
     - passed, 54,720 control output samples and 4,693 data samples,
       counter 36 (11 reads) and all 839 feeder samples X

A copy of the idle part of the testbench that never asserted reset failed
with 231 unknown control output samples, so the check sees an X on these
outputs.

8.3 Netlist tests
-----------------

make netlist-single runs the single test of the top-level testbench at the
reduced configuration (test-top-reduced-single) against the C model in
Verilator, with the netlist in place of the RTL and without the stream
assertions and cover points, which bind to RTL internals. ``NETLIST_TEST``
selects another test of the reduced configuration.

Verilator takes the netlist after make netlist-flat, where ``syn/flatten.tcl``
replaces every cell instance by the cell's function from the ASAP7 Liberty
files that synthesis mapped onto. It writes gates, flops and assigns inside
the module hierarchy of the netlist (``build/netlist/flat``). Nothing is
synthesized again from the RTL, and the memory macros remain black boxes for
the models of ``dv/macros``. The conversion fails if a cell is left or an
output is undriven because its Liberty function is missing. Verilator has no
X, so there every flop and RAM word starts from a random value
(``+verilator+rand+reset+2``), and the X check is left to Icarus.

8.4 Cell functions
------------------

make netlist-cells checks the cell functions that ``syn/flatten.tcl`` takes
from the Liberty files against the Verilog models of the platform, which
netlist-x simulates. ``syn/cell_check.py`` lists every cell type of the
synthesized netlist, runs flatten.tcl itself on one wrapper per type and
simulates each converted cell beside its model in Icarus, in a bench written
to ``build/netlist/cells``. Every output is compared, X included.

A combinational cell gets every input combination. A flop gets 400 clock
cycles of random data, with its set and reset pins asserted at random. Only
one of these pins changes at a time, because the model resolves a
simultaneous release of set and reset in the order of evaluation, where the
Liberty function defines no result. A cell that is missing from the Liberty
files or the models, whose pins differ between them, or whose set or reset
is not a single pin fails the check. A mismatch fails it as well, and is
listed with the cell and its inputs. ``NETLIST_CELLS_IN`` names another
netlist. The check needs ``FLOW_HOME`` and is not part of CI.

8.5 Netlist runs
----------------

The netlist checks were run on commit b925360, one step at a time on four
cores of the loaded machine. Its RTL differs from the shipped RTL only in
gdb_covar, whose entry count is now registered and whose split multiplier
widens its operands before the multiply, and in assertions, and the checks
were not run again after those edits. Each step is given in the
following table with its wall time, CPU time and peak memory.

.. list-table:: Netlist runs on commit b925360
   :header-rows: 1

   * - Target
     - Result
     - Wall time, CPU time and peak memory
   * - netlist-synth
     - 515,210 cells with 153 macros, 122,084 um2
     - 14.8 min, 12.2 min, 1.4 GB
   * - netlist-flat
     - 79 MB of Verilog
     - 4.4 min, 3.5 min, 5.0 GB
   * - netlist-single, Verilator and C++ compile at ``-O0``
     - model of the converted netlist with the top-level testbench
     - 9.7 min, 8.7 min, 8.2 GB and 3.9 min, 6.2 min, 2.6 GB
   * - netlist-x, compile and run
     - passed (section 8.2)
     - 1.0 min, 1.0 min, 5.4 GB and 20.0 min, 19.0 min, 2.1 GB
   * - netlist-single
     - passed, 38,524 cycles, 52 feeder steps and 13,312 samples
     - 1.9 min, 1.8 min, 53 MB
   * - netlist-single with NETLIST_TEST=commit
     - passed, 48,441 cycles, 52 feeder steps and 13,312 samples
     - 1.9 min, 1.9 min, 53 MB
   * - netlist-single with NETLIST_TEST=sched-driver
     - passed, 100,119 cycles, 264 feeder steps and 67,584 samples
     - 5.0 min, 5.0 min, 56 MB
   * - netlist-test, with the netlist and model already built
     - passed, netlist-x and the three tests above
     - 29.7 min, 28.7 min, 5.4 GB
   * - netlist-cells
     - 77 of 77 cell types equal, 75 combinational and 2 flop types
     - 4 s, 4 s, 132 MB

The checks had run before on the netlist of commit 52aed5a, whose RTL was
the shipped RTL of its time but for the two upstream beat fixes of gdb_csc and
the beat fix of gdb_sw that came after it, and which had no covariance unit.
The following table gives each step of that run on the loaded machine.

.. list-table:: Netlist runs on commit 52aed5a
   :header-rows: 1

   * - Target
     - Result
     - Run time and peak memory
   * - netlist-synth
     - 482,816 cells with 149 macros, 116,776 um2
     - 19.6 minutes, 1.4 GB
   * - netlist-flat
     - 78 MB of Verilog
     - 3.6 minutes, 4.9 GB
   * - netlist-single, Verilator and C++ compile at ``-O0``
     - model of the converted netlist with the top-level testbench
     - 15.3 minutes at 8.1 GB and 14.7 minutes at 2.7 GB
   * - netlist-single
     - passed, 38,422 cycles, 52 feeder steps and 13,312 samples
     - 5.5 minutes, 51 MB
   * - netlist-single with NETLIST_TEST=commit
     - passed, 48,543 cycles, 52 feeder steps and 13,312 samples
     - 5.4 minutes, 51 MB
   * - netlist-single with NETLIST_TEST=sched-driver
     - passed, 100,118 cycles, 264 feeder steps and 67,584 samples
     - 9.6 minutes
   * - netlist-test
     - passed, netlist-x and the three tests above
     - 77 minutes
   * - netlist-cells
     - 79 of 79 cell types equal, 77 combinational and 2 flop types
     - 17 s

An earlier netlist of 646,046 cells held the corner-turn and analysis
coefficient RAMs in flops. Verilator could not take the netlist with the cell
models of the platform, one module instance per cell, which were still
converting after 40 minutes at 6.7 GB, so the cells are replaced by their
Liberty functions first (section 8.3). On commit 52aed5a a full run took
about an hour before the first test and about 21 minutes more for the three
tests. On commit b925360 it took 33 minutes up to netlist-x, 21 minutes for
netlist-x and 9 minutes for the three tests.

A copy of the converted netlist with bit 0 of ``feed_tdata_o`` stuck at 0
was run with make netlist-single through ``NETLIST_TB_BLD`` and
``NETLIST_TB_SRC``. The one flop that drives the bit, in the output FIFO of
gdb_pfb_s, was given a constant 0 in one changed line. On commit b925360 the
test failed with 6,206 errors over the 38,524 cycles of the passing run, the
first at feeder step 2, sample 216 (seen (-2,0), expected (-1,0) from the
model), and make stopped with an error. Its Verilator step took 7.9 minutes at
8.2 GB, the compile 3.2 minutes and the run 1.5 minutes. On commit 52aed5a
the same fault had failed the test with 6,253 errors, the first at feeder
step 2, sample 198, with a Verilator build of 11 minutes at 8.1 GB and a
compile of 9 minutes.

Three faults planted in the converted output of make netlist-cells were each
reported on both commits. On commit b925360 they were an OR in place of an
AND in XOR2x2, an AND in place of an OR in AO21x1 and the data inversion of
DFFASRHQNx1 removed, which the bench found in 2 of 4, 4 of 8 and 712 of 1,600
vectors. Apart from these, the power of the netlist tests to find subtler
faults rests on the RTL mutants.

Every instance of DFFASRHQNx1 in the netlist ties one of its set and reset
pins (all 16,760 on commit b925360), so the simultaneous release that make
netlist-cells leaves out (section 8.4) does not arise. Before the whole
tile, the hierarchical netlists of gdb_csc and gdb_ctrn were converted on
their own with the whole unit flattened, and each passed the single test with
the other units as RTL (``NETLIST_TB_SRC``). They were made on an earlier RTL
and not repeated.

A netlist build (``GDB_NETLIST``) leaves out the probes of the beamformer, the
enable and the scrubber row, which bind to RTL internals. test-top-casc-disable,
-tail-disable, -scrub-table and -scrub-swap then fail as soon as they need a
probe, the edge and cycle tests find no step timing, and the beamformer timing
print stays zero. Only the tests of ``NETLIST_TESTS`` run on the netlist.

9. CPU time
===========

The CPU times of single targets that section 3.2 does not give are listed in
the following table. Each was measured with ``/usr/bin/time`` under ``nice``
on the shared eight-core machine, before the local SECDED table copy (section
4.4) and the object cache unless the row says otherwise. The two-frame
figures and the one-tile build were not measured again after the parity form
of the SECDED check bits (section 10).

.. list-table:: CPU time of single targets
   :header-rows: 1

   * - Part
     - Target
     - CPU time
   * - One-tile chain build, ``-O2`` and slow path ``-O0``
     - ``build/chain/chain1/Vchain1``
     - 280 s (236 s with ``-O1`` throughout)
   * - 64-frame chain, first two frames (969,717 cycles)
     - test-top-hitless with ``+frames=2``
     - 40.2 s (53.9 s with ``-O1``)
   * - Slow-path file of the top-level testbench with the coverage
       registration, one compile job
     - ``build/top/Vgdb_tb_top``
     - 52 s (379 s at ``-O1``)
   * - Elaboration in Yosys
     - make elab
     - 22 s
   * - Mutant row m05 of test-sw, build and run
     - test-sw in the folder of its base run
     - 12.2 s (63.5 s with every object compiled again)
   * - Verilator lint of the shipped build, after the SECDED table change
     - make lint (first recipe line)
     - 37.6 s (77.3 s before the change)

10. Simulation speed
====================

Most of the CPU time of a top-level test goes to evaluating gdb_top, and two
constructs cost far more under Verilator than their logic.

The control server of the top testbench wakes the test that called it through
one event (``srv_done_event``). Verilator inlines the task ``srv`` 770 times,
and a wait on each caller's own request number gave every copy a trigger of
its own, which was evaluated and polled in every time step.

The SECDED encoders and decoders form each check bit as the parity of the data
bits under one row of the column table. A conditional XOR over the data bits
became a chain of one select per data bit in each of the seventy decoders. The
C model computes its check bits the same way.

The following table gives the CPU time of the earlier and the current
testbench and RTL, each pair run side by side on the shared machine with
coverage at ``-O1`` (the chain at ``-O2``), with the same output and verdict in
both.

.. list-table:: CPU time before and after the speed changes
   :header-rows: 1

   * - Test
     - Earlier
     - Current
   * - test-top-single
     - 56.4 s
     - 19.4 s
   * - test-top-mid
     - 24.7 s
     - 9.5 s
   * - test-top-sched-head
     - 86.9 s
     - 31.6 s
   * - test-top-hitless6
     - 108.8 s
     - 99.1 s

Without coverage, the wait alone took test-top-single from 50.4 s to 14.5 s
and the parity form of the check bits from 14.5 s to 9.6 s (each run under
``perf record``). The one-tile chain has no such wait, so its gain comes from
the SECDED logic and the C model only. What remains is spread over the units.
The beamformer's weight tables and the scrubber, with their decoders, are
still the largest share, about 13% of test-top-single without coverage.

11. Run times against the limits
================================

The requirements aim at half an hour for CI with coverage, proofs and
mutants, and CI must end well inside 120 minutes on two cores. The two-core
run of commit f2a0161, the shipped tests and RTL, took 67.4 minutes with 134
minutes of CPU time, user and system together, and the eight-core run of
commit 2b9def3 took 36.3 minutes beside a layout, an eqy run and other flows
(section 3.1). No run on eight idle cores was made.

With coverage, Verilator puts the registration of every coverage point of the
three-tile testbench into one slow-path file of 11 MB, which compiles on one
core. At ``-O1`` that file alone compiled for about 9 minutes. With the slow
path at ``-O0`` (section 4.2), the three-tile build took 654 s of CPU time and
979 s of wall time, of which the Verilator step is 112 s, and its largest
generated file held 11.1 MB. The top-level testbench has one such file of
7.6 MB.

test-top-hitless simulates 21.3 M cycles of the full gdb_top, built at
``-O2``. It took 967 s of CPU time in the CI run of release 1.0, after a build
of under 5 minutes, and 1,088 s in the run of ca733a6 (section 3.2). A build
with two Verilator threads (``CHAIN1_THREADS=2``) did not shorten
test-top-hitless6 on the loaded machine. It had not finished after 30
minutes, where the one-thread build and run took 12.4 minutes of wall time,
and it had used four times the CPU time. No run on an idle machine was made.

The CPU time of three unit tests with and without coverage is given in the
following table, measured on commit 82ea760 with each test built with and
without ``COV_FLAGS``.

.. list-table:: CPU time of a run with and without coverage
   :header-rows: 1

   * - Test
     - With coverage
     - Without
   * - test-scrub
     - 10.7 s
     - 5.8 s
   * - test-mon
     - 27.5 s
     - 21.7 s
   * - test-csc
     - 0.66 s
     - 0.61 s
