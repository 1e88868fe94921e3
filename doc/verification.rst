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
``maint_clean_range``            Dirty lines cleaned by range through the registers: one DirtyEvict
                                 each, written data in host memory, lines outside the range still
                                 hit, cleaned lines miss again, ``MAINT_DONE`` set
``maint_invalidate_whole``       Whole-cache invalidate with 16 dirty and 16 clean lines: one
                                 DirtyEvict per dirty line, one clean eviction per clean line, and
                                 every line misses afterwards
``maint_traffic``                Clean, clean-and-invalidate and invalidate commands while every
                                 port runs random traffic; no write is lost
``ref_model_check``              The reference model's ordering rules alone (behavioral builds)
================================ ===================================================================

The measurements print a line that begins with ``MEASURED``. The
throughput is counted over 6,000 cycles after a warm-up of as many cycles as
the cache has lines plus 3,000, so that the cache is full and every fill in
the window evicts a victim.

The evictions test assumes that lines whose addresses differ by a multiple
of ``NumSets`` share a set. CleanEvict, snoops with the second caching agent
and the APB reset alone are not tested yet. The device-memory tests are
listed with the device-memory side of the testbench.

Planned tests
-------------

These directed tests are planned for units that are not built yet. Each
comes from a design-review case or a model counterexample, and each is
already checked by a Murphi model.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Test
     - Stimulus and expected outcome
     - Waits for
   * - SnpInv against a waiting RdOwn
     - A partial write misses and sends RdOwn. Before its GO, SnpInv to the
       line arrives. The snoop is answered RspIHitI at once, and the write
       completes with the data of the later GO.
     - Snoop engine
   * - SnpInv after GO with merged writes
     - A write misses with RdOwn, seven partial writes merge, GO and data
       arrive, then SnpInv. The forwarded data holds every merged write.
     - Snoop engine
   * - Snoop against an in-place upgrade
     - A read miss is granted S, a write merges, SnpInv arrives while the
       upgrade waits for its GO. The snoop is answered from S, and the
       upgrade completes without deadlock.
     - Snoop engine
   * - Snoop hitting a DirtyEvict that awaits WritePull
     - A dirty victim's DirtyEvict waits for its GO. SnpInv is answered
       RspIFwdM with the data, and the later GO-WritePull is answered with
       bogus data.
     - Snoop engine
   * - SnpInv against a pending ItoMWr
     - A streaming full-line write sends ItoMWr. SnpInv before its GO is
       answered RspIHitI, and the WritePull carries the written data.
     - Snoop engine
   * - Failed upgrade after an invalidating snoop
     - An S line sends RdOwn, SnpInv is answered from S, the peer writes the
       line, and the RdOwn gets GO-Err. The write answers SLVERR and a later
       read misses and returns the peer's data.
     - Snoop engine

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
credit for every message it hands on. Its initial credits are returned four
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
memory. A read uses SnpData, or SnpCur at ``peer_cur_pct``. Each write is
placed in a log that the reference model reads with
``au_host_peer_log_pop``. The agent is off by default, and then no snoop is
ever sent.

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

A test can inject, for the next request to a given line, a GO-Err
(``au_host_inject_go_err``), a poisoned fill (``au_host_inject_poison``), a
GO-WritePullDrop for an eviction (``au_host_inject_pull_drop``), extra
latency (``au_host_inject_delay``), or a snoop of the second agent ordered
ahead of the request (``au_host_inject_snoop``). The last one reaches two
corner cases directly: a SnpInv while a RdOwn waits for its GO, and a snoop
that hits a DirtyEvict awaiting its WritePull.

Self-tests
~~~~~~~~~~

``dv/model/run_selftest.sh`` builds the host model with a C driver and runs
it. Directed tests cover every answer, the lane and line order, the latency
distribution for each ``go_order``, each injection, snoops, reset, and each
error above. Three random tests run a device model that follows the
interface specification against the home on 12 lines, with and without the
second agent, and check that no peer write lands while the device holds the
line, that every fill returns the current memory value, and that the host
image equals the expected image at the end.

``dv/tb/host_selftest/run.sh`` builds ``au_tb_cxl`` with a scripted device in
Verilator (random initial state, assertions on, a cycle watchdog) and runs
the fill data check, the round trip measurement, a write-back, a snoop, a
poisoned fill, a starved H2D data channel while GOs flow, a starved D2H
request channel, and a reset in mid-traffic followed by a new request. Both
runners end with one line ``N passed, N failed`` and exit non-zero on any
failure.

=============================== ============================================
Run                             Result
=============================== ============================================
``dv/model/run_selftest.sh``    13 passed, 0 failed
``dv/tb/host_selftest/run.sh``  9 passed, 0 failed (seeds 1, 2, 3 and 77;
                                mean round trip 181.4 cycles against 180,
                                113.2 against 112)
=============================== ============================================

Device-memory side of the testbench
-----------------------------------

The device-memory side stands in for the card's two memory controllers and
for the host's use of device memory. It is a C model (``dv/model/au_dm.c``)
reached over DPI, with three SystemVerilog modules around it. The model owns
one flat device-memory image, a CPU with its own cache of window lines, the
host's home for the block's D2H requests to window lines, and the bias that
the testbench expects for every granule.

Memory slaves
~~~~~~~~~~~~~

``au_tb_mem_slave`` sits behind each memory master (``m_cache_*`` and
``m_host_*``). Both read and write the same image, keyed by the memory-master
line address. An untouched image line holds the initial pattern of the host
line that maps to it, so the reference model needs no copy of the image. The
mapping is the address layout of the interface specification (section
Window and address layout).

Each slave takes AW, W and AR with random ready (``ready_pct``, 70), answers
after a random latency (``min_latency`` to ``max_latency``, 4 to 60 cycles),
keeps B and R in order per ID and streams one read burst at a time. A write is
applied to the image once all its beats have arrived. RUSER carries the
image's poison bit of the line, and AWUSER or WUSER set the poison bit of the
lines a write touches. The knobs are plusargs with the prefix ``mem_cache_``
or ``mem_host_`` (for example ``+mem_cache_max_latency=300``), or fields of
``u_cache_mem`` and ``u_host_mem``.

The slaves fail the test on:

* a valid or payload that is unknown, or that changes before its ready,
* WLAST on the wrong beat, the reserved burst type, a size wider than the
  bus, or an INCR burst that crosses 4 KiB,
* an address that does not map into the window,
* a read or write of a line while a write to it, on either master, has been
  taken and its B has not (the memory masters' ordering rule),
* a cache-path read of a granule that the testbench knows to be in host bias,
* a write with poison to a line on which no error was injected and to which
  no poisoned data was given.

``au_dm_inject_mem_error(line, master, write, resp)`` makes the next read or
write of a window line on one master (``MasterCache``, ``MasterHost`` or
``MasterAny``) answer SLVERR (2) or DECERR (3). A failed write leaves the
image unchanged, and the reference model forgets the line. The knob
``mem_err_pm`` answers that many accesses per 1,000 with SLVERR at random. It
is 0 in every test.

CXL.mem channel model
~~~~~~~~~~~~~~~~~~~~~

``au_tb_m2s`` sends M2S requests and requests with data while it holds a
credit for the channel, at most one message per channel per cycle, and
receives S2M NDR and DRS into buffers. It returns 16 credits on each S2M
channel four cycles after reset, and one for each message it hands on. It
reports a message sent without a credit and more credits returned than the
block's ``M2sReqCredits`` or ``M2sRwdCredits``. An S2M message counts as
progress for the watchdog. The channels ``m2s_req``, ``m2s_rwd``,
``s2m_ndr`` and ``s2m_drs`` take the plusargs
``+starve_<channel>=<start>:<cycles>`` and ``+delay_<channel>=<percent>``, or
the functions ``u_m2s.set_starve`` and ``u_m2s.set_delay``. Cycles are those
of the testbench cycle counter.

Host use of device memory
~~~~~~~~~~~~~~~~~~~~~~~~~

The model handles the requests to one window line one at a time, oldest
first, and the block's D2H requests to a line in the order they arrive. That
serialization gives host guarantees 7 and 8 of the interface specification:
the GO of a D2H request to a window line follows the S2M responses of every
earlier M2S request to the line, at most one M2S write per line is open, and
after a RdOwn no M2S request goes to the line until the block's DirtyEvict has
been written back. The host never snoops window lines on H2D (guarantee 5):
the host model passes every D2H request to a window line to this model, and
the second caching agent and its injection refuse window lines.

========================= ============================================================
Request of the block      Answer of the host
========================= ============================================================
RdCurr                    Data from the CPU's dirty copy, or a MemRd. GO-I and data.
RdOwn                     As RdCurr, the CPU copy is dropped, GO-E or GO-M. The line
                          then waits for the block's DirtyEvict.
RdOwnNoData (recall)      A dirty CPU copy is written back by MemWr, and GO-E follows
                          its NDR. Accepted only while a flip to device bias runs.
ItoMWr, DirtyEvict        GO-WritePull, then the pulled line is written by MemWr.
Any other opcode          Reported as an error.
========================= ============================================================

The CPU starts, on average, ``cpu_rate`` accesses per 1,000 cycles on lines
from ``cpu_base`` (``cpu_lines`` of them), with at most ``cpu_max`` open. It
chooses by weight among:

=================== ======= ===========================================================
Knob                Default Access
=================== ======= ===========================================================
``cpu_rd_data``     20      MemRd with MemSnpData, the line is cached in S
``cpu_rd_inv``      15      MemRd with MemSnpInv, the line is cached in E
``cpu_rd_cur``      15      MemRd with MemSnpCur, nothing is cached
``cpu_mem_inv``     5       MemInv with MemSnpInv to a line the CPU does not cache
``cpu_wr_full``     10      MemWr of a random line (a dirty CPU copy is merged first)
``cpu_wr_partial``  10      MemWrPtl of random bytes
``cpu_store``       15      Store into the CPU's copy, after a MemSnpInv read if needed
``cpu_evict``       10      Drop the copy, with a MemWr when it is dirty
=================== ======= ===========================================================

A read that finds its line in the CPU cache sends nothing. The knob
``home_delay`` (16) bounds the random delay of each GO and data of the home,
and ``dm_verbose`` prints every message. Every knob is a plusarg of the same
name or is set with ``au_dm_knob``. Tests also call the CPU directly:
``au_dm_cpu_read``, ``au_dm_cpu_write``, ``au_dm_cpu_store``,
``au_dm_cpu_inv``, ``au_dm_cpu_evict`` and ``au_dm_cpu_flush``.

Every S2M response must carry the tag of an open M2S request, DRS must answer
a MemRd and NDR Cmp anything else, and each request gets exactly one. A DRS
for a line outside the window must be poisoned and hold zeros. The final check reports every request or D2H transaction still open and
every memory burst not finished. At the end of every test the CPU writes back
and drops its cache before the drain.

Reference model and bias
~~~~~~~~~~~~~~~~~~~~~~~~

The CPU's accesses enter the reference model as whole-line reads and writes
of their own (``au_ref_host_read_begin`` and ``au_ref_host_write_begin`` and
their ends). A write through M2S is taken when it is queued and complete at
its NDR. A store into the CPU's copy and a read that hits it take effect in
one cycle. A MemRd is checked byte by byte under the same ordering rules as
an accelerator read, so DRS data is compared with every accelerator write and
CPU write that may be seen. A poisoned DRS is accepted only on a line with an
injected error. The image check at the end reads window lines from the
device-memory image, and every line written by the CPU is also read back by
the drain through an accelerator port.

The model keeps the bias of every granule as the testbench knows it: host
after reset, in flux from the start of a software flip until the flip is
reported in ``IRQ_STATUS``, and in flux from a caching MemRd to a
device-bias granule until its DRS. It fails a D2H request other than a recall
to a granule in device bias, a recall outside a flip to device bias, and a
cache-path read of a granule in host bias. When a flip to device bias is
reported done and no caching host request was sent during it, the CPU must
cache no line of the granule. A cancelled flip must have met a caching host
request.

Registers
~~~~~~~~~

The tests program the window, the interleave and the granule size, start
flips and read the error log only through APB, with the offsets and fields of
``sw/au_dcoh_regs.h``, which ``au_dm.c`` includes and hands to the tests by
name (``au_dm_reg_const``). A flip is started by a write of ``FLIP_REQ`` and is
complete when ``IRQ_STATUS`` shows ``FLIP_DONE`` or ``FLIP_CANCELLED``. The
test then checks ``FLIP_STATUS.LAST_GRANULE`` and clears the status bits. The
window of every device-memory test is 2 MiB at address 4 GiB, with 64 KiB
granules and a 4 KiB interleave.

In the self-test builds, ``au_tb_dm_standin`` takes the place of the block's
device-memory side: it performs every M2S request at memory through the
host-path slave, one at a time, as for a host-bias granule, and the
accelerator ports' behavioral memory reads and writes window lines in the
device-memory image.

Device-memory tests
~~~~~~~~~~~~~~~~~~~

================================ ===================================================================
Test                             What it checks
================================ ===================================================================
``dm_host_traffic``              30,000 cycles of random CPU accesses of every kind on 96 host-bias
                                 window lines, with accelerator traffic on host memory. Also runs in
                                 the self-test builds.
``dm_random_mixed``              Accelerator traffic over host memory and four granules, CPU traffic
                                 on the same granules (its caching reads force flips to host bias),
                                 and eight software flips, each granule alternating between biases
``dm_flip_writes_in_flight``     A flip to host bias and one to device bias, each started while 96
                                 accelerator writes into the granule are queued or open
``dm_flip_cancel``               A caching MemRd during a flip to device bias whose recalls are slow
                                 cancels it, is answered before the flip ends, and a later
                                 accelerator read of the granule sends RdCurr (host bias). Design
                                 review case 13.
``dm_flip_cancel_trackers``      The same with twice as many caching MemRd as M2S request credits and
                                 a dirty CPU line in the granule. Design review case 14.
``dm_host_bias_partial_write``   A partial accelerator write to a host-bias line (one RdOwn, one
                                 DirtyEvict), then a CPU read of it as soon as B is seen. Design
                                 review case 12.
``dm_writeback_host_read``       A direct read writes a dirty device-bias line back through a slow
                                 cache path, and a MemRd with MemSnpCur of the line follows. Then a
                                 caching MemRd flips the granule and seven lines written back by the
                                 flip are read through the host path.
``dm_flip_d2h_starved``          D2H requests starved for 12,000 cycles, a caching MemRd of a
                                 device-bias granule with 16 dirty lines completes within them
``dm_mem_error``                 SLVERR and RUSER poison on a fill (the read gets SLVERR), SLVERR on
                                 a host read (the DRS is poisoned), SLVERR and DECERR on two
                                 write-backs (logged in ``ERR_COUNT9``)
``dm_outside_window``            MemRd and MemWr just below and above the window: a poisoned DRS of
                                 zeros or NDR Cmp, no memory access, four ``PROTOCOL`` events
``dm_core_reset_flip``           Core reset during a flip to device bias, a MemRd queued from the
                                 release on: its first credit comes no earlier than ``NumSets``
                                 cycles later, it is answered, and the granule is in host bias
``dm_flip_rwd_starved``          M2S requests with data starved for 6,000 cycles during a flip to
                                 device bias of a granule with a dirty CPU line. The flip ends only
                                 after the starvation, recalls every line of the granule once, and
                                 a later accelerator read returns the CPU's data. Design review
                                 case 2.
================================ ===================================================================

The behavioral builds also run ``dm_model_check`` (``dv/tests/au_dm_check.c``),
which feeds the device-memory model wrong answers and requires each of its
checks to fire: the address layout, a read of a line whose write waits for
its B, a cache-path read of a host-bias granule, an address outside the
window, unexpected poison, an NDR for a MemRd, a second DRS, a wrong DRS byte
(reported by the reference model), and a CPU write held back by guarantee 8.

The counterexamples of the device-memory protocol model are design review
cases 2, 12, 13 and 14, and each has the directed test named above.
