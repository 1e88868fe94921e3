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
   * - Snoop engine
     - Not built. The host agent returns its H2D request credits and buffers
       snoops, but nothing answers them, so the host must not snoop the
       block. The testbench's second caching agent is off for this reason,
       and the snoop corner cases (SnpInv against a waiting RdOwn, a snoop
       hitting a DirtyEvict that awaits WritePull) are checked only in the
       protocol model.
   * - Device-memory home, bias table and flip engine
     - Not built. The block returns no M2S credits and sends no S2M
       message. The device-memory window is always empty, so every address
       is host memory.
   * - Memory ports
     - Not built. Both memory masters are idle.
   * - Maintenance engine
     - Not built. There is no clean or invalidate by range, so tests drain
       the cache with device-memory-direct reads.
   * - Software flips, bias queries and maintenance commands
     - The register block is built, but the flip, bias query and
       maintenance ports of ``au_regs`` are left unconnected at the top
       (ready tied low, status tied idle) until the bias table and the
       maintenance engine are built. A started flip, query or command
       therefore stays pending, and the next start is refused with PSLVERR.
       ``FLIP_DONE``, ``FLIP_CANCELLED`` and ``MAINT_DONE`` are never set.
   * - Error sources of units not built
     - The error-log inputs of the snoop engine, device-memory home, memory
       ports and bias table are tied idle, so class 9 (memory errors) is
       never counted. The device-memory window, interleave and granule
       registers are written and checked but read by no unit yet.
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
   * - Snoop answered within 24 cycles under full port load
     - Not measured, because the snoop engine is not built.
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
       test covers admission. The snoop rule waits for the snoop engine.
   * - Protocol model size
     - One merged operation per miss, the second caching agent on one of
       the two lines only, no poison, and no GO-Err on device-memory lines.
   * - Model counterexamples as top-level tests
     - The merge that meets an MSHR in the cycle it closes is covered by the
       MSHR unit test. The snoop counterexamples wait for the snoop engine.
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
     - ``starve_credit`` starves the D2H request channel only. The other
       channels can be starved through the channel model's knobs, but no
       test does so yet.
   * - Timing
     - Not measured. The data array's read-modify-write corrects, merges and
       re-encodes a word in one cycle, which is its longest path.
   * - Module size
     - ``au_mshr.sv`` is past the size at which a module should be split.
