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
``dv/model/au_ref.c``                    Reference model and scoreboard
``dv/tests/au_tb_tests.svh``             Test sequences, included in the harness
``dv/tests/au_ref_check.c``              Unit checks of the reference model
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
``starve_<channel>``             One channel starved for 3,000 cycles while misses, full-line
                                 write misses, hits, snoops of 24 clean and 24 dirty lines and
                                 dirty evictions are under way, for each of ``d2h_req``,
                                 ``d2h_rsp``, ``d2h_data``, ``h2d_rsp`` and ``h2d_data``. The
                                 flows that must go on are listed below the table. Everything
                                 completes after the window
``core_reset_snoop``             Core reset in random traffic with the second agent snooping, a
                                 snoop queued from the release on is sent in the cycle after the
                                 block returns its first H2D request credit and is answered
                                 RspIHitI, then random traffic with snoops resumes
``perf_snoop_latency``           Snoop latency at full port load (see Snoop latency below)
================================ ===================================================================

The starvation tests check the port messages counted during the window:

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

Snoop latency
~~~~~~~~~~~~~

``perf_snoop_latency`` warms 64 target lines (half read, half written) and
256 hot lines per port. Every port then issues reads and writes back to
back with no backpressure: half the reads are hits on the hot lines and
half are misses to random addresses, and the writes are full and partial
write hits. After 3,000 cycles the second agent snoops the target lines
for 20,000 cycles (SnpCur, SnpData and SnpInv, whatever their state).

The harness times every snoop from the cycle the block takes its H2D
request to the cycle it sends the D2H response. A snoop meets no conflict
when, from what the testbench sees at the ports, nothing else is in
flight on its line: no accelerator burst touching the line is outstanding
when the snoop is sent or answered, the host has no unfinished request of
the block for the line, and the block sends no request for the line while
the snoop is open. The test prints the worst and the mean latency of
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

The measurements print a line that begins with ``MEASURED``. The
throughput is counted over 6,000 cycles after a warm-up of as many cycles as
the cache has lines plus 3,000, so that the cache is full and every fill in
the window evicts a victim.

The evictions test assumes that lines whose addresses differ by a multiple
of ``NumSets`` share a set. CleanEvict, device memory and the APB reset
alone are not tested yet.

Planned tests
-------------

These directed tests are planned for units that are not built yet. Each
comes from a design-review case or a model counterexample, and each is
already checked by a Murphi model. The counterexamples of the protocol
model that involve a snoop run as these top-level tests:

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
=========================================================== =========================

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Test
     - Stimulus and expected outcome
     - Waits for
   * - CleanEvict answered with a drop
     - The block evicts an E line with CleanEvict, the host answers
       GO-WritePullDrop and grants the line to the second agent. The entry
       is freed on the GO and sends nothing, and no snoop reaches the block
       before the GO.
     - Register block (selection of CleanEvict)
   * - Partial write to host-bias device memory, then a host read
     - The accelerator writes 8 bytes of a host-bias line (RdOwn, merge,
       DirtyEvict). The host reads the line through M2S only after the
       DirtyEvict completes, and gets the written bytes.
     - Device-memory home
   * - Caching host read during a flip to device bias
     - A flip to device bias is running. A caching M2S read to the granule
       cancels it, is answered at once, and the granule stays in host bias.
       Software sees the cancel.
     - Bias table and flip engine
   * - Host reads filling every tracker during a flip
     - As many caching M2S reads as there are trackers arrive during a flip
       to device bias, with one dirty line still in a CPU cache. Every read
       completes, because the first one cancels the flip.
     - Bias table and flip engine
   * - M2S write-back starved during a flip
     - The host's write-back of a recalled line is credit-starved on M2S
       during a flip to device bias. The flip ends only after the write, and
       a later accelerator read sees the written data.
     - Bias table and flip engine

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
``au_host_reset`` is called. You do not need to call it yourself. The M2S
outputs are tied off, and ``+m2s=1`` is reported as an error until the
device-memory side is built.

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
reach a line in a chosen state.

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
error above. Four random tests run a device model that follows the
interface specification against the home on 12 lines: without the second
agent, with it, and with it and 30% of ``snoop_any_pct`` and
``go_release_pct``. They check that no peer write lands while the device holds the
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
``dv/model/run_selftest.sh``    14 passed, 0 failed
``dv/tb/host_selftest/run.sh``  9 passed, 0 failed (seeds 1, 2, 3 and 77;
                                mean round trip 181.4 cycles against 180,
                                113.2 against 112)
=============================== ============================================

The device-memory side (M2S requests, S2M responses and a device-memory
image) is not modelled yet.
