Verification
============

The top-level testbench drives ``au_dcoh`` from its accelerator ports and
checks what comes back against a transaction-level reference model written in
C. Behind the protocol channels sits a model of the CXL controller and of the
host, described in the host side of this guide. Every test runs from random
initial state with assertions on, on a fixed seed, and ends with a single
``PASSED`` or ``FAILED`` line.

Running the tests
-----------------

``dv/run_top.sh`` builds one simulation with Verilator and runs a list of
tests against it, each in its own process and several at once.

.. code-block:: sh

   dv/run_top.sh large                      # every test of dv/tests/cases/list_large.txt
   dv/run_top.sh small go_err core_reset:3  # two tests, the second on seed 3
   dv/run_top.sh selftest                   # the environment against a behavioral memory

================== ============================================================
Build              What is simulated
================== ============================================================
``large``          The large build (``rtl/au_large.f``)
``small``          The small build (``rtl/au_small.f``)
``selftest``       The harness with a behavioral AXI memory in place of the
                   block, four 512-bit ports
``selftest_small`` The same with one 256-bit port
``grid_W_S_P_D_M`` A grid point of the small build with ``W`` ways, ``S`` sets,
                   ``P`` ports of ``D`` bits and ``M`` MSHRs (for example
                   ``grid_4_64_1_256_8``), running ``dv/tests/cases/list_grid.txt``
================== ============================================================

The simulation is built in ``build/top_<build>/`` and each test writes
``<test>.<seed>.log`` there. The script prints the measured figures and any
error lines of each test as it goes, and ends with ``N passed, N failed``. It
exits non-zero when a test fails, does not build, or runs past
``TEST_TIMEOUT`` seconds (1,200 by default). Extra plusargs for every test go
in ``PLUSARGS``, for example ``PLUSARGS=+grant_s_pct=50``.

Every test is run with ``+verilator+rand+reset+2`` and is built with
``--x-initial unique --x-assign unique`` and ``--assert``.

A line of a test list that starts with ``+`` is a plusarg that the script
adds to every test of that list, after ``PLUSARGS``. ``make peer`` runs
``dv/tests/cases/list_peer_large.txt`` and ``list_peer_small.txt``
(``dv/run_top.sh large --list peer``), which hold every test of the CI list
of the build with ``+peer=1`` (see Directed tests with the second caching
agent). It is not part of CI.

========================= ============================================================
Plusarg                   Meaning
========================= ============================================================
``+test=NAME``            Test to run (default ``directed_read_write``)
``+seed=N``               Seed of the stimulus, the drivers and the host model
``+watchdog=N``           Cycles without an R or B while bursts are outstanding before
                          the test fails as a hang (20,000)
``+max_cycles=N``         Cycle limit of the whole test (400,000)
``+target_milli=N``       Throughput target of the read-miss measurements, in
                          thousandths of a line per cycle (900 on the large build,
                          450 on the small build)
``+busy_snoops=N``        Snoops that ``snoop_evict_busy`` queues behind the eviction
                          buffer's snoop stage (4)
========================= ============================================================

The host model's knobs (round trip, grant mix, starvation of a channel) are
plusargs of the channel model and are listed in the host side of this guide.

How the runs are organized
~~~~~~~~~~~~~~~~~~~~~~~~~~

Nearly all of the time of ``make test`` goes into compiling the C++ that
Verilator writes. A top-level build compiles for minutes, and its tests then
run for seconds each (in the last CI run, with coverage, most of them took
under 10 seconds and the longest 69). The runners therefore compile every
simulation once and keep the cores busy.

* ``make`` runs every lint, elaboration, unit bench, top-level build and
  mutant as a job of its own. The runners take their compile jobs and test
  processes from the job server of that make, so ``make -j N`` bounds the
  whole run at N jobs, and ``make`` alone uses every core. ``.ci/run`` runs
  ``make -k -j N ci`` with N set to ``JOBS`` or, by default, the number of
  cores, so it fits a 2-core machine as well as an 8-core one.
* The top-level builds and the unit benches are started longest first
  (``TOP_BUILDS`` and ``UNIT_ORDER`` in the Makefile), so that a run ends
  on short jobs. For the same reason each build's test list starts with
  its longest tests, which then start as soon as the build is done.
* A top-level build is verilated and compiled once, and its tests run in
  parallel against it. A unit bench builds and runs its configurations in
  parallel. Each configuration sets other parameters, so each needs its
  own Verilator build.
* The generated C++ is compiled with ``-O1`` instead of the Verilator
  default ``-Os`` (``VERILATOR_OPT`` overrides it). See Run times below for
  what each level costs.
* The harness includes every test sequence in one initial block, which
  Verilator turns into a single function of about 90,000 lines. gcc needs
  more than eight CPU minutes for that file at ``-O1`` and under one minute
  at ``-O0``, so ``dv/lib.sh`` compiles a generated file over 4 MB that
  holds such a function at ``-O0``. The design itself stays at ``-O1``.
* Objects are compiled through ``ccache`` when it is installed, with the
  cache in ``build/ccache``. The Verilator runtime is then compiled once per
  run, and a build whose sources have not changed (``make measure`` or
  ``make grid`` after ``make test``) is relinked in seconds, because
  Verilator also skips verilation when its inputs are unchanged. A unit
  bench names its RTL files relative to the parent of the RTL folder, so a
  mutant's build differs from the product's only in the mutated module and
  takes the rest from the cache.
* ``make mutants`` starts after ``make unit``, which fills the cache and
  shows that every mutant's test passes on the design. A mutant's bench
  builds and runs its configurations one after another and stops at the
  first that fails, because one failure kills the mutant. The build
  objects of a mutant are removed once its verdict is written, and its logs
  are kept.
* With ``DROP_OBJECTS=1`` (set by ``.ci/run``), every unit bench
  configuration and top-level build removes its objects once its tests have
  run, because nothing rebuilds them in CI. The object cache stays.

Run from a shell, a runner uses ``JOBS`` jobs, by default every core.

Adding a bench or a build
~~~~~~~~~~~~~~~~~~~~~~~~~

A unit bench is a folder ``dv/unit/<unit>/`` whose ``run.sh`` sources
``dv/unit/bench.sh``, adds its sources with ``bench_add``, declares each
configuration with ``bench_config NAME TOP [OPTIONS]`` and ends with
``bench_run <unit> "$@"``. A path under ``rtl/`` follows ``RTL_ROOT``, so
the bench works as a mutant test unchanged. ``make unit`` finds the bench by
its folder. Each configuration is built in ``build/<unit>/<name>/`` and
passes when it exits 0, prints no ``%Error`` and ends with ``N passed, 0
failed``. The runner exits 2 when a build failed and 1 when a test failed,
and closes with ``<unit>: N passed, N failed``. A failed build is reported
with its cause (Verilator error, C++ compile error, disk full or compiler
killed). ``bench_plusargs`` makes every configuration run once per set of
plusargs instead of once, as the register bench does at two clock ratios.

Every bench has a global cycle watchdog of about ten times the length of
its longest configuration. It prints a line containing ``watchdog`` and ends
the run with ``$fatal``, which the mutant runner counts as a kill. A bench
that grows longer raises its own limit.

Under ``BENCH_FAIL_FAST=1`` the runner skips every configuration not yet
started once one has failed, and stops the simulations already running.
``BENCH_SERIAL=1`` runs the configurations one after another in their
declared order. The mutant runner sets both.

A top-level build joins ``make test`` when it is added to ``TOP_BUILDS`` in
the Makefile, and it runs ``dv/tests/cases/list_<build>.txt``.

Parameter grid
~~~~~~~~~~~~~~

``make grid`` runs the grid test list (``dv/tests/cases/list_grid.txt``, 28
tests on seed 1) on the points below, outside CI, and ``make grid-<point>``
runs one point. A point is the small build with the ways, sets, ports, port
width and MSHRs of its name, eight eviction entries, four data banks, one
lane on each channel and as many reorder slots per port as MSHRs. Together
the points reach both ends of every axis of the grid (4 and 16 ways, 8 and
192 MSHRs, one and four ports, 256- and 512-bit data) and the two- and
three-port cases. The first two also run in ``make test``. A point is added
to the grid in ``GRID_POINTS`` in the Makefile.

Each point is a Verilator build of its own, and ``make grid`` under ``-j``
starts all seven builds at once. On a machine shared with other work, run
the points one at a time (``make -j2 grid-<point>``) to save memory.

.. list-table:: Results of ``make grid`` on the design as shipped
   :header-rows: 1

   * - Point
     - Ways
     - Sets
     - Ports
     - Port data
     - MSHRs
     - Tests run
     - Passed
     - Failed
     - Build CPU s
     - Tests wall s
   * - ``grid_4_64_1_256_8`` (also ``make test``)
     - 4
     - 64
     - 1
     - 256 bit
     - 8
     - 28
     - 28
     - 0
     - in CI
     - in CI
   * - ``grid_16_128_4_512_16`` (also ``make test``)
     - 16
     - 128
     - 4
     - 512 bit
     - 16
     - 28
     - 28
     - 0
     - in CI
     - in CI
   * - ``grid_16_64_4_512_192``
     - 16
     - 64
     - 4
     - 512 bit
     - 192
     - 28
     - 28
     - 0
     - 735
     - 36
   * - ``grid_8_64_2_256_32``
     - 8
     - 64
     - 2
     - 256 bit
     - 32
     - 28
     - 28
     - 0
     - 549
     - 10
   * - ``grid_4_128_3_512_64``
     - 4
     - 128
     - 3
     - 512 bit
     - 64
     - 28
     - 28
     - 0
     - 702
     - 21
   * - ``grid_8_32_4_256_8``
     - 8
     - 32
     - 4
     - 256 bit
     - 8
     - 28
     - 28
     - 0
     - 591
     - 17
   * - ``grid_16_64_1_512_192``
     - 16
     - 64
     - 1
     - 512 bit
     - 192
     - 28
     - 28
     - 0
     - 695
     - 20

The five points outside CI were run with ``make -j1 grid-<point>``, one
point after the other, so that each build had one job slot. The machine also
ran synthesis, layout, a gate-level build and the soak runs, at a one-minute
load average of 9 to 17 on eight cores (10 to 12 most of the time) with 7 to
20 GiB of memory available. A build took 549 to 735 CPU seconds and 563 to
749 s of wall time, and the 28 tests of a point ran in 10 to 36 s of wall
time. Every test passed on its first run, and no build failed. The two CI
points run the same 28 tests in ``make test``, and passed them in the last
CI run on this design (see CI time in the known-issues list).

In an earlier run on ``grid_4_128_3_512_64``, ``starve_h2d_rsp`` failed on
seed 1, and again when repeated, with ``GO sent on a starved channel``: it
counted one H2D response in the starvation window, where it allows none.
With ``+host_verbose=1`` the message was the GO-I of a CleanEvictNoData, put
on the channel by the host model in the cycle before the window opened. The
test's port counter took it one edge later, after the window's starting
count had been read. The block does not drive this channel, so the test was
at fault. The starvation tests now read the starting count of a starved H2D
channel two cycles into the window. Every point above ran the corrected
test, and the starvation tests of both shipped builds run with it in
``make test``.

In an earlier run, the first build of ``grid_8_64_2_256_32`` was killed by
the kernel for lack of memory (``BUILD FAILED, compiler killed``), so the
target counted its 28 tests as failed without running them. Run the points
one at a time on a loaded machine to avoid this.

``grid_16_64_1_512_192`` once failed every test in its first clock cycle,
because the RAM wrappers' address checks judged their drivers' power-up
state at the first clock edge. The checks are now held off at that edge.

Soak runs
~~~~~~~~~

``make soak`` runs, outside CI, the random tests with the second caching
agent (``random_one_port``, ``random_all_ports``, ``random_snoop_one_port``,
``random_snoop_all_ports``), the random device-memory test
``dm_random_mixed`` and ``maint_random_peer`` on 50 seeds per build
(``SOAK_SEEDS``), each at ten times its length in CI (``SOAK_SCALE``, the
plusarg ``+soak``, which multiplies the bursts per port, the maintenance
rounds and the device-memory rounds, and the cycle limit with them).
``make soak-small`` and ``make soak-large`` run one build. The runs go in
seed order, so a soak stopped early has run every test on its first seeds.
A run passes only when it exits with status 0 and prints its ``PASSED``
line. A crash, a run past ``TEST_TIMEOUT`` or a run that leaves no verdict
counts as failed, and no known-failure mark applies.

The table gives the soak of both builds on the design with the granule
wake at the end of a drain, before the flip preempt was limited to a
stalled home intake. It was run with ``make -j2 soak-small`` and then
``make -j2 soak-large`` on a machine shared with a whole-block synthesis,
a layout and other test runs, at a one-minute load average of 4 to 15 on
eight cores (7 to 13 most of the time). Every one of the 600 runs passed
on its first try. The longest took 152 s of wall time, against a
``TEST_TIMEOUT`` of 1,200 s. CPU seconds are the user and system time of
one simulation.

.. list-table:: Results of ``make soak``
   :header-rows: 1

   * - Build
     - Test
     - Seeds
     - Passed
     - Failed
     - CPU s per run
     - CPU s, all runs
   * - Small
     - ``random_one_port``
     - 1 to 50
     - 50
     - 0
     - 3 to 7
     - 239
   * - Small
     - ``random_all_ports``
     - 1 to 50
     - 50
     - 0
     - 2 to 4
     - 165
   * - Small
     - ``random_snoop_one_port``
     - 1 to 50
     - 50
     - 0
     - 3 to 7
     - 245
   * - Small
     - ``random_snoop_all_ports``
     - 1 to 50
     - 50
     - 0
     - 2 to 5
     - 169
   * - Small
     - ``dm_random_mixed``
     - 1 to 50
     - 50
     - 0
     - 16 to 26
     - 1,048
   * - Small
     - ``maint_random_peer``
     - 1 to 50
     - 50
     - 0
     - 9 to 18
     - 675
   * - Large
     - ``random_one_port``
     - 1 to 50
     - 50
     - 0
     - 15 to 28
     - 972
   * - Large
     - ``random_all_ports``
     - 1 to 50
     - 50
     - 0
     - 34 to 64
     - 2,175
   * - Large
     - ``random_snoop_one_port``
     - 1 to 50
     - 50
     - 0
     - 15 to 29
     - 1,000
   * - Large
     - ``random_snoop_all_ports``
     - 1 to 50
     - 50
     - 0
     - 35 to 61
     - 2,200
   * - Large
     - ``dm_random_mixed``
     - 1 to 50
     - 50
     - 0
     - 44 to 80
     - 2,738
   * - Large
     - ``maint_random_peer``
     - 1 to 50
     - 50
     - 0
     - 52 to 110
     - 3,479

The small build's soak took 2,329 s of wall time, of which the build took
562 s (635 CPU s) and the 300 runs 1,767 s (2,541 CPU s). The large build's
took 7,538 s, of which the build took 869 s (973 CPU s) and the 300 runs
6,668 s (12,564 CPU s). The ``dm_random_mixed`` runs asked for 10,074
software flips on the small build and 10,065 on the large one, of which
7,953 and 7,944 were cancelled, and the device-memory model found no error
in them.

The soak was then repeated on the design as shipped, in which a waiting
home request cancels a flip to device bias of another granule only while
the home's intake is stalled, and the device-memory model accepts such a
cancel only after a stall. The same runs as ``make soak`` (``dv/run_top.sh``
with ``PLUSARGS=+soak=10``, 50 seeds of each test) were made in two parts:
``dm_random_mixed`` on both builds with three jobs, and then the other five
tests on the small build with two jobs and on the large build with seven.
All 600 runs passed. The table gives their CPU seconds per run.

.. list-table:: Soak of the design as shipped
   :header-rows: 1

   * - Test
     - Large: passed of 50, CPU s per run
     - Small: passed of 50, CPU s per run
   * - ``random_one_port``
     - 50, 15 to 20
     - 50, 3 to 4
   * - ``random_all_ports``
     - 50, 34 to 43
     - 50, 2 to 3
   * - ``random_snoop_one_port``
     - 50, 16 to 22
     - 50, 3 to 5
   * - ``random_snoop_all_ports``
     - 50, 35 to 46
     - 50, 2 to 3
   * - ``dm_random_mixed``
     - 50, 45 to 53
     - 50, 12 to 15
   * - ``maint_random_peer``
     - 50, 53 to 75
     - 50, 7 to 11

The design with the fence after a flip to device bias (interface
specification, Bias flips) changed the flip engine and the home, and the
soak was run on it again in part, beside layouts and other simulations with
two jobs: ``make -j2 soak-small`` (all six tests, 50 seeds each, 300 of 300
passed in 912 s after the build) and ``make -j2 soak-large
SOAK_TESTS="dm_random_mixed maint_random_peer"`` (100 of 100 passed in
3,189 s). The other four tests of the large build have not been soaked on
this design. CPU seconds per run were 11 to 20 for ``dm_random_mixed`` and
7 to 13 for ``maint_random_peer`` on the small build, and 44 to 66 and 52
to 81 on the large one.

The design with the data array's output registers (data array document,
Output registers) was soaked on the small build with ``make -j3 soak-small``
beside layouts and other simulations, and all 300 runs passed in 1,291 s
after a build of 888 s. The large build's soak (``make -j3 soak-large``)
was started after it and stopped early, when these results were recorded.
By then every test had run on seeds 1 and 3 to 28, and 168 runs had passed.
Three runs of seed 2 (``dm_random_mixed``, ``random_all_ports`` and
``random_snoop_all_ports``) ended with exit status 143, from a signal sent
to the simulations from outside the test, and were not run again. No run
failed on its own.

Seeds 29 to 50 of the large build also ran a second time on the design
before the stall gate, in a separate run beside the soak above, and every
run that finished passed.

On earlier designs the small build passed all 300 runs, and the large build
passed every one of the 87 runs it finished before it was stopped for lack
of time on the shared machine.

Earlier soak runs, on seeds 1 to 10 of the small build and 1 to 6 of the
large build, found four faults, all fixed before the runs above:

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Build
     - Runs
     - Result
   * - Small
     - The six tests on seeds 1 to 10 (60 runs)
     - Three failures of ``dm_random_mixed``. Seed 2 reported a
       RdOwn of a device-bias granule: a caching host read that reached the
       block too late to cancel a flip to device bias flipped the granule
       back to host bias, and the testbench's device-memory model did not
       allow for it. Seed 7 reported a cancelled flip with no caching read:
       the read had been sent before the software flip was asked for. Both
       were faults of the model. Seed 8 fired the walker's
       ``wb_has_slot`` assertion in its first flip to host bias: the
       eviction buffer reports a release one cycle after it frees the
       entry, and a walk write-back took the entry in that cycle while the
       walker still counted its slot busy. The walker now counts a slot
       free in the cycle its release arrives. Seeds 7 and 8 are in the CI
       lists.
   * - Large
     - The six tests on seeds 1 to 6 (36 runs)
     - ``dm_random_mixed`` hung on all six seeds: a software flip to host
       bias of a granule that was already host bias waited in its drain
       for the granule's host-bias misses, which waited for the host, whose
       M2S reads of the lines waited in the device-memory home for the flip
       to end. The bias table now shows no running flip to the home for a
       flip to host bias of a host-bias granule, so those reads go straight
       to the host-path master.

Run times
~~~~~~~~~

The figures below were taken on the 8-core development machine while seven
other build and test streams ran on it, so every time is longer than on an
idle machine, and the load average is given with each. CPU seconds (user
and system time of every process of a run) depend much less on the load
than wall time and are the better guide for a machine of another size.
Almost all of the CPU time is compilation, so no random test was
shortened. In the last CI run, with coverage, the longest top-level test
took 69 CPU seconds (``cover_granule_wake_in_flight`` on the large build),
followed by ``cov_err_saturate`` and the two read-miss measurements of the
large build at 43 to 44, and the longest unit bench run took 9 (the MSHR
file bench, large configuration).

.. list-table:: One build, in CPU seconds
   :header-rows: 1

   * - Item
     - ``-Os`` (before)
     - ``-O1`` (now)
     - ``-O0``
   * - Largest generated file of the tag pipeline bench, large build
     - 114
     - 36
     - 12.5
   * - Generated file holding the harness's test sequences, large
       top-level build (7 MB)
     - not run
     - more than 490 (stopped unfinished)
     - 49
   * - Tag pipeline bench, large build, built and run alone with
       ``JOBS=1``, cold object cache
     - 195
     - 132
     - not run
   * - Small top-level build, runtime taken from the object cache
     - not run
     - 164
     - 122
   * - ``perf_read_miss_one_port`` on the small build
     - 1.35
     - 0.96
     - 5.04
   * - ``random_all_ports`` on the small build
     - 0.32
     - 0.34
     - 2.72

``-O0`` compiles about a quarter faster again but runs the tests four to
eight times slower, so ``-O1`` is the default. The one exception is the
file that holds the harness's test sequences, where ``-O0`` saves more
than seven CPU minutes per top-level build. With it at ``-O0``,
``random_all_ports`` on the small build took 0.49 CPU seconds, and 0.51
on a build of a nearby revision with every file at ``-O1``. The
measured figures of ``make measure`` (cycles, not seconds) are the same at
every level.

CI run
~~~~~~

``.ci/run`` prints the wall and CPU seconds of every build, configuration,
test and mutant, and ends with the wall and CPU time of ``make ci`` and
the peak size of the build folder. The last run, from a fresh clone with an
empty ``HOME`` (so a cold object cache) on all 8 cores of the development
machine beside a layout's detailed routing on four threads, took 900 s of
wall time and 4,959 CPU seconds (4,550 user, 409 system), peaked at 1,099
MiB of build folder and closed with ``401 passed, 0 failed`` and no known
failure. The longest chain is the large top-level build with coverage, 750 s
of wall time (607 CPU seconds), followed by its 124 tests in 145 s and the
coverage merge. The small build took 517 s and its 122 tests 200 s. So the
half hour for the whole run is met. Lint, test and elab were not timed
apart, so the ten minutes for them is not shown.

Compilation is most of the CPU time. In the previous run (780 s of wall time,
beside two soak jobs), the five top-level builds took
1,957 CPU seconds and their tests 1,085, and each unit bench
configuration and each mutant is a Verilator build of its own.

Environment
-----------

======================================== ==================================================
File                                     Contents
======================================== ==================================================
``dv/tb/au_tb_top.sv``                   Harness: clocks, reset, ``au_dcoh`` with ``Cfg``,
                                         the channel model, memories behind both memory
                                         masters, the drivers and monitors
``dv/tb/au_tb_axi_if.sv``                AXI4 bundle of one accelerator port (512-bit wide,
                                         narrower ports use the low lanes)
``dv/tb/au_tb_axi_pkg.sv``               Seeded generator, burst generator, AXI master
                                         driver, DPI imports of the reference model
``dv/tb/au_tb_axi_monitor.sv``           AXI rule checks and the feed of the scoreboard
``dv/tb/au_tb_axi_mem.sv``               Behavioral AXI memory with random latency
``dv/tb/au_tb_mem_slave.sv``             Memory controller slave behind each memory master
``dv/tb/au_tb_m2s.sv``                   CXL.mem channel model (M2S out, S2M in)
``dv/tb/au_tb_dm_standin.sv``            Behavioral device-memory home of the self-test
                                         builds
``dv/tb/au_tb_dm_pkg.sv``                DPI imports of the device-memory model
``dv/model/au_dm.c``                     Device-memory image, the host's CPU and its
                                         device-memory home, bias tracking
``dv/tests/au_tb_dm_tests.svh``          Device-memory test sequences
``dv/model/au_ref.c``                    Reference model and scoreboard
``dv/tests/au_tb_tests.svh``             Test sequences, included in the harness
``dv/tests/au_ref_check.c``              Unit checks of the reference model
``dv/tests/au_tb_regs_tests.svh``        Register, reset and error-log tests, and the
                                         testbench backdoor
``dv/tests/au_regs_dpi.c``               Register map for the tests, taken from the
                                         software header ``sw/au_dcoh_regs.h``
``dv/tests/au_dm_check.c``               Unit checks of the device-memory model's own checks
``dv/tests/cases/list_<build>.txt``      Test list of each build
``dv/tests/spec_questions.md``           Questions to the specification and their answers
======================================== ==================================================

Drivers
~~~~~~~

Each port has a master driver that takes whole AXI bursts from a queue. It
presents AW, W and AR independently, so write data can lead its address, and
holds each valid until it is taken. Random gaps before a valid and random
RREADY and BREADY low cycles are set per test by two percentages. The burst
generator draws IDs, FIXED, INCR and WRAP bursts, lengths, narrow sizes,
unaligned starts, partial strobes, AxLOCK and the three AxCACHE policies from a
line pool, and never crosses a 4 KiB boundary. All random values come from a
seeded splitmix64 generator, because ``randomize()`` is too slow in Verilator.

Monitors
~~~~~~~~

The monitor of each port checks that a valid is held and its payload stable
until ready, that no valid is unknown, that no ready is raised in reset, that
every R and B names an ID with a burst outstanding, that RLAST and WLAST fall
on the last beat, and that no B comes before the write's last W beat. It
matches R beats and B responses to the oldest burst of their ID, so a
response out of per-ID order shows as a data or length error. It passes every
accepted burst, every beat and every response to the reference model with
the cycle at which it was taken.

Reference model and scoreboard
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The model holds, for every line a test touches, the byte values a read may
legally return under the ordering rules of the interface specification
(section Responses and ordering). A write is recorded when its AW is taken,
its bytes as its W beats arrive, and it is complete at its B. For a read taken
at cycle A whose beat returns at cycle R, a byte may hold:

* the value known before any recorded write, unless a write to the byte
  completed before A;
* the value of any write to the byte taken by R, unless another write to the
  byte was taken after the first one's B and completed before A.

Untouched lines hold the initial pattern ``au_mem_init_word``. When a read
settles a byte (no write to it in flight or completed after the read began,
and no other read of the line outstanding), the model keeps only the observed
value, so the image check at the end is exact. A read beat with SLVERR is not
compared. SLVERR is accepted only on lines where a test injected an error,
DECERR is required for addresses at or above 2\ :sup:`52`, and a write of one
line answered SLVERR is treated as not performed.

At the end of every test the harness waits until every burst and every host
transaction has finished and compares the R and B counts of each port with
the bursts taken. It then drains the cache as a driver would before it reads
host memory: it clears ``IRQ_STATUS.MAINT_DONE``, writes ``MAINT_CMD`` with
``OP`` 3 (clean and invalidate), ``WHOLE`` and ``START``, reads
``IRQ_STATUS`` over APB until ``MAINT_DONE`` is set, and checks that
``MAINT_STATUS.BUSY`` is clear. Once the host is idle again, the host
model's directory must count no host-memory line as held by the device.
Every touched line of the host memory image is then compared with the
model, and the host model's final check is called. The second caching
agent, where a test has switched it on, keeps running during the drain and
is switched off before the image check. Its writes reach host memory in the
channel model's clock process, which can run after the harness has taken the
peer write log in the same cycle, so an image read while it runs could hold
a write that the model has not been given yet.

The drain walks every set, one walk step every second cycle, and one more
step for every valid line, so it costs about ``2 * NumSets`` cycles on an
empty cache and twice the number of valid lines on a full one. On seed 1 it
took 4,221 cycles in ``directed_read_write`` on the large build and 1,147
on the small build, and 63,259 cycles in ``perf_read_miss_all_ports`` on the
large build, which leaves all 32,768 lines valid.

The behavioral builds have no registers, so they drain by reading back
every written line with the device-memory-direct policy, which writes a
dirty copy back and invalidates it. The test ``drain_direct`` runs this
drain on the design builds after random traffic on every port and checks
the image, before the maintenance drain runs as in every test.

A core reset marks every line the accelerator wrote unknown until it is
read again, because dirty data in the cache is lost. With the second caching
agent switched on (``+peer=1``), the harness takes every entry of the host
model's peer write log in the cycle it appears and records it in the model
as a whole-line write that took effect in that cycle. Such a write is in
host memory, so a core reset keeps it. Entries of the peer write log and of
the observation log are handed to the model in the order of their host
cycles.

Watchdog
~~~~~~~~

A test fails when no R or B is seen for ``+watchdog`` cycles while bursts are
outstanding or queued, or when it runs past ``+max_cycles``. The device-memory
tests add three earlier limits, so that a missed event ends the test soon
after it should have happened:

* the host side of device memory makes no progress (no S2M response, no GO
  or data of a device request, no memory burst and no finished access) for
  ``+watchdog`` cycles while a host access or a device request is open;
* a software flip is not reported in ``IRQ_STATUS`` within 40,000 cycles, or
  the first recall of a flip to device bias is not sent within that time;
* a write to a host-bias line has no DirtyEvict within 4,000 cycles of its B.

These limits are the testbench's own and are far above what the tests need
on a working design. The open accesses are printed when one of them fires.

Tests
-----

================================ ===================================================================
Test                             What it checks
================================ ===================================================================
``directed_read_write``          Read miss (one RdShared) and read hit (no message) on port 0,
                                 partial write hit, full-line write miss (RdOwnNoData), partial
                                 write miss (RdOwn), a read and a write at 2\ :sup:`52` (DECERR,
                                 no message, per-ID order kept), then narrow, wrapping and fixed
                                 bursts over the same lines
``random_one_port``              400 random bursts on port 0 over 48 lines, 16 IDs, valid and
                                 ready backpressure at 70%, second agent at 20 per mille
``random_all_ports``             300 random bursts per port over 96 shared lines, second agent
                                 at 20 per mille
``merge_secondaries``            Nine reads of one line in flight make one D2H request; a read
                                 with four writes and four reads merged makes one request; 24
                                 accesses from all ports to one line, more than one miss can merge
``upgrade``                      With every read granted S: a partial write upgrades with RdOwn,
                                 a full-line write with RdOwnNoData, and a read miss with a merged
                                 write sends exactly two requests (in-place upgrade)
``evictions``                    Clean victims give CleanEvictNoData, dirty victims DirtyEvict,
                                 and a DirtyEvict answered GO-WritePullDrop completes
``stream_direct``                Streaming read misses use RdCurr and do not allocate, a streaming
                                 full-line write uses ItoMWr, a streaming partial write uses RdOwn
                                 and DirtyEvict, a direct read of a dirty line writes it back
                                 first, direct full and partial writes
``go_err``                       GO-Err on a read miss (SLVERR once, the next read refetches), on
                                 a write miss (SLVERR, the write is not performed), and on an
                                 upgrade with merged reads (the write fails, the line stays in S
                                 and a later read sends no message)
``go_mismatch_data``             36 read misses answered with a GO whose state does not fit, the
                                 data sent from three cycles before to two cycles after the GO:
                                 each read gets its data or SLVERR, at least one protocol error
                                 is logged per GO, and every line is requested again on the next
                                 read
``poison_fill``                  A poisoned fill answers SLVERR
``replay_pressure``              Twice as many misses as MSHRs at a 400-cycle round trip, with a
                                 hot line written and evicted throughout; every burst answered
``starve_credit``                D2H request credits withheld for 4,000 cycles: up to 16 misses
                                 (half the MSHRs on builds with fewer than 32) wait, while 16
                                 read hits on other IDs complete during the starvation
``core_reset``                   Core reset in mid-traffic with every peer model reset; a read and
                                 a write presented from the release on are taken within
                                 ``NumSets`` + 8 cycles and complete; traffic then resumes
``catch_corruption``             One byte of the memory image is flipped before a read, and the
                                 scoreboard must report it (a check of the checker)
``perf_read_hit_latency``        Unloaded read hits, which send no request; fails when the first R
                                 beat comes more than 12 cycles after AR
``perf_read_miss_one_port``      Random-address full-line read misses on port 0 at the build's
                                 round trip (180 cycles large, 112 small); fails below the target
``perf_read_miss_all_ports``     The same on every port
``maint_clean_range``            Dirty lines cleaned by range through the registers: one DirtyEvict
                                 each, written data in host memory, lines outside the range still
                                 hit, cleaned lines miss again, ``MAINT_DONE`` set
``maint_invalidate_whole``       Whole-cache invalidate with 16 dirty and 16 clean lines: one
                                 DirtyEvict per dirty line, one clean eviction per clean line, and
                                 every line misses afterwards
``maint_traffic``                Clean, clean-and-invalidate and invalidate commands while every
                                 port runs random traffic; no write is lost
``maint_random_peer``            Twelve commands of random kind and range while the ports and the
                                 second caching agent run random traffic, each checked when it
                                 ends (see Maintenance under traffic)
``walk_busy_set``                Whole-cache clean while every port sends misses to one set;
                                 ``WALK_STATS``, read over APB, must show retries for a busy set
                                 and a longest step wait within the bound of the busy-set hold
``maint_evict_wait``             With the host answering in 60 cycles, port 0 streams write-back
                                 writes (90% full lines, 64 outstanding) over eight times the
                                 cache, so nearly every miss evicts a dirty victim. A clean of
                                 ``NumSets / 2`` dirty lines, one per set, runs once, every fourth
                                 line is written again, and a second clean is measured:
                                 ``LONGEST_WAIT`` of ``WALK_STATS`` must be at most 416 cycles
                                 plus the round trip and 50 cycles for each fill and write-back
                                 (636), as ``walk_busy_set`` allows
``maint_evict_wait_hot``         A clean of ``NumSets - 1`` dirty lines while port 0 reads and
                                 writes 4 x ``NumWays`` lines of each of four sets, among them
                                 the range's line of that set (60-cycle host, 64 outstanding);
                                 ``LONGEST_WAIT`` must be at most 636 cycles
``snoop_evict_busy``             SnpInv to four DirtyEvicts are held at the host, ahead of the
                                 evictions, on a starved H2D request channel. With D2H data
                                 starved, a clean of a second group then pulls one line more than
                                 the block holds D2H data credits, so the last pulled line waits
                                 in the eviction buffer's data port and the buffer's snoop stage
                                 cannot read. The snoops are let go and must all wait, and read
                                 hits on their sets must complete within 500 cycles inside the
                                 window. Each snoop is timed from the first D2H data credit after
                                 the window to the later of its response and its data: one
                                 RspIFwdM and one data message with the written line per snoop,
                                 all but at most one response after that credit, the first snoop
                                 answered within 48 cycles and each later one within 48 cycles
                                 for every snoop answered before it, and every write pull of the
                                 snooped entries bogus (``+busy_snoops=N`` sets the number of
                                 snoops)
``dm_read_behind_write``         A direct read writes a dirty device-bias line back, and read
                                 misses of other device-bias lines follow; their memory reads
                                 must leave within 100 cycles of the write's B
``drain_direct``                 Random traffic on every port, drained by direct reads of every
                                 written line, then the image check
``ref_model_check``              The reference model's ordering rules alone (behavioral builds)
``regs_map``                     Every register's reset value, and every writable field written,
                                 read back and written without strobes, at the offsets and masks
                                 of the software header; an unmapped offset answers PSLVERR
``apb_reset_traffic``            APB reset alone, six times, each a few ``pclk_i`` cycles into a
                                 write, while all ports run random traffic. The cut write is
                                 performed, the first APB and AXI accesses after the release
                                 complete, and other register values are kept
``core_reset_apb``               Core reset alone, six times, at different points of an APB
                                 write, with traffic on all ports. The write is either lost with
                                 the registers or performed after the sequencer; no credit is
                                 returned while the sequencer runs; accesses on the AXI and APB
                                 ports in the first cycle after the release complete
``clean_evict``                  With ``CLEAN_EVICT`` set, E victims send CleanEvict and S victims
                                 CleanEvictNoData; cleared, E victims send CleanEvictNoData
``err_victim_poison``            Two bits flipped in a dirty line, which is then evicted: the host
                                 receives it poisoned, the log records the uncorrectable word, both
                                 classes are counted, and the enabled interrupt rises
``err_data_correctable``         One bit flipped, then a read hit: correct data, logged
``err_read_uncorrectable``       Two bits flipped in a clean line, then a read hit: SLVERR, logged,
                                 and the next read refetches the line
``err_partial_write``            Two bits flipped in a dirty line, then a partial write into the
                                 word: logged, and a later read answers SLVERR
``err_tag_correctable``          One bit flipped in every tag of a set, then a read: corrected,
                                 re-run as a hit, logged
``err_tag_fatal``                Two bits flipped in every tag of a set, then a read: the way is
                                 dropped, the re-run refetches the line, logged as fatal
================================ ===================================================================

The snoop tests below need the second caching agent and run on the design
builds only. Unless a row says otherwise, each snoop comes from the second
agent, and the expected response is that of the interface specification
(section Snoops and the snoop table in section Messages).

================================ ===================================================================
Test                             What it checks
================================ ===================================================================
``random_snoop_one_port``        ``random_one_port`` with the second agent on (see below)
``random_snoop_all_ports``       ``random_all_ports`` with the second agent on
``snoop_states``                 SnpData, SnpInv and SnpCur against a line in I, S, E and M. Each
                                 gets its response from the table, and a later access shows the
                                 state the snoop left (a read misses in I, a partial write
                                 upgrades from S, a direct read evicts E with CleanEvictNoData
                                 and M with DirtyEvict)
``snoop_pending_miss``           SnpInv ordered ahead of a RdOwn, SnpData and SnpCur ahead of a
                                 RdShared: each is answered RspIHitI, and the line ends with the
                                 second agent's data under the accelerator's write
``snoop_dirty_evict``            SnpData, SnpInv and SnpCur ordered ahead of a DirtyEvict: RspIFwdM
                                 with the line (then bogus pull data) or RspVFwdV (then the real
                                 line is pulled)
``snoop_merged_writes``          A partial write misses with RdOwn and seven partial writes to the
                                 other words merge. A SnpInv sent right after the GO and data is
                                 answered RspIFwdM, and the forwarded line holds all eight writes
``snoop_upgrade``                A read miss granted S with a merged write: SnpInv after the GO is
                                 answered RspIHitSE and the upgrade completes over the second
                                 agent's data, SnpCur is answered RspVHitV, and a GO-Err on the
                                 upgrade leaves the line in S, so that a streaming full-line write
                                 then upgrades it with RdOwnNoData and sends no ItoMWr
``snoop_itomwr``                 SnpInv and SnpData ordered ahead of an ItoMWr: RspIHitI, and the
                                 write-pull carries the written line to memory
``snoop_bank_queue``             24 rounds of 16 partial write hits and a miss with eight merged
                                 partial writes in one bank, each followed by SnpCur of a dirty
                                 line of the same bank: RspVFwdV within 24 cycles
``snoop_go_err``                 SnpInv ordered ahead of the RdOwn of an S line, then GO-Err:
                                 RspIHitSE, SLVERR once, and a later read misses
``snoop_poison``                 SnpData and SnpCur of a dirty poisoned line forward the data with
                                 poison, and the host memory line becomes poisoned
``snoop_fill_wait``              The host releases each line at the GO of a RdOwn, before its data,
                                 and snoops it (SnpData and SnpInv): each snoop waits for the fill
                                 and the write and forwards the line. The test fails unless a
                                 snoop did arrive between a GO and its data
``snoop_cur_dirty``              SnpCur of a dirty line forwards it and leaves it in M, a later
                                 write hits with no message, and the write-back holds it
``starve_<channel>``             One channel starved while misses, full-line write misses, hits,
                                 snoops of 24 clean and 24 dirty lines and dirty evictions are
                                 under way, for each of ``d2h_req``, ``d2h_rsp``, ``d2h_data``,
                                 ``h2d_rsp`` and ``h2d_data``. The misses are sized from
                                 ``Cfg`` so that MSHRs are left, and the flows that must go on
                                 for 2,000 cycles are listed below the table. For the channels
                                 that misses hold their MSHRs on, read misses are then added
                                 until the ports stop accepting, which must happen only after
                                 the MSHRs are taken. Everything completes after the release
``core_reset_snoop``             Core reset in random traffic with the second agent snooping, a
                                 snoop queued from the release on is sent in the cycle after the
                                 block returns its first H2D request credit and is answered
                                 RspIHitI, then random traffic with snoops resumes
``pipe_fill_first_cycle``        Every port reads and writes, half of them partially, the lines of
                                 one set (six more lines than ways) while the second agent snoops
                                 them, so that operations of the set wait at the arbiter whenever a
                                 fill tag write of the set becomes pending. Reads are checked
                                 against the reference, the image at the end, and every line the
                                 ports touched must have had at least one RdShared, RdOwn or
                                 RdOwnNoData, since the set starts empty
``perf_snoop_latency``           Snoop latency at full port load (see Snoop latency below)
================================ ===================================================================

The starvation tests queue ``NumMshrs / 4`` read misses and as many
full-line write misses (at most 16 each), spread over every set but the one
that holds the dirty victims, so the misses need no victim. The window
starts once the victim reads have been answered, so that they hold no
reorder slot. Misses behind the channel are counted as unanswered bursts
when D2H requests are starved, and otherwise as requests sent that still
wait for their GO or data. They check the
port messages counted during the first 2,000 cycles:

=================== ==============================================================================
Starved channel     What must go on
=================== ==============================================================================
D2H request         At least 24 snoop responses and 24 D2H data messages (snoop and eviction
                    data), and the read hits
D2H response        At most 16 responses (the credits), while requests, fills and the 16
                    full-line write misses complete
D2H data            At most 16 data messages, while at least 24 responses without data are sent
                    and the read misses complete
H2D response        No GO, while the requests are sent and the snoops are answered
H2D data            No fill data, while every snoop is answered, the full-line write misses
                    complete and snoop and eviction data flow
=================== ==============================================================================

For D2H request, H2D response and H2D data the test then pushes read misses
to fresh lines, four at a time per port, until no request has been accepted
on any port for 300 cycles. It fails when the ports never stop (up to
``NumMshrs + ReplaySlots + NumPorts x RobSlots + 64`` misses), when they stop
while fewer than ``NumMshrs`` misses wait behind the channel and no port
has all but one of its ``RobSlots`` reorder slots taken by waiting reads (a
port stops at a full reorder buffer, which on a one-port build with as many
slots as MSHRs comes first; an earlier version stopped on the small build
with 63 of 64, and the final one stops there with all 64 MSHRs held), or, for D2H request and
H2D data, when a read completes while the channel is still starved. With H2D
response starved a read may be answered once its data is in, before its GO,
so only its MSHR is held. After the release every burst must complete, and
the scoreboard checks their data.

Device-memory tests
~~~~~~~~~~~~~~~~~~~

The ``dm_`` tests program a window of 2 MiB at line 0x4000000 with 64 KiB
granules (1,024 lines) and a 4 KiB interleave, and run on the design builds.
The device-memory model (``dv/model/au_dm.c``) holds the device-memory image
behind both memory masters and a CPU with its own cache that reaches the
window only through M2S. It serves the block's D2H requests to window lines
through M2S, as the host home does, and keeps the host guarantees of the
interface specification. It checks:

* that the cache-path master reads only device-bias lines, that no request
  to a line is issued while a write to it waits for its B, and the AXI burst
  rules of both masters;
* that the block sends no RdShared, RdCurr, RdOwn, ItoMWr or DirtyEvict for a
  device-bias line, no RdOwnNoData outside a flip to device bias, and no
  DirtyEvict of a line it does not own;
* that every M2S request gets exactly one S2M response of the right kind,
  with poison only where an error was injected, and poison with zero data
  outside the window;
* that while recalls of a granule wait for their GO, the block sends no
  other request to the granule and no recall of another granule, and that
  the recalls of the granule keep ascending, so a new flip of a draining
  granule starts its recalls only after the drain.

Every CPU read and write of the window goes to the reference model as a
host access, so the data of each S2M DRS and of each accelerator read is
checked against the order of all writes, and the end-of-test image check
covers the device-memory image as well as host memory. Before the drain the
CPU writes back and drops every line it caches. Software flips are started
and awaited through ``FLIP_REQ``, ``FLIP_STATUS`` and ``IRQ_STATUS``, and
the bias is read back through ``BIAS_QUERY``. A flip must not be reported
while one of its recalls waits for its GO. A flip reported cancelled must
have met a caching CPU read of its own granule, or a caching CPU read of
another granule that was sent while that granule had device bias (or was
flipping to host bias) and was unanswered at some time between the flip's
request and its report. The model cannot see the flip's setup and end, so
it takes the request and the report for them. Counts of the model (``cache_rd``,
``cache_wr``, ``m2s_rwd``, ``recall``, ``dev_req``) and of the host model
(D2H opcodes) show which path a request took.

The CPU sends MemInv with any snoop type (``au_dm_cpu_inv_snp``), and with
SnpInv in its random traffic. Each memory slave (``au_tb_mem_slave``)
answers after a random latency and applies random backpressure. Its knobs
are variables of the instance (``u_cache_mem``, ``u_host_mem``) and also
plusargs with the prefix ``mem_cache_`` or ``mem_host_``.

=============== ======= =========================================================
Knob            Default Meaning
=============== ======= =========================================================
``min_latency`` 4       Shortest time from an AR, or from the last W beat of a
                        write, to the first R beat or the B
``max_latency`` 60      Longest such time
``ready_pct``   70      Percent of cycles with AWREADY, WREADY and ARREADY high
``max_reads``   16      Reads held at a time
``b_hold``      0       No B is sent before this cycle. ``hold_b(N)`` holds every
                        B for the next N cycles, also of writes taken meanwhile
``aw_hold``     0       No AW is taken before this cycle. ``hold_aw(N)`` holds
                        AWREADY low for the next N cycles, and ``hold_aw(0)``
                        releases it
``ar_hold``     0       The same for AR (``hold_ar``)
=============== ======= =========================================================

================================ ===================================================================
Test                             What it checks
================================ ===================================================================
``dm_host_traffic``              CPU reads of every snoop type, MemInv, full and partial writes
                                 on host-bias lines while all ports run random traffic
``dm_outside_window``            MemRd and MemWr below and above the window: DRS with poison and
                                 zero data, NDR Cmp, no memory access, logged as ``PROTOCOL``
``dm_host_bias_partial_write``   A write-back partial write to a host-bias line sends RdOwn and a
                                 DirtyEvict after the merge; a caching CPU read of the line then
                                 completes (design review case 12)
``dm_host_bias_no_alloc``        Reads, full and partial writes of host-bias lines with every
                                 policy: RdCurr, ItoMWr, RdOwn with DirtyEvict, a second access
                                 misses again, no RdShared, no RdOwnNoData, nothing on the
                                 cache-path master, and the granule stays in host bias
``dm_device_rw``                 Full and partial write misses and read misses of a device-bias
                                 granule are filled from device memory and then hit; streaming
                                 reads do not allocate; streaming and direct writes reach memory;
                                 direct accesses write dirty lines back first; no D2H request
``dm_host_dirty_line``           SnpCur and MemSnpNone reads of dirty device-bias lines return
                                 the dirty data; full and partial MemWr merge with dirty lines
                                 and invalidate the cached copy; the granule keeps device bias
``dm_flip_recall_dirty``         A flip to device bias of a granule whose lines the CPU holds in M
                                 and S: one recall per line, the M lines come back by M2S MemWr,
                                 the CPU holds no line after the flip, and the accelerator reads
                                 the CPU's data from device memory
``dm_flip_writes_in_flight``     Flips to host bias and back to device bias while write bursts of
                                 every policy to the granule are in flight, from all ports
``dm_flip_rwd_starved``          The CPU's write-back of a recalled M line is held on a starved
                                 M2S request-with-data channel; the flip ends only after it
                                 (design review finding 2)
``dm_flip_cancel``               A caching CPU read during a flip to device bias cancels it, and
                                 the granule stays in host bias (design review case 13)
``dm_flip_cancel_trackers``      The same with twice as many caching reads as M2S credits and a
                                 dirty CPU line under recall (design review case 14)
``dm_writeback_host_read``       Device write-backs with a slow cache-path memory, then host reads
                                 of the written-back lines, non-caching and caching (which flips
                                 the granule to host bias)
``dm_flip_d2h_starved``          A caching CPU read of a dirty device-bias granule completes while
                                 the D2H request channel is starved
``dm_mem_error``                 SLVERR and RUSER poison on fills, SLVERR on a host read, SLVERR
                                 and DECERR on write-backs, and the ``MEMORY`` log count
``dm_maint_device``              Clean by range writes dirty device-bias lines through the
                                 cache-path master and keeps them (later reads hit); invalidate
                                 and clean-and-invalidate write them back and drop them; no D2H
                                 request; the device-memory image is checked after each command
``dm_core_reset_flip``           Core reset during a flip to device bias, an M2S request from the
                                 release on, and no M2S credit before the reset sequence ends
``dm_random_mixed``              Random accelerator and CPU traffic over four granules and host
                                 memory, with eight software flips in both directions and CPU
                                 reads that force flips to host bias
================================ ===================================================================

Corner-case tests
~~~~~~~~~~~~~~~~~

The ``corner_`` tests in ``dv/tests/au_tb_corner_tests.svh`` cover the
requirements' corner cases that the tests above do not reach. The error
tests flip bits through the testbench backdoor (see Testbench backdoor) in
one way of a set whose every way holds a valid line with a known value, and
check the outcome, the log record, the way and word in ``ERR_INFO`` and the
counts through the registers.

=================================== =================================================================
Test                                What it checks
=================================== =================================================================
``corner_err_victim_full_set``      Every way of a set dirty, two bits flipped in one way, then
                                    every way evicted: one DirtyEvict arrives poisoned and logged
                                    (``DATA_UNCORRECT`` and ``VICTIM_POISONED``), the others arrive
                                    clean with their data
``corner_err_correctable_full_set`` One bit flipped in one way of a full set of clean lines: every
                                    way is read with no host message and correct data, one
                                    ``DATA_CORRECTED`` event names the way and word
``corner_err_snoop_uncorrectable``  Two bits flipped in one dirty way of a full set, then SnpInv of
                                    that line: RspIFwdM with poisoned data, logged; the other ways
                                    still hit
``corner_err_read_full_set``        Two bits flipped in one clean way of a full set, with
                                    CleanEvict selected: the read hit gets SLVERR and is logged,
                                    the line is given up with exactly one CleanEvictNoData and no
                                    CleanEvict, the host no longer counts it as held, the other
                                    ways still hit, the line is fetched again on the next read
``corner_err_read_device_line``     Two bits flipped in a clean line of a device-bias granule: the
                                    read hit gets SLVERR and is logged, no D2H request is sent,
                                    and the next read fills the line again from device memory
``corner_err_tag_full_set``         One bit, then two bits flipped in one way's tag of a full set:
                                    the correctable error is repaired and the read hits, the fatal
                                    one loses the way and the re-run fetches the line again; the
                                    other ways hit
``corner_err_fill_race``            One or two bits flipped in the row a fill is writing, from 0 to
                                    12 cycles after the fill data arrives. The backdoor then shows
                                    whether the fill overwrote the flip. A second read must return
                                    correct data, the error count must equal the flips kept, and a
                                    line that failed is fetched again
``corner_starve_s2m_ndr``,          The host returns no S2M NDR (or DRS) credit while 32 M2S writes
``corner_starve_s2m_drs``           and 32 M2S reads arrive. Accelerator reads, writes and
                                    device-bias fills, 16 snoops and the evictions of one set go on,
                                    the other S2M channel flows, the starved one sends no more than
                                    its 16 credits, and every M2S request is answered once after
                                    the release
``corner_hold_m2s_req``,            The host holds 24 M2S requests (or requests with data) for
``corner_hold_m2s_rwd``             3,000 cycles while the same accelerator traffic, snoops and
                                    evictions go on; every held request is answered once afterwards
``corner_snoop_credits_full``       ``H2dReqCredits`` partial write misses (RdOwn) get their GO but
                                    no data (H2D data starved), and a snoop of each waits for its
                                    fill, so every snoop credit is held. Writes take no reorder
                                    slot, so the read hits find one. Further snoops stay at the host while 64
                                    read hits complete; all snoops are answered after the release
``corner_clean_evict_drop``         With ``CACHE_CTRL.CLEAN_EVICT`` set, ``NumEvicts`` + 4 E lines
                                    are evicted with CleanEvict, answered GO-WritePullDrop after
                                    200 cycles while the second agent writes each line: no data is
                                    sent for a drop, entries are reused, and later reads return the
                                    agent's data (the protocol model's CleanEvict counterexample)
``corner_flip_host_read``           A flip to host bias of 16 dirty lines with 300 to 400 cycles of
                                    B latency on the cache-path memory. In the cycle the flip-done
                                    interrupt rises, every line is read by M2S: the data must be the
                                    written-back data, and no host-path read may be issued before
                                    the write's B (checked by the device-memory model)
``corner_recall_m2s``               A flip to device bias recalls CPU copies in M and S. In the cycle
                                    the flip-done interrupt rises, the CPU reads and writes the
                                    recalled lines by M2S and the accelerator reads them: all
                                    complete with no D2H message and no further recall
``corner_scrub_no_evict_entry``     Read misses to full sets of dirty lines and a clean of a run of
                                    dirty lines, with every DirtyEvict held by the host before its
                                    pull, until the block sends no further eviction. Two bits are
                                    then flipped in one clean way of a full set. Two reads of that
                                    line answer SLVERR and are logged with its way and word, and no
                                    request of the line is sent. Once the host answers the evictions,
                                    the line is still held, the next read answers SLVERR and gives it
                                    up with exactly one CleanEvictNoData, the other ways still hit,
                                    the line is fetched again, and every dirty line keeps its data
=================================== =================================================================

The device-memory and corner tests above are in the lists of both builds,
and every one passed on seed 1 of both in the last CI run (``make test``).
``dm_device_rw``, ``dm_host_bias_no_alloc``, ``dm_host_dirty_line``,
``dm_flip_recall_dirty``, ``dm_maint_device`` and
``dm_flip_writes_in_flight`` also passed on seeds 2 and 3 of the large
build, on a design before the tag pipeline stopped reading the bias of
lines outside the window.

``corner_scrub_no_evict_entry`` passed on seeds 1 to 3 of both builds.
Exactly ``NumEvicts - 2`` DirtyEvicts were held when the block stopped
sending evictions (30 of 32 entries on the large build, 6 of 8 on the
small build), because two entries are kept for device-memory write-backs
(interface specification, Builds and parameters), and the test requires
that number. The last two misses and every write-back of the clean waited
until the host answered, and neither read of the line sent a message. The
specification gives no bound for when the scrub
runs after its read, and the test allows 1,000 cycles after each read, with
the pipeline otherwise idle.

Device-memory corner tests
~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests in ``dv/tests/au_tb_dm_corner_tests.svh`` cover device-memory
cases that the tests above leave out. Their sizes come from ``Cfg`` and from
the credits the M2S channel model grants, so they follow the build.

================================== =================================================================
Test                               What it checks
================================== =================================================================
``dm_starve_s2m_ndr_trackers``     The host returns no S2M NDR credit and sends writes to a
                                   host-bias and a device-bias granule, eight more than the NDR
                                   credits, the home trackers and the M2S request-with-data buffer
                                   hold together (64 on the small build, 96 on the large build).
                                   Once the block takes no more writes, ``2 x M2sReqCredits``
                                   reads arrive. While the channel stays starved for 3,000 cycles
                                   every read must be answered, the accelerator reads, writes and
                                   device-bias fills and 16 snoops must go on, and no more NDR than
                                   credits may be sent. After the release every write is answered
                                   once
``dm_starve_s2m_drs_trackers``     The same with S2M DRS starved, eight more reads than the DRS
                                   credits, the trackers and the M2S request buffer hold (72 on the
                                   small build, 104 on the large build), and then
                                   ``2 x M2sRwdCredits`` writes that must be answered
``dm_flip_trailing_writeback``     Dirty lines of a device-bias granule (half the eviction entries,
                                   at most 16), then a software flip to host bias while the
                                   cache-path memory holds every B for 6,000 cycles
                                   (``+b_hold_cycles``). The flip must be reported only after the
                                   B of every write-back, and in the cycle of the report the CPU
                                   reads every written-back line with each snoop type. Each
                                   read must return the written-back data, no host-path read may
                                   be issued before the B of its line, and every dirty line must
                                   have been written once
``dm_meminv_snoop_types``          MemInv with no snoop and with SnpCur to dirty, clean and uncached
                                   lines of a device-bias granule: NDR Cmp, no memory access, the
                                   granule stays in device bias and the lines stay cached with
                                   their data. MemInv with SnpData and with SnpInv to a dirty line
                                   of two device-bias granules: each granule is written back and
                                   flips to host bias, then NDR Cmp. MemInv with every snoop type to
                                   written and untouched lines of a host-bias granule: NDR Cmp, no
                                   memory access and no D2H request, and later CPU reads return the
                                   written data
================================== =================================================================

.. list-table:: Results on seed 1
   :header-rows: 1

   * - Test
     - Small
     - Large
   * - ``dm_starve_s2m_ndr_trackers``
     - Passed. The block took 50 of the 64 writes (16 answered, 2 in the
       NDR queue, 24 trackers, 8 in the buffer), then took and answered all
       32 reads while NDR stayed starved
     - Passed. The block took 74 of the 96 writes and sent its 16 NDR
       credits, then took and answered all 32 reads while NDR stayed
       starved
   * - ``dm_starve_s2m_drs_trackers``
     - Passed. The block took 58 of the 72 reads (16 answered, 2 in the DRS
       queue, 24 trackers, 16 in the buffer), then took and answered all 16
       writes while DRS stayed starved
     - Passed. The block took 82 of the 104 reads and sent its 16 DRS
       credits, then took and answered all 16 writes while DRS stayed
       starved
   * - ``dm_flip_trailing_writeback``
     - Passed. The hold ran to cycle 7,932, the flip was reported at
       cycle 7,946 with no write-back waiting for its B, and the four
       reads returned the written-back data 73 cycles after the report
     - Passed. The hold ran to cycle 9,504, the flip was reported at
       cycle 9,530 with no write-back waiting for its B, and the 16 reads
       returned the written-back data 87 cycles after the report
   * - ``dm_meminv_snoop_types``
     - Passed. The 16 MemInv without a caching snoop were answered within
       26 cycles
     - Passed. The 16 MemInv without a caching snoop were answered within
       26 cycles

The large build's figures of the first three tests were printed by
``dv/run_top.sh large`` with their names on the design as shipped, and
each run ended in the same cycle as in the last CI run.

The four tests gave the same outcome on seeds 2 and 3 of the small build
(seed 3 with the version before the flip test counted the Bs still due per
written-back line). Each takes under 20 seconds of wall time on either
build. They are in the lists of both builds.

Host access tests
~~~~~~~~~~~~~~~~~

The tests in ``dv/tests/au_tb_dm_host_tests.svh`` send host reads and writes
that meet on one dirty device-bias line, program a window that runs past
2\ :sup:`52`, and send M2S messages with opcodes that the interface does not
use. For the first kind, the device-memory model sends a non-caching MemRd, a
MemWr or a MemWrPtl at the head of its channel's queue and beside the other
accesses of its line (``au_dm_cpu_read_now``, ``au_dm_cpu_write_now``), so
that a read and a write of one line can cross the port a few cycles apart.
Both are given to the reference model, which allows for each byte of the read
the accelerator's value or the host's, and never memory's value from before
the accelerator's write. A message with an unused opcode
(``au_dm_m2s_unused``) keeps its tag, so an S2M answer to it ends the test.

================================= ===================================================================
Test                              What it checks
================================= ===================================================================
``dm_read_behind_write_held``     The accelerator writes eight whole lines of a device-bias granule,
                                  which stay dirty, and S2M NDR is then starved. In each of eight
                                  rounds eight more host writes to other lines of the granule
                                  arrive, then a MemWrPtl of one dirty line with byte 0 clear, and 2
                                  to 9 cycles after it has crossed the port a MemRd with SnpCur of
                                  the line. Byte 0 of the read must hold the accelerator's value.
                                  After the release, host and accelerator reads and the image check
                                  must find the merged lines
``dm_read_write_cross``           384 dirty lines of a device-bias granule, each with a MemRd
                                  (SnpCur or no snoop) and a MemWr or MemWrPtl sent 1 to 3 cycles
                                  apart, the read first in three pairs of four, while host reads and
                                  writes of 512 lines of another device-bias granule keep the home
                                  busy. The load rotates by batch of 24 pairs, with the host
                                  accesses open held to ``HomeTrackers`` (30% and 15% reads), to
                                  twice the trackers and M2S request credits (50% reads) and to
                                  three quarters of the trackers (50% reads). The plusargs
                                  ``+cross_read_pct`` and ``+cross_limit`` replace both figures for
                                  every batch. At least a quarter of the pairs must cross within 3
                                  cycles of each other and a quarter with the read first. The lines
                                  are read back by the host and the accelerator
``dm_window_top``                 ``DM_BASE`` 2\ :sup:`52` - 4 MiB, ``DM_SIZE`` 4 and 64 KiB
                                  granules, so the window holds granules 0 to 63. ``FLIP_REQ`` with
                                  ``START`` and ``BIAS_QUERY`` of granules 64 and 70 must answer
                                  PSLVERR and change no field, and no flip may run. A flip of granule
                                  63 to device bias must send exactly 1,024 RdOwnNoData to its own
                                  lines. The last line below 2\ :sup:`52` is then written and read by
                                  the accelerator with no D2H request, read by the host, and written
                                  back by a flip to host bias. No D2H request may name a line outside
                                  the flipped granule
``dm_unused_opcodes``             M2S requests with opcode 3 and requests with data with opcodes 2
                                  and 3, each with every snoop type, to a host-bias line and a dirty
                                  device-bias line (24 messages). No S2M answer, every M2S credit
                                  back at the host after 400 cycles, no memory access, no D2H
                                  request, ``ERR_COUNT8`` equal to the messages sent, a record of
                                  class ``PROTOCOL`` with the first message's M2S tag as INFO and
                                  the overflow flag set, both granules keep their bias, and later
                                  host and accelerator accesses of the lines are served as usual
================================= ===================================================================

MemBiConflict (request opcode 2) is not sent by ``dm_unused_opcodes``,
because it is taken as a MemInv while back-invalidate is not built. The
error log's class table does not name the INFO and the address of a
malformed M2S message. The test takes the M2S tag as INFO, as for a request
outside the window, and does not check the address or the source.

Starved S2M channel tests
~~~~~~~~~~~~~~~~~~~~~~~~~

The tests below, in ``dv/tests/au_tb_dm_host_tests.svh``, starve one S2M
channel and check that the host reads, flips, write-backs and MemInv
requests that do not use it still complete. They program a window of 2 MiB at
16 GiB (``DM_BASE`` 0x4_0000_0000, ``DM_SIZE`` 1) with 64 KiB granules and
256-byte interleave. The host first spends the credits of the channel above
a grant (``set_credit_cap`` of ``au_tb_m2s``) and then takes no message of it
from its buffer, so that no credit returns. Host writes are sent for a fixed
time with at most two of them waiting in the host to cross the port, so the
number that crosses is set by the block. A host read or a MemInv that needs no
flip must be answered within 2,000 cycles of its request, and one that flips
its granule within the bound given in Flips with the host side stalled. After the
release, every request must be answered and the reference model checks the
data.

================================== =================================================================
Test                               What it checks
================================== =================================================================
``dm_starve_ndr_reads``            Granule 11 in device bias with 16 dirty lines. With 10 NDR credits
                                   granted, S2M NDR is starved and MemWr or MemWrPtl of lines of the
                                   granule (half of the first 32 dirty) are sent for 7,000 cycles.
                                   ``HomeTrackers / 4 + 4`` MemRd (SnpCur or no snoop) of lines of
                                   writes that wait for their Cmp follow, then for 3,000 cycles a MemRd every
                                   150 cycles of lines that no write names, of granule 11 and of the
                                   host-bias granule 12. Each of these must get its DRS while NDR
                                   is starved. After the release every write must get its Cmp and
                                   every read its DRS
``dm_starve_ndr_flip_writeback``   Granule 29 in device bias with 32 dirty lines. The host grants
                                   25 NDR credits (``set_grant``) and the host-path memory takes
                                   every AW and W at once (``ready_pct`` 100). S2M NDR is then
                                   starved and host writes of the host-bias granule 30 are sent
                                   for 6,000 cycles. 1,000 cycles later a MemRd with SnpData of
                                   line 0x1000757F is sent. When it crosses the port, at least
                                   ``MemWriteSlots`` host writes must wait for their Cmp on the
                                   small build. The read must be answered after the 32
                                   write-backs on the cache-path master, with no D2H request to
                                   the granule. After the release every write must get its Cmp and
                                   the granule must be in host bias with no flip reported
``dm_starve_ndr_flip_held``        As ``dm_starve_ndr_flip_writeback`` with granule 2, the 16 NDR
                                   credits of the channel model, the host writes to even lines of
                                   granule 2 itself (dirty lines are odd), and the MemRd with
                                   SnpData of line 0x10000921. The count of waiting writes is
                                   reported but not checked
``dm_starve_drs_meminv``           Granule 10 in device bias with 32 dirty lines. With 4 DRS credits
                                   granted, S2M DRS is starved and ``HomeTrackers / 2`` MemRd of
                                   lines of the granule (half of them dirty) cross the port. A MemInv
                                   with SnpCur of line 0x10002BE9 must be answered within 2,000
                                   cycles. A MemInv with SnpInv of the dirty line 0x10002BE8 must then
                                   get its NDR while DRS is starved, after the 32 write-backs, with
                                   ``FLIP_STATUS.BUSY`` clear and the granule in host bias, and 8
                                   host writes of granule 21 sent meanwhile must get their Cmp.
                                   After the release every read must get its DRS
================================== =================================================================

On the design before the home took every memory answer, seeds 1 and 2 of
both builds gave the same outcome. ``dm_starve_ndr_reads`` failed: 68 writes
crossed on the large build (44 on the small one), and of the MemRd of other
lines 14 crossed the port and none was answered within 2,000 cycles.
``dm_starve_ndr_flip_held`` failed with no DRS for its read within 22,480
cycles (12,240 on the small build), and ``dm_starve_drs_meminv`` with no NDR
for its MemInv with SnpInv within the same bounds, with
``FLIP_STATUS.BUSY`` set at every read. Each was answered once the channel
was released. On the current design all three pass on seeds 1 and 2 of both
builds.

The case that ``dm_starve_ndr_flip_writeback`` checks is reached on the
small build only, whose 16 write slots are fewer than the host writes that
the NDR class can keep waiting for their Cmp. On the large build the class
holds at most 63 trackers (``HomeTrackers`` minus the DRS reserve, plus that
reserve minus one), and the write table has 64 slots, so the large run
reports the waiting writes (58) without checking them and checks the read's
answer, the write-backs and the Cmps. On the design before the home took
every answer of the host-path master, the small build failed on seeds 1 and
2 with no DRS for the read within 12,240 cycles. At the MemRd 34 host writes
waited for their Cmp and 16 host-path writes for their B, and no write
reached the cache-path master until the release. With the default 70% ready
of the host-path memory, only 13 host-path writes waited for their B and the
read was answered. On the current design both builds pass on seeds 1 and 2,
and the read is answered 1,185 cycles after it crossed (2,160 on the large
build) with no host-path write waiting for its B.

Home tracker classes
~~~~~~~~~~~~~~~~~~~~

The tests in ``dv/tests/au_tb_load_tests.svh`` hold one resource of the
device-memory home and check that the other tracker class keeps moving, as
the interface specification (Credits) states. Each sends the blocked class
of host accesses until the block takes no more (``HomeTrackers`` plus the
blocked channel's credits and M2S buffer, plus eight), then keeps
``3 x HomeTrackers / 4`` accesses of the flowing class open for 3,000
cycles and counts their S2M answers. The count must reach the flowing
class's trackers times 3,000 / 200, which assumes that a tracker is turned
over within 200 cycles when the memory slave answers within 60 cycles at
70% ready. The flowing class keeps its reserve (``HomeTrackers / 4``) while
an S2M channel is starved, and one tracker at least while the memory holds
the other kind of request. Every flowing access must then be answered while
the hold goes on, and every blocked one once after the release. The
device-memory model checks each answer against the image. The home's unit
bench also stops a memory path in mid-stream and measures how many trackers
of the other class's reserve stay taken (see Verification in the
device-memory home document).

================================ ===================================================================
Test                             Held resource, blocked class, flowing class
================================ ===================================================================
``home_starve_ndr``              S2M NDR credits. MemWr and MemWrPtl to a host-bias and a
                                 device-bias granule, and ``M2sReqCredits / 2`` MemInv that wait
                                 with their M2S request credits. MemRd with SnpCur or no snoop
                                 flow
``home_starve_drs``              S2M DRS credits. MemRd to both granules are blocked, and MemWr
                                 and MemWrPtl flow
``home_hold_aw``                 AWREADY of the host-path memory (``hold_aw``). MemWr, MemWrPtl and
                                 MemInv to a host-bias granule are blocked, and MemRd flow
``home_hold_ar``                 ARREADY of the host-path memory (``hold_ar``). MemRd to a
                                 host-bias granule are blocked, and MemWr and MemWrPtl flow
================================ ===================================================================

On the large build of the design before the home's read and write paths
were separated, seed 1, ``home_starve_ndr`` and ``home_starve_drs``
passed: the block took 74 of the 96 writes (82 of the 104 reads with DRS
starved), and 484 reads (993 writes) were answered in the window against a
minimum of 240. ``home_hold_aw`` and ``home_hold_ar`` failed. With AWREADY
held the write class took all 64 trackers and 8 more writes waited in the
buffer, and no read was answered in 3,000 cycles. With ARREADY held the read
class took all 64 trackers and 16 more reads waited in the buffer, and no
write was answered. Those runs required the reserve (240 answers) of the memory
tests as well, and the memory tests now require one tracker (15 answers).

With the separate paths and the classes by S2M channel, all four tests
passed on seed 1 of both builds:

==================== ======================== ========================
Test                 Large (minimum 240, 15)  Small (minimum 120, 15)
==================== ======================== ========================
``home_starve_ndr``  958 reads                464 reads
``home_starve_drs``  960 writes               475 writes
``home_hold_aw``     1,023 reads              497 reads
``home_hold_ar``     1,031 writes             498 writes
==================== ======================== ========================

Flip phase tests
~~~~~~~~~~~~~~~~

The tests in ``dv/tests/au_tb_flip_tests.svh`` and
``dv/tests/au_tb_flip_hang_tests.svh`` send host accesses to a
granule in each phase of its flip to device bias, and check the outcome that
the interface specification (Bias flips) gives for that phase. Each phase
test runs five kinds of access in turn, each on a granule of its own: MemRd
with SnpData, with SnpInv and with SnpCur, and MemInv with SnpData and with
SnpInv. The caching kinds must cancel a running flip, and SnpCur must not.

The device-memory model can hold the GO and data of the block's D2H requests
to a range of lines (knobs ``go_hold_base`` and ``go_hold_lines``) until the
test releases them. Independently of the knob, it keeps a recall of a line
behind its own unanswered M2S request to that line, as a host does, so a
recall sent after a caching read of the same line gets its GO only once the
read is answered. A design that holds the read until the flip ends then hangs,
and the test fails at the bound below.

The harness watches the channels and the interrupt (``IRQ_ENABLE`` set for
``FLIP_DONE`` and ``FLIP_CANCELLED``, so the report is the cycle before
``irq_o`` rises) and checks:

* every M2S request gets exactly one S2M answer, within a bound counted from
  the cycle the request crosses the port, and the data of every DRS matches
  the reference model;
* the recalls of the flip go out in ascending line order, and no recall goes
  out more than 64 cycles after the first caching access to the granule
  crossed the M2S port once the flip is cancelled (recalls already queued
  for the D2H request channel are allowed);
* the flip is reported after the GO of its last recall, with no recall open,
  and a flip cancelled before that GO is reported 1 to 4 cycles after it;
* ``LAST_CANCELLED``, ``LAST_GRANULE`` and the interrupt status bits agree,
  and ``BIAS_QUERY`` shows host bias after a cancel and device bias after a
  completed flip;
* the host memory and device-memory images at the end of the test.

========================== ======= ================================================================
Bound                      Cycles  Reason
========================== ======= ================================================================
Host access during a flip  300     The specification has the access performed at once. The
to device bias                     testbench memory answers within 60 cycles, and the recalls
                                   of a 1,024-line granule take longer than 300 cycles even on
                                   two request lanes, so an access held until they end fails
Caching access after the   8,000   The access meets a device-bias granule and waits for the flip
report                             back to host bias, which walks the whole granule
Recall after the cancel    64      Recalls queued for the D2H request channel when the cancel
                                   is taken may still be sent
Flip to the bias the       32      The specification allows 8 cycles after ``PENDING`` falls,
granule has                        which is not seen at the ports. The bound counts from the
                                   end of the APB write that starts the flip, with the engine
                                   idle
Report of a cancelled      4       The specification's bound, counted from the last recall GO
flip                               when the cancel came before it
Read of the flipping       300     Counted from the later of its own send and the last answer
granule behind full                of the caching reads of device-bias granules sent ahead of
trackers                           it. The specification serves such a read once the flips to
                                   host bias ahead of it have ended and gives no number. A read
                                   is answered after its own granule's flip, so the last answer
                                   stands for the end of the flips
No movement with reads     4,000   No M2S, S2M, D2H request, H2D response or cache-path write.
open                               The walks write back every eighth line, so a run that makes
                                   progress moves far more often
========================== ======= ================================================================

================================= ==========================================================================
Test                              What it checks
================================= ==========================================================================
``flip_phase_wait``               Phase 1. The host's answers to eight accelerator operations on the
                                  granule (RdCurr, ItoMWr and RdOwn) are held, so the flip waits for
                                  them. ``FLIP_STATUS`` must show the flip running and no recall may be
                                  sent. Three accesses follow. Caching ones must cancel the flip with
                                  no recall at all, and SnpCur ones must leave it to finish with 1,024
                                  recalls
``flip_phase_recalls``            Phase 2. GOs take up to 300 cycles, so the recalls run for thousands
                                  of cycles. Once 96 recalls are out, three accesses arrive, one to a
                                  recalled line and two to lines ahead of the recalls. A caching access
                                  must stop the recalls
``flip_phase_gos_held``           Phase 3. The GOs of the last 32 lines are held until every recall has
                                  been sent. Three accesses to recalled lines must be answered, the
                                  flip must not be reported while the 32 GOs are held for another 500
                                  cycles, and a caching access must make the report a cancel after the
                                  last GO
``flip_phase_last_go``            Phase 4. The GO of the last line is held, then released with an
                                  access timed from 16 cycles before to 2 cycles after the GO. A
                                  caching access that crosses the port no later than the last GO must
                                  cancel the flip. One after it may find the flip cancelled or done
``flip_phase_report``             Phase 5. As phase 4, with accesses timed from 2 cycles before to 24
                                  cycles after the report measured on a flip without access. A caching
                                  access after the report must find the flip done, be answered after
                                  the report, and leave the granule in host bias
``flip_phase_other``              Phase 6. A flip waits for 32 held GOs while a software flip of a second
                                  granule is pending. Every kind of access to the pending granule and
                                  to an idle host-bias granule must be answered within the bound, the
                                  running flip must finish, and the pending one must run and finish
                                  after it
``flip_phase_cross``              Phase 2 behind a flip back to host bias. While a flip to device bias
                                  sends recalls, a caching read of a device-bias granule needs a flip
                                  back to host bias, which must wait for the engine. Caching reads of
                                  three lines ahead of the recalls follow. They must be answered within
                                  the bound and cancel the running flip, and the device-bias read must
                                  be answered once its granule is back in host bias
``flip_same_bias``                A software flip to device bias of a device-bias granule with dirty
                                  and clean accelerator lines, and to host bias of a host-bias granule
                                  whose lines the CPU holds in M and S, each with a host access sent
                                  just before it (SnpCur to a dirty line, SnpData to an uncached line).
                                  Each flip must be reported done within the bound with no D2H
                                  request, no recall and no memory access beyond the host-path read of
                                  the SnpData access, which must be answered within the bound. The
                                  accelerator lines must still hit with their data, and the CPU must
                                  keep its copies
``flip_write_behind_fill``        Five flips to device bias, each with the GOs of the last 32 lines of
                                  its granule held. After the recall GOs of the other lines, the
                                  host-path memory holds AWREADY low and the CPU writes whole lines
                                  of the granule (MemWr), first 0, 1, 2, 4 or 8 other lines and then
                                  line 10, so that the block takes them while the granule is still in
                                  host bias. The GOs are then released and the flip must be reported
                                  done. A write-back read of line 10 must return the host's data, and
                                  no cache-path read of the line may come before the B of the host's
                                  write. After the AW is released, a second read, a partial write and
                                  a clean of the line follow, and the device-memory image must hold
                                  the host's bytes merged with the accelerator's
``flip_tracker_exhaust``          A flip to device bias has 64 recalls out whose GOs the host holds.
                                  Caching reads of a device-bias granule then fill the read trackers
                                  and the M2S request buffer, so the home's intake stalls and the
                                  flip must be cancelled before the host releases the GOs. Every
                                  recall slot is busy until then, and no recall may follow more than
                                  64 cycles after the first caching read. Four caching reads of held lines of the
                                  flipping granule follow, each ahead of its GO, which the host keeps
                                  until the read is answered, and the other GOs are released. Every
                                  read must be answered with the data of the reference model, within
                                  8,000 cycles plus an allowance per caching read, and a read of the
                                  flipping granule within the bound above. The flip must be reported
                                  cancelled after its last GO, and no flip asked for by a host read
                                  may be reported. A design that holds a read behind the flip hangs
                                  and fails on the no-movement bound
``flip_tracker_exhaust_snpcur``   As ``flip_tracker_exhaust``, after all 1,024 recalls with the GOs of
                                  the last 64 held, and with SnpCur reads among the reads of both
                                  granules
``flip_tracker_exhaust_granules`` As ``flip_tracker_exhaust``, with the GOs of lines 480 to 543 held and
                                  the reads spread over three device-bias granules
``flip_tracker_exhaust_stall``    As ``flip_tracker_exhaust``, with SnpCur reads of the held lines, which
                                  cancel nothing, so only the stalled intake can cancel the flip. No
                                  recall may follow more than 64 cycles after the intake has stalled,
                                  taken as 256 cycles after the last read of the device-bias granule
``flip_trackers_free``            A flip to device bias runs with GOs delayed by 200 cycles. Caching
                                  reads of a device-bias granule follow every 1,536 / N cycles while
                                  it runs, up to N, half the read class's trackers, so the host never runs
                                  out of M2S request credits. At least eight reads must be sent, the
                                  flip must be reported done with all 1,024 recalls, and every read
                                  must be answered after the report and within 8,000 cycles of it
================================= ==========================================================================

.. list-table:: Results on seed 1 of the design before the flip cancel at lookup
   :header-rows: 1

   * - Test
     - Small
     - Large
   * - ``flip_phase_wait``
     - Failed. Every caching kind cancels the flip with no recall, answered
       within 73 cycles, but ``FLIP_STATUS.BUSY`` stays set 1,092 to 1,152
       cycles after the report
     - Failed in the same way, with ``BUSY`` set 2,106 to 2,208 cycles after
       the report
   * - ``flip_phase_recalls``
     - Passed
     - Passed. The flip is cancelled after 98 to 100 recalls, with none
       later than 64 cycles after the first caching access, which are
       answered within 67 cycles
   * - ``flip_phase_gos_held``
     - Passed
     - Passed, with the accesses answered within 77 cycles
   * - ``flip_phase_last_go``
     - Failed. Accesses 3 to 0 cycles before the last GO find the flip done
     - Failed in the same way. At 3 and 2 cycles before the GO the access is
       answered within 26 cycles while the granule is in device bias
   * - ``flip_phase_report``
     - Passed. Every caching access finds the flip done and waits for the
       flip back to host bias (up to 1,115 cycles)
     - Passed, with waits up to 2,140 cycles
   * - ``flip_phase_other``
     - Passed
     - Passed, with the accesses answered within 79 cycles
   * - ``flip_phase_cross``
     - Failed. A read of the flipping granule is not answered within 300
       cycles
     - Not run
   * - ``flip_same_bias``
     - Failed. Both flips run their whole sequence
     - Failed. The flip to device bias sends 1,024 recalls and is reported
       1,044 cycles after its APB write, the flip to host bias 2,057 cycles
       after it

The bound and the timing of each access are printed by the test. The
measured latencies from the release of a held GO to the GO (1 cycle), from
the GO to the report (5 cycles) and from the model to the M2S port (1
cycle) were the same on both builds. Seed 2 of the small build gave the same
verdicts and the same failing offsets. These runs came before the fence after
a flip to device bias (interface specification, Bias flips), which moves the
report of a completed flip to device bias to 7 cycles after its last GO
when no host-bias access of the granule is left in the home.

With the cancel taken from a caching read's lookup and at the M2S port, and a
software flip to the bias its granule has ended at once, all eight tests
pass on seed 1 of both builds (``make test``).

The four ``flip_tracker_exhaust`` tests and ``flip_trackers_free`` pass on
seed 1 of both builds. In the first three the flip is cancelled with no
recall after it, by the stalled intake or by the caching reads of the held
lines at the port, and it is reported 4 cycles after its last GO. In
``flip_tracker_exhaust_stall`` the recalls go on after the host releases
the GOs, and the stalled intake cancels the flip after 291 recalls on both
builds, none of them later than 64 cycles after the stall. The last read is
answered 2,326, 2,314, 6,639 and 2,560 cycles after the last was sent on
the large build (``flip_tracker_exhaust``, ``_snpcur``, ``_granules``,
``_stall``), and 1,510, 1,533, 4,242 and 1,740 on the small one. Every read
of the flipping granule is answered before the last of the caching reads
ahead of it, except one read of the small build's ``_snpcur``, 24 cycles
after it.
In ``flip_trackers_free`` 24 reads on the large build and 12 on the small
one wait beside the flip, the host keeps at least 15 of its 16 M2S request
credits, the flip is reported done with 1,024 recalls, and every read is
answered within 2,190 and 1,123 cycles of the report. No flip of the
``dm_random_mixed`` runs of seeds 1 to 5 and 7 is cancelled by a read of
another granule on either build.

The read in ``flip_write_behind_fill`` must return the host's data because
the interface specification (Memory masters) keeps a read of a line behind
an earlier write of the line until the write's B, and the host's write was
taken before the flip ended, so before the miss. A design may also hold the
report of the flip until the write is done. When no report comes within
3,000 cycles of the release of the GOs, the test releases the AW first and
sends the read after the report.

Before the fence after a flip to device bias (interface specification, Bias
flips), the test failed on seeds 1 to 5 of both builds. With no write or one
write ahead of line 10, the cache-path read of the line waited for the B of
the host's write, and the read returned the host's data. With 2, 4 or 8
writes ahead, the fill was issued while the host's write of the line still
waited in the block, the read returned the line as it was before the write,
and the line stayed in the cache, clean, with that data. On seed 1 of the
large build, with two writes ahead, the recall GO of line 0x4001c0a came in
cycle 7,874 and its MemWr crossed the M2S port in cycle 8,889. The flip was
reported in cycle 8,983, and the cache-path read of the line was issued in
cycle 9,128, before the host-path memory took the line's AW (cycle 9,195)
and answered its B (cycle 9,200). A second read after the write's Cmp
returned the old line again, and after a partial write and a clean, 24 bytes
of the line in device memory held the old data instead of the host's. The
small build failed in the same rounds with the same order of events.

With the fence the test passes on seeds 1 to 3 of the small build and seeds
1 and 2 of the large build. In the rounds with 2, 4 and 8 writes ahead the
flip is not reported while the host-path memory holds its AW, the test
releases the AW after 3,000 cycles, and the flip is reported about 90
cycles later. In the rounds with 0 and 1 writes ahead the line's write has
entered the memory ports' write table before the flip ends, the flip is
reported at once, and the fill waits for the write's B.

Flips with the host side stalled
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests in ``dv/tests/au_tb_walk_tests.svh`` send a host MemRd with SnpData
to a device-bias granule with 32 dirty lines while the block waits for the
host on other work, and require the read to be answered from the flip to host
bias that it starts, while the host side is still stalled. The DRS data is
checked against the reference model. No D2H request to a line of the granule
may be sent while the read is open, and at least 32 cache-path writes must
have been issued by the time of the DRS. The host side is then released, and
every request must complete, the granule must be in host bias with no flip
running and none reported, and the usual drain and image checks follow.

The interface specification gives no bound on the wait of a host read for
the flip that it starts. The tests allow 20 cycles for every step of the
flip's walk and 2,000 cycles more, that is ten times the walk's rate of one
step every second cycle and one more for each valid line, with room for the
write-backs and for a maintenance step that holds the walker. A walk steps by
sets when the granule has at least ``NumSets`` lines, and by lines otherwise.
The plusargs ``+walk_misses=N`` and ``+walk_lines=N`` set the number of
misses and of cleaned lines. With fewer of them you can try the checks that
follow the read on a design that holds the read behind the misses or the
clean.

================================== ====================================================================
Test                               What it checks
================================== ====================================================================
``walk_sets_host_read``            The window's granule is the smallest that has at least ``NumSets``
                                   lines (2,048 on the large build, 1,024 on the small one), so the
                                   flip walks by sets. The host grants 8 D2H request credits and then
                                   takes no request from its buffer, and ``NumMshrs / 2`` write-back
                                   read misses of host memory, 37 lines apart, wait for the channel in
                                   sets of the granule. The host read follows 2,000 cycles later and
                                   must be answered within 42,960 cycles on the large build and 12,240
                                   on the small one
``walk_shared_host_read_starved``  The granule has 1,024 lines. A clean of 300 dirty host-memory
                                   lines runs while the host grants 8 D2H request credits and takes no
                                   request from its buffer. The host read follows 3,000 cycles after
                                   the command and must be answered within 22,480 cycles on the large
                                   build and 12,240 on the small one, with ``MAINT_STATUS.BUSY`` still
                                   set. After the release the clean must end with ``MAINT_DONE``, one
                                   DirtyEvict for each of the 300 lines, each line in host memory and
                                   none held by the device
``walk_shared_host_read_go_held``  As ``walk_shared_host_read_starved``, with the host holding every
                                   DirtyEvict of the range until 60,000 cycles after the command
================================== ====================================================================

On seed 1 the three tests pass on both builds. The DRS came while the host
side was still stalled, with no D2H request meanwhile, this many cycles
after the read:

================================== ============== ==============
Test                               Large          Small
================================== ============== ==============
``walk_sets_host_read``            4,162          1,172
``walk_shared_host_read_starved``  2,143          1,127
``walk_shared_host_read_go_held``  2,143          1,127
================================== ============== ==============

Second caching agent in random tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The random snoop tests set the host knobs ``peer`` 1, ``peer_rate`` 60,
``snoop_any_pct`` 20, ``go_release_pct`` 30, ``grant_s_pct`` 30 and
``snoop_delay`` 4. The agent then works on the lines the block used last,
so its snoops meet misses waiting for their GO, misses between GO and
data, merges, in-place upgrades, evictions and ItoMWr write-outs. At the
end each random test prints how many snoops it sent and how many met work
in flight on their line. On seed 1, 277 of the 312 snoops of
``random_snoop_one_port`` met work in flight on the large build and 189 of
226 on the small build, and 7 and 8 of them came between a GO and its
data.

Earlier runs of ``random_one_port`` and ``random_all_ports`` with
``+peer=1`` (the agent at its default knobs) sometimes failed the final
image check on a line the agent had written at the end of the test. The
same failure was seen with the maintenance drain, in
``random_snoop_one_port`` on seed 1 of ``grid_4_64_1_256_8``: every byte of
one line differed from the model. With ``+host_verbose=1`` the host log
showed a write of that line by the agent, without a snoop, in the host
cycle that corresponds to the cycle of the image check. The agent's write
had reached host memory, but the harness had not yet taken it from the peer
write log, because the channel model and the harness read the log in two
processes of the same clock edge. The block was not involved. The harness
now switches the agent off and waits until it is idle before the image
check (``stop_peer``), and the end-of-command check of
``maint_random_peer`` skips a line whose write is still in the log.

The two older random tests were then run with ``+peer=1``
(``PLUSARGS=+peer=1 dv/run_top.sh small random_one_port:N ...``). These
runs are not in the lists.

========= ============================================== ====================
Build     Runs                                           Result
========= ============================================== ====================
small     ``random_one_port`` and ``random_all_ports``   48 passed, 8 failed
          on seeds 1 to 24, ``drain_direct`` on seeds
          1 to 8
large     ``random_one_port`` and ``random_all_ports``   16 passed, 4 failed
          on seeds 1 to 8, 10 and 12
========= ============================================== ====================

Every failure was on seed 10, 12, 22 or 23, where an RTL assertion fired in
the first cycles whatever the test did, because two checks (in the tag
pipeline's S3 decision and in the APB crossing) saw random state before the
first reset edge. Both checks are now held off in reset, and seeds 10 and 12
run in the lists. No run failed the image check or any other check of the
scoreboard. Since then the two tests switch the second agent on themselves,
at 20 per mille of cycles (the snoop variants use 60), in every list.

Directed tests with the second caching agent
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``+peer=1`` the second agent runs at its default knobs in every test,
on the lines the block requested last. Its snoops legitimately change the
messages that a directed test counts: a line it took is fetched again, an
owned line it left in S is upgraded, and an eviction that the test expects
does not happen when the line has already gone to the host. The host model
therefore counts what its random transactions caused, apart from the
transactions that tests start themselves, and every counter stays 0 while
the agent is off (``au_host_count`` and ``au_host_line_count``):

======================== ===========================================================
Counter                  What it counts
======================== ===========================================================
``peer_d2h_req``,        The first request of a line after a random snoop took it,
``peer_<opcode>``        and an upgrade of a line that is in S only because of the
                         agent (a random SnpData downgrade, or GO-S granted at
                         ``grant_s_pct`` 0 because a random read shares the line).
                         ``peer_clean_evict_no_data`` also counts the eviction of
                         such an S line.
``dirty_lost`` (line)    Dirty data that a random snoop forwarded with no DirtyEvict
                         of the line after it (RspIFwdM, or RspSFwdM, which leaves the
                         line clean)
``clean_lost`` (line)    A clean copy that a random snoop took with no clean eviction
                         after it, less one for each dirty line left in S, which then
                         leaves with CleanEvictNoData
``peer_shared_held``     1 while the device holds the line in S only because of the
(line)                   agent
======================== ===========================================================

A random snoop that an eviction already sent answers is not counted, and
an eviction queued before the snoop and sent after it cancels the loss,
because the host then receives it after all. The tests use these counts as
follows, so that each check stays exact with the agent on and is unchanged
with it off:

* A check that a hit sends no message counts the block's own requests, the
  total less ``peer_d2h_req`` (``expect_own_delta``).
* A check of the evictions of a set of lines adds the evictions that random
  snoops took away from those lines (``expect_evictions``). A check of the
  misses after a clean leaves out the lines in ``peer_shared_held``, which
  the clean does not touch.
* ``starve_credit`` requires a hit for every warm line that no random snoop
  took, and ``perf_read_hit_latency`` times only the reads that sent no
  request and requires that every request in its loop was caused by the
  agent.
* The harness keeps the response and data of the tests' own snoops apart
  from those of random snoops (``au_host_snoop_random``), so that a later
  random snoop of the line does not hide them, and ``snoop_bank_queue``
  counts only its own snoops as measured.

Where a check needs a line in the state the test built, the random agent is
kept off that line (``au_host_peer_avoid``) and works on the test's other
lines: the line with an injected data or tag error, whose error a random
snoop would take away with the line, the lines of the set that
``corner_err_fill_race`` searches through the backdoor, and the target of a
test's own snoop in the snoop tests, the starved-channel tests and the two
coverage tests of CleanEvict entries. The snoops of such a line are the
subject of the snoop tests themselves, with the states they build. A check
of the host image in mid-test waits until the harness has taken every write
of the agent to the line (``settled_image``), because the write can reach
host memory in the cycle of the check.

The results are in the table below. A test marked ``known`` in the peer
lists still fails with the agent on, for the reason given in the known
issues.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Result
   * - Peer lists on the tests that assumed no second agent, seed 1
     - Large 90 passed, 34 failed; small 86 passed, 36 failed. Every failure
       was a message count, an error-log check, a snoop answer or an image
       check that the agent's snoops changed, and none was a fault of the
       block.
   * - Peer lists (``make peer``), seed 1
     - Large 121 passed, 3 known; small 119 passed, 3 known
   * - CI lists with the agent off, seed 1
     - Large 124 passed; small 122 passed; ``selftest`` 14 passed
   * - Seeds 2 and 3 of ``directed_read_write``, ``evictions``,
       ``starve_credit``, ``maint_clean_range``, ``maint_invalidate_whole``,
       ``clean_evict``, ``perf_read_hit_latency``,
       ``corner_clean_evict_drop``, ``corner_err_victim_full_set``,
       ``corner_err_fill_race`` and ``snoop_bank_queue``, and seed 2 of
       ``starve_d2h_req`` and ``starve_h2d_data``, with the agent on
     - Large 24 passed; small 24 passed

Maintenance under traffic
~~~~~~~~~~~~~~~~~~~~~~~~~

``maint_random_peer`` switches the second caching agent on as the random
snoop tests do and uses a pool of twice ``min(NumSets, 64)`` lines, so a set
never holds more lines of the pool than it has ways and no line leaves as a
victim. Each of its twelve rounds queues random bursts (INCR and FIXED
bursts of up to four beats, WRAP bursts as usual) over the whole pool on
every port, waits 100 to 500 cycles, queues more bursts over the second half of the pool only, and then issues a clean, invalidate or
clean and invalidate, of the whole cache in 30% of the rounds and otherwise
of 1 to ``min(NumSets, 64)`` lines starting in the first half. The command
is issued and waited for as in ``maint_command``.

When the command ends, each line of its range that no burst touched
between the cycle the ``MAINT_CMD`` write began and the check is checked
(``au_ref_check_settled``):

* its host image must hold every write the model has for it, so a clean
  left no dirty copy behind and an invalidate lost no write;
* after an invalidate or a clean and invalidate, the host must not count
  the line as held by the device.

A line is skipped while a snoop of the second agent on it is open, while a
DirtyEvict, CleanEvict or ItoMWr of it has not finished at the host (a
streaming write's eviction can still be on its way after its B), and while
the host's peer write log holds a write of it that the harness has not
taken yet. A streaming write whose eviction the block has not yet sent is
not seen by these rules, so it would show as a stale line. The test fails
unless some checked line had been written. Lines that bursts touched while
the command ran are covered by the end-of-test checks.

The lines checked at the end of the commands, and how many of them had
been written, on the runs of the test lists:

========================= ================ ================ ========
Build                     Seed 1           Seed 2           Result
========================= ================ ================ ========
large                     169 (165)        89 (87)          passed
small                     413 (362)        579 (484)        passed
``grid_4_64_1_256_8``     287 (257)        not run          passed
``grid_16_128_4_512_16``  68 (66)          not run          passed
``grid_8_32_4_256_8``     69 (68)          not run          passed
========================= ================ ================ ========

Snoop latency
~~~~~~~~~~~~~

``perf_snoop_latency`` warms 64 target lines (half read, half written) and
256 hot lines per port. Every port then issues reads and writes back to
back with no backpressure: half the reads are hits on the hot lines and
half are misses to random addresses, and the writes are full and partial
write hits. After 3,000 cycles the second agent snoops the target lines
for 20,000 cycles (SnpCur, SnpData and SnpInv, whatever their state).

The harness times every snoop from the cycle the block takes its H2D
request to the cycle it sends the D2H response. The harness applies the
specification's definition of a conflict with what it sees at the ports and
in its models. A snoop is counted as meeting a conflict when, at the cycle
it is sent, an accelerator burst touching its line has been accepted and
not answered (a pipeline operation ahead of it, or the burst's MSHR), the
host model has a request of the block for the line in flight (an MSHR or an
eviction entry), another snoop of the line is open, the device-memory model
has a host access of the line open, or a maintenance command or a flip
covers the line (the steps are not seen at the ports, so the whole range
counts until the end is reported). A burst accepted in the cycle the snoop
is sent also counts, because it may be ahead of the snoop at the arbiter. An
eviction request for the line sent while the snoop is open counts, because
its entry was in flight when the snoop came. Read requests sent while the
snoop is open do not count: their burst was either already busy when the
snoop came or arrived behind it. An eviction entry queued before the snoop
and sent only after its response cannot be seen, and such a snoop is
measured. ``perf_snoop_latency`` runs no maintenance, flip or host access, so
those sources never apply in it. The test prints the worst and the mean latency of
those snoops on a ``MEASURED`` line, and fails when the worst exceeds 24
cycles or fewer than 200 were measured. It also prints the reads and writes
the ports completed during the window, which is the load the block took
while every master kept a request valid.

=========== =================== ============ ========== ============================
Build       Worst (target 24)   Mean         Snoops     Port load (reads and writes
                                                        per cycle and port)
=========== =================== ============ ========== ============================
Large       11 cycles           7.00 cycles  1,984      0.112 and 0.112
Small       12 cycles           7.02 cycles  1,922      0.438 and 0.438
=========== =================== ============ ========== ============================

Both figures come from ``perf_snoop_latency`` on seed 1, the test that
``make measure`` runs for this target.
On the large build the four ports together keep about 0.9 operations per
cycle in the single tag pipeline, which takes one per cycle.

Snoop latency under conflicts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``perf_snoop_conflict`` measures the bounds that the interface
specification (Snoops) gives for snoops that meet a miss waiting for its GO
or an eviction entry, and for read hits to other lines of their sets, under
the load that the bounds assume: every port runs reads and writes at full
load and every H2D request credit is in use by snoops.

The test uses three groups of 16 sets. The snooped and the control sets
each hold ``NumWays / 2`` lines per set, half of them read and half written
by the ports, and the pool sets hold one line each. Every port keeps eight
reads and eight writes queued: half the reads are misses outside the three
groups and half are hits in the snooped or the control sets, and the writes
are full and partial write hits.

The conflicts come from streaming accesses to fresh lines of the snooped
sets, which the host model holds (``au_host_hold``). Each port keeps 4
reads and 2 writes of them in flight on the large build, and 8 reads and 4
writes on the small one. A streaming read (RdCurr) and the RdOwn of a
streaming partial write are held in their MSHRs before their GO, and an
ItoMWr and the DirtyEvict of a streaming partial write are held in their
eviction entries before their GO-WritePull. The held evictions take at most
a quarter of the eviction buffer on the large build and half on the small
one, so that the victims of the port misses keep the rest. A request is
held for 600 to 1,199 cycles, and meanwhile the second agent snoops its
line with two snoops queued at the host at all times, so each snoop is
sent as soon as the one before it on the line has been answered. The
DirtyEvicts get SnpCur in two thirds of their snoops, which forwards the
entry's data and leaves the entry unchanged, and the other requests get SnpData, SnpInv and
SnpCur alike. The host then answers the request behind the snoops, as a
host that serializes the line does. The pool lines get a snoop in 3% of
the cycles, and these measure the latency without conflict.

Read hits are timed in pairs. Each port has 4 pairs (8 on the small
build), each on two read IDs of its own, so each read is the only one
outstanding on its ID. A pair reads the same hot line index in a snooped
set and in its control set, one right behind the other in alternating
order, so both meet the same port load. A read is timed from AR to its
first R beat, and its allowance is 5 cycles for every snoop of its set that
meets a held MSHR and 15 cycles for every one that meets a held eviction
entry, open at any time between the two.

After a warm-up of 2,000 cycles the test measures for 12,000 cycles. It
prints the cycles in which every H2D request credit was in use (spent by
the host and not yet returned by the block), those in which every credit's
snoop was still unanswered, and the latencies of the snoops by what they
met. It fails when:

* every credit was in use in fewer than 90% of the cycles. The channel
  model sends a queued snoop in the cycle after a credit returns, and the
  test keeps two snoops queued for every held line, far more than there are
  credits, so a credit stays with the host only where every queued snoop
  waits for the snoop before it on its line;
* the snoops were never all unanswered together, or a snoop of a held line
  was not seen as a conflict by the snoop monitor;
* fewer than 1,000 snoops met each kind of held work, fewer than 100 met no
  conflict, or fewer than 500 read pairs were timed;
* a snoop exceeds its bound (26 cycles for a held MSHR, 465 and 417 for an
  eviction entry, 24 without conflict);
* the mean of the snooped reads less their allowances exceeds the mean of
  their control reads.

The read-hit bound cannot be checked read by read as the specification
words it, because it compares each read with a read under the same port
load to a set that no snoop touches, and no run gives one read two loads.
The two reads of a pair come closest, but they still differ by a few cycles
by chance (the order in the port, the bank queues). The test therefore
checks the bound on the means of the pairs and prints the worst pair and
the number of pairs in which the snooped read less its allowance took
longer than its control read.

The figures below come from ``perf_snoop_conflict`` on seed 1, the test
that ``make measure`` runs for these bounds.

=============================================== ===================== =====================
Figure                                          Large                 Small
=============================================== ===================== =====================
Every H2D request credit in use                 12,000 of 12,000      11,912 of 12,000
                                                cycles                cycles
Snoop meeting a held MSHR (bound 26)            worst 22, mean 8.24   worst 20, mean 7.82
                                                (5,620 snoops)        (5,641 snoops)
Snoop meeting a held entry (bound 465, 417)     worst 24, mean 10.43  worst 27, mean 10.14
                                                (1,611 snoops)        (1,800 snoops)
Read-hit pairs timed                            729                   846
Snooped read less its allowance, mean           33.48                 11.81
Control read, mean                              50.03                 20.46
=============================================== ===================== =====================

The snoops take a large share of the tag pipeline's one operation per
cycle, so the ports complete fewer operations than in
``perf_snoop_latency`` although every master keeps ARVALID and AWVALID
high throughout the window, and the read hits of both groups wait longer.
In the run above the snoops of every credit were all unanswered together
in 230 and 246 of the 12,000 cycles (large, small), and 332 and 324 snoops
met no conflict, worst 23 and 15 cycles. On an earlier design they were unanswered together in 183 and 176 of the 12,000
cycles (large, small), and 322 and 354 snoops met no conflict, worst 15
and 19 cycles. On that design seeds 2 to 5 also passed on both builds,
with the worst snoop meeting a held MSHR at 22 cycles, a held eviction
entry at 27 and no conflict at 20.

M2S rate
~~~~~~~~

``perf_m2s_rate`` measures the sustained rate of host accesses to clean
lines of the window, for which the requirements give no target (the host
link is sized for one 64-byte line per cycle each way). The device-memory
model keeps 128 accesses open, and after a warm-up of 500 cycles the test
counts the S2M responses over 4,000 cycles for four streams in turn: MemRd
with SnpCur and full-line MemWr, each to a host-bias granule and to a
device-bias granule whose lines are not cached. Both memory slaves answer
after 4 to 60 cycles (their default). Besides the ``MEASURED`` line the test
prints the M2S credits the block returned per cycle, the requests open at
the block on average (sent on M2S and not yet answered on S2M), the mean
time from M2S request to S2M response that follows from the two, and the
data beats per cycle on the host-path master. The figures of both builds,
with the memory slave as it is and opened, and the part that bounds each of
them are given in Throughput in the device-memory home document.

The measurements print a line that begins with ``MEASURED``. The
throughput is counted over 6,000 cycles after a warm-up of as many cycles as
the cache has lines plus 3,000, so that the cache is full and every fill in
the window evicts a victim.

The evictions test assumes that lines whose addresses differ by a multiple
of ``NumSets`` share a set.

Testbench backdoor
~~~~~~~~~~~~~~~~~~

The error-log tests make data and tag errors by flipping bits directly in
the behavioural models of the RAMs, which is a testbench backdoor and not a
feature of the design. ``backdoor_data_flip_way`` inverts the low bits of
one 64-bit word in one way of a line's set, in the ``au_ram_1rw`` model of
its data bank (row ``set / NumBanks * NumWays + way``, word ``w`` at row bits
``72w`` and up, the data in the low 64 bits of the word). ``backdoor_tag_flip_way``
inverts the low bits of one way's entry in the tag set, in the
``au_ram_1r1w`` model of the tag array (way ``w`` at entry bits
``w x TagWordBits`` and up). The older helpers ``backdoor_data_flip`` and
``backdoor_tag_flip`` flip every way of the set and are used on sets that
hold only the line under test. One flipped bit makes a correctable error and
two an uncorrectable one. The flip is made on a falling clock edge.

To find the way of a line, ``way_of_line`` reads the rows of every way of
the set through the same backdoor (``backdoor_peek``) and returns the one
whose data bits equal the line's known value. The corner tests use it to
flip one way of a set whose every way holds a valid line, and
``corner_err_fill_race`` uses it after a fill to decide whether its flip
came before the fill wrote the row (the row holds the line) or after it (the
row differs from the line in exactly the flipped bits). The data array's
row layout and the tag entry's way order are the only design facts the
backdoor relies on. Everything else is driven and
checked through the ports and the APB registers. Expected error classes,
offsets and field positions come from the software header through
``dv/tests/au_regs_dpi.c``.

Register block unit test
~~~~~~~~~~~~~~~~~~~~~~~~

``dv/unit/regs/run.sh`` builds ``au_regs`` alone in Verilator on the large
and the small build and runs it with the APB half period at 3,700 ps and at
613 ps against a 1,000 ps core half period, so the APB clock is slower in
one run and faster in the other, at ratios that share no factor. The bench
drives the APB port and the engine and error ports, models the reset
sequencer with ``init_done_i``, and checks against its own model of the
specification:

* PREADY stays low until the sequencer has finished, after power-up and
  after a core reset;
* reset values, identification values computed from ``Cfg``, every
  read-write field with every PSTRB pattern, reserved bits, writes to
  read-only registers;
* PSLVERR on unmapped offsets, on a granule shift above 5, on windows
  larger than the bias table, and on every refused flip, query and
  maintenance start;
* the last granule below 2\ :sup:`52` accepted and the next one refused by
  ``FLIP_REQ`` and ``BIAS_QUERY``, on 14 directed and 24 random windows
  whose ends lie below, at and past 2\ :sup:`52`, with the expected count
  computed by the bench;
* command hand-off and payload, busy, done and cancelled reports, the
  query answer, and the interrupt status, enable and ``irq_o``;
* the walk figures of ``WALK_STATS`` read through, and one clear pulse only
  for a write of bit 31 with the strobe of its byte;
* the first-error record, overflow, the lowest source winning in one
  cycle, 40 cycles of random events from every source, bitwise
  write-one-to-clear of the counters and their saturation after 66,000
  events;
* APB reset alone 0 to 11 ``pclk_i`` cycles into a flip start (the flip is
  requested exactly once, the first access after the release waits for it,
  register values are kept), and an access in the first cycle after the
  release;
* core reset alone at 20 points of a write (the write is either answered
  before the sequencer and lost, or performed after it, and both outcomes
  must occur), and an access in the first cycle after the release.

The runner ends each run with ``N passed, N failed`` and exits 2 when a
build fails and 1 when a check fails. On seed 1 it gave:

=================== ================ ======================
Build               APB half period  Result
=================== ================ ======================
large               3,700 ps         1,454 passed, 0 failed
large               613 ps           1,509 passed, 0 failed
small               3,700 ps         1,457 passed, 0 failed
small               613 ps           1,512 passed, 0 failed
=================== ================ ======================

The faster APB clock runs more checks because PREADY is checked in every
APB cycle while the reset sequencer runs after power-up.

Tests from the review and the models
------------------------------------

Each directed test below comes from a design-review case or a model
counterexample, and each case is also checked by a Murphi model. The
counterexamples of the protocol model that involve a snoop run as these
top-level tests. Those of the device-memory model run as the ``dm_`` tests
listed with the device-memory side of the testbench.

=========================================================== =========================
Counterexample (protocol model)                             Test
=========================================================== =========================
Design review, finding 3 (snoop does not wait)              ``snoop_fill_wait``,
                                                            ``snoop_merged_writes``
Design review, finding 4 (upgrade sent while holding)       ``snoop_upgrade``
Design review, finding 4, GO-Err variant                    ``snoop_upgrade``
Design review, finding 7 (ItoMWr forwards its data)         ``snoop_itomwr``
SnpCur against a dirty line                                 ``snoop_cur_dirty``
Upgrade fails after an invalidating snoop                   ``snoop_go_err``
CleanEvict answered with a drop                             ``corner_clean_evict_drop``
=========================================================== =========================

Every test of the table is in the lists of both builds.

Planned back-invalidate tests
-----------------------------

The tests below are to be written once the back-invalidate RTL exists. They
come from the design review's cases 24 to 29, from the counterexamples of the
back-invalidate protocol model, and from the rules of the interface
specification, section Back-invalidate. Unless the sequence says otherwise, a
test sets ``BI_CTRL.ENABLE``, waits for ``BI_STATUS.ACTIVE`` and calls
``au_dm_bi_enable(1)`` before any traffic, runs on both builds, and ends with
the scoreboard, the image checks and ``au_dm_final_check``. X and Y are lines
of one host-bias granule, and the host's messages come from ``au_dm.c``.

.. list-table::
   :header-rows: 1
   :widths: 18 34 32 16

   * - Test
     - Sequence
     - Expected outcome
     - Covers
   * - ``bi_dirty_copy``
     - The host stores to X and Y. An accelerator partial write of X sends
       BISnpInv, and an accelerator read of Y sends BISnpCur.
     - Each BISnp gets a MemWr of the host's line before its BIRsp. X holds
       the host's bytes merged with the write's, and the read returns the
       host's line. The host keeps Y clean in E and no copy of X.
     - Host guarantee 10, model data checks
   * - ``bi_conflict_read_cmp_before``
     - The host sends a caching MemRd of X and starves ``s2m_ndr``, so that
       the read's Cmp-S waits at the host. An accelerator write of X sends
       BISnpInv, and the host sends BIConflict.
     - The ack comes after the read's Cmp-S on NDR and the BIRspI after the
       ack. The host keeps no copy, memory holds the write, and the host's
       next read returns it.
     - Case 24
   * - ``bi_conflict_read_cmp_after``
     - As ``bi_conflict_read_cmp_before``, with the host-path memory holding
       AR, so that the read waits for memory when the BIConflict arrives.
     - The ack follows the read's Cmp-S, sent once memory takes the read.
       Outcome as above.
     - Case 24, model ``FIX_CMP_BEFORE_ACK``
   * - ``bi_conflict_buffered_read``
     - Host reads of other lines hold every read tracker with AR held. The
       host sends a caching MemRd of Y, which waits in the MemRd buffer, then
       an accelerator write of Y sends BISnpInv and the host sends
       BIConflict. AR is released.
     - The ack follows the Cmp of the read of Y, although the read took its
       tracker after the BIConflict. The host keeps no stale copy of Y.
     - Case 24, model ``ACK_AFTER_BUFFERED``
   * - ``bi_hold_write_before_birsp``
     - The host-path memory holds AW. The host writes Y, and the write takes
       a tracker. An accelerator read of Y sends BISnpCur, and the host
       waits for its write's Cmp. The host then writes X. AW is released
       after 2,000 cycles.
     - The write of Y is served before the BIRsp, its Cmp comes, then the
       BIRsp. The read returns the host's data of Y. Nothing waits for the
       BISnp before its BIRsp.
     - Case 25, model ``FIX_SERVE_UNTIL_BIRSP``
   * - ``bi_hold_read_before_birsp``
     - The host-path memory holds AR while host reads of other lines take all
       but one read tracker. An accelerator read of Y sends BISnpCur. The
       host sends caching reads of X and Y, the read of Y takes the last
       tracker, and the host sends BIConflict of Y.
     - The read of X waits in the buffer and is served. The ack follows the
       Cmp of the read of Y, and every access completes once AR is released.
     - Case 25, model ``FIX_SERVE_UNTIL_BIRSP`` with ``HOST_OWN_WRITES``
       false
   * - ``bi_poll_trackers_full``
     - The host polls X with caching reads and keeps every read tracker and
       M2S request credit in use, while the accelerator writes X 200 times.
       Both builds and ``grid_4_64_1_256_8`` with ``BiTrackers`` 2.
     - Every write and read completes, every read returns a value X held
       while it was outstanding, and no host copy survives a later BISnpInv.
       The watchdog never fires.
     - Case 25
   * - ``bi_read_behind_birsp``
     - An accelerator write of Y sends BISnpInv, and the host, which holds no
       copy, answers BIRspI at once and sends a caching read of Y right
       after. An accelerator read of X sends BISnpCur, and the host writes X
       right after its BIRsp.
     - Each host request crosses its port no earlier than the BIRsp of its
       line. The read of Y waits for the release and returns the device's
       data. The accelerator read of X returns the line before the host's
       write.
     - Host guarantee 13, model ``BIRSP_AHEAD_OF_REQUESTS``
   * - ``bi_flip_write_behind_fill``
     - A flip to device bias sends BISnpInv for every line of the granule.
       After the BIRspI of X, the host sends a MemWr and a SnpCur MemRd of X,
       which are decided as host bias while the host-path memory holds AW
       and AR. The flip writes the bias, and the accelerator reads X.
     - The granule stays blocked until the memory has taken both host
       accesses. The accelerator read returns the host's write.
       ``flip_write_behind_fill`` covers the same with back-invalidate off.
     - Case 26, model ``FIX_BLOCK_UNTIL_TAKEN``
   * - ``bi_flip_cancel_phases``
     - A software flip to device bias with BIRsps delayed by ``bi_rtt``
       400 is cancelled by a caching host read of its granule while it waits
       for the block's own operations, while it sends BISnps, while it waits
       for BIRsps, and in the cycle of its last BIRsp. After each cancel an
       accelerator access of the granule and a flip to device bias of another
       granule are asked for, then the flip is repeated.
     - The flip ends at once, reported cancelled from the cycle after the
       last BIRsp of its drain to 4 cycles later. The granule keeps host
       bias. The accelerator access and the other flip's first BISnp wait
       for the drain. The repeated flip ends with no host copy.
     - Bias flips and Flips to device bias, model drain
   * - ``bi_wrong_rsp_flip``
     - The host holds X shared and answers the flip's BISnpInv of X with
       BIRspS (``au_dm_bi_inject_rsp``). The granule is then read by the host
       and flipped again.
     - The flip fails, is reported cancelled after its drain, and
       ``BI_FAILED`` is logged with X. The granule keeps host bias, and the
       next accesses and the repeated flip complete.
     - Case 28
   * - ``bi_wrong_rsp_write``
     - The host holds X shared. An accelerator write of X is answered
       BIRspS, and another of Y BIRspE. The accelerator then reads and writes
       X and Y again.
     - Each failed write gets SLVERR and leaves memory unchanged,
       ``BI_FAILED`` is logged, and the later accesses complete.
     - Case 28, model ``FIX_FREE_WRONG_KIND``
   * - ``bi_stale_birsp``
     - A BIRsp is sent twice (``au_dm_bi_inject_stale``), and a BIRsp names
       a tag at ``BiTrackers`` or above.
     - Each is dropped and logged as ``PROTOCOL`` source 10 with the tag. No
       access is affected.
     - Errors and resets
   * - ``bi_conflict_no_bisnp``
     - The host sends a BIConflict of X with no BISnp outstanding, once with
       ``ACTIVE`` set and once with it clear.
     - Each gets its ack within the specification's bound. Only the one with
       ``ACTIVE`` clear is logged (``PROTOCOL`` source 6).
     - Errors and resets
   * - ``bi_starve_bisnp``
     - ``s2m_bisnp`` is starved for 5,000 cycles under accelerator accesses
       to host-bias and device-bias lines, host accesses and a flip to device
       bias.
     - Only the host-bias accelerator accesses and the flip wait. Everything
       completes after the window.
     - Credits, Back-invalidate
   * - ``bi_hold_birsp``
     - ``m2s_birsp`` is held by the host for 5,000 cycles under the same
       traffic.
     - Trackers fill and new BISnp requesters wait, while M2S requests,
       snoops and device-bias traffic go on. Everything completes after the
       window.
     - Ordering (every tracker taken)
   * - ``bi_trackers_exhaust``
     - Accelerator accesses to more host-bias lines than ``BiTrackers`` while
       a flip to device bias of another granule runs.
     - The flip and the accesses take trackers in turn, and everything
       completes.
     - Case 29
   * - ``bi_enable_under_stream``
     - Under a stream of accelerator accesses to host-bias device memory,
       the bit is set (the stream sends D2H requests) and then cleared (it
       sends BISnps), following host guarantee 14.
     - ``ACTIVE`` follows each write within the specification's bound: the
       rest of a running flip, two host round trips and one memory access.
       Held accesses run in the new mode.
     - Case 27, model ``FIX_HOLD_FOR_ENABLE``
   * - ``bi_enable_read_in_flight``
     - With the bit clear, the host sends a caching read of Y and starves
       ``s2m_drs`` so that its DRS waits. Software sets the bit, and an
       accelerator write of Y waits to send BISnpInv.
     - ``ACTIVE`` rises only after the DRS has been taken and its credit
       returned, the BISnp follows, and the host keeps no stale copy of Y.
     - Enabling and disabling, model ``ENABLE_WAITS_FOR_READS``
   * - ``bi_core_reset``
     - A core reset while BISnps are outstanding and their BIRsps are held,
       with an accelerator access and an M2S request in the first cycle
       after the reset sequencer ends.
     - ``BI_CTRL`` and ``ACTIVE`` read 0, no BISnp is sent, the accesses
       complete as with back-invalidate off, and setting the bit again
       works.
     - Errors and resets
   * - ``bi_apb_reset``
     - An APB reset alone while a write that sets ``ENABLE`` waits behind a
       flip to device bias, and an APB read of ``BI_STATUS`` in the first
       ``pclk_i`` cycle after it.
     - ``BI_CTRL`` keeps its value, ``ACTIVE`` rises once the flip has ended,
       and the read is answered normally.
     - Errors and resets
   * - ``bi_random``
     - ``dm_random_mixed`` with the bit set, caching host reads and
       accelerator accesses to host-bias lines. In the lists of both builds,
       the grid and the soak runs.
     - Scoreboard, images and host checks pass.
     - Back-invalidate
   * - ``perf_bi_flip_time``
     - Flips to device bias of a 64 KiB granule with host copies of every
       line, with back-invalidate and with D2H recalls.
     - Cycles per flip in both modes, measured and printed. No target.
     - Case 29
   * - ``perf_bi_rate``
     - Accelerator reads and writes of host-bias lines at full load, and
       ``perf_read_miss_one_port`` and ``perf_read_miss_all_ports`` with the
       bit set.
     - Lines per cycle, measured and printed with no target, and the
       read-miss targets met.
     - Case 29, Ordering

Coverage
--------

``make test`` builds every top-level simulation and unit bench with
Verilator's line and cover-point coverage (``--coverage-line`` and
``--coverage-user``), and each test or bench run writes its own data file
beside its log (``build/top_<build>/coverage/<test>.<seed>.dat`` and
``build/<unit>/<configuration>.run*.dat``). Pass or fail comes from the
same runs, so nothing is simulated twice. ``COVERAGE=0`` builds without
coverage, and ``make mutants`` always does. The testbench's own files are
left out of the instrumentation by ``dv/coverage/testbench.vlt``.

``make coverage`` runs after ``make test``. ``dv/coverage/run.sh`` takes
one data file for every test of the large and small builds and of the two
grid points of ``make test``, and for every run of every unit bench, and
merges them with ``verilator_coverage``. A test or run that left no data
fails the check, except a test listed as a known failure, which ends in
``$fatal`` before its data is written and is named in the output.
``dv/coverage/report.py`` then reads the merged file and prints lines and
branches for each unit (folder under ``rtl/``) and for the whole RTL, and
the cover points. The check fails below 90% of lines or 90% of branches
of the whole RTL, on any cover point of the test plan or of the design with
no hit, and on a missing or unparsed file. The merged data and a list of every missed line,
branch and cover point are left in ``build/coverage/``.

A line counts as covered when a block that contains it ran in any instance
of its module on any build, and a branch when its arm was taken in any
instance. Code that no build elaborates (a generate branch for sizes that
no build has) has no coverage points and is not counted.

Exclusions
~~~~~~~~~~

Every exclusion is a line of ``dv/coverage/exclusions.txt`` that names the
file, the source text of the line or range, and the reason. An exclusion
that no longer matches a coverage point fails the check, so that a stale
entry cannot hide new code.

.. list-table:: Exclusions
   :header-rows: 1
   :widths: 35 65

   * - Where
     - Reason
   * - ``request_opcode`` in ``au_evict``, ``go_kind`` in
       ``au_host_agent``, ``opcode_of`` in ``au_mshr_send``
     - Each case arm ends in ``return``. Verilator 5.052 places such an
       arm's counter after the return, so the arm never counts although it
       runs (a small function with the same shape counted zero on every
       arm, and the same function with an assignment in each arm counted
       correctly). The cover points of the D2H opcodes and GO types show
       every arm taken.
   * - Default arms of the state machines of ``au_bias_flip``,
       ``au_maint`` and ``au_walk``
     - In ``au_bias_flip`` the 4-bit state register has nine named
       states, is reset to a named state and is only ever assigned named
       states, so the default arm cannot run. In ``au_maint`` and
       ``au_walk`` the 2-bit state has four named states, so every
       encoding has its own arm.
   * - Bank select in ``au_data_array``
     - The single-bank arm of ``(Banks > 1) ? ... : '0``. Every build has
       four or eight banks.
   * - ``h2d_rsp_no_credit_c``
     - The host agent releases every H2D response in the cycle after it
       arrives and never back-pressures the channel, so the host's 16
       credits never run out.

Test plan
~~~~~~~~~

The cover points are SVA ``cover property`` statements in
``dv/cover/au_cover.sv``, bound into the units with ``bind`` so that the
RTL files are not touched. They read internal signals and drive nothing.
They are compiled into the top-level builds only. Verilator's
``get_coverage()`` returns zero, so the check reads each point's count
from the merged data file.

.. list-table:: Cover points of the test plan
   :header-rows: 1
   :widths: 28 42 30

   * - Cover points
     - Event
     - Bound into
   * - ``snp_<data|inv|cur>_state_<i|s|e|m>_c``
     - Each snoop type decided in S3 against a line in I, S, E or M in the
       array, with no MSHR or eviction entry on the line
     - ``au_tag_pipe`` (its ``au_snoop_decide``)
   * - ``snp_<type>_mshr_before_go_c``, ``snp_<type>_mshr_after_go_c``,
       ``snp_<type>_upgrade_c``
     - Each snoop type against an MSHR before its GO, after its GO, and
       against an upgrade in place that still holds the line in S
     - ``au_tag_pipe``
   * - ``snp_<type>_clean_evict_no_data_c``, ``snp_<type>_clean_evict_c``,
       ``snp_<type>_dirty_evict_c``, ``snp_<type>_itomwr_c``
     - Each snoop type reaching an eviction entry of each kind
     - ``au_evict``
   * - ``d2h_<opcode>_c``
     - Every D2H request opcode at the block's ports
     - ``au_dcoh``
   * - ``go_state_<i|s|e|m>_c``, ``go_write_pull_c``,
       ``go_write_pull_drop_c``, ``go_err_c``
     - Every GO type, and GO with each granted state
     - ``au_dcoh``
   * - ``rsp_<opcode>_c``
     - Every D2H snoop response opcode
     - ``au_dcoh``
   * - ``merge_list_full_c``, ``mshr_file_full_c``, ``mshr_upgrade_alloc_c``
     - A merge into the last of the eight list places, every MSHR taken,
       an upgrade allocated in place
     - ``au_mshr``
   * - ``evict_buffer_full_c``
     - No host-memory allocation may go in, claimed or not, because at most
       ``EvictDmReserve`` eviction entries are free (``claimed_host[0]`` low)
     - ``au_evict``
   * - ``replay_queue_full_c``, ``granule_wait_woken_by_flip_end_c``
     - Every replay slot taken, and an operation blocked on its granule
       woken by the end of a flip
     - ``au_req_replay``
   * - ``bank_queue_full_c``
     - A data bank queue full
     - ``au_data_queue``
   * - ``read_<policy>_c``, ``write_<policy>_c``
     - Write-back, streaming and device-memory-direct policy, each on a
       read and on a write, as the port hands the operation on
     - ``au_dcoh``
   * - ``flip_to_host_by_home_c``, ``flip_to_host_by_software_c``,
       ``flip_to_device_c``, ``flip_to_device_cancelled_c``
     - Each flip path at its end: to host bias started by a host access
       or by software, to device bias, and to device bias cancelled by a
       caching M2S read
     - ``au_bias_flip``
   * - ``m2s_<opcode>_<host|device>_bias_c``
     - MemRd (caching and not), MemInv, MemWr and MemWrPtl, each as the
       bias lookup answers host and device bias
     - ``au_dm_home``
   * - ``err_<class>_c``, ``err_counter_saturated_c``
     - Each error class reaching the error log, and a class counter at its
       saturated value
     - ``au_regs_errlog``
   * - ``maint_<op>_<range|whole>_c``
     - Clean, invalidate and clean-and-invalidate, each by range and for
       the whole cache
     - ``au_maint``
   * - ``<d2h|s2m channel>_no_credit_c``
     - Each channel the block sends on (D2H request, response and data,
       S2M NDR and DRS) with no credit while another channel moves
     - ``au_dcoh``
   * - ``<h2d|m2s channel>_no_credit_c``
     - Each channel the host sends on (H2D request, response and data, M2S
       request and request with data) with no credit at the host while
       another channel moves
     - ``au_tb_cxl``, ``au_tb_m2s`` (the host's credit counts)

The ``cov_`` tests (``dv/tests/au_tb_cov_tests.svh``) were written for
cover points of the test plan that the other tests did not reach. They
run on both builds.

.. list-table:: Tests of the test plan's cover points
   :header-rows: 1
   :widths: 30 30 40

   * - Test
     - Cover points
     - Stimulus
   * - ``cov_err_saturate``
     - ``err_counter_saturated_c``
     - 300 rounds of 256 read misses answered GO-Err. The GO-Err counter
       must read 0xFFFF, and after a clear one more failed read must count
       one.
   * - ``cov_snoop_clean_evict``
     - ``snp_<type>_clean_evict_no_data_c``, ``snp_<type>_clean_evict_c``
     - For each snoop type, a line in E is evicted as CleanEvictNoData and,
       with ``CACHE_CTRL.CLEAN_EVICT`` set, as CleanEvict, and the host
       snoops it while the entry waits for its GO. Every snoop must be
       answered.
   * - ``cov_snoop_clean_no_data_held``
     - ``snp_<type>_clean_evict_no_data_c`` on an entry not yet sent,
       ``d2h_req_no_credit_c``
     - The D2H request channel is starved for 2,000 cycles, and misses of
       other sets use up every request credit, which the test checks.
       For each snoop type, a line in E is then evicted and snooped by the
       second caching agent while its CleanEvictNoData waits for a credit.
       The snoop must be answered in the window (RspIHitSE, RspIHitSE,
       RspVHitV), the host must take no request in it, and the
       CleanEvictNoData must leave only after it. The host's request count
       is read after the line's own RdShared, because the host model counts
       a request when it takes it out of the controller's buffer.
   * - ``cov_s2m_starve``
     - ``s2m_ndr_no_credit_c``, ``s2m_drs_no_credit_c``
     - S2M NDR and then S2M DRS are starved for 3,000 cycles each while the
       CPU model sends M2S traffic to 96 lines of the window and every port
       runs random traffic. M2S requests and writes must go on around each
       window.
   * - ``cov_m2s_credits_out``
     - ``m2s_req_no_credit_c``
     - With S2M DRS starved for 4,000 cycles, the CPU model sends more
       SnpCur reads of one granule than the home trackers, the M2S request
       buffer and the S2M credits can hold, then 8 writes. The host must
       run out of M2S request credits, and once DRS is released the block
       must send one DRS per read and one NDR per write.

The RTL carries a few cover points of its own (``AU_COVER``), which the
report finds in the sources under ``rtl/``. Each must be hit in some
instance of its module, as a cover point of the test plan must. A design
cover point that no stimulus can reach is excluded in
``dv/coverage/exclusions.txt`` by its file and label, with the reason, and
one that no test reaches yet is listed in ``dv/coverage/known_misses.txt``
and the known issues. Two top-level tests of
``dv/tests/au_tb_cover_tests.svh`` were written for design cover points, on
both builds.

.. list-table:: Tests of the design cover points
   :header-rows: 1
   :widths: 30 30 40

   * - Test
     - Cover point
     - Stimulus
   * - ``cover_err_queue_burst``
     - ``event_dropped`` (``au_host_err_queue``), ``two_events_one_cycle``
       (``au_regs_errlog``)
     - For four cycles, an unexpected GO on every H2D response lane and
       unexpected data, then two GOs for a free recall slot, which the flip
       engine logs while the host agent's queue still empties. The testbench
       drives the H2D response and data inputs itself while the block is
       quiet, and holds back the credits they return. The test checks that
       the error log counts every recall GO, at least four and fewer than all
       of the other messages, and that the channels and the controller's
       credits are as before.
   * - ``cover_granule_wake_in_flight``
     - ``granule_wait_woken_in_flight`` (``au_req_replay``)
     - A host-bias line that the CPU holds modified is missed (RdCurr,
       answered after a random delay of up to 96 cycles), a
       device-memory-direct read of the line waits in the replay queue behind
       the miss, and a software flip to device bias is cancelled by a caching
       host read of another line of the granule. Over 600 trials the host
       read starts 0 to 63 cycles after the flip, so that in some trials the
       cancelled flip ends while the waiting read is between S0 and S3. The
       line is held by the CPU because a read of it through the home releases
       it early, and the waiting read then meets the flip long before its end.
       The flip ends about 23 cycles after the host read starts, so only a
       miss whose delay exceeds the read's offset by about 30 cycles can
       meet it, and longer delays and offsets only lengthen the test.

Results
~~~~~~~

The figures below come from the last ``make coverage``, run in the CI run
described above. It merged 343 data files: every test of the large and
small builds and of the two grid points of ``make test``, and every run of
the twelve unit benches.

.. list-table:: Lines and branches per unit
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - ``arb``
     - 105 of 105 (100.0%)
     - 26 of 26 (100.0%)
   * - ``bias``
     - 89 of 89 (100.0%)
     - 66 of 66 (100.0%)
   * - ``common``
     - 77 of 77 (100.0%)
     - 55 of 56 (98.2%)
   * - ``data``
     - 128 of 128 (100.0%)
     - 60 of 60 (100.0%)
   * - ``dmhome``
     - 142 of 142 (100.0%)
     - 142 of 142 (100.0%)
   * - ``evict``
     - 123 of 123 (100.0%)
     - 86 of 86 (100.0%)
   * - ``host``
     - 94 of 94 (100.0%)
     - 60 of 60 (100.0%)
   * - ``maint``
     - 117 of 117 (100.0%)
     - 84 of 84 (100.0%)
   * - ``memport``
     - 106 of 106 (100.0%)
     - 44 of 44 (100.0%)
   * - ``mshr``
     - 271 of 271 (100.0%)
     - 170 of 170 (100.0%)
   * - ``port``
     - 138 of 138 (100.0%)
     - 134 of 134 (100.0%)
   * - ``regs``
     - 194 of 194 (100.0%)
     - 71 of 72 (98.6%)
   * - ``snoop``
     - 94 of 94 (100.0%)
     - 77 of 78 (98.7%)
   * - ``tag``
     - 270 of 270 (100.0%)
     - 93 of 94 (98.9%)
   * - ``top``
     - 45 of 45 (100.0%)
     - 2 of 2 (100.0%)
   * - whole RTL
     - 1,993 of 1,993 (100.0%)
     - 1,170 of 1,174 (99.7%)

Lines are 100.0% and branches 99.7% of the whole RTL, against the target
of 90% for each, with the eight exclusions above. The four branches not
hit are one each in ``au_ram_1rw``, ``au_regs``, ``au_snoop`` and
``au_tag_decide``. All 107 cover points of the test plan that are not
excluded were hit, and all 22 design cover points, so no cover point is
listed as a known miss.

Cost of coverage
~~~~~~~~~~~~~~~~

Coverage is compiled into every build of ``make test``. The figures
below were taken on the 8-core development machine under a load average of
about 40 from other work, so wall times are several times those of an idle
machine and only CPU seconds are given.

.. list-table:: Cost of coverage, in CPU seconds
   :header-rows: 1

   * - Item
     - With coverage
     - Without coverage
   * - Small top-level build, verilated and compiled with no usable
       objects in the cache, before the cover points were added
     - 452 (80 of them in Verilator)
     - 409, object cache off
   * - Small top-level build with the cover points, part of the objects
       from the cache
     - 494
     - not measured
   * - The 71 tests of the small build
     - 133
     - 58
   * - Unit bench configurations, each built from a cold cache for
       coverage
     - evict 134 to 153, data 154 and 243, maint 53 to 156, tag tiny 96,
       snoop 68 and 85, mshr large 199
     - not measured

Coverage adds about a tenth to the compile time of a top-level build and
slows the simulation down about 2.3 times. Compilation is most of the CPU
time of ``make test``, so the run as a whole grows far less than its
simulations. For the large build, the grid points and the unit benches no
comparison was made. The last CI run, with coverage in every build of
``make test``, took 900 s of wall time on eight cores (see CI run), within
the half hour of the requirements. No ``make ci`` without coverage was run
on the same design, so what coverage adds to the whole run is not
measured.

The mutants are built with coverage too, so that the object cache filled
by ``make unit`` serves their builds. Without it, the first mutant of every
bench configuration would compile from an empty cache.

Host side of the testbench
--------------------------

The host side of the testbench stands in for the CXL controller and for the
host behind it. It has two parts. ``au_tb_cxl`` (``dv/tb/au_tb_cxl.sv``)
models the controller's credited channels, and the host home agent
(``dv/model/au_host.c``) is a C model, reached over DPI, that owns the host
memory image, a directory and a second caching agent. Every DPI function of
both sides is declared and described in ``dv/model/au_dpi.h``.

Channel model
~~~~~~~~~~~~~

``au_tb_cxl`` connects to the protocol channel ports of ``au_dcoh`` by name,
with the direction of each port reversed. It takes the lane counts and the
block's credit counts from ``Cfg``.

================== ======= ================================================
Parameter          Default Meaning
================== ======= ================================================
``Cfg``            build   Build configuration (``au_pkg::au_cfg_t``)
``RttDefault``     180     Mean round trip when ``+rtt`` is not given
``D2hReqCredits``  32      Credits granted to the block on D2H request
``D2hRspCredits``  16      Credits granted on D2H response
``D2hDataCredits`` 16      Credits granted on D2H data
``S2mNdrCredits``  16      Credits granted on S2M NDR
``S2mDrsCredits``  16      Credits granted on S2M DRS
================== ======= ================================================

As a receiver, the model takes every message into a buffer, hands the buffer
to the host model in arrival order (lane 0 before lane 1) and returns one
credit for every message it hands on. It also reports each D2H request to
the home in the cycle the block sends it (``au_host_d2h_req_sent``), so that
the home knows which evictions were sent before a snoop response even while
the request channel is starved. Its initial credits are returned four
cycles after ``rst_ni`` is released. As a sender, it counts the credits the
block returns and sends a GO-type response, H2D data or a snoop only while it
holds a credit for that channel. In each cycle it sends GO-type responses
first, then data, then snoops, so a GO is never later than a snoop that the
host ordered after it.

The model reports, through ``au_host_error``, a message sent without a
credit, a D2H request on lane 1 without one on lane 0, any S2M message, and
more credits returned by the block than the interface specification gives
for the channel. Concurrent assertions check that valid and credit signals
are known and that the lane rule holds.

While ``rst_ni`` is low, every output is cleared, all credits are dropped and
``au_host_reset`` is called. You do not need to call it yourself. The M2S and
S2M ports of ``au_tb_cxl`` are left unconnected in the harness, because
``au_tb_m2s`` drives those channels.

Host home agent
~~~~~~~~~~~~~~~

The home processes the requests to one line in the order they arrive, and
starts a request only when every earlier transaction on the line has
finished: a GO and its data sent, a write-pull answered, or a snoop answered
with its data. This serialization gives the host guarantees of the interface
specification. The home answers each request as follows.

=================== ====================================================
Request             Answer
=================== ====================================================
RdCurr              GO-I and data
RdShared            GO-E and data, or GO-S when the second agent shares
                    the line (or at ``grant_s_pct``)
RdOwn               GO-E or GO-M (``go_m_pct``) and data
RdOwnNoData         GO-E
ItoMWr              GO-WritePull, and the pulled line is written
CleanEvictNoData    GO-I
CleanEvict          GO-WritePull, and the pulled line must equal memory
DirtyEvict          GO-WritePull, and the pulled line is written
=================== ====================================================

GO and data latencies are drawn independently, uniform within ``jitter`` of
a centre chosen so that the mean round trip, from the cycle the request is
valid to the cycle the later of GO and data is valid, equals ``rtt`` while
the H2D data channel is not saturated. ``go_order`` forces GO before data or
data before GO.

The directory keeps, for each line, whether the device holds it (invalid,
shared, or owned in E or M) and whether the second agent shares it. The home
reports as a protocol error:

* a malformed opcode, or a CQID reused before its GO or while its data is
  still due,
* an eviction of a line the device does not hold (unless a snoop took the
  line after the eviction was sent), a DirtyEvict or CleanEvict of a line
  held in S, and CleanEvict data that differs from memory,
* a snoop response or D2H data for a UQID that nothing waits for, a second
  response or second data, a response that the snoop type does not allow, a
  hit or forward from a line the device does not hold, or dirty data from a
  line held in S,
* a response that differs from the one the interface specification gives
  for the line as the directory holds it. While an eviction of the line
  that the block sent before the response has not reached the home, the
  response must be that of the eviction entry (DirtyEvict: RspIFwdM, or
  RspVFwdV for SnpCur; CleanEvict: RspIHitSE, or RspVHitV; CleanEvictNoData:
  RspIHitI). Otherwise a line held in S must answer from S, and a line held
  in E or M may hit or forward, except that a line granted to RdOwn or
  RdOwnNoData is modified and must forward. The answer of an eviction entry
  whose request is not sent yet is also accepted, and when only such an
  entry gives it (RspIFwdM or RspIHitSE to SnpData), the block must send an
  eviction of the line before any other request for it, and before the end
  of the test. A line the directory counts as held therefore never answers
  RspIHitI without an eviction in flight,
* pull data that is real after a snoop took the line with data, or bogus
  when the device still held the line,
* at ``au_host_final_check``, every transaction not finished.

A poisoned write-back keeps the line poisoned in the host image, and every
later fill of the line carries poison until the line is overwritten.

Second caching agent
~~~~~~~~~~~~~~~~~~~~

With ``+peer=1`` the second agent starts, on average, ``peer_rate``
transactions per 1,000 cycles on lines the device used recently (or on the
range given by ``+peer_base`` and ``+peer_lines``). A write snoops the device
with SnpInv when it may hold the line, and then writes a new random line to
memory. A read uses SnpData, or SnpCur at ``peer_cur_pct``. At
``snoop_any_pct`` the agent also snoops a line the directory says the
device does not hold, as an imprecise snoop filter would, so snoops meet
misses that still wait for their GO. Each write is placed in a log that the
reference model reads with ``au_host_peer_log_pop``. The agent is off by
default, and then no snoop is ever sent.

Every read of the agent, and every other transaction that snooped the
block, also goes into an observation log (``au_host_observe_pop``) with the
line value the agent saw: the forwarded snoop data, or host memory. The
harness hands each entry to the reference model (``au_ref_peer_observe``),
which checks it as a read that began in the cycle the block took the snoop
and ended when the entry was logged. A lost write-back, a stale forward or
a write applied twice therefore shows while the test runs, not only in the
image check at the end. Poisoned data and lines with injected errors are
not compared.

``au_host_peer_snoop`` queues a transaction of the agent that snoops the
block whatever the directory holds, which the directed snoop tests use to
reach a line in a chosen state. Transactions started this way, or with
``au_host_peer_read``, ``au_host_peer_write`` and ``au_host_inject_snoop``,
are directed. Only those that the agent starts by itself at ``peer_rate``
are random, are kept off the lines given to ``au_host_peer_avoid`` (up to
64), and are counted in the counters of Directed tests with the second
caching agent.

Knobs and injection
~~~~~~~~~~~~~~~~~~~

Every host knob can be given as a plusarg of the same name or set with
``au_host_knob`` after the first clock edge, except ``seed``, which is a
plusarg only.

================== ======= ================================================
Knob               Default Meaning
================== ======= ================================================
``seed``           1       Seed of every random choice on the host side
``rtt``            180     Mean round trip in cycles
``jitter``         24      Latency spread around the centre
``go_order``       0       0 random, 1 GO before data, 2 data before GO
``grant_s_pct``    0       Percent of RdShared answered GO-S
``go_m_pct``       50      Percent of RdOwn answered GO-M
``peer``           0       Second agent on
``peer_rate``      20      Second-agent transactions per 1,000 cycles
``peer_write_pct`` 50      Percent of them that write
``peer_cur_pct``   25      Percent of reads that use SnpCur
``snoop_delay``    8       Largest extra delay before a snoop is sent
``snoop_any_pct``  0       Percent of second-agent transactions that snoop a
                           line the directory says the device does not hold
``go_release_pct`` 0       Percent of requests with data whose line the home
                           releases to later transactions when it sends the
                           GO, so that a snoop can arrive between GO and data
                           (the data is taken from memory at the GO)
``host_verbose``   0       Print every message (knob ``verbose``)
================== ======= ================================================

The channel knobs are plusargs or functions of ``au_tb_cxl``. The channel
names are ``d2h_req``, ``d2h_rsp``, ``d2h_data``, ``h2d_req``, ``h2d_rsp``,
``h2d_data``, ``s2m_ndr`` and ``s2m_drs``.

* ``+starve_<channel>=<start>:<cycles>`` or ``set_starve(channel, start,
  cycles)`` stops the channel for a window of cycles counted from time zero.
  A starved receive channel neither takes messages from its buffer nor
  returns credits, and a starved send channel sends nothing.
* ``+delay_<channel>=<percent>`` or ``set_delay(channel, percent)`` stalls
  the channel in that percentage of cycles.
* ``+credit_cap_<channel>=<credits>`` or ``set_credit_cap(channel,
  credits)`` limits the credits the block may hold on a receive channel (D2H
  and S2M). Credits above the limit are kept back and returned once the block
  holds fewer, and 0 removes the limit. Set at the start of a test, before the
  initial credits are returned, it makes the host grant only that many.

A test can inject, for the next request to a given line, a GO-Err
(``au_host_inject_go_err``), a GO whose state does not fit, with the data
sent a given number of cycles before it (``au_host_inject_go_mismatch``),
a poisoned fill (``au_host_inject_poison``), a
GO-WritePullDrop for an eviction (``au_host_inject_pull_drop``), extra
latency (``au_host_inject_delay``), or a snoop of the second agent ordered
ahead of the request (``au_host_inject_snoop``). The last one reaches two
corner cases directly: a SnpInv while a RdOwn waits for its GO, and a snoop
that hits a DirtyEvict awaiting its WritePull.

A test can also hold the next request of a given opcode to a line at the
host (``au_host_hold``) until it releases it (``au_host_release``). The held
request takes no part in the line's order meanwhile, so snoops started for
the line (``au_host_peer_snoop``) are sent and answered ahead of it, and its
GO or GO-WritePull comes only after the release. ``au_host_parked`` tells
whether the request has arrived and is held.

Back-invalidate on the host side
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The device-memory side of the host (``dv/model/au_dm.c``) keeps the host's
own copy of each device-memory line in I, S, E or M. Caching MemRd fill it
and MemWr writes it back. Back-invalidate is off by default, and the model
then behaves exactly as in release 1.0. You turn it on with
``au_dm_bi_enable(1)``, or with the plusarg ``+bi_enable=1`` of
``au_tb_m2s`` before any traffic. A test that changes the block's enable bit
under traffic follows host guarantee 14 of the interface specification in
these steps:

#. It calls ``au_dm_bi_change`` with the new value. From then on the host
   starts no caching MemRd of the window (they wait in its line queues), and
   it takes BISnps whichever way the change goes.
#. It waits until ``au_dm_bi_caching_unsent`` returns 0, that is, until
   every caching MemRd already queued has crossed the M2S port.
#. It writes ``BI_CTRL.ENABLE`` and polls ``BI_STATUS.ACTIVE``.
#. Once ``ACTIVE`` shows the new value, it calls ``au_dm_bi_enable`` with
   it, which ends the hold.

Each caching MemRd keeps the answer of the setting it was sent with. A core
reset clears ``BI_CTRL`` and ends a change (``au_dm_reset``), but the model
keeps its setting, so a test that resets the core with back-invalidate on
calls ``au_dm_bi_enable(0)`` after the reset or writes ``ENABLE`` again.

With back-invalidate on, a caching MemRd is complete when its DRS and its
Cmp have both arrived, in either order. A MemRd with SnpData must get Cmp-S
and is installed in S, and one with SnpInv must get Cmp-E and is installed in
E. MemInv, MemWr and MemWrPtl keep their plain Cmp, and a MemRd with SnpCur
or no snoop its DRS alone.

``au_tb_m2s`` hands each BISnp to the host when it takes it from its buffer
and returns the credit in the same step. It grants the block 16 BISnp
credits (``S2mBisnpCredits``, which may be set from 1 to ``TxMaxCredits``)
and reports more BIRsp credits returned than ``M2sBirspCredits`` (8, the
interface specification's value, kept as a parameter until ``au_cfg_t``
has the field). The host answers every BISnp with exactly one BIRsp:

============= ========== ============ ======== ==========
BISnp         Host copy  Write-back   BIRsp    Copy kept
============= ========== ============ ======== ==========
BISnpInv      any        from M       BIRspI   I
BISnpCur      I          no           BIRspI   I
BISnpCur      S          no           BIRspS   S
BISnpCur      E or M     from M       BIRspE   E
BISnpData     I          no           BIRspI   I
BISnpData     S, E or M  from M       BIRspS   S
============= ========== ============ ======== ==========

The block never sends BISnpData, but the host decodes it. A write-back is a
whole-line MemWr, and the BIRsp waits for its Cmp.

When the host's own M2S request to the line is outstanding as the BISnp
arrives, the host sends BIConflict on the M2S request channel behind that
request, with a tag of its own and MemSnpNone, and applies the BISnp only
after the BIConflictAck. Host guarantee 11 needs the BIConflict only for a
caching MemRd and allows it for any request, so the block's ack of a
BIConflict that follows no caching request is exercised as well. Every caching
MemRd of the line whose Cmp had not arrived when the BIConflict was sent must
have its Cmp ahead of the ack. The BISnp then applies to the copy that read
brings, once its DRS has arrived too. An outstanding MemWr or MemWrPtl of the
line must have its Cmp before the BISnp applies, because it can carry the
host's dirty data. A MemRd with SnpCur and a MemInv bring no copy, so the
BISnp applies at the ack. The BIRsp is ready ``bi_rtt`` cycles (within
``bi_jitter``) after the host took the BISnp, or when these waits are over if
that is later. It waits for nothing else. New host accesses of the line wait
until the BIRsp has been sent, which is stricter than guarantee 11 asks. A
request started after the BIRsp is queued in a later cycle than the BIRsp, so
it crosses its port no earlier, as guarantee 13 asks.

The host reports as an error:

* a BISnp while back-invalidate is off and no change is under way, of a line
  outside the window or in a granule the testbench holds in device bias, a
  second BISnp of a line whose BISnp is unanswered, and a BI tag reused
  before its BIRsp. Each is still answered once, with BIRspI, and leaves the
  host's copy as it is,
* a BIConflictAck whose tag names no outstanding BIConflict, or that arrives
  before the Cmp of a caching MemRd sent ahead of the BIConflict,
* a Cmp-S or Cmp-E for a request sent with back-invalidate off or for a
  request other than a caching MemRd, and for a caching MemRd sent with it
  on, a plain Cmp or the grant of the other snoop type (Cmp-E for SnpData,
  Cmp-S for SnpInv),
* a D2H request to a device-memory line with back-invalidate on and no
  change under way,
* a cache-path memory read or write of a host-bias line while its BISnp is
  unanswered, and a cache-path read of a host-bias line before any BIRsp of
  it has been sent or while back-invalidate is off,
* at ``au_dm_bi_enable``, a caching MemRd that has not crossed the port yet,
  a caching MemRd answered without a Cmp whose DRS is still owed when
  turning on (``ACTIVE`` rises only after it), and an unanswered BISnp when
  turning off (``ACTIVE`` falls only with no tracker taken),
* a granule that the testbench moves from flipping to device bias to device
  bias (``au_dm_bias_set``) with back-invalidate on, with no caching read
  crossing the flip, while the host holds a copy of one of its lines or a
  BISnp of it is unanswered,
* at ``au_dm_final_check``, every BISnp without its BIRsp and every
  BIConflict without its ack.

The reference model orders an accelerator read of host-bias device memory at
its BIRsp. The device-memory side reports the cycle of every BIRsp it sends
(``au_ref_bi_order``). A read whose line was in a host-bias granule with
back-invalidate on when its AR was taken must return, for each byte, a value
that no write finished before the first BIRsp of the line after the AR had
overwritten. The host's write-backs before the BIRsp are therefore visible
to it. The read's own BIRsp comes no earlier, so the rule never rejects a
correct read. An accelerator write needs no new rule, because it reaches
device memory through the cache-path master without allocating, and later
host reads and the image check at the end see it.

================ ======= ======================================================
Knob             Default Meaning
================ ======= ======================================================
``bi_enable``    0       Back-invalidate on (``au_dm_bi_enable``)
``bi_rtt``       180     Mean cycles from taking a BISnp to its BIRsp being
                         ready, when nothing makes it wait
``bi_jitter``    24      Spread of that latency, uniform within the value
================ ======= ======================================================

The knobs are plusargs of ``au_tb_m2s`` or set with ``au_dm_knob``. Its
channel names ``s2m_bisnp`` and ``m2s_birsp`` take ``+starve_<channel>``,
``+delay_<channel>`` and ``set_starve``. Its S2M channels (``s2m_ndr``,
``s2m_drs`` and ``s2m_bisnp``) also take ``+credit_cap_<channel>`` and
``set_credit_cap``, which limit the credits the block may hold as for
``au_tb_cxl``. Their initial grants are the parameters ``S2mNdrCredits``,
``S2mDrsCredits`` and ``S2mBisnpCredits`` (16 each). You change one with
``+grant_<channel>=<credits>`` or ``set_grant(channel, credits)``. The grant
is taken as the core leaves reset and the first credit is returned four
cycles later, so a test must call ``set_grant`` before its first clock edge.
A grant may not exceed ``TxMaxCredits``, and ``s2m_bisnp`` needs one credit
at least. While such a channel is starved, no credit is returned. A starved
``s2m_bisnp`` takes no BISnp from its buffer and returns no BISnp credit, so
the block runs out of credits. A starved ``m2s_birsp`` holds every BIRsp in
the host. A test can also inject, for one line:

===================================== ==============================================
Function                              Effect
===================================== ==============================================
``au_dm_bi_inject_rsp(line, op)``     The next BISnpInv of the line is answered
                                      BIRspS or BIRspE, and the host keeps the copy
                                      that answer states (none when it had none)
``au_dm_bi_inject_stale(line)``       The next BIRsp of the line is sent again right
                                      behind it, with its now stale tag
``au_dm_bi_send_conflict(line)``      A BIConflict is sent at once, whether or not a
                                      BISnp is outstanding, and its ack is checked
                                      like any other
``au_dm_bi_hold_writeback(line, h)``  With ``h`` 1, the next write-back of the line
                                      for a BISnp is held in the host until the same
                                      call with ``h`` 0 (``au_dm_bi_writeback_held``
                                      tells whether one is held)
===================================== ==============================================

``au_dm_bi_pending`` and ``au_dm_bi_open`` give the unanswered BISnps of a
line or a granule. ``au_dm_count`` counts ``bisnp``, ``birsp`` (stale copies
included) and each of their opcodes, ``bi_conflict``, ``bi_conflict_ack``,
``bi_writeback``, ``bi_stale``, ``bi_wrong``, ``cmp_s`` and ``cmp_e``. The
top-level harness ties the BISnp and BIRsp channels of ``au_tb_m2s`` off
until the block has them.

Self-tests
~~~~~~~~~~

``dv/model/run_selftest.sh`` builds the host model with a C driver and runs
it. Directed tests cover every answer, the lane and line order, the latency
distribution for each ``go_order``, each injection, snoops, reset, and each
error above. Four random tests run a device model that follows the
interface specification against the home on 12 lines: without the second
agent, with it, and with it and 30% of ``snoop_any_pct`` and
``go_release_pct``. They check that no peer write lands while the device holds the
line, that every fill returns the current memory value, and that the host
image equals the expected image at the end.

The same driver links the device-memory side and the reference model and
runs the back-invalidate tests against a scripted device, with back-invalidate
on:

=========================== =========================================================
Test                        What it checks
=========================== =========================================================
``bi_inv_clean``            BISnpInv to an E and an S copy: BIRspI within the latency
                            knob, no M2S message, and the next host read misses
``bi_inv_dirty``            BISnpInv to an M copy: a MemWr with the stored data at
                            once, no BIRsp in 200 cycles without its Cmp, BIRspI
                            after it, device memory and the reference model agree
``bi_inv_none``             BISnpInv to no copy: BIRspI and no M2S message
``bi_cur_states``           BISnpCur to E, S, no copy and M (write-back, then E
                            kept), and BISnpData to E (S kept)
``bi_crossing_cmp_first``   BISnpInv crossing a caching MemRd whose Cmp was sent
                            before the BIConflict reached the device: BIConflict,
                            no BIRsp before the ack nor before the read's DRS, which
                            comes after the ack, then BIRspI and no copy
``bi_crossing_cmp_after``   The same with the read still at memory when the
                            BIConflict arrives: DRS, Cmp-S and ack, then BIRspI
``bi_crossing_write``       BISnpInv crossing the host's own eviction MemWr:
                            BIConflict, and the BIRsp only after the ack and the
                            write's Cmp, with no second write-back
``bi_errors_detected``      Each error of the list above is reported exactly once,
                            among them an ack ahead of an earlier Cmp, a second
                            BISnp of an outstanding line, Cmp-E for SnpData, a
                            cache-path write before the BIRsp, a D2H request with
                            back-invalidate on, and each error of
                            ``au_dm_bi_enable``
``bi_enable_change``        A change to on and back to off: caching reads held
                            while it waits and SnpCur reads sent, BISnps answered
                            during it, a read from before the change completed at
                            its DRS alone, the held read sent after it with its
                            Cmp, and a read that crossed with back-invalidate on
                            keeping its Cmp after the change back
``bi_request_after_birsp``  A caching read and a write asked for while their
                            line's BISnp is unanswered are sent no earlier than
                            the BIRsp
``bi_injections``           Each injection: BIRspS and BIRspE to BISnpInv, a stale
                            BIRsp, a BIConflict with no BISnp, a held write-back
``bi_latency``              400 answers: mean within 4 cycles of ``bi_rtt`` 120, and
                            the spread of ``bi_jitter`` 30
``bi_ref_read_order``       An accelerator read whose AR comes before a host store is
                            answered after the write-back and passes
``bi_ref_read_early``       The same read taken from memory before the write-back
                            fails the reference model, and the host reports the
                            early cache-path read
``bi_ref_write``            An accelerator write after BISnpInv reaches device
                            memory, and the host's next read sees it
``bi_flip``                 BISnpInv to every line of a granule with S, E and M
                            copies leaves no copy, and a flip that leaves one is
                            reported
``bi_random``               30,000 cycles of random host accesses on 8 lines with
                            random BISnpInv (accelerator writes), BISnpCur and
                            BISnpData (accelerator reads), a device that serves M2S
                            in random order, grants by snoop type and acks each
                            BIConflict behind the earlier Cmps, every read checked
                            by the reference model and device memory compared at
                            the end
=========================== =========================================================

``dv/tb/host_selftest/run.sh`` builds ``au_tb_cxl`` and ``au_tb_m2s`` with
a scripted device in Verilator (random initial state, assertions on, a cycle
watchdog) and runs the fill data check, the round trip measurement, a
write-back, a snoop, a poisoned fill, a starved H2D data channel while GOs
flow, a starved D2H request channel, and a reset in mid-traffic followed by
a new request. Eight back-invalidate steps follow through the CXL.mem
channels: a BISnpInv to an M copy (MemWr, BIRspI only after its Cmp), a
BISnpInv crossing a caching MemRd (BIConflict, BIRspI only after the ack), a
starved ``s2m_bisnp`` channel (16 BISnps taken by the model's buffer, no
credit back and no BIRsp for the window, all 24 answered after it), a held
``m2s_birsp`` channel with the block's 8 BIRsp credits, the BISnp to BIRsp
latency at the channel ports, the injections, a Cmp-E for a MemRd with
SnpData, and a stray BIConflictAck, the last two of which must be reported.
Both runners end with one line ``N passed, N failed`` and exit non-zero on
any failure.

=============================== ============================================
Run                             Result
=============================== ============================================
``dv/model/run_selftest.sh``    31 passed, 0 failed (random test: 784
                                accelerator reads, 832 writes, 692 conflicts,
                                329 write-backs)
``dv/tb/host_selftest/run.sh``  17 passed, 0 failed (seeds 1, 2, 3 and 77;
                                mean round trip 181.0 to 181.4 cycles against
                                180, BISnp to BIRsp 40.5 to 41.2 against
                                ``bi_rtt`` 40)
=============================== ============================================

Each back-invalidate test and step was seen to fail once with a deliberately
wrong expectation, which was then taken out again. The scripted device of
``dv/tb/host_selftest`` was also seen to fail every step when it returned one
BIRsp credit more than 8.

Apart from back-invalidate, the host self-tests leave out the
device-memory side. Its own checks are tested by ``dv/tests/au_dm_check.c``,
which the self-test builds run as ``dm_model_check``.
