Coverage
========

Line and branch coverage of the RTL is measured in Verilator, because the simulator counts neither. Verilator
runs the same testbenches, file lists, seeds and plusargs that ``make test`` gives the simulator, so every line
of every ``dv/*/tests.list`` is also a coverage run. The target is 90 % of the lines and 90 % of the branches of
the RTL under ``rtl/``, counted over all units together.

Running it
----------

You run the whole measurement from the repository root with::

    make coverage

The script ``scripts/coverage.py`` builds each testbench, runs every test on every seed, merges the data of the
passing runs with ``verilator_coverage`` and prints a table of lines and branches per unit. It exits with a
non-zero status when a test does not build or does not pass, or when the total of lines or of branches is under
90 %. ``JOBS`` sets the number of parallel jobs, and ``TESTS=a,b`` limits the run to some tests, which is useful
while you work on one unit but never gives a sign-off figure.

The outputs are placed under ``build/coverage/``:

=========================  ====================================================================================
Path                       Contents
=========================  ====================================================================================
``summary.txt``            Lines and branches per unit and in total, the files with the most missed lines, and
                           the cover points
``merged.dat``             Merged Verilator coverage data of every passing run
``merged.info``            The same data in lcov format, for an external viewer
``annotated/``             Copies of the sources with the count of each point; ``%000000`` marks a missed one
``runs/TEST_sSEED/``       Log (``sim.log``) and coverage data of one run
``obj/UNIT_TOP_PARAMS/``   One Verilator build, its log (``build.log``) and its digest (``build.stamp``)
``failed_data.txt``        Data files of failing runs, whose points are counted as missed
=========================  ====================================================================================

To print the table again from the last merged data, for example after you change an exclusion, run
``scripts/coverage.py --report-only``.

Builds and runs
---------------

A build is made for each distinct testbench top, file list and set of ``-G`` parameters. Verilator is called as
follows, and C++ is compiled at ``-O1``::

    verilator --binary --timing --assert --coverage-line --coverage-user
              --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style
              --top-module TOP -GNAME=VALUE ... -f FILE_LIST

The digest of a build covers the Verilator version, these options, the top, the parameters and the contents of
every file that the file list names. A build whose digest is unchanged is reused, so a second run only builds
the testbenches whose sources changed.

Each run starts with ``+verilator+seed+SEED`` and ``+verilator+rand+reset+2``, so every variable in the
testbench and in the design starts from a random value drawn from the seed. The simulator randomizes only the
instance ``dut`` and draws other random numbers, so a Verilator run sees different stimulus from the simulator
run of the same seed. Runs of one top and seed take turns, because such runs write the same generated case file
under ``dv/tests/cases/``.

A run passes under the same rule as in ``make test``: exit status 0, a ``TEST PASSED`` line and no
``TEST FAILED`` line. Only the counts of passing runs are merged. The points of a failing run that wrote its data
are still counted, as missed, so that a unit reached only by failing runs lowers the figure instead of leaving
it. A run stopped by ``$fatal`` or by a failed assertion writes no data, so the summary also names every file of
``rtl/mcx_top.f`` in which no point was placed. Pure ``assign`` and ``generate`` files such as
``mcx_aes_sbox`` have no points and appear there as well.

A test marked ``known-fail`` that fails is reported and does not fail the target. A known-fail test that does
not build still fails it.

The largest build, ``tb_top``, is verilated with one job per core, because Verilator splits its C++ into as many
files as it is given jobs, and the slow constructor code of the testbench classes is then compiled in one very
large file.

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
counted.

Exclusions
----------

Every exclusion is a line of ``dv/coverage_exclude.txt``. It gives a path pattern, optionally followed by a line
range (``rtl/cache/mcx_cache_tags.sv:120-124``), and then the reason, which is required. The script stops when a
line has no reason. The checker modules of ``rtl/chk/`` and the RAM macro models of ``rtl/common/macros/`` are
excluded, because neither is part of the synthesized design.

Keep line-range exclusions rare. They refer to line numbers, so you must check them whenever the file changes.

Cover points
------------

``--coverage-user`` collects every ``cover property`` of the bound checkers. The summary lists how many were hit
and names each one that was never hit. The cover points planned in the test plan are not collected yet.

Verilator limits in the testbenches
-----------------------------------

Verilator 5.052 refuses or mis-simulates some constructs that the simulator accepts. Keep the testbenches clear
of them:

* ``$fscanf`` into a member of a packed struct produces C++ that does not compile. Read into plain variables and
  assign the members afterwards, as ``tb_parser`` does.
* A ``case`` item or comparison that names an enum item through an instance path (``u_common.PhaseFill``)
  crashes Verilator. Ask the instance through a function instead, as ``tb_ram_common`` does.
* Two non-blocking assignments from one process to the same interface member in one time step are committed in
  the wrong order. A task that ends with ``bus.valid <= 1'b0`` and is followed at once by one that starts with
  ``bus.valid <= 1'b1`` leaves ``valid`` low, so back-to-back transfers are lost. A plain signal is not affected.

Results
-------

The first measurement did not complete, so no sign-off figure exists yet. Every unit testbench was built and
run, except ``tb_cmd_mgr``, which does not elaborate against the current command manager ports. The build of
``tb_top`` was stopped unfinished, so no top-level test has run in Verilator. Runs failed in Verilator in the
``axi``, ``buf``, ``commit``, ``lane``, ``parser`` and ``sched`` testbenches, and ``buf`` and ``axi`` therefore
have no merged data. The figures of the units that have data are given below. They count missed points of the
failing runs but not files that no run reached.

======  =======================  =======================
Unit    Lines                    Branches
======  =======================  =======================
axi     0 of 61 (0.0 %)          0 of 24 (0.0 %)
cache   1,032 of 1,087 (94.9 %)  285 of 304 (93.8 %)
cmd     91 of 92 (98.9 %)        28 of 28 (100 %)
commit  424 of 424 (100 %)       158 of 158 (100 %)
common  73 of 73 (100 %)         50 of 50 (100 %)
esp     701 of 705 (99.4 %)      257 of 266 (96.6 %)
lane    261 of 261 (100 %)       97 of 100 (97.0 %)
lookup  201 of 201 (100 %)       66 of 66 (100 %)
parser  331 of 467 (70.9 %)      78 of 106 (73.6 %)
sched   441 of 444 (99.3 %)      146 of 148 (98.6 %)
seq     228 of 229 (99.6 %)      95 of 96 (99.0 %)
stats   263 of 266 (98.9 %)      93 of 94 (98.9 %)
total   4,046 of 4,310 (93.9 %)  1,353 of 1,440 (94.0 %)
======  =======================  =======================
