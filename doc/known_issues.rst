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
   * - Register block and error log
     - Not built. Every APB access is answered at once with PSLVERR, and
       ``irq_o`` stays low. Error events from the units are not collected.
       CleanEvict for E victims cannot be selected, so every clean victim
       uses CleanEvictNoData.
   * - APB reset test
     - Waits for the register block.
   * - Coverage, formal and layout
     - Not run. These targets join when every unit runs at the top level.
   * - Synthesis of the whole block
     - ``make synth`` did not finish for either build on a shared machine
       (see Synthesis and timing). The units were synthesized one by one at
       the full large size instead, except the MSHR file, which did not
       finish either.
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
     - Measured per unit only, before placement and without wire delay
       (``make synth-large UNIT=<module>``). The accelerator port, arbiter, tag
       pipeline, data array, eviction buffer and host agent meet it between
       their own registers. The arbiter and the port fail on paths from
       their input ports against the port budget of the constraint file.
       The MSHR file has no figure, because its synthesis had not
       finished.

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
   * - Timing of the arbiter's pick
     - ``au_req_arb`` from ``fill_pending_addr_i`` and ``stage_addr_i`` to
       ``issue_o``: best slack -356 ps against the unit's port budget
       (``make synth-large UNIT=au_req_arb``). Not yet timed in the block.
   * - Timing of the reorder buffer's release
     - ``au_axi_port`` from ``read_return_i`` to ``au_axi_order``
       (``head_o``, ``next_q``) and the slot state of ``au_axi_rob``: best
       slack -216 ps against the unit's port budget
       (``make synth-large UNIT=au_axi_port``). Not yet timed in the block.
   * - Timing of the MSHR file
     - Not measured. ABC had not finished on the MSHR file
       (``make synth-large UNIT=au_mshr``) when it was stopped.
   * - Module size
     - ``au_mshr.sv`` is past the size at which a module should be split.
