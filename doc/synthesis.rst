Synthesis and timing
====================

The block is synthesized with the stock OpenROAD flow on the ASAP7 PDK and
timed at the slow corner before placement. One flow configuration
(``syn/config.mk``) and one constraint file (``syn/au_dcoh.sdc``) serve every
build and every unit. The configuration reads the sources from the build's
file list, defines ``AU_ASAP7_MACROS`` so that the RAM wrappers map their
arrays to the platform's macros, and uses the slang front end.

Running it
----------

The flow must be installed and ``FLOW_HOME`` must point to its ``flow``
folder. Synthesis runs outside CI.

.. code-block:: sh

   make synth                          # large and small builds, whole block
   make synth-small                    # one build
   make synth-large UNIT=au_tag_pipe   # one unit of a build at its full size
   make synth NUM_CORES=8              # more threads for ABC (3 by default)
   make synth-small SYNTH_HIERARCHICAL=1   # map each module on its own
   make synth-large UNIT=au_mshr ABC_AREA=1   # the flow's shorter ABC script

Each run writes the flow's folders under ``build/synth/`` (``logs``,
``reports``, ``results``) in a variant named after the build, or after the
build and the unit. It runs Yosys through the flow, then
``syn/timing.tcl`` in OpenROAD on the synthesized netlist, then
``syn/report.py``, which prints the summary. The summary fails when a report
is missing or holds a line it cannot parse. The flow is run with ``-j1``
because its rule for the Yosys netlist names two targets, and a parallel make
would start two identical Yosys runs on the same files.

By default Yosys flattens the design and ABC maps it in one piece. With
``SYNTH_HIERARCHICAL=1`` every module is kept and mapped on its own, which
needs far less memory for the whole block. OpenROAD flattens such a netlist
when the timing script loads it, with slashes between instance names, and the
summary reads either kind. ``ABC_AREA=1`` selects the flow's area script
(``strash``, ``dch``, ``map``) in place of its speed script, which repeats
its restructuring and mapping steps five times. Both variables reach the flow
unchanged, and a run with them writes the same variant folders as a run
without them.

A unit run takes the unit's module as the top (``DESIGN_NAME``) with its
default configuration, which is the large build unless the build defines
``AU_BUILD_SMALL``. Every port of the unit is then timed against the port
delays of the constraint file, so a unit's port paths are a budget, not a
result of the whole block.

What the summary prints
-----------------------

================================= ==============================================
Line                              Content
================================= ==============================================
``cells``                         Cells of the synthesized netlist, macros
                                  included
``area``                          Cell area in square micrometres, macros
                                  included
``macro``                         Each RAM macro and how many instances it has
``worst slack``                   Worst setup slack over every endpoint, and
                                  how many endpoints fail
``worst slack between registers`` The same over paths that start and end at a
                                  register or macro
``unit``                          For each unit (the ``au_`` module
                                  instantiated by the top), its endpoints,
                                  failing endpoints, worst slack and worst
                                  path, over all paths and between registers,
                                  with the innermost ``au_`` module of the
                                  endpoint
================================= ==============================================

Endpoints are register and macro data pins and output ports. The full path
of each unit's worst endpoint is in ``reports/.../au_unit_paths.rpt``, the
40 worst paths are in ``au_worst_paths.rpt``, and every endpoint's worst path
is listed in ``au_paths.rpt`` (all paths) and ``au_register_paths.rpt``
(between registers).

Constraints
-----------

================= ============================================================
Item              Value
================= ============================================================
Core clock        ``clk_i``, 450 MHz (2,222 ps)
APB clock         ``pclk_i``, 100 MHz (10,000 ps), when the top has the port
Input delay       30% of the port's clock period (maximum), 5% (minimum)
Output delay      30% of the period (maximum), minus 5% (minimum)
Input drive       ``BUFx2_ASAP7_75t_R``
Output load       4 fF
Corner            Slow (``WC``) for setup
================= ============================================================

APB ports are those whose names begin with ``p``. Every other port belongs to
the core clock.

Timing exceptions
-----------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Exception
     - Reason
   * - Paths between ``core_clk`` and ``apb_clk`` have a maximum delay of
       one core period
     - The clocks are asynchronous. Every crossing bit enters an ``au_sync``
       chain, and the data bundled with a request or acknowledge is held
       stable until the synchronized handshake is seen two core cycles
       later. One period bounds the skew between the bundle and its
       handshake.
   * - Hold is not checked between ``core_clk`` and ``apb_clk``
     - The clocks have no phase relation, so a hold check between them has
       no meaning. The synchronizers resolve the sampling.
   * - Recovery and removal checks are not reported before placement
     - The resets are unbuffered until placement, so their timing is not
       meaningful in the synthesized netlist. Only data pins are timed.

RAM macros
----------

``au_ram_1rw`` and ``au_ram_1r1w`` keep their behavioural models in
simulation. In synthesis with ``AU_ASAP7_MACROS`` defined, an array over
4,096 bits is built from macros, and smaller arrays stay in flops. The
wrapper picks the macro that tiles the array in the least area, counting a
2 µm halo around every macro.

The one-port macros (``fakeram*``) have no write mask. The one-port wrapper
therefore takes ``MaskGroupWidth``, the number of bits that always share one
mask value, and gives every group its own macro columns with their own
enables. An assertion checks in simulation that every group's mask is all
ones or all zeros. These macros also drive their output on a write, so the
wrapper keeps the last read data in a register to hold it until the next
read, as the behavioural model does. The one-read one-write wrapper uses the
register files (``fakeregfile*``), which have a bit write mask and hold their
output between reads.

Timing before placement
-----------------------

The synthesized netlist has no buffer trees, so a net such as the write mask
of a tag RAM row drives hundreds of macro pins from one gate and shows tens
of nanoseconds of delay. ``syn/timing.tcl`` therefore runs ``repair_design
-pre_placement`` on the netlist in memory before it times it, which buffers
nets by fanout and load as the flow does later. The cell counts and areas
below are those of the synthesized netlist, without these buffers. Wires
have no parasitics yet, so every figure is optimistic by the wire delay
that placement will add.

Results
-------

These runs were made with ``make synth-large UNIT=<module>``, one unit at a
time at the full large size, because the whole block has not got through
synthesis on this machine (see below). The arbiter and the port were run
again after the timing changes described under Failing paths. The tag
pipeline was run with the device-memory window tests and the walk range
compare in S3, before that compare moved to S2. The other
rows were not repeated and belong to the RTL before those changes. Slack is the
worst setup slack at the slow corner. The first slack column counts every
path, including those from and to the unit's ports, which are judged
against the port delays of the constraint file and not against the real
drivers in the block. The second counts only paths between registers and
macros inside the unit.

.. list-table::
   :header-rows: 1
   :widths: 18 12 12 18 14 14

   * - Unit
     - Cells
     - Area (µm²)
     - Macros
     - Slack, all paths (ps)
     - Slack, register to register (ps)
   * - ``au_req_arb``
     - 19,878
     - 2,796
     - none
     - -86
     - +827
   * - ``au_tag_pipe``
     - 60,611
     - 63,657
     - 208 ``fakeregfile_128x64``
     - -387
     - +603
   * - ``au_axi_port`` (one port)
     - 116,221
     - 21,891
     - 16 ``fakeregfile_128x64``, 8 ``fakeregfile_64x64``
     - +24
     - +556
   * - ``au_evict``
     - 45,408
     - 7,719
     - 24 ``fakeregfile_32x46``
     - +280
     - +1,250
   * - ``au_host_agent``
     - 63,852
     - 8,407
     - none
     - +403
     - +893
   * - ``au_data_array``
     - 236,427
     - 891,400
     - 256 ``fakeram7_2048x39``
     - +538
     - +579
   * - ``au_mshr`` (area script, ``ABC_AREA=1``)
     - 255,780
     - 36,431
     - 12 ``fakeregfile_128x64``
     - +39
     - +740
   * - ``au_data_bank`` (one of eight banks of ``au_data_array``)
     - 33,218
     - 111,574
     - 32 ``fakeram7_2048x39``
     - +670
     - +670

The whole large block (``make synth-large``) was started first. Yosys ran
for 50 minutes, with at most 2.9 GB resident, and had not finished the
coarse memory passes when it was stopped, so it has no figure. The small
build (``make synth-small``) got through the coarse passes in 26 minutes,
but technology mapping in ABC had not finished after 80 minutes on a
netlist of 44 MB, so it has no figure either. Every run shared eight cores
with other work at a load of about 30, and got a quarter of a core. The data
array took 64 minutes in Yosys (2.4 GB peak).

The MSHR file was first stopped in ABC after 20 minutes with the speed
script. Its netlist reaches ABC with 247,971 gates, ten times the arbiter's,
and most of them are read multiplexers of the entry array: ten 96-bit
192-to-1 selects of a whole entry, seven in ``au_mshr`` and three in
``au_mshr_runner``. The speed script restructures and maps such a netlist
five times over. With the area script (``make synth-large UNIT=au_mshr
ABC_AREA=1``) ABC took 35 minutes of wall time and 11 minutes of processor
time, and the whole Yosys run 57 minutes (3.1 GB peak). Its figure is in the
table, and the area script spends less effort on delay than the speed
script. The MSHR file meets 450 MHz on every path. Its closest path runs
from the runner's B-stage entry index through the 192-to-1 read of that
entry to ``fill_o``, with 39 ps to spare against the output budget.

A later flat run of the small build (``make synth-small NUM_CORES=2``) was
killed by the kernel for lack of memory after 33 minutes 47 seconds, while
ABC was mapping the flattened ``au_dcoh`` of 449,076 gates (a 63 MB netlist).
The machine had 20 of its 23 GB in use at a load of about 39. That run had
started two identical Yosys processes, because the flow's Yosys rule names
two targets and the project's make passed ``-j`` on to the flow. The flow
now runs with ``-j1``. A hierarchical run of the small build
(``make synth-small SYNTH_HIERARCHICAL=1 NUM_CORES=2``) synthesized the
whole small block in about 75 minutes. Its timing step was cut off once and
was run again on the same netlist. The figures below are of the tree before
the pipeline side of device memory (bias read, host operations, device-bias
fills and write-backs, recalls) was merged, and with the arbiter variant
whose one-cycle-late fill compare was later taken out, so they are not the
committed design.

.. list-table:: Whole small block, hierarchical, slow corner, before placement
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 784,710, of which 648 macros (576 ``fakeram_512x8``, 30
       ``fakeregfile_128x64``, 30 ``fakeregfile_32x46``, 12
       ``fakeregfile_64x64``)
   * - Area
     - 213,262 um2
   * - Worst slack
     - +56.7 ps, no failing endpoint of 119,600
   * - Worst path
     - From the walker's range register (``walk_range_o``) to the replay
       queue's blocker register in the arbiter. The same start point leads
       the worst path of the port (+121.5 ps), the eviction buffer, the
       data array, the home and the tag pipeline, so the range compare is
       the first candidate for a register stage.
   * - MSHR file
     - +158.9 ps

The large block was not run again.

The data bank holds the read-modify-write (SECDED correction, byte merge
and re-encoding in one cycle), which was expected to be the longest path
of the data array. The worst path of the data array runs from the RAM
wrapper's row select of the last read through the correction to a bank's
error event register, with 579 ps to spare.

Failing paths
-------------

Every unit run meets 450 MHz between its own registers. The port now meets
it on every path, with 24 ps to spare from ``read_return_i`` to the slot
state of its reorder buffer. The arbiter and the tag pipeline fail
on paths that run through the unit from an input port to an output port,
which the constraint file judges against the 40% of the cycle left between
the two port delays (888 ps). Whether it fails in the block depends on how
late their drivers are and how early the outputs must arrive.

.. list-table::
   :header-rows: 1
   :widths: 25 25 50

   * - Unit and path
     - Best slack
     - Logic and fix
   * - ``au_req_arb``: ``snoop_op_i`` and ``walk_op_i`` to ``issue_o``
     - -86 ps against the port budget, 18 endpoints, all of them
       ``issue_o``
     - Before the registered copies this path started at
       ``fill_pending_addr_i`` and ``stage_addr_i`` and had -356 ps, and
       with the stage copies alone the fill compare still failed by -341
       ps. The arbiter now compares the candidates only with its own flops:
       the stage copies, loaded from the issued operation and the stages
       that move down, and the fill copy, loaded from the MSHR file's next
       pending fill tag write, which the MSHR file registers itself. The
       replay queue compares with the same copies. The issued operation is
       selected as an AND-OR of one-hot picks. What remains is the compare
       of a candidate's address arriving at the port with those flops, the
       pick and the select. Taking the compare out of the path would need a
       registered operation from each source, one cycle more for every
       operation.
   * - ``au_tag_pipe``: ``walk_range_i`` to the S3 requests (``array_req_o``,
       ``evict_alloc_o``, ``walk_wb_addr_o``, ``result_o``)
     - -387 ps against the port budget, 190 endpoints besides
       ``bias_read_o``. The 40 worst paths of the report all start at
       ``walk_range_i``
     - The walk decision compared the line of every way with both ends of
       the range in S3. The compare now runs in S2 on the raw tags, beside
       the window tests, and its result is registered for S3. That version
       has not been synthesized.
   * - ``au_tag_pipe``: S1 operation register to ``bias_read_o``
     - -234 ps against the output budget
     - The device-memory window test of the S1 operation gates the bias
       read. Not changed (see the known issues).
   * - ``au_axi_port``: ``read_return_i`` to the reorder buffer's per-ID
       order (``au_axi_order`` ``head_o``, ``next_q``, ``tail_valid_q``)
       and slot state
     - -216 ps before the change (2,407 endpoints), +24 ps after
     - A returning slot index decided the release in ``au_axi_rob``, and
       ``au_axi_order`` then selected ``next_q`` of the released entry
       (192 to 1, eight bits) and decoded it into the new head, all in the
       cycle of the return. The release now enters ``au_axi_order`` through
       a register, and the list shows its heads with the registered release
       applied, so the select and the decode start at flops. ``head_o`` is
       unchanged cycle for cycle, and the 68 phases of the port unit bench
       end on the same cycles as before.
