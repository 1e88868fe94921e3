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
     - Two grid points run in ``make test`` and seven in ``make grid``,
       which is outside CI. The grid test list holds seven tests. The
       directed tests of upgrades, streaming and direct accesses, GO-Err,
       poison and credit starvation run on the two shipped builds only.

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
       level.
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
   * - Grid point ``grid_16_64_1_512_192``
     - Every test of the grid list fails in its first clock cycle on seed 1
       (first failing test: ``directed_read_write``), when the
       write-address assertion of the reorder RAM of port 0
       (``au_ram_1r1w``) fires before any traffic. The same build passes
       ``directed_read_write`` on seeds 2 to 6 and with zero start values,
       so the failure depends only on the random start values. The likely
       cause, not yet confirmed, is that the RAM wrapper's assertions are
       not gated by reset and sample the data array's result registers
       before the first reset edge. The point stays in ``make grid``.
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
       ``make ci`` takes about 3,400 CPU seconds. The times were
       measured on a shared machine under a load average of 25 to 37, never
       on an idle one.
