Design review
=============

The plan was reviewed before any design work by reviewers who had no part in
it and read only the requirements and the plan. They worked concrete cases
through it and reported only faults they could show. A second reading of the
plan against the requirements added cases 12 to 16. Cases 17 and 18 were
found in the built design and fixed by a later change to the home's memory
paths and tracker classes, which had no separate review. Case 22 was found
in the built design and fixed without a separate review. Case 23 was found
by reasoning over the flips of the built design, shown by a top-level test
and the device-memory protocol model, and fixed without a separate review.
The back-invalidate part of the plan was reviewed in the same way by a
reviewer who read the requirements, the plan and the interface
specification as released, which added cases 24 to 29. Their covering
tests are planned in the verification guide (Planned back-invalidate tests)
and do not exist yet, apart from the protocol model and the part of case 26
that case 23 covers. Cases 30 to 37 were found in the built design by
top-level tests and by reading the RTL, and fixed without a separate
review. The table keeps
each failing case, its severity, the fix now in the design or the
specification, and the test or run that covers it. A covering test named
here exists and passes, and a case whose test does not exist yet says so.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - With one free replay slot, three port misses issue back to back. The
       first takes the slot, the second finds none and, since the pipeline
       cannot stall, is lost, so its ID never gets R. A snoop with no bank
       slot is lost the same way.
     - critical
     - Only accelerator operations use the replay queue, and a port operation
       is admitted only while the free replay slots outnumber the port
       operations in S1 to S3. Snoops, host accesses and walk steps retry from
       their own tracker entries.
     - Top-level test ``replay_pressure``; tag pipeline unit test,
       scarce-resources phase. The pipeline model runs at a size at which
       the admission rule never binds.
   * - 2
     - A flip to device bias completes while the host's write-back of a line
       is still credit-starved on M2S. The accelerator then fills the line
       stale from DRAM and writes it, and the late host write overwrites the
       newer bytes.
     - critical
     - Host guarantee 7: the GO for a D2H request to a device-memory line
       follows the S2M responses to the host's earlier M2S requests to it.
     - Protocol model (device-memory configuration). Top-level test
       ``dm_flip_rwd_starved``.
   * - 3
     - W1 misses with RdOwn and W2, W3 merge. After GO and data, a SnpInv runs
       ahead of the merged writes and forwards the line without them, and W2
       and W3 are then applied to a line the device no longer owns.
     - critical
     - A snoop that finds a miss holding its GO waits until the miss has
       applied every merged operation its state allows and written its tag.
       The miss takes no merges meanwhile.
     - Protocol and pipeline models, each also run once with the fix
       removed, which failed. Snoop engine unit test (the snoop waits, marks
       the miss and is answered only after the wake-up). Top-level tests
       ``snoop_merged_writes`` (SnpInv after the GO with eight merged
       partial writes) and ``snoop_fill_wait`` (a snoop between the GO and
       the data).
   * - 4
     - A read miss gets GO-S, a write has merged, a SnpInv waits for the miss,
       the miss sends RdOwn, and the host cannot answer the RdOwn before the
       snoop response, so both wait forever.
     - critical
     - An in-place upgrade finishes its reads, writes S to the tag array and
       only then sends the upgrade as a new request. A snoop is answered from
       S while the upgrade waits for its GO.
     - Protocol model deadlock check. Snoop engine unit test (an upgrade
       without its GO is answered from S, and the S write of the upgrade
       step wakes a waiting snoop). Top-level test ``snoop_upgrade``
       (SnpInv and SnpCur against the upgrade, and GO-Err on it).
   * - 5
     - GO-Err on an in-place upgrade answers reads that were already answered
       after GO-S a second time, into reorder slots now held by later reads.
     - major
     - GO-Err fails only the operations not yet answered, and the line keeps
       the state granted earlier.
     - MSHR unit test; top-level test ``go_err``.
   * - 6
     - A core reset alone leaves half-finished AXI bursts at the neighbours,
       which corrupt the first operations after reset.
     - major
     - The core reset domain includes the AXI and CXL peers, which are reset
       with the core. The interface specification says so.
     - Top-level test ``core_reset`` in mid-traffic with an access in the
       first cycle after. The APB reset test waits for the register block.
   * - 7
     - An ItoMWr entry gives its data to a snoop before its GO, so an
       unordered write reaches another agent and is later overwritten by it
       although ordered last.
     - major
     - An ItoMWr entry answers every snoop with RspIHitI and keeps its data
       for the WritePull.
     - Protocol model. Eviction buffer unit test (SnpInv against an ItoMWr
       is a miss, and the pull carries the written data). Top-level test
       ``snoop_itomwr`` (SnpInv and SnpData against a pending ItoMWr).
   * - 8
     - A snoop waits behind one miss's merged read-modify-writes in a bank
       queue, and 17 bank cycles push a conflict-free snoop to 30 cycles.
     - critical
     - A snoop read has a slot per bank served ahead of the queue, waiting
       only for queued writes to the same line.
     - Data array unit test (a snoop read beside three read-modify-writes of
       other lines of its bank returns within six cycles, and one queued
       behind a write to its line sees it). Top-level tests
       ``snoop_bank_queue`` (snoops behind bank queues of read-modify-writes
       and merged partial writes) and ``perf_snoop_latency`` (full port
       load).
   * - 9
     - S0 and S2 are too deep for 2.22 ns: pick plus a CAM over about 250
       entries is about 3.1 ns, and SECDED then compare about 2.45 ns.
     - critical
     - S0 only picks, the conflict CAMs run in S1 beside the tag read, and S2
       compares raw tags while the syndromes are computed. A nonzero syndrome
       re-runs the operation after S4 writes the corrected set.
     - Tag pipeline unit test with injected tag errors. Both builds meet
       450 MHz whole before placement (``make synth``, see Results in the
       synthesis guide).
   * - 10
     - Read-hit latency adds up to 13 cycles once the CAM stage and a pass
       through the reorder RAM are counted.
     - major
     - The port takes one cycle, and the corrected data of the oldest
       outstanding read of an ID goes straight to the R register.
     - ``perf_read_hit_latency``: 9 cycles.
   * - 11
     - Fills lose bank arbitration to victim reads, capping random read
       misses at 0.889 lines per cycle.
     - major
     - Clean victims read no data, and each bank queue takes a pipeline
       request and a fill request in the same cycle.
     - ``perf_read_miss_all_ports``: 0.982 lines per cycle with every fill
       evicting a victim.
   * - 12
     - Line L is host-bias device memory. The accelerator writes 8 bytes of
       L, which sends RdOwn, merges the bytes and returns B before the
       DirtyEvict is pulled. The CPU then reads L through M2S and the block
       serves the old line from memory.
     - critical
     - Host guarantee 8: after granting ownership of a device-memory line to
       the block, the host sends no M2S request to it until the block's
       eviction of it has completed.
     - Protocol model (device-memory configuration). Top-level test
       ``dm_host_bias_partial_write``.
   * - 13
     - During a flip to device bias, the recall GO of line L is overtaken by
       a caching M2S read of L, which the still host-bias granule serves.
       The flip then completes and the host keeps a stale copy in a
       device-bias granule.
     - critical
     - A caching M2S read to a granule whose flip to device bias is running
       cancels the flip. The granule stays in host bias and the read is
       served.
     - Protocol model (device-memory configuration). Top-level test
       ``dm_flip_cancel``.
   * - 14
     - Host reads that wait for a flip to device bias take every M2S tracker.
       The host's write-back of the last recalled line then finds no tracker,
       its GO is held by guarantee 7, and the flip never ends.
     - critical
     - The cancel rule of case 13: a host read never waits for a flip to
       device bias.
     - Protocol model (device-memory configuration). Top-level test
       ``dm_flip_cancel_trackers``.
   * - 15
     - A partial write hit reads a word with a double-bit error, merges one
       byte and stores it with fresh check bits. The word then checks as good
       and later reads and evictions send corrupt bytes without poison.
     - major
     - A read-modify-write that finds an uncorrectable word it does not fully
       cover stores the merged word with a check code that still decodes as
       uncorrectable, and logs the error.
     - Data array unit test.
   * - 16
     - A line in S sends RdOwn for a partial write. A SnpInv is answered from
       S, another agent writes the line, and the host answers the RdOwn with
       GO-Err. Restoring S would leave the old data readable with OKAY.
     - major
     - The invalidating snoop writes I to the tag array, and a failed upgrade
       writes no state, so the line stays invalid.
     - Protocol model. MSHR unit test for the rule that a failed upgrade
       writes no state. Snoop engine unit test for the I written into the
       upgrade's way. Top-level test ``snoop_go_err``.
   * - 17
     - The home has one request port to the host-path master. With NDR
       starved, write answers back up, the master's write slots fill, and a
       write issued just before waits at the port, so every read behind it
       waits for NDR credits as well. A memory that stops taking writes does
       the same.
     - major
     - The home hands memory requests to a read queue and a write queue of
       its own, which feed two clients of the host-path master, and a tracker
       whose queue is full goes back to wait. A host write and a host read of
       one line offered in one cycle go write first.
     - Memory port and device-memory home unit tests (memory holding AW, then
       AR, and the same-cycle order). Top-level tests ``home_hold_aw`` and ``home_hold_ar``.
   * - 18
     - MemInv is answered on NDR but held a tracker of the read class. With
       NDR starved, MemInv requests take the whole read share and reads stop.
     - major
     - Trackers are classed by the S2M channel that answers them, so MemInv
       is in the NDR class, and it waits in a buffer of its own so that the
       reads behind it go on.
     - Device-memory home unit test (MemInv past the NDR share while NDR is
       withheld). Top-level test ``home_starve_ndr``.
   * - 19
     - Granule G flips to device bias while a caching M2S read of a
       device-bias line of granule H waits in the home's single flip request
       register for a flip to host bias, which the engine takes only when it
       is idle. Caching reads of lines of G find the flip running and wait to
       send their cancels through that register, the host keeps the recalls
       of those lines (or the RdOwn of misses that the flip waits for) behind
       the reads, and the flip never ends (``dm_random_mixed`` seed 7 with the
       MSHR send stage, before the flip fix).
     - critical
     - The cancel is no request: the bias block takes it from the read's
       lookup, in the cycle whose state the answer shows, and from the M2S
       port, where the home reports a caching read of the flip's lines in the
       cycle it crosses. The flip register holds flips to host bias only.
     - Protocol model (device-memory configuration, ``FIX_LOOKUP_CANCEL``).
       Device-memory home unit test (caching reads while the register holds
       a request the engine does not take). Bias unit test (caching lookups
       and port reads in each phase). Top-level tests ``dm_random_mixed``
       seed 7 (large build with the MSHR send stage, before the flip fix),
       ``flip_phase_wait``, ``flip_phase_recalls``, ``flip_phase_gos_held``
       and ``flip_phase_other``, which pass on both builds.
   * - 20
     - A caching read whose lookup sees a flip to device bias in the cycle of
       its last GO sends its cancel after the flip has written device bias.
       The idle engine takes the cancel as the start of a flip to host bias,
       and the read is served from memory at once, so the host holds a copy
       in a device-bias granule and may read data older than a device write
       made before the new flip blocks the granule.
     - critical
     - As case 19. A lookup or port read seen by the cycle before the flip's
       end cancels it, and a later one finds device bias and waits for the
       flip back to host bias.
     - Protocol model (``FIX_LOOKUP_CANCEL``, second counterexample). Bias
       unit test (lookups and port reads from three cycles before to three
       after the last GO). Top-level tests ``flip_phase_last_go``,
       ``flip_phase_cross`` and ``flip_phase_report``, which pass on both
       builds.
   * - 21
     - Software repeats a flip to device bias of a device-bias granule. The
       flip recalls every line of the granule again and blocks it for the
       whole time.
     - minor
     - A software flip first reads the granule's bias and ends at once,
       reported done, when the granule has the bias asked for, with no
       block, recall, walk, write-back or table write.
     - Bias unit test (both directions, with held lines and a home request
       waiting behind the check). Top-level test ``flip_same_bias``, which
       passes on both builds.
   * - 22
     - During a software flip to device bias of granule A, the host sends
       caching reads of device-bias granules until they hold every read
       tracker and every M2S request credit, waiting for the engine. It
       then sends reads of lines of A and keeps their recall GOs until those
       reads are answered. The reads of A find no tracker (or no credit, so
       they never cancel the flip at the port), the flip waits for the GOs,
       and the engine never starts the flips to host bias. A cancelled flip
       also waited for every GO, so a cancel alone did not free the engine.
     - critical
     - A waiting flip request of the home cancels a running flip to device
       bias of another granule, but only while the home's intake is
       stalled, that is, while an M2S request or write has waited at least
       256 cycles in the block for a tracker. A cancelled or failed flip
       ends at once, and its outstanding recalls drain while the granule
       stays blocked for accelerator operations and no flip to device bias
       sends a recall. Its report to software follows the last GO. Home
       flips check the bias first, so no flip to host bias runs in a
       host-bias granule.
     - Protocol model (``FIX_PREEMPT`` with ``PREEMPT_NARROW``, and
       ``FIX_DRAIN``). Bias unit test
       (preempt with every GO held, drain block, flip of the draining
       granule, home flip of a host-bias granule). Top-level tests
       ``flip_tracker_exhaust``, ``flip_tracker_exhaust_snpcur``,
       ``flip_tracker_exhaust_granules``, ``flip_tracker_exhaust_stall``
       (only the stalled intake can cancel the flip) and
       ``flip_trackers_free`` (no cancel while messages still reach
       trackers) pass on both builds.
   * - 23
     - After the recall GO of line X in a flip to device bias, the host
       sends a full-line MemWr of X. The granule is still in host bias, so
       the home decides the write as a host-bias access and queues it for
       the host-path master, whose AW the memory holds behind two earlier
       writes. The flip's last GO arrives, device bias is written and the
       granule is unblocked. An accelerator read misses on X, the cache-path
       read finds no write of X in the memory ports' write table, and the
       old line is installed clean. The host's write then reaches memory,
       and a later partial write and eviction of X overwrite the host's
       bytes.
     - data corruption
     - A completed flip to device bias keeps its granule blocked after the
       bias write until every home access of the granule decided as host
       bias has been taken by the host-path master.
     - Device-memory protocol model (``FIX_HOST_WRITE_FENCE``). Bias and
       home unit tests (the fence held by pending host-bias accesses). Top-level test
       ``flip_write_behind_fill``, which failed on both builds before the
       fix and passes on both builds.
   * - 24
     - The host's caching MemRd of line X is at memory. An accelerator write
       sends BISnpInv X, and the host sends BIConflict. A MemRd has no NDR
       answer, so the ack goes at once, the host answers BIRspI as if it had
       no copy, and the device writes new data. The read's DRS then brings
       the old line, which the host keeps in E and later writes back over
       the new data.
     - critical
     - While back-invalidate is in effect, a caching MemRd gets Cmp-S or
       Cmp-E on NDR beside its DRS, and a BIConflictAck follows on NDR the
       NDR answer of every caching request to its line that arrived before
       the BIConflict.
     - Back-invalidate protocol model (``FIX_CMP_BEFORE_ACK``, and
       ``ACK_AFTER_BUFFERED`` for a read still in the M2S buffer). Planned:
       top-level tests ``bi_conflict_read_cmp_before`` and
       ``bi_conflict_read_cmp_after`` (the read's Cmp sent before and after
       the BIConflict arrives) and ``bi_conflict_buffered_read``.
   * - 25
     - Host requests to a line that arrive before its BIRsp either overtake
       the ack, so that the host keeps a stale copy, or wait for the BISnp.
       Then the host's reads of a polled line fill the home trackers and the
       M2S request buffer, the host has no credit left for its BIConflict,
       and nothing ends.
     - critical
     - Before the BIRsp no M2S request waits for a BISnp, and the ack
       follows the answers of the caching requests that arrived before it.
       Only requests that arrive between the BIRsp and the tracker's release
       wait, and the release needs nothing from the host.
     - Back-invalidate protocol model's deadlock check
       (``FIX_SERVE_UNTIL_BIRSP``). Planned: ``bi_hold_write_before_birsp``,
       ``bi_hold_read_before_birsp``, and ``bi_poll_trackers_full`` (host
       reads polling a line that the accelerator writes, with every read
       tracker taken) on both builds and on ``grid_4_64_1_256_8`` with two
       back-invalidate trackers.
   * - 26
     - A host MemWr sent after its line's recall answer reaches memory after
       an accelerator fill. The bias is written and the granule unblocked,
       an accelerator read fills the old line clean, and the host's write
       lands behind it. The flip with D2H recalls has the same gap after a
       recall's GO.
     - critical
     - After a flip to device bias writes the bias, the granule stays blocked
       until every host access of it that the home decided as host bias has
       been taken by a memory master, with back-invalidate and without.
     - Back-invalidate protocol model (``FIX_BLOCK_UNTIL_TAKEN``). With
       back-invalidate off, case 23 and ``flip_write_behind_fill``. Planned:
       ``bi_flip_write_behind_fill`` (the host-path master's AW held while a
       flip to device bias ends and an accelerator reads the line) with
       back-invalidate on.
   * - 27
     - A write of the back-invalidate enable waits forever while a port keeps
       D2H requests to device memory outstanding in every cycle.
     - critical
     - While the change waits, new accelerator accesses to host-bias device
       memory and new software flips to device bias are held, so the change
       takes effect once the operations already begun have finished.
     - Back-invalidate protocol model's liveness check
       (``FIX_HOLD_FOR_ENABLE``). Planned: ``bi_enable_under_stream`` (the
       bit written both ways under a stream of host-bias device-memory
       accesses, with a bound on the wait).
   * - 28
     - A BIRsp of the wrong kind is dropped and its tracker never freed, so a
       failed flip's drain never ends, the granule stays blocked and the
       replay queue fills.
     - critical
     - A BIRsp of the wrong kind for a tracker that waits for its BIRsp frees
       the tracker and fails the flip or ends the access with SLVERR. Only a
       BIRsp that names no such tracker is dropped.
     - Back-invalidate protocol model's liveness check
       (``FIX_FREE_WRONG_KIND``). Planned: ``bi_wrong_rsp_flip`` and
       ``bi_wrong_rsp_write`` (a BISnpInv answered with BIRspS for a flip
       and for an accelerator write, then the line and the granule accessed
       again).
   * - 29
     - With 32 trackers, a flip with back-invalidate would have half as many
       recalls outstanding as with its 64 recall slots, and accelerator
       accesses to host-bias device memory would be bounded to about 0.15
       lines per cycle.
     - major
     - ``BiTrackers`` is 64 on the large build and 32 on the small one, so
       the small build's flips keep half their parallelism. The flip time in
       both modes and the access rate are measured. They have no target.
     - Planned: ``perf_bi_flip_time`` and ``perf_bi_rate`` on both builds,
       and ``bi_trackers_exhaust`` (accelerator accesses to more host-bias
       lines than there are trackers while a flip to device bias runs).
   * - 30
     - An accelerator writes line X of a device-bias granule dirty. The host
       sends a MemWrPtl and a MemRd with SnpCur of X. The write's host
       operation takes the dirty copy and its tracker holds the merged line
       until memory answers. The read's host operation finds a miss and
       reads memory before the merged write reaches the memory masters, so
       the DRS carries memory's line from before the accelerator's write.
     - data corruption
     - A host operation retries while another tracker's host write holds
       its line, and waits for that write's release. A host write never
       waits for a host read, so host writes are still answered while S2M
       DRS is starved.
     - Device-memory protocol model (``HOME_PIPELINE`` with
       ``FIX_HELD_LINE_RETRY``). Tag pipeline and home unit tests. Top-level
       tests ``dm_read_behind_write_held`` and ``dm_read_write_cross`` on
       both builds.
   * - 31
     - A host MemRd with SnpData of a device-bias granule starts a flip to
       host bias. Its walk waits for a way of a set that a host-memory miss
       reserves, or for the walker, which a clean command holds while it
       waits for eviction entries held by the host. With the D2H request
       channel stopped, the read is never answered.
     - hang
     - A set step of a flip's walk waits only for misses to lines of its
       granule. A flip asks for the walker, and a command walking parks at a
       step boundary and resumes after the flip's walk.
     - Maintenance, tag pipeline and bias unit tests. Top-level tests
       ``walk_sets_host_read``, ``walk_shared_host_read_starved`` and
       ``walk_shared_host_read_go_held`` on both builds.
   * - 32
     - The window's base is 4 MiB below 2\ :sup:`52` and its size 8 MiB.
       ``FLIP_REQ`` accepts granule 70, and the flip forms its base in the
       46-bit line address, so it recalls host-memory lines near address 0
       that the host then counts as owned by the block.
     - data corruption
     - A granule that begins at or above 2\ :sup:`52` is not part of the
       window. ``FLIP_REQ`` and ``BIAS_QUERY`` refuse it, and the flip engine
       ends such a granule at its check.
     - Register and bias unit tests. Top-level test ``dm_window_top`` on
       both builds.
   * - 33
     - An M2S request with opcode 3, or a request with data with opcode 2
       or 3, is taken as a MemInv or as a write, answered with Cmp, and the
       write is performed at memory.
     - major
     - A message with an opcode that its channel does not carry is dropped
       from the head of its buffer, its credit returned and a ``PROTOCOL``
       event logged with its M2S tag.
     - Home unit test. Top-level test ``dm_unused_opcodes`` on both builds.
   * - 34
     - ``rst_ni`` falls between two ``pclk_i`` edges while an APB access
       waits for its answer. The APB-side flops sample an answer decoded
       from flops that the core reset clears at once, settle
       inconsistently, and the access ends with a wrong answer or is
       performed twice.
     - data corruption
     - The APB front end decides only from flops that change at ``pclk_i``
       edges, with a copy of the core reset synchronized into the APB
       domain.
     - Formal proof ``apb_crossing`` with ``rst_ni`` asserted alone between
       ``pclk_i`` edges, which failed before the fix. Register unit test and
       the top-level reset tests.
   * - 35
     - S2M NDR is starved while the host keeps host writes of a device-bias
       granule outstanding. Each write's tracker holds its line until its
       Cmp is queued, and memory's B waits in the host-path master for the
       home's NDR queue, so the write table fills with host-path writes.
       Host reads behind the held lines take the DRS class's trackers, a flip
       to host bias waits for the held lines, and the flip's write-backs
       find no write table slot.
     - hang
     - The home takes every write answer and keeps an owed Cmp in the
       tracker, and releases a write's line at memory's B.
     - Device-memory protocol model (``HOME_PIPELINE`` with ``HOME_FLIP``
       and ``NDR_STARVED``). Home unit test. Top-level tests
       ``dm_starve_ndr_reads``, ``dm_starve_ndr_flip_held`` and
       ``dm_starve_ndr_flip_writeback`` on both builds.
   * - 36
     - S2M DRS is starved while host reads of a device-bias granule are
       outstanding. Each read's tracker holds its line until its DRS is
       queued, so a MemInv with SnpInv of the granule starts a flip to host
       bias that waits for those lines and is never answered.
     - hang
     - The home takes a read answer into the tracker's line RAM when the
       DRS queue has no room, and releases a read's line once its data is
       in hand.
     - Device-memory protocol model (``HOME_PIPELINE`` with ``HOME_FLIP``
       and ``DRS_STARVED``). Home unit test. Top-level test
       ``dm_starve_drs_meminv`` on both builds.
   * - 37
     - A clean of dirty lines runs while a port streams write-back misses
       that evict dirty victims. A step that finds no free eviction entry
       is tried again 16 cycles later, and by then the misses arriving in
       S3 have taken every entry freed meanwhile. One step of the small
       build waited 754 cycles at a host round trip of 60 cycles, past the
       bound of the interface specification.
     - starvation
     - A step turned back for an eviction entry claims one. Claims are
       served oldest first, every allocation without a claim leaves the
       claimed entries, and while a command's steps claim, device-memory
       allocations without a claim also leave the reserve.
     - Walker, eviction buffer and tag pipeline unit tests. Top-level tests
       ``maint_evict_wait`` and ``maint_evict_wait_hot`` on both builds.
