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
   * - Formal proof of the reorder buffer
     - ``make formal`` proves the reorder buffer's order tracker, to a
       bounded depth, rather than the whole buffer (see Formal proofs).
   * - Synthesis of the whole block
     - The whole block is now synthesized by unit and timed as one netlist
       (see Synthesis and timing). The large block (``make synth-large``)
       has no whole-block figure yet: every piece but the MSHR file was
       synthesized, and the MSHR file was still in ABC after about 70
       minutes when the run was stopped on a machine at a load of about
       40. Running ``make synth-large`` again keeps the finished netlists.
       The small block (``make synth-small``) was synthesized and timed
       whole: 710,367 cells (650 macros), 207,176 µm².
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
   * - ``snoop_evict_busy``
     - small, large
     - The test did not reach the case it is meant to measure. Its probe
       timed each snoop to its D2H response only, and its first group of
       four DirtyEvicts used only four of the 16 D2H data credits, so the
       starved channel still had credits. With the probe changed to time
       each snoop to the later of its response and its data, the four
       SnpInv were answered with their data within 11 cycles on the small
       build (seed 1). The first group now holds as many DirtyEvicts as
       there are D2H data credits, the test requires their data to use up
       every credit before the snoops, and it requires at least one snoop
       to finish after the window. On the small build (seed 1) only 13
       data messages left in the 2,000 cycles the test allows for them, so
       it fails that check, and the snoops were again answered within 12
       cycles. The mark stays, and the wait bound in the interface
       specification (Snoops) is not shown by any test yet.
   * - ``starve_d2h_req``, ``starve_h2d_rsp``, ``starve_h2d_data``
     - grid points with 8 or 16 MSHRs
     - The test queues 16 read misses and 16 full-line write misses while
       the channel is starved, and then requires 16 read hits to complete
       (and, for the H2D channels, 32 requests or 16 write misses). With 8
       or 16 MSHRs the misses fill the MSHRs and the 16 replay slots, the
       arbiter then stops taking port requests, and the hits wait until the
       window ends. The architecture stops the ports on a full replay queue,
       but the interface specification says only that a starved channel
       stops the flows that need it, so which of the two is right is an
       open question to the specification. The tests are sized for the
       shipped builds, where they pass.
   * - ``pipe_fill_first_cycle``
     - large (not run on the corrected test)
     - The test's own check failed: it required more fills of the set than
       bursts per port (400), and a run makes 53 to 64, because a port gets
       a new burst only while fewer than four wait. The check now requires
       at least one RdShared, RdOwn or RdOwnNoData for every line the ports
       touched, since the set starts empty and every write-back allocation
       needs one of them. The corrected test passes on the small build
       (seed 1), whose mark is removed. It has not run on the large build,
       whose mark stays.

The tests below are corrected or new and have not run on every build they
are listed for. Each stays marked as a known failure in the list of every
build on which it has not passed.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Test
     - Builds
     - Reason
   * - ``cov_err_saturate``
     - large (not run on the corrected test)
     - A fault of the test: it asked the register header for
       ``ERR_CLASS_GO_ERROR``, which the header lookup did not know, so
       it read and cleared the counter of the wrong register (PSLVERR). The
       test now asks for ``CLASS_GO_ERROR``, which the lookup takes from
       the header's ``AU_ERR_CLASS_GO_ERROR`` with the other error
       classes. The corrected test passes on the small build (seed 1,
       170,063 cycles), whose mark is removed, and reaches
       ``err_counter_saturated_c``. It has not run on the large build,
       whose mark stays.
   * - ``cov_snoop_clean_no_data_held``
     - small, large (large not run)
     - New test for the three CleanEvictNoData snoop points and
       ``d2h_req_no_credit_c``. It uses up the D2H request credits with 40
       misses of other sets while the channel is starved, evicts a clean
       line and sends SnpData, SnpInv and SnpCur while its CleanEvictNoData
       waits for a credit, and requires RspIHitSE, RspIHitSE and RspVHitV.
       On the small build (seed 1) it fails its own check that no request
       reached the host counter while the channel was starved, in all
       three rounds. Whether that counter counts requests as they are sent
       rather than as the host takes them, and which responses the snoops
       got, has not been examined yet.
   * - ``cov_m2s_credits_out``
     - large (not run)
     - New test for ``m2s_req_no_credit_c``: 64 host reads behind a starved
       S2M DRS channel, then 8 host writes. It passes on the small build
       (seed 1), where the host's M2S request credits reached zero and every
       read and write was answered once, so the small build's mark is
       removed. It has not run on the large build.
   * - ``corner_flip_host_read``
     - large (not run)
     - A software flip to host bias of a granule with 16 dirty device-bias
       lines, while the cache-path memory answers writes after 300 to 400
       cycles, stopped on the design assertion ``wb_has_slot`` of the walker
       (``au_walk``), and also failed with B latencies of 20 to 120 and 60
       to 160 cycles. On the changed walker it passes on the small build
       (seed 1) with B latencies from 300, 20, 60, 4 and 30 cycles (plusarg
       ``+corner_b_latency``), so the small build's mark is removed. In
       every one of these runs the flip was reported with none of the 16
       write-backs still waiting for its B, so the host read that races a
       trailing write-back was not exercised. The large build has not run
       it, and its mark stays.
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
       the final version passes there too. A later run of the five
       ``starve_`` tests of the grid list on both points was stopped while
       the first point was still compiling, on a shared machine at a load
       of about 48, so it gave no result. The other points of
       ``make grid`` were not run.

Targets not measured
--------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - State
   * - ``make formal`` in a few minutes on eight cores
     - Timed only on a shared eight-core machine with a load average of 35
       to 48 from other work, where ``make -j8 formal`` took 484 s and
       ``apb_crossing`` was stopped at its limit of 480 s, although it
       passes in 100 s when run alone (see Formal proofs).
   * - 450 MHz on ASAP7
     - Not measured on the large block, whose split run
       (``make synth-large``) did not finish (see Synthesis of the whole
       block). The small block (``make synth-small``) misses it before
       placement: worst slack -469.9 ps, 7,741 of 120,524 endpoints
       failing, all between registers of different units. The paths start
       at the MSHR file's memory queue head (to the eviction buffer, the
       home and the memory port, -469.9 ps), at the MSHR file's T-stage
       entry index (to the port's reorder buffer, -136.7 ps) and at the
       walker's range register (to the port, arbiter and MSHR file,
       -134.6 ps). They are listed in Synthesis and timing. The MSHR file
       has since registered its memory read, which cuts the first group at
       its start, and the block has not been timed again.

Layout
------

The layout requirement (every net routed, no router DRC violation, no
negative setup or hold slack at the slow and fast corners) is judged on the
units that ``make pnr`` lays out one by one, because the whole layout
configuration cannot be laid out here. See Layout in the synthesis
document for the figures.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State
   * - Whole layout configuration
     - Not laid out. It synthesizes to 355,933 cells with the area script
       (``make pnr-synth ABC_AREA=1``), about six times what routes here in
       two hours. The run with the speed script was stopped in ABC after
       35 minutes.
   * - ``au_axi_port``, ``au_data_array``, ``au_evict``
     - Not laid out. At the layout sizes they synthesize to 83,558, 58,351
       and 43,970 cells (``make pnr-au_<unit>``, stopped after synthesis).
       Their widths follow the 512-bit line, which no parameter reduces.
   * - ``au_host_agent``, ``au_mshr``, ``au_req_arb``
     - Not finished. When this was written the host agent and the arbiter
       were in detailed routing and the MSHR file in global routing
       (``make pnr``), so no unit has a figure for routed nets, router DRC
       or slack at either corner yet. The MSHR file needed a second attempt
       with no hold margin (``HOLD_SLACK_MARGIN=0``), because the first
       stopped at the flow's limit on hold buffers with -33.9 ps of hold
       slack at the fast corner.

(coverage rows)

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State
   * - Coverage target (90% of lines and branches, every cover point of
       the test plan hit)
     - ``make coverage`` has not been run in full. The best merged figure,
       from the small build's 71 tests, the common, data, evict and
       maint unit benches and some configurations of the mshr, snoop and
       tag benches, is 99.8% of lines and 98.6% of branches, with 95 of
       the 107 cover points hit (98 with two of the ``cov_`` tests). The
       large build, the two grid points of ``make test`` and the other
       unit benches were not merged. Until every cover point is hit,
       ``make coverage`` fails.
   * - Cover points not hit
     - With ``cov_snoop_clean_evict`` and ``cov_s2m_starve`` run on the
       small build (both pass), 98 of the 107 points were hit. Not hit:
       ``snp_<type>_clean_evict_no_data_c`` (three points; the test's
       snoops reach the block after a CleanEvictNoData entry is freed on
       its send and are answered RspIHitI), ``s2m_ndr_no_credit_c`` and
       ``s2m_drs_no_credit_c`` (starving the S2M channels in
       ``cov_s2m_starve`` did not bring the block's credits to zero),
       ``m2s_req_no_credit_c``, ``d2h_req_no_credit_c``,
       ``h2d_data_no_credit_c`` (no test; the host would run out of H2D
       data credits only if the fill path held the block's data buffer
       back for 16 messages) and ``err_counter_saturated_c``
       (``cov_err_saturate`` failed, see above). A partial merge of eleven
       tests of the small build (``dv/coverage/run.sh small --`` on
       ``corner_starve_s2m_ndr``, ``corner_starve_s2m_drs``,
       ``corner_hold_m2s_req``, ``corner_hold_m2s_rwd``,
       ``corner_snoop_credits_full``, the corrected ``cov_err_saturate``
       and five others) hits ``s2m_ndr_no_credit_c``,
       ``s2m_drs_no_credit_c`` and ``err_counter_saturated_c``. The three
       CleanEvictNoData points, ``d2h_req_no_credit_c``,
       ``m2s_req_no_credit_c`` and ``h2d_data_no_credit_c`` stay unhit
       there. ``cov_m2s_credits_out``, written for the host's M2S request
       credits, passes on the small build and hits ``m2s_req_no_credit_c``
       (merged alone). ``cov_snoop_clean_no_data_held``, written for the
       CleanEvictNoData points and the D2H request channel, fails its own
       check and leaves no data (see Failing tests), so those four points
       stay unhit. ``h2d_data_no_credit_c`` has no test and has not been
       judged unreachable, so it is not excluded. That leaves five of the
       107 points unhit.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Weakness
     - Reason
   * - M2S rate of the large build
     - ``perf_m2s_rate`` has not run on the shipped large build, so it has
       no M2S figure. From the cycle count in Throughput of the
       device-memory home document, its 32 home trackers bound host reads
       and writes of device memory at about 0.74 lines per cycle against
       the link's one line per cycle. More trackers need a wider tracker
       number (``TrackerIdWidth``), because the home bit of the snoop slot
       is its top bit and a home tracker number must stay below it. Past
       the trackers, the host-path master's 32 read slots and the 32 write
       table slots bound the rate at about 0.9 lines per cycle.
   * - MSHR GO that does not fit its request
     - A GO whose kind or state does not fit the request (a host protocol
       error that the MSHR file reports as ``ErrProtocol``), arriving in the
       cycle that the request's data is taken, queues the entry to run
       twice. The entry is then freed
       twice and its id enters the free list twice, so a later allocation
       can take a live entry. The ``mshr_go_mismatch`` proof finds it
       within 10 cycles and is a known failure of ``make formal``.
   * - Bounded formal proofs
     - ``axi_order``, ``mshr_line``, ``mshr_go_mismatch`` and ``evict_line``
       are bounded model checks (see Formal proofs for their depths).
       Induction did not close on the order tracker, whose tail table is
       indexed by the full 8-bit AXI ID, and was not attempted on the MSHR
       file and the eviction buffer.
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
       (design review cases 2, 12, 13 and 14) have top-level tests, which
       pass.
   * - MemInv without a snoop to device memory
     - The testbench's CPU model sends MemInv with SnpInv only, so the three
       lines of ``au_dm_home`` that answer a MemInv without a snoop to a
       device-bias granule are reached by no top-level test.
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
   * - Walk range compare
     - A set step compares the line of every way with both ends of the range
       in S2, beside the tag compare, and S3 reads the registered result.
       The tag pipeline of the whole small block (``make synth-small``) met
       450 MHz with 186.5 ps to spare with the compare in S3, and the unit
       run of the large build (``make synth-large UNIT=au_tag_pipe``) failed
       by -387 ps on paths from the range input before the compare moved.
       The moved compare has not been synthesized.
   * - Window test in S1
     - The tag pipeline tests the operation's line against the device-memory
       window in S1 and reads the bias only for lines inside it. In the unit
       run of the large build the path from the S1 operation register
       through the window test to ``bias_read_o`` has -234 ps against the
       output budget of the constraint file, which assumes 30% of the cycle
       outside the unit. In the whole small block no tag pipeline path
       fails. It was not pipelined, and the large block has not been timed.
   * - Device-bias misses behind a waiting memory read
     - The MSHR file sends the memory reads of device-bias misses in
       allocation order. A read that the memory port holds back behind an
       outstanding write of its line also holds back the reads and grants of
       later device-bias misses until that write's B arrives. The wait is
       bounded by that write's latency (see the interface specification,
       Memory masters). ``dm_read_behind_write`` measures it with a fixed
       memory latency of 300 cycles: on the small build the eight later
       reads left 309 cycles after they were queued, 9 cycles after the
       write's B.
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
       the top-level maintenance tests. The walker bench leaves the hold of
       a busy set unconnected, so the hold runs only at the top level
       (``walk_busy_set``).
   * - Snoop retries
     - A snoop that must run again (busy snoop slot, busy snoop stage of the
       eviction buffer, victim data not yet read) is picked again as soon as
       its set is free, with no back-off. While the eviction buffer's snoop
       stage waits for its data port, which waits for a D2H data credit, such
       a snoop takes one pipeline slot every five cycles. No test has
       shown this case yet (see ``snoop_evict_busy`` under Failing
       tests).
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
     - ``au_req_arb`` from ``snoop_op_i`` and ``walk_op_i`` to ``issue_o``:
       worst slack -86 ps, 18 of 92 port endpoints failing, against the
       budget that the constraint file leaves for a path through the unit
       (``make synth-large UNIT=au_req_arb``). Paths between registers meet
       the clock with 827 ps to spare. The fill compare no longer fails:
       the MSHR file registers its fill tag write and the arbiter compares
       with its own copy, loaded from the same next value. What is left is
       the compare of a candidate arriving at the port, the pick and the
       select. The path is left as a known miss.
   * - Late fill compare not reproduced
     - With the arbiter's fill copy one cycle late, ``core_reset_snoop`` lost
       a line on the small build (seed 1) of an earlier tree. The same late
       copy on the current tree passes the whole small list, seed 1 of
       ``core_reset_snoop`` included, and seeds 2 to 5 of that test. A rebuild of the earlier
       tree to trace the loss did not finish, so the operation that
       slipped past the interlock and the path that needs the fill in its
       first cycle are not identified. ``pipe_fill_first_cycle`` was written
       to provoke the case, but its image and reads stay correct with the
       late copy (see Failing tests).
   * - Tag pipeline timing after the walk range move
     - The walk range compare moved from S3 to S2 after the only synthesis
       run of ``au_tag_pipe`` (worst slack -387 ps on the S3 requests from
       ``walk_range_i``, ``make synth-large UNIT=au_tag_pipe``), and the
       moved version has not been synthesized.
