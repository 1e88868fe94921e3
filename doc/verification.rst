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
tests, each in its own process.

.. code-block:: sh

   dv/run_top.sh large                      # every test of dv/tests/list_large.txt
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
                   ``grid_4_64_1_256_8``), running ``dv/tests/list_grid.txt``
================== ============================================================

The simulation is built in ``build/top_<build>/`` and each test writes
``<test>.<seed>.log`` there. The script prints the measured figures and any
error lines of each test as it goes, and ends with ``N passed, N failed``. It
exits non-zero when a test fails, does not build, or runs past
``TEST_TIMEOUT`` seconds (1,200 by default). Extra plusargs for every test go
in ``PLUSARGS``, for example ``PLUSARGS=+grant_s_pct=50``.

Every test is run with ``+verilator+rand+reset+2`` and is built with
``--x-initial unique --x-assign unique`` and ``--assert``.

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
========================= ============================================================

The host model's knobs (round trip, grant mix, starvation of a channel) are
plusargs of the channel model and are listed in the host side of this guide.

Environment
-----------

================================ ==================================================
File                             Contents
================================ ==================================================
``dv/tb/au_tb_top.sv``           Harness: clocks, reset, ``au_dcoh`` with ``Cfg``,
                                 the channel model, memories behind both memory
                                 masters, the drivers and monitors
``dv/tb/au_tb_axi_if.sv``        AXI4 bundle of one accelerator port (512-bit wide,
                                 narrower ports use the low lanes)
``dv/tb/au_tb_axi_pkg.sv``       Seeded generator, burst generator, AXI master
                                 driver, DPI imports of the reference model
``dv/tb/au_tb_axi_monitor.sv``   AXI rule checks and the feed of the scoreboard
``dv/tb/au_tb_axi_mem.sv``       Behavioral AXI memory with random latency
``dv/model/au_ref.c``            Reference model and scoreboard
``dv/tests/au_tb_tests.svh``     Test sequences, included in the harness
``dv/tests/au_ref_check.c``      Unit checks of the reference model
``dv/tests/list_<build>.txt``    Test list of each build
``dv/tests/failures.md``         Known failures and open questions
================================ ==================================================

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
transaction has finished, compares the R and B counts of each port with the
bursts taken, reads back every written line with the device-memory-direct
policy (which writes a dirty copy back and invalidates it), and compares
every touched line of the host memory image with the model. It then calls
the host model's final check.

A core reset marks every written line unknown until it is read again,
because dirty data in the cache is lost. With the second caching agent
switched on (``+peer=1``), the harness takes every entry of the host model's
peer write log in the cycle it appears and records it in the model as a
whole-line write that took effect in that cycle.

Watchdog
~~~~~~~~

A test fails when no R or B is seen for ``+watchdog`` cycles while bursts are
outstanding or queued, or when it runs past ``+max_cycles``.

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
                                 ready backpressure at 70%
``random_all_ports``             300 random bursts per port over 96 shared lines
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
``poison_fill``                  A poisoned fill answers SLVERR
``replay_pressure``              Twice as many misses as MSHRs at a 400-cycle round trip, with a
                                 hot line written and evicted throughout; every burst answered
``starve_credit``                D2H request credits withheld for 4,000 cycles: misses wait, while
                                 16 read hits on other IDs complete during the starvation
``core_reset``                   Core reset in mid-traffic with every peer model reset; a read and
                                 a write presented from the release on are taken within
                                 ``NumSets`` + 8 cycles and complete; traffic then resumes
``catch_corruption``             One byte of the memory image is flipped before a read, and the
                                 scoreboard must report it (a check of the checker)
``perf_read_hit_latency``        Unloaded read hits; fails when the first R beat comes more than
                                 12 cycles after AR
``perf_read_miss_one_port``      Random-address full-line read misses on port 0 at the build's
                                 round trip (180 cycles large, 112 small); fails below the target
``perf_read_miss_all_ports``     The same on every port
``ref_model_check``              The reference model's ordering rules alone (behavioral builds)
================================ ===================================================================

The two measurements print a line that begins with ``MEASURED``. The
throughput is counted over 6,000 cycles after 3,000 cycles of warm-up.

The evictions test assumes that lines whose addresses differ by a multiple
of ``NumSets`` share a set. CleanEvict, snoops with the second caching agent,
device memory and the APB reset alone are not tested yet.
