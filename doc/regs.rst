Register block
==============

The register block (``au_regs``) is the APB4 slave of the block, the
register file that configures the core units, the hand-off of software
commands to the flip and maintenance engines, the error log and the
interrupt. The registers are specified in the interface specification,
section Registers. This page describes how the block is built.

Structure
---------

================== ====================== ===============================================
Module             Domain                 Role
================== ====================== ===============================================
``au_regs_apb``    ``pclk_i``             APB protocol, request flop and payload, answer
``au_regs``        ``clk_i``              Crossing into the core, register file, command
                                          hand-offs, interrupt
``au_regs_errlog`` ``clk_i``              First-error record, counters per class
``au_regs_pkg``                           Offsets, field positions, crossing types
================== ====================== ===============================================

Crossing
--------

An access crosses the clock domains through a four-phase request and
acknowledge handshake. Both directions go through ``au_sync`` wrappers, and
the payload is held in flops that do not change while the request is up.

#. The front end takes an access from the setup phase when the handshake is
   free, stores PWRITE, PADDR, PWDATA and PSTRB, and raises its request.
#. The request reaches the core through two flops. Once the reset sequencer
   has finished (``init_done_i``), the core copies the payload and performs
   the access in the next cycle. It stores the answer and raises its
   acknowledge, and holds both until the request falls.
#. The acknowledge reaches the front end through two flops. The front end
   copies the answer, drives PREADY for one cycle and drops its request.
#. The core drops its acknowledge when it sees the request fall. The next
   access starts only when the front end sees the acknowledge low.

An access therefore takes about three ``pclk_i`` cycles and four ``clk_i``
cycles in each direction, and no access overlaps the next. Configuration
traffic is rare, so this is not a limit.

Resets
------

The front end keeps its request in two flops. ``front_req_q`` is the
request as the front end sees it, and every decision of the front end
(``issue``, ``answer``, the state, PREADY, PRDATA and PSLVERR) is taken from
it, from the acknowledge synchronizer and from a copy of the core reset,
all of which change only at ``pclk_i`` edges. ``req_q`` drives the request
to the core. It loads the same next value and is also held low while the
core reset is caught.

=========================== =================================================
Flop or synchronizer        Reset
=========================== =================================================
``u_core_reset_sync``       ``rst_ni``, asynchronous (three stages, the
                            caught core reset)
``u_core_reset_edge``       Both resets together (two stages, samples the
                            caught core reset)
``u_ack_sync``              Both resets together
``front_req_q``             Both resets together
``req_q``                   Caught core reset, asynchronous
State, PREADY, PSLVERR      ``presetn_i``
=========================== =================================================

"Both resets together" is the reset ``presetn_i || core_reset_caught_n``,
which is asserted only while both resets are, as at power-up. It is a
combination of two resets that are both released on ``pclk_i``, so its
release meets the recovery check of the flops it clears.

With this split, an APB reset alone cannot cut a request that has been
raised. The core performs the access once, and the answer is dropped
because the front end no longer waits for it. After the release, the next
access waits with PREADY low until the old handshake has ended.

A core reset alone clears ``req_q`` at once, so the core never sees a
request from before its reset. The front end sees the reset two or three
``pclk_i`` edges later, when the copy in ``u_core_reset_edge`` falls, and
then drops ``front_req_q``. Until then an acknowledge that was already in
the synchronizer still ends the access with the answer of the core, whose
answer registers are not reset. Otherwise a front end that was waiting
raises its request again, with the same payload, once the copy has risen,
and the core performs it once its sequencer has finished. A request left
over from an access that an APB reset dropped is not raised again. The
caught reset is held one stage longer than the copy takes to fall, so
``req_q`` stays low until ``front_req_q`` has been dropped, even when a
synchronizer stage resolves a cycle late. The interface specification
gives the outcomes.

Register file
-------------

The core performs one access per cycle in which ``access_valid_q`` is set.
Reads select the register by word address. Writes merge the bytes whose
PSTRB bit is set into the current value and then check the merged value.
The window size and granule registers are refused when ``DM_SIZE`` would
give more granules than the bias table, whatever the base. The granule count
that flips and queries are checked against is smaller for a window that runs
past 2\ :sup:`52`. It is formed from the 2 MiB units left below
2\ :sup:`52` (2\ :sup:`31` minus the base field), the smaller of that and
``DM_SIZE``, shifted left by ``5 - SHIFT``. This count and the end of the
maintenance range are computed from the stored registers and kept in flops
one cycle behind them, so the checks of a command start add no carry chain
to the access cycle.

A command (flip, bias query, maintenance) is copied into its own output
register when it is started, so later writes to the fields do not change a
command that is still waiting for its engine. The output stays valid until
the engine's ready.

Error log
---------

The events of every source are registered first. In the next cycle:

* every class counts its events with a saturating 16-bit add of up to
  ``ErrSources`` per cycle;
* the lowest valid source is picked with a one-hot mask and recorded when
  the record is empty, or when software clears it in the same cycle;
* the overflow flag is set when an event finds the record full or when
  more than one event arrives in a cycle;
* the class of every counted event sets its interrupt status bit.

``irq_o`` is the registered OR of the status bits masked by their enables.
An event therefore reaches ``irq_o`` four cycles after its unit reported
it.

Walk figures
------------

``WALK_STATS`` shows two figures that the walker (``au_walk``) keeps for
the walks of both its clients, the maintenance engine and the flip engine.
The register block only reads them on ``walk_stats_i`` and sends a
one-cycle ``walk_stats_clear_o`` in the cycle after a write that sets bit
31 in a byte whose PSTRB bit is set.

================ ===========================================================
Field            Kept by the walker
================ ===========================================================
``LONGEST_WAIT`` The longest time of one step, from the cycle the walker
                 loads it to the S3 result that finishes it, including its
                 retries. Every step in flight has its own 16-bit count,
                 which stops at its done result. The done result is
                 registered, and the stopped count is compared with the
                 longest in the next cycle.
``BUSY_RETRIES`` Step results with reason ``WaitMshr``, registered and
                 then counted.
================ ===========================================================

Both saturate. A step done or a retry counted in the cycle of the clear is
kept, so the value after a clear reflects only events from that cycle on.
A step reaches ``LONGEST_WAIT`` two cycles after its done result.

Back-invalidate control
-----------------------

Back-invalidate is specified and not built (see the known issues). The
register block has neither port below yet, a ``BI_CTRL`` or ``BI_STATUS``
access is answered with PSLVERR, and ``ErrSources`` is 10. This section and
the two back-invalidate rows of the table of connections describe the
design to be built.

The register block keeps only the request. The back-invalidate engine
(``au_bi``) decides when the mode changes and holds the mode in effect, so
a write of ``BI_CTRL`` is performed like any other and never waits for the
change.

========= ====== ==================== ===================
Register  Field  Held in              Port
========= ====== ==================== ===================
BI_CTRL   ENABLE Flop of ``au_regs``  ``bi_enable_o``
BI_STATUS ACTIVE ``au_bi``            ``bi_active_i``
========= ====== ==================== ===================

Both registers are in ``au_regs_pkg`` and in the C header with the others.
The back-invalidate engine reports its events as a source of its own, so
``ErrSources`` is 11, and the class ``BI_FAILED`` gets its counter and its
interrupt status bit like every other class.

Connections at the top
----------------------

======================== ===============================================
Port                     Connected to
======================== ===============================================
``csr_o``                Tag pipeline, bias table and flip engine,
                         device-memory home and memory ports, and the
                         eviction buffer (``clean_evict`` only)
``err_valid_i[]``        Every source of the source code table in the
                         interface specification
Flip and query           Bias table and flip engine
Maintenance              Maintenance engine
``walk_stats_*``         Walker
``bi_enable_o``          Back-invalidate engine
``bi_active_i``          Back-invalidate engine
======================== ===============================================

The flip and query ports also carry a bias query that is not part of
``au_pkg``: ``bias_query_valid_o``, ``bias_query_ready_i`` and
``bias_query_o`` (a granule) ask, and a one-cycle ``bias_answer_valid_i``
with ``bias_answer_device_i`` answers. At most one query is outstanding.

Verification
------------

The unit test is described in the verification guide, section Register
block unit test. Its mutant is in the mutant table.
