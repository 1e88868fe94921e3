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
   * - ``go_mismatch_data``
     - small, large
     - Read misses answered with a GO whose state does not fit, with the
       data sent from three cycles before to two cycles after the GO. It
       fails the host agent's assertion ``mshr_data_stable`` (small build,
       seed 1): the agent offers the data to the MSHR file, the file cannot
       take it in that cycle, the failing GO clears the entry's data
       expectation, and the agent withdraws the offer. A change of the
       MSHR file that keeps such data expected until taken and then drops
       it made the test pass on both builds, and was taken back together
       with the MSHR send stage, because with both the large build hangs
       in ``dm_random_mixed`` seed 7 (see the 450 MHz row).

Targets missed or not measured
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Target
     - State
   * - 450 MHz on ASAP7, whole block
     - The small block (``make synth-small``, split by unit and timed as
       one netlist) misses it before placement with the shipped MSHR file:
       the second run had -132.0 ps with 168 of 124,470 endpoints failing,
       every one in the MSHR file, from the tag pipeline's S3 MSHR lookup
       register through the S3 decision and the eviction buffer's ready
       into the MSHR file's allocation, its send queue and the bypass of
       its send-information RAM copy for a read in the allocation cycle.
       The first run had -469.9 ps. A third run, with a new MSHR entry
       queued for its request one cycle after its allocation and the
       bypass removed, met the clock with +214.7 ps and none of 124,215
       endpoints failing (741,672 cells, 210,551 µm²). That change, the
       later send of a new entry's request straight from the allocation
       register, and the failed-entry changes were then taken back: with
       them the large build hangs in ``dm_random_mixed`` seed 7, where a
       flip to device bias during traffic never ends after its last recall
       is answered (20,000 cycles without a response, 29 bursts
       outstanding). With the MSHR file of main and every other change of
       the same merge, the test passes. The hang itself is described under
       Weaknesses (Flip to device bias against caching M2S reads). The
       large block (``make synth-large``) has no slack figure: in its third
       run every unit was synthesized (the MSHR file, with its sub-modules
       kept apart, in 55 minutes), and the timing of the joined netlist had
       not finished when this list was written. That run was of the MSHR
       file with the send stage.
   * - 450 MHz, unit budgets
     - In unit runs of the large build (``make synth-large UNIT=<module>``),
       which judge port paths against the budget the constraint file
       leaves, the arbiter fails by -86 ps from ``snoop_op_i`` and
       ``walk_op_i`` to ``issue_o`` (the fill compare, -341 ps before, no
       longer fails), and the tag pipeline's S1 window test to
       ``bias_read_o`` fails by -234 ps. The tag pipeline with the walk
       range compare moved to S2 has not been synthesized.
   * - Layout (``make pnr``)
     - The whole layout configuration synthesizes to 337,008 cells, and its
       port, data array and eviction buffer alone are past what routes
       here, so the other large units are laid out one by one. The
       arbiter meets the requirement (``make pnr-au_req_arb``: 7,016 of
       7,016 nets routed, no DRC violation, setup +32.7 ps and hold
       +38.5 ps at the slow corner, +505.3 ps and +34.0 ps at the fast
       corner). The tag pipeline meets it as well
       (``make pnr-au_tag_pipe HOLD_BUFFER_PERCENT=40``: 18,130 of 18,130
       nets routed, no DRC violation, setup +73.4 ps and hold +27.5 ps at
       the slow corner, +517.4 ps and +8.5 ps at the fast corner), before
       its S3 decision took the CleanEvictNoData of a scrubbed clean line,
       which has not been laid out. The
       host agent and the MSHR file (before the send of a new entry moved
       one cycle later) passed clock tree synthesis and global routing with
       no setup or hold violation, the MSHR file and the tag pipeline only
       with the hold buffer limit raised to 40%. Neither finished detailed
       routing, so neither has a routed figure. The host agent's run
       resumed from an earlier global routing with its pins two tracks
       apart, and was stopped in its second pass with 4,580 violations at
       9.7 GB. The MSHR file's was held at its start while two others ran,
       and stopped there. Each needs several hours of detailed routing with
       its memory to itself.
   * - Gate-level simulation (``make gate-sim``)
     - ``directed_read_write`` and ``core_reset`` pass on the netlist of
       the layout configuration, and ``make gate-reset`` passes on it. That
       netlist was synthesized before the tag pipeline's scrub eviction, the
       home's tracker classes and the snoop stage wait were merged, and has
       not been made again since.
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
       at these sizes. A stream of one class reaches every tracker
       only while the host returns S2M credits fast enough for it to go past
       its share (see Tracker classes in the device-memory home document).
   * - CI time
     - ``.ci/run`` on a fresh clone with an empty ``HOME`` took 1,036 s on
       eight cores, inside the half hour for the whole run. Lint, test and
       elab were not timed apart from coverage, formal and the mutants, so
       the ten minutes for them is not shown. An earlier run took 1,389 s
       for the large top-level build alone, most of it in Verilator's
       single-threaded translation of the coverage build.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Weakness
     - Reason
   * - Soak runs
     - ``make soak-small`` has run all 300 runs of the small build, and
       every one passed. ``make soak-large`` was stopped after 87 of its 300
       runs (seeds 1 to 14 of every test and seed 15 of three), which all
       passed. The other 213 runs of the large build have not run (see Soak
       runs in the verification guide). Earlier soak runs found four faults,
       all fixed. These runs were made on the design before the MSHR
       file's send stage, the home's tracker classes, the snoop wait for the
       eviction buffer's snoop stage and the CleanEvictNoData of a scrubbed
       clean line were merged, and have not been repeated since.
   * - Parameter grid
     - ``make grid`` passed every test on all seven points, after a fault
       of ``starve_h2d_rsp`` was fixed in the test. Three points ran the
       test before that fix. The five points outside CI ran on the design
       before the changes named under Soak runs, and only the two CI points
       have run since. Only seed 1 of each test
       runs on a point. The directed tests of upgrades, streaming, direct
       accesses, GO-Err, poison, the device-memory tests and the corner
       tests run on the shipped builds only.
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
       before the GO. Later data of the failed entry is dropped. A change
       that drops such data was built and taken back with the send stage
       (see ``go_mismatch_data`` and the 450 MHz row).
   * - Flip to device bias against caching M2S reads
     - In the hang of ``dm_random_mixed`` seed 7 with the taken-back MSHR
       change (large build), three M2S MemRd with SnpData or SnpInv to
       lines of granule 2 arrived while its flip to device bias was sending
       recalls (cycles 6,829, 6,897 and 7,290). The interface specification
       (Bias flips) says such a read cancels the flip, but recalls went on
       to the last line of the granule, and none of the three reads was
       answered. The testbench host keeps a D2H request to a line behind its
       own unfinished M2S request to that line, so it held the recalls of
       those three lines, and the flip waited for them for good. Why the
       reads did not cancel the flip is not known, and nothing shows that
       the shipped design cannot reach the same state with other timing.
       This is a possible hang until it is explained.
   * - Flip of a granule that already has the bias asked for
     - The flip runs its whole sequence. A repeated flip to device bias
       sends a recall for every line of the granule again, which costs host
       bandwidth but changes no data.
   * - Scrub of a clean line without an eviction entry
     - A clean host-memory line with an uncorrectable word leaves with a
       CleanEvictNoData (interface specification, Errors). When no eviction
       entry is free, the scrub is dropped and the line keeps the word until
       a later read finds it again. Only the tag pipeline's bench reaches
       this case, and no top-level test does.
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
   * - Busy-set hold
     - The walker's own bench does not exercise the hold of a busy set.
       ``walk_busy_set`` reaches it at the top level and checks the longest
       step wait and the busy-set retries in ``WALK_STATS``, but no longer
       counts the steps of the walk, which only the unit bench does.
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
   * - Home memory requests behind a starved S2M channel
     - The home has one request port to the host-path master for reads and
       writes, and a request shown there must stay until it is taken. The
       home stops issuing memory reads once a read answer waits for the DRS
       queue, and memory writes once a write answer waits for the NDR queue,
       but a request issued just before can reach the port when the memory
       takes no more of its kind (its read slots, write table slots or the
       memory's own read or write limit are held by requests whose answers
       wait for S2M). It then holds up requests of the other kind until
       credits return. The unit bench's memory takes every request, and the
       top-level starvation tests did not reach the case. Separate read and
       write ports on the host-path master would remove it.
   * - MemInv while NDR is starved
     - MemInv is in the read class of the home trackers and is answered on
       NDR, so each MemInv taken while NDR is starved holds a read-class
       tracker until credits return. Reads stop once MemInv requests hold the
       whole read share. No test sends MemInv during an NDR starvation.
   * - Yosys crash in ``make elab``
     - One run crashed in Yosys on the large build (a segmentation fault in
       ``opt_clean``) and passed when repeated. The recipe lifts the stack
       limit. That this was the cause is not confirmed.
