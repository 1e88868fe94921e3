Known issues
============

This list holds every feature not yet built, every failing test, every
missed or unmeasured target and every weakness found and left open, each
with its reason. A release has none of the first kind and no known data
corruption or hang.

Features not built
------------------

Every unit and feature of the first release is built and runs at the top
level on both builds. Of the later work the requirements name, only
back-invalidate is specified so far. Way partitioning, a stride prefetcher,
near-memory atomics and patrol scrub are not part of this block.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Feature
     - State
   * - Back-invalidate
     - Specified and not built. The interface specification (Back-invalidate)
       and the back-invalidate engine document give what is to be built. The
       block has no BISnp or BIRsp ports and no ``au_bi``, the registers
       ``BI_CTRL`` and ``BI_STATUS`` answer PSLVERR, and an M2S
       ``MemBiConflict`` is taken as a MemInv and answered with Cmp. The
       back-invalidate protocol model runs with no error (Protocol model,
       Back-invalidate model), and the testbench host's back-invalidate side
       passes its self-tests (verification guide, Back-invalidate on the host
       side), but the top-level harness ties the BISnp and BIRsp channels
       off. The changes to the other units and the planned top-level tests
       (verification guide, Planned back-invalidate tests), which cover
       design review cases 24 to 29, do not exist yet.

Failing tests
-------------

No test of the large and small lists is marked as a known failure, and none
is known to fail. The peer lists, which run the same tests with the second
caching agent on outside CI, mark three tests as known (see Second caching
agent in the directed tests under Weaknesses). The flip phase tests and
``go_mismatch_data`` pass on both builds with the fixes described under
Weaknesses. The
``flip_tracker_exhaust`` tests pass with the read bound described in Flip
phase tests in the verification guide, and ``dm_random_mixed`` seed 7 since
the testbench's device-memory model accepts a cancel by a caching read of
another granule that waits for a flip to host bias.

Targets missed or not measured
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Target
     - State
   * - Layout (``make pnr``)
     - The layout configuration keeps its line-wide arrays in macros and
       synthesizes to 265,775 cells, so ``make pnr`` lays out its units one
       by one, the data array as one bank and its own logic, and the memory
       ports as their two masters and their write table. Every unit is laid
       out with its core ports against the port clock of 100 ps latency
       (synthesis guide, Layout), so that every figure of a release comes
       from one constraint file. With it sixteen units meet the
       requirement: the eviction buffer, the MSHR file, the accelerator
       port, the write table, the host agent, the snoop engine, the data
       bank, the maintenance engine, the bias block, the walker, the
       register block, the arbiter, the tag pipeline (on a die sized for
       its pins), both memory masters and the home (at 20% utilization).
       The eviction buffer, the MSHR file, the tag pipeline and the walker
       were laid out again on the design as shipped, the MSHR file with its
       line-wide buses spread over the four edges and the eviction buffer
       on a larger die. The other units did not change with the eviction
       claims, so their layouts stand. The data array's own logic misses as well. In two runs of the design with
       combinational returns, setup failed after global routing by up to
       183.2 ps at 863 endpoints (``victim_o``, ``read_return_o``,
       ``snoop_return_o``), on the path from a bank's ``result_valid_o``
       port through the return arbiter's grant and the select buffers that
       fan out to the 512 data bits across the 390 µm die, which takes
       1,072 ps of the 889 ps (40% of a period) that a path from port to
       port gets. The design now registers these returns (one more cycle of
       read hit latency, 9 cycles measured, 12 allowed). In the third run,
       of that design, the banks' line-wide results end at the new
       registers, whose clock arrives 328 to 575 ps after the clock pin of
       the wide die at the fast corner while the port clock gives the bank
       ports 100 ps, and the hold repair after clock tree synthesis ended
       at +72.9% of the cell area with hold still failing by up to 428.0 ps
       (total -502,847 ps). In the block the banks' result registers hang on
       the same tree as the array's. Laying out the array's logic with the
       banks beside it as abstracts of the bank's own layout would time
       these paths between flops of one tree. That flow has not been built.
       Figures and settings are in the synthesis guide, Layout results.
   * - Clock of the large block (``make synth``)
     - The large block misses 450 MHz at the slow corner before placement by
       5.7 ps at six endpoints, bits of an accelerator port's reorder order
       table reached from the snoop engine's tracker table. The snoop
       engine's pick of a ready tracker drives its address to the
       arbiter's set-busy compare, whose outcome decides every port's grant
       and so the order table's update. These units did not change, and the
       same path met by 64.0 ps in an earlier run, so its slack moves with
       the mapping of the units around it. Registering the snoop engine's
       issue candidate, at one cycle more of snoop latency, would take it
       off the path. It has not been made. The paths from the S3 decision
       that missed by up to 59.9 ps before now meet, because the eviction
       buffer answers from its registers. After the two attempts at this
       clock before, that change was the third. The small block meets with
       +133.8 ps (see Results in the synthesis guide).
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
       twice the trackers, misses 450 MHz in the whole-block run by 16.4 ps
       on a path from the S3 decision (see Clock of the large block), and
       its memory port, with four times the write table slots for the
       same-line compare, meets it (``make synth``: +46.1 ps). A stream of one class reaches every tracker
       only while the host returns S2M credits fast enough for it to go past
       its share (see Tracker classes in the device-memory home document).
   * - CI time
     - ``.ci/run`` on a fresh clone with an empty ``HOME`` took 1,371 s
       with eight job slots on eight cores, beside a layout's global
       routing and a gate-level build: 442 checks passed and none failed,
       lines 100.0%, branches 99.7%, 107 of 107 test plan and 23 of 23
       design cover points. Lint, test and elab printed their last closing
       lines 1,358 s after the start, past the ten minutes for that group,
       and the whole run is within the half hour. The group shares its job
       slots with coverage, formal and the mutants, so that figure is an
       upper bound, and it was not measured with the group alone.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Weakness
     - Reason
   * - Timing after placement
     - Neither block has been placed whole, so the wire delay that placement
       adds to the figures of ``make synth`` is not known.
   * - Unit port budgets
     - Unit runs of the large build (``make synth-large UNIT=<module>``)
       miss the constraint file's port budget on three paths: the arbiter
       by -86 ps from ``snoop_op_i`` and ``walk_op_i`` to ``issue_o``, the
       tag pipeline by -234 ps from the S1 window test to ``bias_read_o``,
       and the MSHR file by -123.6 ps from ``merge_id_i`` to the run queue.
       In the whole-block run these three port paths meet (the tag
       pipeline's S1 +330.5 ps, the bias block +810.7 ps, the MSHR file's
       run queue +334.8 ps in the large build), so only a unit laid out alone
       against those budgets sees them. The arbiter and the MSHR file fail
       in the block on other paths, from ``s3_mshr_q`` (see Clock of the
       large block).
   * - Parameter grid
     - On the design before the fence after a flip to device bias, ``make
       grid`` passed all 28 tests on each of the five points outside CI. On
       the design as shipped only the two CI points have run them, in ``make
       test`` (see Parameter grid in the verification guide), because the
       layouts took the machine's time. Only seed 1 of each test runs on a
       point. The directed tests of upgrades, streaming, direct accesses,
       GO-Err, poison, the device-memory tests and the corner tests run on
       the shipped builds only.
   * - Soak of this design
     - ``make soak`` has not run on the design as shipped, because the
       layouts took the machine's time. Before the mends of the home's held
       line, the flip's walk, the window's top, the M2S opcode check and the
       APB crossing, with the data array's output registers, the small
       build's soak passed all 300 runs, and the large build's was stopped
       early after every test had passed on seeds 1 and 3 to 28 (168 runs),
       with three runs of seed 2 ended by a signal from outside the test and
       not run again (see Soak runs in the verification guide).
   * - Line lost with the late fill compare
     - Explained, and not a fault of the design. With the arbiter's copy of
       the pending fill tag write one cycle late, ``core_reset_snoop`` (small
       build, seed 1) of an earlier tree found line 0x10003b wrong in the
       final image check. The block had handled the line correctly. Its last
       accelerator write left with a SnpData answer at cycle 2630, and the
       drain's RdCurr read the same data back at cycle 4494. The second
       caching agent, still running during the drain, wrote the line in the
       cycle of the image check (4728), and the check read host memory
       before the harness had passed that write to the reference model. This
       is the race described under Second caching agent in random tests in
       the verification guide, and that tree did not yet switch the agent
       off before the check. With that step added, the same tree with the
       late copy passes seeds 1 to 5. In the failing run one operation was
       picked beside a new fill tag write of its set (a port write to line
       0x10000b at cycle 1840), and the tag pipeline performed the write in
       that cycle, so the operation read the written set. On the current
       tree with the late copy, ``core_reset_snoop`` seeds 1 to 5 and
       ``pipe_fill_first_cycle`` seeds 1 to 3 pass on the small build with
       up to 18 such picks per run, each written in its first cycle. The
       unit bench of the arbiter and tag pipeline passes on all three of its
       configurations with 248 to 331 such picks, of which 4 to 6 made the
       write wait until the operation had left S3 (see Fill tag write in its
       first cycle in the request arbiter and tag pipeline guide). The
       design keeps the exact copy.
   * - Caching reads waiting for another granule's flip
     - Fixed. Reads of device-bias granules that wait for the flip engine
       could hold every read tracker and M2S request credit while a flip to
       device bias of another granule waited for GOs that the host kept
       behind its reads of that granule. The home's waiting flip request
       now cancels such a flip, but only once an M2S message has waited 256
       cycles in the home for a tracker (interface specification, Bias
       flips). A cancelled flip frees the engine and leaves its recalls to
       drain behind a granule block, and home flips check the bias first
       (bias table and flip engine, Hazard: a flip to device bias behind
       host reads). The device-memory protocol model shows the hang with
       the preempt or the drain removed and none with the stall-gated
       preempt, with one tracker and with two. The ``flip_tracker_exhaust``
       tests pass, ``flip_tracker_exhaust_stall`` among them, in which only
       the stalled intake can cancel the flip. While messages still enter
       the home, host reads of other granules do not cancel a software flip
       (``flip_trackers_free``), and in ``dm_random_mixed`` seeds 1 to 5
       and 7 no flip is cancelled that way. The specification gives no
       number for a read that waits for a tracker behind reads that wait
       for flips to host bias, so these tests bound such a read from the
       last answer of the caching reads ahead of it, which follows the end
       of its own granule's flip. A stall with another cause, such as a
       withheld S2M channel or a slow memory, still lets a waiting read
       cancel a flip, and a hung flip is cancelled 256 cycles after the
       stall begins.
   * - Cancel window of the device-memory model
     - The model accepts a cancel by a caching read of another granule only
       when that read, waiting for a flip to host bias, was unanswered in a
       cycle between the flip's request and its report in which one M2S
       channel had kept fewer than all its credits at the host for the
       previous 256 cycles. It sees neither the flip's setup and end nor
       which message waits at a buffer head. It therefore does not catch a
       cancel by a read answered before the engine took the flip, or sent
       after the flip had ended but before the report. Nor does it catch a
       cancel on a busy channel whose credits never all came back, although
       every message moved into a tracker within 256 cycles.
   * - Flip of a granule that already has the bias asked for
     - A software flip to the bias the granule already has ends at once and
       is reported done five cycles after the engine takes it, with no
       recall, walk or write-back. Its bias check holds the home's bias
       lookups for one cycle. A flip asked for by a host access is checked
       the same way, so it adds three cycles to every flip to host bias that
       a host access starts. It finds host bias only when a software flip to
       host bias of the same granule ended after its lookup, and it then
       ends at once without a report.
   * - Host write behind the end of a flip to device bias
     - Fixed. A host MemWr of a recalled line, decided as a host-bias access
       while its flip to device bias still ran and waiting in the home for
       the host-path master, did not hold back an accelerator fill of the
       line after the flip had ended, so the fill installed the old line
       clean. ``flip_write_behind_fill`` found this on seeds 1 to 5 of both
       builds before the fix, with two or more host writes queued ahead of
       the line's. A completed flip to device bias now keeps its granule
       blocked after the bias write until the home's host-bias accesses of
       the granule have been taken by the host-path master (interface
       specification, Bias flips), and the test passes on both builds. The
       fence waits for the memory to accept those accesses. It does not
       wait while the host withholds S2M credits, because the home takes
       memory's answers whatever its S2M queues hold. The device-memory protocol model shows the fault without
       the fence and none with it.
   * - Scrub of a clean line without an eviction entry
     - A clean host-memory line with an uncorrectable word leaves with a
       CleanEvictNoData (interface specification, Errors). When no eviction
       entry is free, the scrub is dropped and the line keeps the word until
       a later read finds it again, which answers SLVERR again and sends
       the CleanEvictNoData. ``corner_scrub_no_evict_entry`` covers this on
       both builds, with ``NumEvicts - 2`` DirtyEvicts held by the host,
       because two entries are kept for device-memory write-backs.
   * - Snoop retries
     - A snoop that meets a tag error runs again as soon as its set is free,
       because S4 writes the corrected set. Every snoop that waits for the
       same bank's snoop slot is woken when the slot is free, so when two or
       more wait for one bank, all but one pass through the pipeline again
       and wait once more. Two snoops rarely find their lines in M in one
       bank while its slot is busy.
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
   * - Snoop conflict load
     - ``perf_snoop_conflict`` checks the read-hit bound of the interface
       specification (Snoops) on the mean of timed read pairs, not read by
       read, because the bound compares a read with one under the same port
       load to an untouched set, which no run can give. The number of pairs
       over the bound one by one and the worst excess are printed and not
       checked. The snoops keep every H2D request credit in use, but all
       of them are unanswered together in under 2% of the cycles,
       because a credit returns a few cycles after its snoop's response.
       The host model's hold of a request is not covered by the host
       self-tests.
   * - Flip report and trailing write-backs
     - The interface specification (Bias flips) has the report of a flip to
       host bias wait for the B of every write-back, so a host read after
       the report cannot meet a write-back in the memory ports' write
       table at the top level. Only the memory port bench checks that the
       table holds a read of a line until the B of its write.
   * - Busy-set hold
     - The walker bench compares ``walk_hold_o`` with the rules of Busy sets
       in every cycle and holds set and line steps until they take it (see
       Tests in the walker document), but its stand-in for S3 only stops
       opening misses in the held set. That S3 replays the accelerator
       operations of the held set is seen only at the top level, where
       ``walk_busy_set`` checks the longest step wait and the busy-set
       retries in ``WALK_STATS`` but does not count the steps of the walk.
       Retries for an eviction entry come between the counted ones and
       delay the hold, each wait bounded by the step's claim (Busy sets),
       and the interface specification's bound adds that wait. Claims are
       checked against the walker's ports and a stand-in buffer without the
       device-memory reserve in the walker bench, for the answer each S3
       decision uses in the tag pipeline bench, and at the top level only
       through ``WALK_STATS`` by ``maint_evict_wait`` and
       ``maint_evict_wait_hot``, which do not time each step.
   * - Error injection at the top level
     - Data and tag errors are made only through the testbench backdoor into
       the RAM models, which relies on the data array's row layout and on
       the tag entries being in way order. Errors in the eviction buffer's
       data RAM, the MSHR merge lists and the write buffers are not made.
   * - Formal proofs
     - Every proof is unbounded, by PDR or k-induction. The reorder
       buffer is proved through its order tracker only, and the bias block
       proof follows operations through a model of S1 to S3.
   * - Model sizes
     - At the size that finishes within five minutes, the pipeline model
       leaves out upgrades and the S state, and the replay admission rule
       and the snoop read's wait for queued writes never come into play.
       The protocol model has one merged operation per miss, the second
       caching agent on one of the two lines only, no poison and no GO-Err
       on device-memory lines. The device-memory model's second granule
       has two lines without data or tags. Each gets one caching host read,
       sent only while a flip to device bias of the first granule runs, and
       the second granule's flip to host bias is one step. Its
       configuration of the home's host operations (``HOME_PIPELINE``) has
       one line with one host read and one host write at a time, and leaves
       out the tracker classes, the S2M queues, the memory masters' write
       table, MemInv and poison. Its runs with ``HOME_FLIP`` add one flip to
       host bias, with no flip to device bias and no accelerator operation
       after the flip. The
       back-invalidate model has one granule, so it does not show the loop
       through another granule's reads that makes a cancelled flip end
       before its drain, and it runs its configuration with writes of the
       enable bit with one host request.
   * - Unit bench stand-ins
     - The bias bench drives the walker, host agent and the MSHR, eviction
       and home checks from stand-ins, and the walker bench decides walk
       steps with a stand-in of the S3 rules.
   * - Core reset during an APB access
     - The outcome has two legal forms, and the top-level tests accept
       either. The register unit test sweeps the reset time and requires
       both.
   * - Second caching agent in the directed tests
     - ``make peer`` (outside CI) runs every test of the CI lists with
       ``+peer=1``. The directed tests count the messages that random snoops
       of the agent caused apart from their own and keep their checks exact
       (Directed tests with the second caching agent, in the verification
       guide). Three tests are marked known in the peer lists and fail with
       the agent on, because their checks rest on resources or lines that
       random snoops share. In ``snoop_evict_busy`` and
       ``corner_snoop_credits_full`` the test's own snoops must hold exactly
       the D2H data or H2D request credits, and random snoops take some of
       them. ``snoop_evict_busy`` also waits until its deadline for a
       DirtyEvict that a random snoop took away, after which the hang
       watchdog fires on its next read. ``corner_scrub_no_evict_entry`` needs
       exactly ``NumEvicts - 2`` held DirtyEvicts, and random snoops take
       victims before they are evicted. The agent is kept off the lines with
       injected errors and off the targets of the tests' own snoops, so on
       those lines the directed tests do not see its snoops. The peer lists
       have run on seed 1, and 13 of the changed tests on further seeds.
   * - Device-memory write rate of the eviction buffer
     - The eviction buffer reads one line for the memory master every second
       cycle at most, and pulled D2H data takes turns with it. The rate of a
       flip's or a walk's write-backs is not measured.
   * - Memory stop seen late by the home tracker classes
     - A tracker class goes past its share by spare S2M credits only while
       its memory request queue in the home is not full, and that queue
       fills only once the memory behind the host-path master stops taking
       that kind of request and enough of them wait in the home. The home's
       unit bench stops one memory path in mid-stream (see Verification in
       the device-memory home document). When the memory also holds its
       answers, the trackers that the class held past its share stay taken
       until the memory goes on. With the write path and with the read path
       stopped, they were 8 and 8 of the other class's 16 reserve trackers
       on the large build, and 5 and 7 of 8 on the small one, where the
       memory had taken every request of the class, so the queue never
       filled and the extra was never dropped. The other kind then runs on
       eight trackers, and on three and one there. When the memory still
       answers what it took, up to 4 and 5 reserve trackers of 16 are taken
       on the large build and 7 and 7 of 8 on the small one, for at most the
       memory latency. The other kind kept one tracker at least, and every
       request completed once the memory went on (home unit bench, seed 1).
   * - Host accesses behind a held host write
     - A host read or write of a device-bias line waits while a host write
       of another tracker holds the line, until memory's B for that write.
       A host that keeps sending reads of lines held by writes that a slow
       memory has not answered can take the DRS class's share of trackers
       for as long as the memory takes. Every release of a host write's line
       wakes every waiting tracker, so a tracker behind a line that is still
       held passes through the pipeline again. ``dm_read_write_cross``
       reaches the race through load timing. It checks that enough pairs
       cross within three cycles, not that the window was met, and on the
       design before the fix seed 1 of the small build did not fail.
   * - Read answer behind a full DRS queue
     - A memory read answer that finds the home's DRS queue full, or meets
       a DRS of the issue stages in the same cycle, goes into the tracker's
       line RAM and leaves through the issue stages, three or four cycles
       later than one queued at once (see Issue stages and responses in the
       device-memory home document).
   * - Flips and maintenance commands
     - A flip takes the walker from a running maintenance command, which
       resumes after the flip's walk, so a steady stream of flips delays a
       command without a bound. A flip's device write-backs share the two
       eviction entries kept for device memory with the accelerator's
       device victims until a step of the flip claims one (interface
       specification, Cache maintenance), so the length of its walk depends
       on that traffic,
       on snoops and host accesses ahead of its steps and on the memory's
       write latency, but never on a host message. The interface
       specification lists these waits and gives no total figure in cycles,
       so the stalled-host flip tests use a bound of their own (Flips with
       the host side stalled, in the verification guide).
       ``WALK_STATS.LONGEST_WAIT`` does not count the time a command is
       parked.
   * - Window count after a configuration write
     - The register block forms the number of granules below 2\ :sup:`52`
       one core cycle after a write of ``DM_BASE``, ``DM_SIZE`` or
       ``BIAS_GRANULE``. The APB crossing keeps a ``FLIP_REQ`` or
       ``BIAS_QUERY`` from arriving that soon, but no check covers it.
   * - Malformed M2S messages
     - The home drops at most one malformed message per cycle across both
       M2S channels, and a drop waits in a cycle in which an access outside
       the window is logged, so a continuous stream of such accesses holds
       it back. A MemWr with a partial mask, or a MemWrPtl with a full one,
       is performed with its mask. A GO whose granted state does not fit its
       request fails the miss with SLVERR and logs ``PROTOCOL`` (MSHR file
       document), and a GO-WritePull or GO-WritePullDrop to a recall fails
       the flip and logs ``GO_ERROR``. The interface specification does not
       state either case.
   * - APB crossing proof
     - ``apb_crossing`` treats every synchronizer flop as ideal, so the
       third stage of the core reset catcher, kept as margin for a stage
       that resolves a cycle late, is argued and not proved. The harness
       copies the core half of the handshake instead of using ``au_regs``,
       asserts both resets together only at power-up, and assumes that
       ``presetn_i`` is released on a ``pclk_i`` edge, which the
       specification does not state. A zero-delay simulation cannot see a
       change between clock edges, so that check has no concurrent
       assertion. An APB reset followed by a core reset is covered by the
       proof only.
   * - Yosys crash in ``make elab``
     - One run crashed in Yosys on the large build (a segmentation fault in
       ``opt_clean``) and passed when repeated. The recipe lifts the stack
       limit. That this was the cause is not confirmed.
