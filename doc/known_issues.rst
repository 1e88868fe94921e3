Known issues
============

This list holds every feature not yet built, every failing test, every
missed or unmeasured target and every weakness found and left open. Each line gives its
reason. A release has none of the first kind and no known data corruption
or hang.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - Coverage, formal and layout
     - Not built. Every unit now runs at the top level, so the coverage
       target (90% of lines and branches, with the test plan's cover
       points) and the formal target (SymbiYosys proofs at small sizes)
       are due in CI, and ``make pnr`` is due for a release. None of the
       three exists yet.
   * - Synthesis of the whole block
     - The large block has no figure: earlier whole-block runs did not
       finish on a shared machine, and a flat run of the small build ran
       out of memory in ABC. A hierarchical run of the small block
       (``make synth-small SYNTH_HIERARCHICAL=1``) met 450 MHz before
       placement with +56.7 ps, but on the tree before the pipeline side of
       device memory was merged (see Synthesis and timing). The committed
       design has not been synthesized as a whole.
   * - Parameter grid
     - Two grid points run in ``make test`` and seven in ``make grid``,
       which is outside CI. The grid test list holds the seven older tests,
       ``drain_direct``, ``maint_random_peer`` and the snoop tests except
       ``perf_snoop_latency``. The directed tests of upgrades, streaming and
       direct accesses, GO-Err, poison, ``starve_credit``, the device-memory
       tests and the corner tests run on the two shipped builds only.
       ``starve_credit`` and five corner tests (``corner_err_victim_full_set``,
       ``corner_err_read_full_set``, ``corner_err_tag_full_set``,
       ``corner_err_fill_race``, ``corner_clean_evict_drop``) passed on
       ``grid_4_64_1_256_8`` but have not run on the other grid points, so
       they are not in the grid list yet.

Failing tests
-------------

The tests below fail, and each is marked as a known failure in its list.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Test
     - Builds
     - Reason
   * - ``corner_flip_host_read``
     - small (the large build was not run)
     - A software flip to host bias of a granule with 16 dirty device-bias
       lines, while the cache-path memory answers writes after 300 to 400
       cycles, stops on the design assertion ``wb_has_slot`` of the walker
       (``au_walk``). The same stimulus fails with B latencies of 20 to 120
       and 60 to 160 cycles and passes with 4 to 104 and 30 to 130 (plusarg
       ``+corner_b_latency``, small build, seed 1). The memory may answer
       a write at any time, so the design is at fault. In the passing runs
       the flip was reported only after every write-back had its B, so the
       host read that races a trailing write-back was not exercised.
   * - ``starve_d2h_req``, ``starve_h2d_rsp``, ``starve_h2d_data``
     - grid points (marks kept)
     - The tests were reworked to the specification's answer (backpressure
       once the misses hold every MSHR and replay slot). On
       ``grid_4_64_1_256_8`` the second version passed ``starve_credit``,
       ``starve_d2h_rsp``, ``starve_d2h_data`` and ``starve_h2d_rsp``, and
       the ports stopped there with every MSHR or every reorder slot held.
       ``starve_d2h_req`` and ``starve_h2d_data`` failed only their count of
       D2H data messages (23 of 24), because the victims had pushed the
       dirty line of set 0 out before the window, so its snoop forwarded no
       data. The final version snoops the dirty lines of other sets. It
       passes all six starvation tests on the small build (seed 1, where
       the ports stopped with 80, 64 and 64 misses behind D2H request, H2D
       data and H2D response, against 64 MSHRs), and all six on
       ``grid_4_64_1_256_8`` (seed 1). ``grid_16_128_4_512_16`` has not run
       any version, so the known-failure marks of the grid list stay until
       the final version passes there too. The other points of
       ``make grid`` were not run.

Targets not measured
--------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - State
   * - 450 MHz on ASAP7
     - Measured per unit only, before placement and without wire delay
       (``make synth-large UNIT=<module>``). The accelerator port, arbiter, tag
       pipeline, data array, eviction buffer and host agent meet it between
       their own registers, and the port meets it on every path. The
       arbiter fails on a path through the unit against the port budget of
       the constraint file. The MSHR file meets
       it with the flow's area script
       (``make synth-large UNIT=au_mshr ABC_AREA=1``), because ABC's speed
       script did not finish on it.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Weakness
     - Reason
   * - Pipeline model size
     - At the size that finishes within five minutes, the replay admission
       rule and the snoop read's wait for queued writes never come into
       play, and upgrades and the S state are left out. The top-level replay
       test covers admission. The snoop slot's wait for queued writes is
       covered by the data array unit test.
   * - Protocol model size
     - One merged operation per miss, the second caching agent on one of
       the two lines only, no poison, and no GO-Err on device-memory lines.
   * - Model counterexamples as top-level tests
     - The merge that meets an MSHR in the cycle it closes is covered by the
       MSHR unit test. Every other counterexample of the protocol models runs
       as a top-level test (see the verification guide), the CleanEvict
       answered with GO-WritePullDrop as ``corner_clean_evict_drop``. That
       test does not check on its own that no snoop reaches the block before
       the drop's GO. It relies on the host model, which keeps host guarantee
       1.
   * - Error injection at the top level
     - Data and tag errors are made at the top level only through the
       testbench backdoor into the RAM models. The backdoor now addresses
       one way of one row and finds a line's way by its data, so the
       ``corner_err_`` tests make errors in sets whose every way holds a
       valid line, and ``corner_err_fill_race`` flips a row while a fill
       writes it. The backdoor relies on the data array's row layout and on
       the tag entries being in way order. Errors in the eviction buffer's
       data RAM, the MSHR merge lists and the write buffers are not made.
   * - Clean line dropped after an uncorrectable error
     - A read hit that finds an uncorrectable word in a clean line
       invalidates the line without a message to the host, so the host
       still counts the line as held by the device until the block requests
       it again. ``corner_err_fill_race`` met this: the drain's check that
       the host counts no line as held failed until the test read the
       dropped lines again. The interface specification does not say
       whether a CleanEvictNoData is sent. The question is open in the
       verification questions.
   * - Core reset during an APB access
     - The outcome has two legal forms (answered before the reset and lost
       with the registers, or performed once after the sequencer), and
       which one occurs depends on the phase of the crossing. The tests
       accept either and check the one seen. ``core_reset_apb`` met both
       forms on seed 1 of both builds but does not require both. The
       unit test sweeps the reset time and requires both.
   * - Accesses after a reset on H2D
     - The reset tests check the H2D channels only through their credits: no
       credit is returned while the reset sequencer runs, and H2D credits
       come afterwards. An M2S request in the first cycle after a core reset
       is sent and answered in ``dm_core_reset_flip``.
   * - Credit starvation
     - ``starve_credit`` and the ``starve_<channel>`` tests starve the D2H
       request, response and data channels and the H2D response and data
       channels, one at a time, size their misses from ``Cfg``, and require
       backpressure without loss once the misses hold every MSHR and replay
       slot. ``corner_starve_s2m_ndr`` and ``corner_starve_s2m_drs`` withhold
       S2M credits, ``corner_hold_m2s_req`` and ``corner_hold_m2s_rwd`` hold
       the host's M2S messages, and ``corner_snoop_credits_full`` keeps every
       H2D request credit held by snoops that wait for their fills, each
       while the accelerator ports, snoops and evictions go on. The S2M
       tests stay within 32 writes and 32 reads, so whether writes that wait
       for NDR credits can take every tracker of the device-memory home and
       stop host reads is not tested.
   * - Random tests and the second caching agent
     - ``random_one_port`` and ``random_all_ports`` run with the second
       agent at 20 per mille of cycles, and their snoop variants
       ``random_snoop_one_port`` and ``random_snoop_all_ports`` at 60. The
       random traffic inside ``core_reset`` runs without it
       (``core_reset_snoop`` has it on).
   * - Second caching agent switched on by plusarg in the directed tests
     - With ``+peer=1`` the directed tests written before the snoop engine
       fail their message-count checks, which assume no second agent. They
       were not run that way again. The image-check failures of random runs
       with ``+peer=1`` were a testbench race, now fixed (see the
       verification guide).
   * - Snoop latency conflicts
     - The interface specification now defines a conflict (work of the block
       on the snoop's own line), and ``perf_snoop_latency`` classifies
       snoops by it from the ports and the testbench models. Two limits
       remain: an eviction entry queued before a snoop whose request is sent
       only after the snoop's response is not visible, so such a snoop is
       measured, and a maintenance command or flip marks its whole range as
       in conflict until its end is reported. Every snoop of the measurement
       window was free of conflict in the runs so far.
   * - Snoop latency on grid points
     - ``perf_snoop_latency`` is not in the grid test list. Its target is
       stated for the two builds, and its warm-up is sized for them.
   * - Walk range compare in S3
     - A set step compares the line of every way with both ends of the range
       in S3, after the tag read. This path has not been through synthesis
       and may have to move to S2, beside the tag compare.
   * - Window tests in S1 and S2
     - The tag pipeline tests the operation's line against the device-memory
       window in S1 and the line of every way in S2, beside the tag compare,
       and computes the granule number for the bias read in S1. These paths
       have not been through synthesis.
   * - Walk steps against a busy set
     - A set step waits while any way of its set is reserved by an MSHR.
       Under heavy miss traffic to one set the step can be retried many
       times. Progress relies on the misses of that set ending, and no test
       measures the longest wait.
   * - Device-bias misses behind a waiting memory read
     - The MSHR file sends the memory reads of device-bias misses in
       allocation order. A read that the memory port holds back behind an
       outstanding write of its line also holds back the reads and grants of
       later device-bias misses until that write's B arrives. No test
       measures this wait.
   * - Device-memory write rate of the eviction buffer
     - The eviction buffer reads one line for the memory master every second
       cycle at most, and pulled D2H data takes turns with it. The rate of a
       flip's or a walk's write-backs is not measured.
   * - Flip of a granule that already has the bias asked for
     - The flip runs its whole sequence. A repeated flip to device bias
       sends a recall for every line of the granule again, which costs host
       bandwidth but changes no data.
   * - Bias and walker unit test stand-ins
     - The bias bench drives the walker, host agent and the MSHR, eviction
       and home checks from stand-ins, and the walker bench decides walk
       steps with a stand-in of the S3 rules. The real S3 rules run only in
       the top-level maintenance tests.
   * - Snoop retries
     - A snoop that must run again (busy snoop slot, busy snoop stage of the
       eviction buffer, victim data not yet read) is picked again as soon as
       its set is free, with no back-off. While the eviction buffer's snoop
       stage waits for its data port, which waits for a D2H data credit, such
       a snoop takes one pipeline slot every five cycles.
   * - Snoop in the conflict table
     - The S1 lookups do not compare with the lines of active snoops. An
       accelerator operation to a snooped line is kept in order by the set
       interlock while the snoop is in S1 to S4, by the MSHR that refuses
       merges while a snoop waits for it, and by the snoop slot in the bank
       afterwards.
   * - Grid points outside CI
     - ``make grid`` was run on every point before the snoop engine, the
       register block and the device-memory units were merged. On the
       merged design only the two points of ``make test`` and
       ``grid_16_64_1_512_192`` were run again.
   * - Yosys crash in ``make elab``
     - One run of ``make elab`` crashed in Yosys on the large build, with a
       segmentation fault in ``opt_clean`` at an address just below the
       stack pointer. The same command passed when repeated. The elab
       recipe now lifts the stack limit. That this was the cause is not
       confirmed.
   * - CI time
     - The aim of ten minutes is not met. The last ``.ci/run`` on the
       committed design, from a fresh clone with an empty ``HOME`` and
       ``CI=true`` on the 8-core development machine, with one static
       timing run beside it, took 969 s (16 minutes) of wall time and
       6,385 CPU seconds, with a peak build folder of 2,020 MiB, and closed
       with 278 passed, 0 failed. On 2 cores that is about 55 minutes,
       inside the CI limit of 120 minutes. Most of the CPU time is spent
       compiling the Verilator builds of the unit benches and the five
       top-level builds.
   * - Timing of the arbiter's pick
     - ``au_req_arb`` from ``fill_pending_addr_i`` to ``issue_o``: worst
       slack -341 ps, 79 of 92 port endpoints failing, against the budget
       that the constraint file leaves for a path through the unit
       (``make synth-large UNIT=au_req_arb``, on the committed design).
       Paths between registers meet the clock with 810 ps to spare. Two
       fixes were tried. Registered copies of the stage addresses are
       kept and take the stage compares off the input ports. Comparing
       with the pending fill tag write one cycle late as well brought the
       worst slack to -101 ps, but made ``core_reset_snoop`` lose a line
       on the small build (seed 1), so that part was taken out and the
       fill compare again starts at ``fill_pending_addr_i``. Why the late
       compare loses a line is not analysed. The path is left as a known
       miss. A further fix would register the MSHR file's fill tag write
       before it leaves the MSHR file, so that the compare reads flops.
