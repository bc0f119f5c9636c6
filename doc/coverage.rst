Coverage
========

Line and branch coverage of the RTL is measured in Verilator, because the simulator counts neither. Verilator
runs the unit testbenches with the same file lists, seeds and plusargs that ``make test`` gives the simulator.
The cover points of the test plan are collected from the top-level tests, which run in the simulator. The
target is 90 % of the lines and 90 % of the branches of the RTL under ``rtl/``, counted over all units
together, and a hit or a written exclusion for every planned cover bin.

Running it
----------

You run the whole measurement from the repository root with::

    make coverage

The script ``scripts/coverage.py`` does the following:

#. It builds each unit testbench in Verilator and runs every test of every ``dv/*/tests.list`` on every seed,
   except the tests of ``dv/top/tests.list``, of which only those in ``COVERAGE_TOP_TESTS`` run in Verilator
   (see below).
#. It reads the cover points that ``make test`` left in ``build/test`` for every seed of every top-level test
   that is not marked ``known-fail``. A run that is missing there, or older than its sources, is run first in
   the simulator, into the same folder and as ``make test`` runs it. A run's sources are the files of its file
   list, its testbench folder with its test list, ``tools/sim.sh`` and ``dv/run_tests.py``. The baseline runs of
   ``make mutants-ci MUTANTS_BASELINE=build/test`` are judged by the same rule.
#. It merges the Verilator data of the passing runs with ``verilator_coverage`` and the hit counts of the
   cover files, and writes ``summary.txt``.

The script exits with a non-zero status when a test does not build or does not pass, when a design file is
built by no testbench and not excluded, when the total of lines or of branches is under 90 %, or when a
planned cover bin has no hit and no exclusion. ``JOBS`` sets the number of parallel jobs. ``TESTS=a,b`` limits
the run to some tests, which is useful while you work on one unit but never gives a sign-off figure.

``make coverage`` can also run in two halves, as ``make ci`` does:

==========================  ===================================================================================
Target                      What it does
==========================  ===================================================================================
``make coverage-lines``     Steps 1 and 3 for the Verilator data only (``--lines-only``). It needs no simulator
                            run, so it can run beside ``make test``. It exits non-zero when a Verilator build
                            or run fails.
``make coverage-report``    The cover points and the verdict (``--report-only``). It runs nothing. A top-level
                            run that is missing, failed or is older than its sources fails the target, and so
                            does a missing result of ``make coverage-lines``.
==========================  ===================================================================================

The outputs are placed under ``build/coverage/``:

=========================  ====================================================================================
Path                       Contents
=========================  ====================================================================================
``summary.txt``            Lines and branches per unit and in total, the files with the most missed lines, the
                           checker cover properties and the test plan's cover points
``merged.dat``             Merged Verilator coverage data of every passing run
``merged.info``            The same data in lcov format, for an external viewer
``annotated/``             Copies of the sources with the count of each point (``%000000`` marks a missed one)
``runs/TEST_sSEED/``       Log (``sim.log``) and coverage data of one Verilator run
``obj/UNIT_TOP_PARAMS/``   One Verilator build, its log (``build.log``) and its digest (``build.stamp``)
``cover/merged.txt``       Hit counts of every planned bin, summed over the runs
``failed_data.txt``        Data files of failing runs, whose points are counted as missed
``failed_runs.txt``        Verilator runs that failed, with the reason, for ``--report-only``
=========================  ====================================================================================

The simulator runs and their cover files (``cover.txt``) stay in ``build/test/TEST_sSEED/``. To print the summary
again, for example after you change an exclusion, run ``make coverage-report``.

Builds and runs
---------------

A build is made for each distinct testbench top, file list and set of ``-G`` parameters. Verilator is called as
follows, and C++ is compiled at ``-O0``::

    verilator --binary --timing --assert --coverage-line --coverage-user
              --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style
              --top-module TOP -GNAME=VALUE ... -f FILE_LIST

The C++ is not optimized because the builds, not the runs, set the time. Verilator turns the main initial
block of a testbench, with every task it calls, into one coroutine of up to 90,000 lines. gcc needs many
minutes for such a function at ``-O1`` and about half a minute at ``-O0``.

The digest of a build covers the Verilator version, these options, the top, the parameters and the contents of
every file that the file list names. A build whose digest is unchanged is reused, so a second run only builds
the testbenches whose sources changed. The log gives the wall time and the CPU time of every build.

Each Verilator run starts with ``+verilator+seed+SEED`` and ``+verilator+rand+reset+2``, so every four-state
variable in the testbench and in the design starts from a random value drawn from the seed. Two-state variables
start at zero, as in the simulator. The simulator randomizes only the instance ``dut`` and draws other random
numbers, so a Verilator run sees different stimulus from the simulator run of the same seed. Runs that share a
generated case file under ``dv/tests/cases/`` may run at the same time, in Verilator and in the simulator,
because every generator writes its file beside the target and renames it.

The top-level runs start as soon as the top-level testbench is built, ahead of the unit runs still queued,
because they are the longest.

A run passes under the same rule as in ``make test``: exit status 0, a ``TEST PASSED`` line and no
``TEST FAILED`` line. Only the counts of passing runs are merged. The points of a failing run that wrote its data
are still counted, as missed, so that a unit reached only by failing runs lowers the figure instead of leaving
it. A test marked ``known-fail`` that fails is reported and does not fail the target. A known-fail test that
does not build still fails it.

The top-level testbench
-----------------------

``tb_top`` is built in Verilator once, and the tests named by ``COVERAGE_TOP_TESTS`` in the ``Makefile`` run in
it on their first seed, so the files that only the top builds (``rtl/top/``) are measured. The list holds
``top_smoke_outbound`` and ``top_smoke_inbound``. You choose other tests with, for example::

    make coverage COVERAGE_TOP_TESTS=top_smoke_outbound,top_mixed

The build produces about 110 MB of C++ and needs about 330 s of CPU, of which Verilator itself takes about
60 s on one thread and the C++ compiler the rest, spread over the ``JOBS`` cores that the first build gets.
With ``-j 2`` on the shared eight-core machine under a load average of about 40 it took 464 s of wall time
and 324 s of CPU. One compiler process needs up to 2.4 GB of memory. Most of it is the GHASH
multiplier, whose loops Verilator unrolls in each of the 19 instances, and one function of 20,000 coverage
points that registers every point. At ``-O0`` a top-level test runs several times slower than in the simulator
(``top_mixed`` takes over four minutes), so the longer top-level tests run in the simulator only, for their
cover points.

Lines and branches
------------------

Verilator places a line point on every block of statements and a branch point on each arm of every ``if``,
``case`` and conditional operator. The script reads the merged data and counts as follows:

* A branch is one arm at one place in the source. Its counts are summed over every instance and every
  parameter set, so an arm is covered when any instance of any build takes it.
* A line is covered when any point that contains it has a count above zero. This is the reading that
  ``verilator_coverage --write-info`` gives in ``merged.info``.

Only files under ``rtl/`` are counted. The unit of a file is its folder (``rtl/cache/`` is the unit ``cache``),
and ``pkg``, ``if`` and ``common`` are reported as units of their own. Testbench files under ``dv/`` are never
counted. Every ``.sv`` file of ``rtl/mcx_top.f`` outside ``rtl/pkg/`` and ``rtl/if/`` must be built by a
testbench or be excluded. A built file with no point at all, such as one of only continuous assignments, is
named in the summary.

Cover points
------------

The top-level testbench samples the cover points of the test plan. Given ``+cover_out=PATH``, it writes one line
per planned bin to ``PATH`` at the end of the test::

    cover delivered_in.suite.gcm256 14

The fields are the literal ``cover``, the bin as ``GROUP.POINT.BIN`` and the hit count. A bin is planned when a
cover file names it, and its hits are summed over the runs. The summary gives, for each cover point, the number
of planned bins, the bins hit and the bins excluded, followed by the name of every bin never hit. A run that
fails, writes no cover file or writes a line in another form fails the target.

The ``cover property`` statements of the bound checkers are collected by ``--coverage-user`` in the Verilator
runs. The summary gives how many were hit and names each one that was never hit. They do not fail the target.

Exclusions
----------

Every exclusion is a line of ``dv/coverage_exclude.txt`` and ends with its reason, which is required. The
script stops when a line has no reason. A line takes one of two forms:

* A path pattern, optionally followed by a line range (``rtl/cache/mcx_cache_tags.sv:120-124``), removes those
  lines and branches from the count.
* ``cover:`` followed by a bin pattern (``cover:command.opcode_status.*_mem_error``) excuses planned bins that no
  test hits.

The checker modules of ``rtl/chk/`` and the RAM macro models of ``rtl/common/macros/`` are excluded, because
neither is part of the synthesized design. Keep line-range exclusions rare. They refer to line numbers, so you
must check them whenever the file changes.

Verilator limits
----------------

Verilator 5.052 refuses or mis-simulates some constructs that the simulator accepts. Keep the testbenches and
the checkers clear of them:

* Non-blocking assignments to one variable from one process in one time step are committed in the order in
  which they stand in the source, not in the order in which they run. A task that ends with
  ``bus.valid <= 1'b0`` and is followed at once by one that starts with ``bus.valid <= 1'b1`` leaves ``valid``
  low, so back-to-back transfers are lost. This holds for plain variables as well as interface members. Leave
  valid high at the end of the task and drop it when the driver pauses, as ``tb_parser`` does, or drive through
  a clocking block, as ``tb_gcm_core`` does. Blocking writes on the falling edge, as in ``tb_buf``, are not
  affected.
* ``$finish`` in a function or task returns, and the statements after it still run. Put the failure branch in
  an ``else`` so that a passing test never prints ``TEST FAILED``.
* ``$fscanf`` into an element of a packed array leaves it unchanged, and into a member of a packed struct
  produces C++ that does not compile. Read into a plain variable and assign it afterwards.
* A four-state testbench variable without an initial value starts random, where the simulator starts it at X.
  Give an initial value to every such variable that a check or a model reads.
* A drive through a clocking block to a variable that started from a random value can be lost. Declare every
  clocking block output with an initial value, as ``tb_gcm_core`` does.
* ``$past`` and ``$stable`` of a signal declared inside a generate loop read the signal of the first iteration,
  so an assertion in another iteration compares against the wrong instance. Keep the past value in a register
  of the loop body, or put the assertion in a module that the loop instantiates, as
  ``mcx_valid_ready_chk`` is.
* A ``case`` item or comparison that names an enum item through an instance path (``u_common.PhaseFill``)
  crashes Verilator. Ask the instance through a function instead, as ``tb_ram_common`` does.
* A struct type declared inside a class is written into the C++ header of that class. When a module uses the
  type and the class holds a virtual interface, the module's header includes the class header before the
  interface is declared, and the C++ does not compile. Declare such types in the package, as ``tb_top_pkg``
  does for the host memory model, and give the class a ``typedef`` of the same name.
* A method call on an element of an associative array that is reached through a class handle
  (``board.loose_in[index].push_back(frame)``) is written as a call on a constant, and the C++ does not
  compile. Copy the element, change the copy and write it back.

Results
-------

The top-level testbench builds in Verilator again, and the two smoke tests pass there. They were measured
alone with ``make coverage TESTS=top_smoke_outbound,top_smoke_inbound``, which gives the figures of
``rtl/top`` below. Such a run counts only what the two tests reach, so its totals (4,934 of 5,747 lines, or
85.9 %, and 1,629 of 1,944 branches, or 83.8 %) are not a sign-off figure. At ``-O0`` on a shared 8-core
machine with a load average of about 27, ``top_smoke_outbound`` took 214 s in Verilator and
``top_smoke_inbound`` 85 s.

=========  =================  =================  ==========================================================
Unit       Lines              Branches           Measured by
=========  =================  =================  ==========================================================
top        91 of 95 (95.8 %)  27 of 28 (96.4 %)  ``make coverage TESTS=top_smoke_outbound,top_smoke_inbound``
=========  =================  =================  ==========================================================

No full ``make coverage`` has finished since the memory-error and miss-path changes. The figures below are from
the last full run before them (``make coverage``), in which every testbench built, every run passed and the
target was met, with the top-level testbench running ``top_smoke_outbound`` and ``top_smoke_inbound`` in
Verilator.

======  =======================  =======================
Unit    Lines                    Branches
======  =======================  =======================
axi     242 of 242 (100 %)       68 of 68 (100 %)
buf     360 of 360 (100 %)       127 of 130 (97.7 %)
cache   1,164 of 1,182 (98.5 %)  326 of 340 (95.9 %)
cmd     410 of 420 (97.6 %)      134 of 138 (97.1 %)
commit  438 of 438 (100 %)       170 of 170 (100 %)
common  73 of 73 (100 %)         50 of 50 (100 %)
esp     701 of 705 (99.4 %)      257 of 266 (96.6 %)
lane    275 of 275 (100 %)       104 of 104 (100 %)
lookup  201 of 201 (100 %)       66 of 66 (100 %)
parser  471 of 474 (99.4 %)      106 of 108 (98.1 %)
sched   489 of 489 (100 %)       164 of 166 (98.8 %)
seq     228 of 229 (99.6 %)      95 of 96 (99.0 %)
stats   265 of 266 (99.6 %)      93 of 94 (98.9 %)
top     89 of 91 (97.8 %)        29 of 30 (96.7 %)
total   5,406 of 5,445 (99.3 %)  1,789 of 1,826 (98.0 %)
======  =======================  =======================

The 22 top-level tests that are not marked ``known-fail`` passed in the simulator and hit 116 of the 135
planned cover bins. The other 19 are excused in ``dv/coverage_exclude.txt``, each with its reason: every
``mem_error`` status and ``sa_add_table_full``, two VLAN tags inbound, the ``flushed`` drop reason in both
directions, the inbound ``sa_invalid`` drop, the ``exc_ike`` host status, the inbound ``buf_full``,
``udp_csum`` and ``window`` ingress reasons, the outbound ``window`` ingress reason and a reset with a frame
open on network ingress or host egress. Of the 41 cover properties that Verilator collects (checkers and the
top-level covergroups in the two Verilator runs), 20 were hit.

The run took 10 minutes on a shared 8-core machine and used 67 minutes of CPU time. The ``tb_top`` build took
7 minutes of wall time and 6 minutes of CPU, and the longest simulator run was ``top_fairness_weights_paced``.
