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
   * - Device-memory home
     - Not built. The block returns no M2S credits and sends no S2M
       message. The device-memory window is always empty, so every address
       is host memory.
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
   * - Memory ports
     - Not built. Both memory masters are idle.
   * - Device-memory lines in walks
     - The walk step decision in S3 (``au_walk_decide``) treats every line as
       host memory: a dirty line leaves as DirtyEvict and every handled line
       is invalidated. The device-memory write-back through the cache-path
       master, and a clean that keeps a device-memory line in E, wait for the
       device-memory home and the memory ports. Until they exist no
       device-memory line can be cached.
   * - Register block and error log
     - Not built. Every APB access is answered at once with PSLVERR, and
       ``irq_o`` stays low. Error events from the units are not collected.
       CleanEvict for E victims cannot be selected, so every clean victim
       uses CleanEvictNoData.
   * - APB reset test
     - Waits for the register block.
   * - Coverage, formal, synthesis and layout
     - Not run. These targets join when every unit runs at the top level.
   * - Parameter grid
     - Two grid points run in ``make test``: 4 ways, 64 sets, one 256-bit
       port and 8 MSHRs, and 16 ways, 128 sets, four 512-bit ports and 16
       MSHRs, each with the grid test list. Other points of the grid (more
       MSHRs, two or three ports) are not run.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Test
     - Builds
     - Reason
   * - ``err_read_uncorrectable``
     - small
     - Marked ``known`` in the small build's list. With the snoop engine and
       the register tests together, the uncorrectable read hit is logged
       (record, count and interrupt are right) but the read is not answered
       SLVERR on the small build. It passes on the large build. The cause is
       not analysed yet.
   * - Every device-memory test (``dm_*``)
     - large, small
     - The device-memory home and the memory ports are not part of this
       build, because their branch could not yet be merged with the bias
       table's at the top level. The block returns no M2S credit, so each
       test hangs at its first host access. The window registers are
       written without error. Run with ``+max_cycles=60000`` on the small
       build (``dm_outside_window``, ``dm_host_bias_partial_write``,
       ``dm_flip_writes_in_flight``, ``dm_host_traffic``) and on the large
       build (``dm_outside_window``, ``dm_host_bias_partial_write``,
       ``dm_flip_writes_in_flight``, ``dm_flip_rwd_starved``), which all
       failed this way. ``dm_outside_window`` and
       ``dm_flip_writes_in_flight`` failed the same way again on the small
       build after the latest merge of the bias table.
   * - Device-memory tests that flip to device bias
     - large, small
     - The flip engine does not send its recalls yet, so a software flip to
       device bias is taken and never reported. ``dm_flip_writes_in_flight``
       waits for it until its cycle limit. This also stops
       ``dm_random_mixed``, ``dm_flip_cancel``, ``dm_flip_cancel_trackers``,
       ``dm_writeback_host_read``, ``dm_flip_d2h_starved``,
       ``dm_mem_error``, ``dm_core_reset_flip`` and ``dm_flip_rwd_starved``.

Targets not measured
--------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - State
   * - Snoop answered within 24 cycles under full port load
     - Not measured at the top level on this branch. The snoop engine's unit
       test measures 7 cycles from the engine's input to the response
       register without a conflict (``bash dv/unit/snoop/run.sh``), which
       leaves out the host agent's buffer and the set interlock under load.
   * - 450 MHz on ASAP7
     - Not measured. Synthesis and timing are not run yet.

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
       MSHR unit test. The snoop counterexamples are checked against the
       snoop engine in its unit test (the decision and the engine) and in
       the eviction buffer and data array unit tests, not yet at the top
       level. The device-memory counterexamples (design review cases 2, 12,
       13 and 14) have top-level tests, which are known failures for the
       reasons under Failing tests.
   * - Error injection at the top level
     - The top-level tests inject poisoned fills and GO-Err, but no
       uncorrectable data or tag error, because the testbench has no way to
       reach the arrays from the ports. An uncorrectable error in a dirty
       victim, on a read hit and in a partial write, and tag errors with
       their re-run, are tested in the data array and tag pipeline unit
       tests only.
   * - Credit starvation
     - ``starve_credit`` starves the D2H request channel only. The other
       channels can be starved through the channel model's knobs, but no
       test does so yet.
   * - Timing
     - Not measured. The data array's read-modify-write corrects, merges and
       re-encodes a word in one cycle, which is its longest path.
   * - Module size
     - ``au_mshr.sv`` is past the size at which a module should be split.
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
