Known issues
============

This list holds every feature not yet built, every failing test, every
missed or unmeasured target and every weakness found and left open, each
with its reason. A release has none of the first kind and no known data
corruption or hang.

Features not built
------------------

Every unit and feature of the requirements is built and runs at the top
level on both builds. The later work the requirements name (back-invalidate,
way partitioning, a stride prefetcher, near-memory atomics, patrol scrub) is
not part of this block.

Failing tests
-------------

Each test below is marked as a known failure in the lists named, so it runs
in ``make test`` and is counted apart.

.. list-table::
   :header-rows: 1
   :widths: 28 16 56

   * - Test
     - Lists
     - Reason
   * - ``snoop_evict_busy``
     - small, large
     - The test does not reach the wait it is meant to measure. With D2H
       data starved, 16 DirtyEvicts pulled and SnpInv sent to four more
       DirtyEvicts whose GOs are far off, only 13 data messages left in
       the 2,000 cycles the test allows, and the snoops were answered with
       their data within 12 cycles (small build, seed 1). The wait bound of
       a snoop behind the eviction buffer's snoop stage (interface
       specification, Snoops) is therefore shown by no test.
   * - ``cov_snoop_clean_no_data_held``
     - small, large
     - A new coverage test that holds a CleanEvictNoData back with the D2H
       request credits and snoops its line. It fails its own check that no
       request reached the host's request counter while the channel was
       starved, in all three rounds (small build, seed 1). Whether the
       counter counts requests as they are sent rather than as the host
       takes them has not been examined, so it is not known whether the
       test or the design is at fault.

Targets missed or not measured
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Target
     - State
   * - 450 MHz on ASAP7, whole block
     - The small block (``make synth-small``, split by unit and timed as
       one netlist) meets it before placement in its third run, with
       +214.7 ps and none of 124,215 endpoints failing (741,672 cells, 650
       macros, 210,551 µm²), after a new MSHR entry was queued for its
       request one cycle after its allocation and the bypass of the RAM
       copies was removed. The MSHR file's memory read register is timed
       in that run (+251.2 ps). Three later MSHR changes (the request shown
       from the allocation register, the fill request withdrawn by a
       failing GO, the data owed after a failing GO) have not been timed on
       the small block. Wire delay is not included before placement. The
       first two runs had -469.9 ps and -132.0 ps (see Synthesis and
       timing). The large block (``make synth-large``) has no figure yet.
       In two earlier runs every piece but the MSHR file was synthesized,
       and the MSHR file was still in ABC after about 70 minutes on a
       machine at a load of about 40. Its speed script did not finish on
       the unit alone in 113 minutes either. In a third run, with the
       modules below the MSHR file kept apart in its job, the MSHR file
       finished in 55 minutes (266,257 cells), and so did every other
       piece. The joined block was still being timed when this was
       written.
   * - 450 MHz, unit budgets
     - In unit runs of the large build (``make synth-large UNIT=<module>``),
       which judge port paths against the budget the constraint file
       leaves, the arbiter fails by -86 ps from ``snoop_op_i`` and
       ``walk_op_i`` to ``issue_o`` (the fill compare, -341 ps before, no
       longer fails), and the tag pipeline's S1 window test to
       ``bias_read_o`` fails by -234 ps. The tag pipeline with the walk
       range compare moved to S2 has not been synthesized.
   * - Layout (``make pnr``)
     - The whole layout configuration synthesizes to 355,933 cells, and its
       port, data array and eviction buffer alone are past what routes
       here, so the other large units are laid out one by one. The
       arbiter meets the requirement (``make pnr-au_req_arb``: 7,016 of
       7,016 nets routed, no DRC violation, setup +32.7 ps and hold
       +38.5 ps at the slow corner, +505.3 ps and +34.0 ps at the fast
       corner). The host agent
       passed global routing with +131.3 ps of setup slack and no hold
       violation, and was killed by the kernel for lack of memory in
       detailed routing, as was the MSHR file at 30% of its first routing
       pass, while other runs shared the machine. The MSHR file's earlier
       attempts failed pin placement and then the flow's limit on hold
       buffers (-33.9 ps at the fast corner). The tag pipeline was not
       laid out.
   * - Cover points of the test plan
     - Four points are listed as known misses in
       ``dv/coverage/known_misses.txt`` with their reasons: the three
       snoops against a CleanEvictNoData entry (see
       ``cov_snoop_clean_no_data_held``), and the block's D2H request
       credits at zero while another channel moves, which the starvation
       tests should reach and do not (not analysed). ``make coverage``
       counts them apart and fails on any other miss. The CI run hit 103 of
       the 107 points.
   * - M2S rate of the large build
     - ``perf_m2s_rate`` (``make measure``) reaches 0.459 and 0.445 lines
       per cycle for reads and 0.595 and 0.566 for writes of host-bias and
       device-bias lines, against the link's one line per cycle. The
       testbench memory slave's 16 open reads and 70% ready set these
       figures. Past them, the 32 home trackers bound the rate at about
       0.74 lines per cycle (see Throughput in the device-memory home
       document). More trackers need a wider tracker number, because a home
       tracker number must stay below the home bit of the snoop slot. With
       64 trackers (not shipped) and the memory slave opened up, the rate
       reached 0.85, and the host-path master's 32 read and write slots
       came next.
   * - CI time
     - ``.ci/run`` on a fresh clone with an empty ``HOME`` took 1,673 s on
       eight cores, inside the half hour for the whole run. The ten minutes
       for lint, test and elab is not met: the large top-level build alone
       takes 1,389 s, most of it in Verilator's single-threaded translation
       of the coverage build (see CI run in the verification guide).

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Weakness
     - Reason
   * - Soak runs
     - ``make soak`` has run only seeds 1 to 10 of the small build and 1 to
       6 of the large build (see Soak runs in the verification guide). It
       found four faults, all fixed, and the failing runs pass after the
       fixes. The other 44 seeds per build have not run.
   * - Parameter grid
     - The two grid points of ``make test`` run in CI. The other five
       points of ``make grid`` last ran before the snoop engine and the
       later units were merged. The directed tests of upgrades, streaming,
       direct accesses, GO-Err, poison, the device-memory tests and the
       corner tests run on the shipped builds only.
   * - Late fill compare not reproduced
     - With the arbiter's copy of the pending fill tag write one cycle late,
       ``core_reset_snoop`` lost a line on the small build of an earlier
       tree. On the current tree the same late copy passes the whole small
       list and seeds 1 to 5 of that test, and ``pipe_fill_first_cycle``,
       written to provoke the case, stays correct with it. The operation
       that slipped past the interlock is not identified. The design
       compares with the registered copy from the write's first cycle.
   * - Fill of a failed MSHR held on the fill path
     - Data that leaves the MSHR file's data FIFO in the cycle a GO that
       does not fit its request arrives is dropped like the later data of
       the failed entry. A delivery that the fill path showed in an earlier
       cycle and has not taken cannot be withdrawn, because a fill request
       must not change before it is taken. It still writes the way, which
       the entry then writes invalid, and a read forwarded with it is
       answered with the data and not with SLVERR. The MSHR unit bench
       reaches this case up to twice per build. The top-level test
       ``go_mismatch_data`` sends such GOs, and a read there gets either its
       data or SLVERR, so it does not tell whether the held case occurred.
   * - Flip of a granule that already has the bias asked for
     - The flip runs its whole sequence. A repeated flip to device bias
       sends a recall for every line of the granule again, which costs host
       bandwidth but changes no data.
   * - Clean line dropped after an uncorrectable error
     - A read hit that finds an uncorrectable word in a clean line
       invalidates the line without a message to the host, so the host
       still counts the line as held until the block asks for it again. The
       interface specification does not say whether a CleanEvictNoData is
       due.
   * - Snoop retries
     - A snoop that must run again (busy snoop slot, busy snoop stage of the
       eviction buffer, victim data not yet read) is picked again as soon as
       its set is free, with no back-off. No test reaches the wait behind
       the eviction buffer's snoop stage (see ``snoop_evict_busy``).
   * - Snoop in the conflict table
     - The S1 lookups do not compare with the lines of active snoops. An
       accelerator operation to a snooped line is kept in order by the set
       interlock while the snoop is in S1 to S4, by the MSHR that refuses
       merges while a snoop waits for it, and by the snoop slot in the bank
       afterwards.
   * - Snoop latency measurement
     - ``perf_snoop_latency`` classifies conflicts by the specification's
       definition from the ports and the testbench models. An eviction
       entry queued before a snoop whose request is sent only after the
       snoop's response is not visible, and a maintenance command or flip
       marks its whole range as in conflict until its end is reported. The
       test is not in the grid list, because its warm-up is sized for the
       two builds.
   * - Credit starvation of S2M
     - The S2M tests stay within 32 writes and 32 reads, so whether writes
       that wait for NDR credits can take every home tracker and stop host
       reads is not tested.
   * - Flip report and trailing write-backs
     - ``corner_flip_host_read`` reads every written-back line right after
       the flip to host bias is reported, but in every run so far each
       write-back already had its B at the report, so a host read that
       races a trailing write-back in the memory port's write table has not
       been exercised.
   * - Walk probe
     - ``walk_busy_set`` reads the walker's step signals through a
       hierarchical probe that only observes. The walker's own bench does
       not exercise the hold of a busy set.
   * - MemInv without a snoop to device memory
     - The testbench's CPU model sends MemInv with SnpInv only, so the lines
       of the device-memory home that answer a MemInv without a snoop to a
       device-bias granule run in no top-level test.
   * - Error injection at the top level
     - Data and tag errors are made only through the testbench backdoor into
       the RAM models, which relies on the data array's row layout and on
       the tag entries being in way order. Errors in the eviction buffer's
       data RAM, the MSHR merge lists and the write buffers are not made.
   * - Formal proofs
     - ``axi_order``, ``mshr_line``, ``mshr_go_mismatch`` and
       ``evict_line`` are bounded (see Formal proofs for their depths).
       Induction did not close on the order tracker, whose tail table is
       indexed by the full 8-bit AXI ID, and was not tried on the MSHR file
       and the eviction buffer. The reorder buffer is proved through its
       order tracker only, and the bias block proof follows operations
       through a model of S1 to S3.
   * - Model sizes
     - At the size that finishes within five minutes, the pipeline model
       leaves out upgrades and the S state, and the replay admission rule
       and the snoop read's wait for queued writes never come into play.
       The protocol model has one merged operation per miss, the second
       caching agent on one of the two lines only, no poison and no GO-Err
       on device-memory lines.
   * - Unit bench stand-ins
     - The bias bench drives the walker, host agent and the MSHR, eviction
       and home checks from stand-ins, and the walker bench decides walk
       steps with a stand-in of the S3 rules.
   * - Core reset during an APB access
     - The outcome has two legal forms, and the top-level tests accept
       either. The register unit test sweeps the reset time and requires
       both.
   * - Second caching agent in the directed tests
     - With ``+peer=1`` the directed tests written before the snoop engine
       fail their message-count checks, which assume no second agent. The
       random tests run with the agent on.
   * - Device-memory write rate of the eviction buffer
     - The eviction buffer reads one line for the memory master every second
       cycle at most, and pulled D2H data takes turns with it. The rate of a
       flip's or a walk's write-backs is not measured.
   * - Yosys crash in ``make elab``
     - One run crashed in Yosys on the large build (a segmentation fault in
       ``opt_clean``) and passed when repeated. The recipe lifts the stack
       limit. That this was the cause is not confirmed.
