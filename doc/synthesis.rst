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
again after the timing changes described under Failing paths. The other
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
     - 18,925
     - 2,648
     - none
     - -101
     - +882
   * - ``au_tag_pipe``
     - 45,292
     - 62,122
     - 208 ``fakeregfile_128x64``
     - +283
     - +860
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
   * - ``au_mshr`` (area script, ``ABC_AREA=1``, entries read from flops)
     - 255,780
     - 36,431
     - 12 ``fakeregfile_128x64``
     - +39
     - +740
   * - ``au_mshr``, small build (``make synth-small UNIT=au_mshr``), entries
       read from RAM copies
     - 130,247
     - 17,207
     - 4 ``fakeregfile_128x64``
     - +58.5
     - +487.5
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
script. Its netlist then reached ABC with 247,971 gates, ten times the
arbiter's, and ten of its multiplexers selected a whole 96-bit entry out of
192, seven in ``au_mshr`` and three in ``au_mshr_runner``. The speed script
restructures and maps such a netlist five times over. With the area script
(``make synth-large UNIT=au_mshr ABC_AREA=1``) ABC took 35 minutes of wall
time and 11 minutes of processor time, and the whole Yosys run 57 minutes
(3.1 GB peak). Its figure is in the table, and the area script spends less
effort on delay than the speed script. That design met 450 MHz on every
path. Its closest path ran from the runner's B-stage entry index through the
192-to-1 read of that entry to ``fill_o``, with 39 ps to spare against the
output budget.

The MSHR file now reads the line address, eviction entry and primary
operation from RAM copies, one per reader, and the flops only for the narrow
fields (see the MSHR file guide). ABC's input file for ``make synth-large
UNIT=au_mshr NUM_CORES=2`` holds 217,222 gates. The change took 30,749 gates
out, far fewer than ten whole-entry selects hold, so Yosys had most likely
removed the bits that no reader used already. Most of the rest is probably
the logic of each entry (the update of its fields, the compares of the
lookup, the snoop mark and the granule check) and the id queues. That run,
with the speed script, reached ABC after 13 minutes, and ABC had not
finished when it was stopped after 113 minutes of wall time and 26 minutes
of processor time. The machine ran at a load of 35 to 48 on eight cores, so
ABC got about a fifth of a core. The run has no figure. A run with the area
script on the same design was stopped in Yosys after 23 minutes to leave the
processor to the first.

The MSHR file of the small build (``make synth-small UNIT=au_mshr
NUM_CORES=2``, 64 entries) went through the speed script on the same
machine. Its 96,129 gates took ABC 597 seconds of processor time, and the
Yosys run took 57 minutes of wall time (0.5 GB peak). Its figure is in the
table. It meets 450 MHz with 58.5 ps to spare, on a path from ``merge_id_i``
into a place of the run queue, which is judged against the port budget, and
with 487.5 ps between registers. The copies of the small build (64 rows of
at most 64 bits) stay in flops, so its four macros are the merge list. Both
runs synthesized the design before the copies' reads were limited to cycles
with a real id, a change of a few gates.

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
state of its reorder buffer. The arbiter fails
on a path that runs through the unit from an input port to an output port,
which the constraint file judges against the 40% of the cycle left between
the two port delays (888 ps). Whether it fails in the block depends on how
late its drivers are and how early ``issue_o`` must arrive.

.. list-table::
   :header-rows: 1
   :widths: 25 25 50

   * - Unit and path
     - Best slack
     - Logic and fix
   * - ``au_req_arb``: ``port_op_i`` and ``snoop_op_i`` to ``issue_o``
     - -101 ps against the port budget, 20 endpoints, in a run with the
       fill compare one cycle late (not kept)
     - Before the change this path started at ``fill_pending_addr_i`` and
       ``stage_addr_i`` and had -356 ps. The arbiter now keeps registered
       copies of the stage addresses (loaded from the issued operation and
       from the stages that move down), and the replay queue compares with
       the same copies. A registered copy of the pending fill tag write, one
       cycle late, was tried and taken out again, because
       ``core_reset_snoop`` (small build, seed 1) then failed. The fill
       compare therefore still starts at ``fill_pending_addr_i``, and this
       version has not been synthesized.
       The issued operation is selected as an AND-OR of one-hot picks. What
       remains is the compare of the candidate's address with those flops
       (about 280 ps), the pick (about 160 ps), a buffer tree of five levels
       on the select (about 300 ps) and the select itself. Taking the
       compare out of the path would need a registered operation from each
       source, one cycle more for every operation.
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

Layout
------

The layout runs the stock OpenROAD flow on ASAP7 through floorplan,
placement, clock tree synthesis, global and detailed routing and the final
report, on the layout configuration ``AuCfgPnr`` of ``au_pkg``. The define
``AU_BUILD_PNR`` selects it as the default configuration, as
``AU_BUILD_SMALL`` selects the small build. Every unit and feature of the
block is present, at the smallest sizes its parameters allow.

.. list-table:: Layout configuration
   :header-rows: 1

   * - Parameter
     - Layout
     - Small build
   * - Ways, sets (capacity)
     - 2, 64 (8 KiB)
     - 8, 512 (256 KiB)
   * - Ports, port width
     - 1, 256 bits
     - 1, 256 bits
   * - MSHRs, merges per MSHR
     - 4, 2
     - 64, 8
   * - Eviction entries (of which kept for device memory)
     - 4 (2)
     - 8 (2)
   * - Data banks
     - 2
     - 4
   * - Reorder slots, write buffer slots, replay slots
     - 8, 8, 4
     - 64, 32, 16
   * - Snoop trackers (H2D request credits), H2D response and data credits
     - 2, 4, 4
     - 8, 16, 16
   * - Home trackers (M2S request credits), M2S request-with-data credits
     - 2, 2
     - 16, 8
   * - Bias table granules
     - 256
     - 16,384
   * - Memory write slots
     - 4
     - 16

Arrays over 4,096 bits are built from the platform's macros, as in
synthesis. ``syn/pnr/config.mk`` includes ``syn/config.mk`` and uses the
same constraint file, so the clocks (450 MHz core, 100 MHz APB), the
separate minimum and maximum delays on every port and the corners
(``CORNERS = WC BC``) are those of synthesis. It adds the define, a core
utilization of 30%, a placement density of 0.55, and a margin of 20 ps for
the flow's setup and hold repair.

You can run the layout with the following targets. Each run writes the flow's
folders under ``build/pnr/`` in a variant named after its top module.

.. code-block:: sh

   make pnr                       # every unit in PNR_UNITS, one after another
   make pnr-au_tag_pipe           # one unit as the top
   make pnr-synth                 # synthesize the whole layout configuration
   make pnr NUM_CORES=3           # threads of each flow step (3 by default)

After the final report, ``syn/pnr_corners.tcl`` loads the finished layout
with its extracted parasitics, counts the signal and clock nets and those
with routed wires, and writes the worst setup and hold slack of each corner
to ``au_corners.rpt``, with recovery and removal checks included.
``syn/pnr_report.py`` then prints the summary. It reads the router's last
violation count from its log and checks it against the violations listed in
``5_route_drc.rpt``. It fails when a report is missing or holds a line it
cannot parse, and it fails the run when a net is left unrouted, a DRC
violation remains or a slack is negative at either corner.

Layout results
--------------

The whole layout configuration synthesizes to 355,933 cells with the
flow's area script (``make pnr-synth ABC_AREA=1``), of which 72 are macros
(48 ``fakeram7_64x25``, 18 ``fakeregfile_32x46``, 6 ``fakeregfile_64x64``),
with 55,490 µm² of cell area. About 30,000 cells route here in an hour, so
the whole configuration cannot be laid out within two hours, and
``make pnr`` lays out units one by one. Three units are too large for that
as well, because their widths follow the 512-bit line and no parameter
reduces them. Their cell counts were read from the flow's synthesis of each
unit (``make pnr-<unit>``, stopped after synthesis).

.. list-table:: Units at the layout sizes
   :header-rows: 1

   * - Unit
     - Cells
     - Laid out
   * - ``au_axi_port``
     - 83,558
     - No
   * - ``au_data_array``
     - 58,351 (48 macros)
     - No
   * - ``au_evict``
     - 43,970
     - No
   * - ``au_host_agent``
     - 22,597
     - See below
   * - ``au_mshr``
     - 17,676
     - See below
   * - ``au_req_arb``
     - 5,260
     - See below

The three smaller units were laid out with ``make pnr`` (``NUM_CORES=3``),
two at a time, on a machine shared with other synthesis and simulation
runs at a load of about 20. Each unit's data inputs mostly enter flops
directly, and the minimum input delay (5% of the period, 111 ps) is less
than the clock tree's insertion delay at the fast corner, so after clock
tree synthesis between 202 (arbiter) and 2,490 (host agent) endpoints
failed hold by up to 168 ps. The flow's repair fixed them with hold
buffers. In the whole block these inputs come from flops on the same
clock tree, so the buffers are an artefact of laying out a unit alone.

.. list-table:: Unit layouts
   :header-rows: 1

   * - Unit
     - Run
     - Result
   * - ``au_host_agent``
     - ``make pnr-au_host_agent``
     - Its pins were placed two tracks apart, before the change described
       for the MSHR file. Clock tree synthesis met setup and repaired hold
       with 5,167 buffers (+11.2% area) to the 20 ps margin. Global
       routing took 62 minutes
       (1.0 GB peak), most of it in pin access, and left 242,617 µm of
       wire. With parasitics estimated from the global routes, the repair
       found no setup or hold violation, and the worst setup slack was
       +131.3 ps. Detailed routing had only started when this was
       written.
   * - ``au_mshr``
     - ``make pnr-au_mshr``, then ``make pnr-au_mshr HOLD_SLACK_MARGIN=0``
     - The first run placed the pins two tracks apart and failed pin
       placement (4,033 pins for 3,732 positions), so pins are now placed
       one track apart. The second stopped in clock tree synthesis at the
       flow's limit on inserted buffers (4,297 hold buffers, worst hold
       slack -33.9 ps at the fast corner, before routing). The third, with
       no hold margin, repaired hold with 3,626 buffers (+9.9% area, worst
       hold slack +0.03 ps) and had not finished global routing when this
       was written.
   * - ``au_req_arb``
     - ``make pnr-au_req_arb``
     - Clock tree synthesis repaired hold with 161 buffers. The repair
       after global routing fixed the two setup endpoints that failed
       (``issue_o``) and found no hold violation, leaving +22.0 ps of
       setup slack with estimated parasitics. Detailed routing was in its
       first iteration, with 711 violations at 70% of it, 25 minutes in,
       when this was written.

None of the three has a routed figure yet, so the layout requirement is
not shown on any unit (see the known issues). The runs were left going in
``build/pnr/``.

Gate-level checks
-----------------

Two checks run on the synthesized netlist of the whole layout configuration
(``make pnr-synth``), outside CI.

.. code-block:: sh

   make gate-sim                          # top-level tests on the netlist
   make gate-sim GATE_TESTS="core_reset"  # other tests
   make gate-reset                        # reset from unknown values
   make gate-sim GATE_VARIANT=au_dcoh_area  # the netlist of ABC_AREA=1

``make gate-sim`` flattens the netlist in Yosys, with each cell's function
read from the slow-corner Liberty files, and runs the named top-level tests
(``directed_read_write`` by default) on it in Verilator through
``dv/run_top.sh --build gate``. The RAM macros are simulated by the models
in ``dv/gate/au_gate_macros.sv``. A one-port macro returns the old contents
of the addressed word on every enabled access, and a register file returns
the old contents when a word is read and written on the same edge, as the
wrappers' behavioural models do. The netlist has no configuration
parameter, so the testbench is built with ``AU_BUILD_PNR`` and the parameter
it passes is ignored. The testbench backdoor into the RAM models is left
out of this build, so the error-injection tests cannot run on it.

``make gate-reset`` simulates the netlist in Icarus with the platform's
cell models (``*RVT*.v`` and ``empty.v``) and the same macro models. Every
flop and macro word starts unknown. Valid, ready, credit, select and enable
inputs are held low, every other input is unknown, and both resets are held
for 16 core cycles with both clocks running. For the 400 core cycles after
the resets are released, every valid, ready, credit and response output of
every port (the AXI ``bresp`` and ``rresp`` fields, ``pslverr_o``) and
``irq_o`` must be known on every core clock edge. The check runs once
without reset first, and that run must see unknown outputs, which shows
that the check can fail.

The layout configuration passes ``directed_read_write``, ``random_one_port``,
``core_reset`` and ``evictions`` (seed 1) in RTL simulation
(``dv/run_top.sh --build pnr <tests>``), which has no test list of its own.

.. list-table:: Gate-level results, netlist of ``make pnr-synth ABC_AREA=1``
   :header-rows: 1

   * - Check
     - Result
   * - ``make gate-reset GATE_VARIANT=au_dcoh_area``
     - Passed. The 30 control outputs were known on every one of the 400
       core cycles after reset. The run without reset saw 12,000 unknown
       samples (every output on every cycle). Icarus cannot model the
       timing checks in the flops' specify blocks and warns about them,
       which does not affect a simulation without delays.
   * - ``make gate-sim GATE_VARIANT=au_dcoh_area``
     - ``directed_read_write`` passed (seed 1, 2,187 cycles, 17 s), and
       so did ``core_reset`` (seed 1, 10,892 cycles, 75 s), with
       every flop of the netlist starting from a random value. The
       flattened netlist has 865,079 Yosys gates. Verilator took 890 s and
       4.5 GB to translate it. The C++ compile of the make target (``-O1``,
       two jobs) was stopped after 24 of 153 files because it would not
       have ended in time, and the same build folder was compiled at
       ``-O0`` (``VERILATOR_OPT=-O0`` gives the same) and the test run by
       hand with the arguments ``dv/run_top.sh`` uses. Each test ran
       once.
