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
   * - ``dm_starve_s2m_ndr_trackers``
     - small, large
     - With S2M NDR starved, host writes that wait for NDR credits take
       every home tracker, and no host read is answered until the credits
       return. On the small build (seed 1) the block took 58 of 64 writes
       and sent its 16 NDR, then took 16 of the 32 reads that followed into
       its M2S request buffer and answered none of them in 3,000 cycles.
       The large build gave the same counts. The device-memory home document (Issue
       stages and responses) says that a starved S2M channel stops only the
       requests that need it. Every access completed after the release.
   * - ``dm_starve_s2m_drs_trackers``
     - small, large
     - The same with S2M DRS starved. Host reads that wait for DRS credits
       take every home tracker, and no host write is answered until the
       credits return (small build, seed 1: 66 of 72 reads taken, then 8 of
       16 writes taken and none answered in 3,000 cycles).

Targets missed or not measured
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Target
     - State
   * - 450 MHz on ASAP7, whole block
     - The small block (``make synth-small``, split by unit and timed as
       one netlist) misses it before placement. The first run had -469.9 ps
       with 7,741 of 120,524 endpoints failing, the worst group from the
       MSHR file's memory queue head through the memory port's accept
       logic into the eviction buffer. The second run, after the walker
       range compare got its own register stage and the MSHR file its RAM
       copies and registered fill tag write, has -132.0 ps with 168 of
       124,470 endpoints failing (742,759 cells, 650 macros, 210,727 µm²).
       Every failing endpoint is in the MSHR file, and the worst path runs
       from the tag pipeline's S3 MSHR lookup register through the S3
       decision and the eviction buffer's ready into the MSHR file's
       allocation, its send queue and the bypass of its send-information
       RAM copy for a read in the allocation cycle. Cutting it needs the
       send of a newly allocated entry one cycle later. The MSHR file's
       memory read register, added after the second run, has not been
       timed. The large block (``make synth-large``) has no figure: every
       piece but the MSHR file was synthesized, and the MSHR file was still
       in ABC after about 70 minutes on a machine at a load of about 40;
       its speed script did not finish on the unit alone in 113 minutes
       either. Two attempts at each were made.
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
     - The CI run hit 103 of the 107 points. The four it missed (the three
       snoops against an unsent CleanEvictNoData and
       ``d2h_req_no_credit_c``) are hit on both builds by the corrected
       ``cov_snoop_clean_no_data_held``, as its own coverage data shows,
       and are no longer listed as known misses. A whole ``make coverage``
       has not been run since, so the figure of every point hit is not
       measured.
   * - M2S rate of the large build
     - ``perf_m2s_rate`` (``make measure``) reaches 0.459 and 0.447 lines
       per cycle for reads and 0.602 and 0.593 for writes of host-bias and
       device-bias lines, against the link's one line per cycle. The
       testbench memory slave's 16 open reads and 70% ready set these
       figures. With the slave opened (``make measure`` with
       ``PLUSARGS="+mem_host_ready_pct=100 +mem_host_max_reads=64"``) the
       same test reaches 0.999 and 0.999 for
       reads and 0.999 and 0.998 for writes, set by the link's one M2S
       message per cycle. The 64 home trackers are sized for the testbench
       memory's mean latency of 32 cycles and would bound the rate below one
       line per cycle past a mean latency of about 40 cycles (see Throughput
       in the device-memory home document). The large build's home, with
       twice the trackers, and its memory port, with twice the write table
       slots for the same-line compare, have not been synthesized or timed
       at these sizes.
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
   * - Fill of a failed MSHR in the GO's cycle
     - Data that leaves the MSHR file's data FIFO in the cycle a GO that
       does not fit its request arrives, or that the fill path already
       shows, is still written to the way and counted as data that came
       before the GO. Later data of the failed entry is dropped.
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
     - A snoop that meets a busy snoop slot in its bank or a tag error runs
       again as soon as its set is free. Both waits are short and need no
       channel, but the snoop holds its set for each pass. A snoop that an
       eviction entry sends back (victim data not yet read) waits a fixed
       eight cycles instead of a wake-up on the arrival of its data. Every
       answer of the eviction buffer's snoop stage wakes all snoops that
       wait for the stage, and all but one of them pass through the pipeline
       once more and wait again.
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
   * - Flip report and trailing write-backs
     - The interface specification (Bias flips) has the report of a flip to
       host bias wait for the B of every write-back, so a host read after
       the report cannot meet a write-back in the memory ports' write
       table at the top level. Only the memory port bench checks that the
       table holds a read of a line until the B of its write.
   * - Walk probe
     - ``walk_busy_set`` reads the walker's step signals through a
       hierarchical probe that only observes. The walker's own bench does
       not exercise the hold of a busy set.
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
