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
   * - Device-memory home, bias table and flip engine
     - Not built. The block returns no M2S credits and sends no S2M
       message. The device-memory window is always empty, so every address
       is host memory.
   * - Memory ports
     - Not built. Both memory masters are idle.
   * - Maintenance engine
     - Not built. There is no clean or invalidate by range, so tests drain
       the cache with device-memory-direct reads.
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

Targets not measured
--------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - State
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
       MSHR unit test. The CleanEvict answered with GO-WritePullDrop waits
       for the register block, because CleanEvict cannot be selected. The
       other snoop counterexamples run as top-level tests (see the
       verification guide).
   * - Error injection at the top level
     - The top-level tests inject poisoned fills and GO-Err, but no
       uncorrectable data or tag error, because the testbench has no way to
       reach the arrays from the ports. An uncorrectable error in a dirty
       victim, on a read hit and in a partial write, and tag errors with
       their re-run, are tested in the data array and tag pipeline unit
       tests only.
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
   * - Snoop latency conflicts
     - ``perf_snoop_latency`` counts a snoop as free of conflict from what
       the ports show on its own line. The interface specification does not
       define a conflict, and the question is open in the verification
       questions. Every snoop of the measurement window was free of conflict
       in the runs so far, so the limit of the definition was not exercised.
   * - Snoops on grid points
     - The snoop tests are not in the grid test list, because they have not
       been run on a grid point.
   * - Timing
     - Not measured. The data array's read-modify-write corrects, merges and
       re-encodes a word in one cycle, which is its longest path.
   * - Module size
     - ``au_mshr.sv`` is past the size at which a module should be split.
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
