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
   * - Bias table and flip engine at the top level
     - ``au_bias`` is built and passes its unit test. In ``au_dcoh`` it is
       connected to the register block, the error log and the walker, so a
       bias query is answered and a flip to host bias walks its granule, but
       a flip to device bias is taken and never ends. The rest of its
       pipeline side (the S1 bias read,
       ``WaitGranule`` for blocked granules, the MSHR, eviction and home
       checks against the blocked granule, and the recall requests and their
       GOs in the host agent) is not built yet. No top-level test flips a
       granule.
   * - Device-memory lines in walks
     - The walk step decision in S3 (``au_walk_decide``) treats every line as
       host memory: a dirty line leaves as DirtyEvict and every handled line
       is invalidated. The device-memory write-back through the cache-path
       master, and a clean that keeps a device-memory line in E, wait for the
       device-memory home and the memory ports. Until they exist no
       device-memory line can be cached.
   * - Device-bias flows of the home
     - The home issues ``OpHostRead`` and ``OpHostWrite`` and takes their S3
       outcome and line, but the tag pipeline has no ``SrcHost`` branch yet,
       so the home's host operation port is left unconnected in the top
       level. Until it is, an M2S request to a device-bias granule waits in
       its tracker. No granule can reach device bias yet, because a flip to
       device bias never ends (see the bias table above).
   * - Cache-path clients and the accelerator-side bias lookup
     - The MSHR file (device-bias fills), the eviction buffer
       (``EvictDevice`` write-backs) and device-memory-direct accesses are
       not connected to the cache-path master yet, so it stays idle. The
       tag pipeline reads no bias bit yet, so an accelerator access inside
       the window is treated as host bias. Both wait for the pipeline side
       of the bias table.
   * - Coverage, formal and layout
     - Not run. These targets join when every unit runs at the top level.
   * - Synthesis of the whole block
     - ``make synth`` did not finish for either build on a shared machine
       (see Synthesis and timing). A flat run of the small build was killed
       for lack of memory in ABC. A hierarchical run
       (``make synth-small SYNTH_HIERARCHICAL=1``) was still mapping its
       modules when this list was written. The units were synthesized one
       by one at the full large size instead.
   * - Parameter grid
     - Two grid points run in ``make test`` and seven in ``make grid``,
       which is outside CI. The grid test list holds seven tests. The
       directed tests of upgrades, streaming and direct accesses, GO-Err,
       poison and credit starvation run on the two shipped builds only.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Test
     - Builds
     - Reason
   * - ``dm_host_bias_partial_write``
     - large, small
     - The accelerator's partial write to a host-bias device-memory line is
       answered, but the host's M2S read of the line that follows gets no
       S2M response before the cycle limit. The cause is not analysed yet.
       The host-bias read path itself passes in ``dm_host_traffic``.
   * - Device-memory tests that flip to device bias
     - large, small
     - The flip engine does not send its recalls yet, so a software flip to
       device bias is taken and never reported. ``dm_flip_writes_in_flight``
       waits for it until its cycle limit. This also stops
       ``dm_random_mixed``, ``dm_flip_cancel``, ``dm_flip_cancel_trackers``,
       ``dm_writeback_host_read``, ``dm_flip_d2h_starved``,
       ``dm_mem_error``, ``dm_core_reset_flip`` and ``dm_flip_rwd_starved``,
       which either wait for the watchdog or run to the cycle limit of
       400,000 cycles.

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
       MSHR unit test. The CleanEvict answered with GO-WritePullDrop has no
       top-level test yet. The other snoop counterexamples run as top-level
       tests (see the verification guide). The device-memory counterexamples
       (design review cases 2, 12, 13 and 14) have top-level tests, which are
       known failures for the reasons under Failing tests.
   * - Error injection at the top level
     - Data and tag errors are made at the top level only through the
       testbench backdoor into the RAM models, and only in one set that
       holds a single valid line, because the backdoor flips the same bits
       in every way of the set. Errors in a set full of valid lines, and
       errors that race a fill into the same row, are not made at the top
       level.
   * - Core reset during an APB access
     - The outcome has two legal forms (answered before the reset and lost
       with the registers, or performed once after the sequencer), and
       which one occurs depends on the phase of the crossing. The tests
       accept either and check the one seen. ``core_reset_apb`` met both
       forms on seed 1 of both builds but does not require both. The
       unit test sweeps the reset time and requires both.
   * - Accesses after a reset on H2D and M2S
     - The reset tests check these channels only through their credits: no
       credit is returned while the reset sequencer runs, and H2D credits
       come afterwards. An M2S request cannot be answered until the
       device-memory home is built, so none is sent.
   * - Credit starvation
     - ``starve_credit`` and the ``starve_<channel>`` tests starve the D2H
       request, response and data channels and the H2D response and data
       channels, one at a time. No test starves the H2D request channel, and
       the S2M channels wait for the device-memory home.
   * - Random tests and the second caching agent
     - ``random_one_port`` and ``random_all_ports`` still run with the second
       agent off, and their snoop variants ``random_snoop_one_port`` and
       ``random_snoop_all_ports`` run with it on. The random traffic inside
       ``core_reset`` also runs without it (``core_reset_snoop`` has it on).
   * - Second caching agent switched on by plusarg in the older tests
     - With ``+peer=1`` added to the tests written before the snoop engine,
       the directed tests fail their message-count checks, which assume no
       second agent, and some random runs failed the final memory-image
       check on a line the second agent wrote while the cache was being
       drained. Both were seen while the snoop engine was written and are
       thought to be testbench effects, but neither was analysed, so a data
       error is not ruled out. The ``random_snoop_*`` tests, which the
       lists run, do not show it.
   * - Snoop latency conflicts
     - ``perf_snoop_latency`` counts a snoop as free of conflict from what
       the ports show on its own line. The interface specification does not
       define a conflict, and the question is open in the verification
       questions. Every snoop of the measurement window was free of conflict
       in the runs so far, so the limit of the definition was not exercised.
   * - Snoops on grid points
     - The snoop tests are not in the grid test list, because they have not
       been run on a grid point.
   * - Walk range compare in S3
     - A set step compares the line of every way with both ends of the range
       in S3, after the tag read. This path has not been through synthesis
       and may have to move to S2, beside the tag compare.
   * - Walk steps against a busy set
     - A set step waits while any way of its set is reserved by an MSHR.
       Under heavy miss traffic to one set the step can be retried many
       times. Progress relies on the misses of that set ending, and no test
       measures the longest wait.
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
     - ``make test`` compiles 27 Verilator builds (22 unit bench
       configurations and 5 top-level builds) and takes about 2,200 CPU
       seconds, nearly all of it compiling. That is at least 5 minutes on 8
       idle cores and 18 minutes on 2 cores, so the aim of ten minutes for
       lint, test and elab is not met on a 2-core machine. With the mutants
       ``make ci`` takes about 3,400 CPU seconds. Those times were
       measured on a shared machine under a load average of 25 to 37. A
       later run of ``.ci/run`` on the merged design, from a fresh clone on
       8 cores under a load average of about 8, took 21 minutes for lint,
       test, elab and the 30 mutants.
   * - Timing of the arbiter's pick
     - ``au_req_arb`` from a source's address (``port_op_i``,
       ``snoop_op_i``) to ``issue_o``: best slack -101 ps, 20 endpoints,
       against the 888 ps that the constraint file leaves for a path through
       the unit (``make synth-large UNIT=au_req_arb``), measured with the
       fill compare one cycle late. That variant made ``core_reset_snoop``
       fail on the small build (seed 1, one line of the memory image wrong
       after the drain) and was taken out, so the fill compare again starts
       at ``fill_pending_addr_i`` and the version kept has not been
       synthesized. Why the late fill compare loses a line is not analysed.
       The stage compares start at the arbiter's own flops. What remains is the
       same-set compare of the candidate's address, the pick and the
       selection of the issued operation. Not yet timed in the block, where
       the address comes from the port's registers and ``issue_o`` ends at
       the S1 registers.
