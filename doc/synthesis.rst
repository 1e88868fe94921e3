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
   make synth-large SYNTH_JOBS=2       # fewer Yosys jobs at a time (3 by default)
   make synth-large UNIT=au_tag_pipe   # one unit at its default parameters
   make synth-large UNIT=au_mshr ABC_AREA=1   # the flow's shorter ABC script

Each run writes the flow's folders under ``build/synth/`` (``logs``,
``reports``, ``results``) in variants named after the build. The summary
that ``syn/report.py`` prints at the end fails when a report is missing or
holds a line it cannot parse. The flow itself is run with ``-j1``, because
its rule for the Yosys netlist names two targets and a parallel make would
start two identical Yosys runs on the same files. ``NUM_CORES`` (2 by
default) sets the threads of OpenROAD.

Whole-block runs
----------------

A flat Yosys run of the whole block does not finish on the development
machine, so a whole-block run is split by unit and the pieces are put
together for timing:

#. The block is elaborated once, by the flow's own first step with
   ``au_dcoh`` as the top (variant ``<build>_elab``). The slang front end
   names the module of every instance after its path
   (``au_tag_pipe$au_dcoh.u_tag_pipe``), so every unit carries exactly the
   parameters it has inside the block.
#. ``syn/split.py`` cuts every unit of ``au_dcoh`` and every data bank out
   of that one elaboration. Each piece is named after its source module and
   keeps the modules split out below it as black boxes with the same name,
   so the top's black boxes and the unit netlists match by construction.
   Instances with the same module share one netlist, that of the first
   instance. The script fails if ``au_dcoh`` instantiates a unit that is
   not in the split list of the Makefile (``SYNTH_SPLIT``).
#. Every piece is synthesized by the flow's Yosys step as its own make job
   (variant ``<build>_split_<module>``), ``SYNTH_JOBS`` of them at a time.
   The top, ``au_dcoh``, is one of them, with every unit as a black box.
   The MSHR file is mapped with the flow's area script
   (``SYNTH_AREA_MODULES``), because the speed script does not finish on
   its entry reads. In its job the modules below it (lookup, runner, id
   queues, FIFOs and RAM copies) keep their own hierarchy
   (``SYNTH_KEPT_MODULES``, marked ``keep_hierarchy`` by
   ``syn/split.py``), so ABC maps each of them in a run of its own instead
   of the whole file at once. The large MSHR file did not finish ABC as one
   flat netlist.
#. The netlists are joined as the flow's netlist of the variant ``<build>``
   (``SYNTH_NETLIST_FILES``). OpenROAD links them into one flat design, and
   ``syn/timing.tcl`` times it as the whole block, so paths between units
   are timed against the real drivers and loads. Only the slow corner's
   libraries are loaded for this step (``CORNERS=WC``), because the fast
   corner would double the delay calculation and is not reported before
   placement.

The split list says how many instances each piece has in the block, and
the summary adds up cells, area and macros from it. Two kinds of sharing
were checked by ``syn/split.py``, which prints whether the instances of a
piece differ beyond generated names. The eight data banks of the large
build (four of the small build) are identical. The four accelerator ports
of the large build differ only in the two-bit port number that each writes
into its operations (``PortIndex``), a constant. The joined netlist uses
port 0's netlist for all four, so the port field of ports 1 to 3 reads 0.
A constant starts no path, so timing is not affected, but that netlist is
not one to hand on to layout.

A unit run (``UNIT=<module>``) takes the unit's module as the top with its
default parameters, which are those of the large build unless the build
defines ``AU_BUILD_SMALL``. Every port of the unit is then timed against
the port delays of the constraint file, so a unit's port paths are a
budget, not a result of the whole block.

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
``module``                        In a whole-block run, cells, area and
                                  macros of each piece of the split, with
                                  the pieces below it, for one instance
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
Port clock        ``core_clk_tree``, in the layout flow only: a virtual clock
                  of the core period with a source latency of 100 ps
Input delay       30% of the port's clock period (maximum), 5% (minimum)
Output delay      30% of the period (maximum), minus 5% (minimum)
Input drive       ``BUFx2_ASAP7_75t_R``
Output load       4 fF
Corner            Slow (``WC``) for setup
================= ============================================================

APB ports are those whose names begin with ``p``. Every other port belongs to
the core clock. ``make synth`` times the core ports against ``core_clk``
itself, whose clock is ideal before placement. The layout flow sets
``AU_PORT_CLOCK_LATENCY`` (in ps), and the constraint file then times every
core port against ``core_clk_tree`` with that source latency (see Port
clock).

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
   * - In layout, the core ports are timed against ``core_clk_tree``, a
       virtual clock of the core period with 100 ps of source latency
     - A unit laid out alone has a propagated clock tree of its own, while
       in the block the flops that drive its inputs and take its outputs sit
       on the same tree as its own flops. Against an ideal port clock, every
       input that enters a flop or macro directly fails hold by about the
       unit's insertion delay. The latency is the earliest sink at the fast
       corner of the units of more than 8,000 cells, and the units whose
       trees start earlier are held to a larger hold margin and timed a
       second time against their own earliest sink.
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

The small block meets 450 MHz at the slow corner before placement, and the
large block misses it by 5.7 ps at six endpoints, on a path from the snoop
engine's tracker table into an accelerator port. The figures below were
measured by ``make synth`` on the design as shipped (``SYNTH_JOBS=3``,
``NUM_CORES=2``), which synthesizes and times the large and the small
block. ``make synth-large`` and ``make synth-small`` run the
same steps for one build. Cells and area are those of the synthesized
netlists with their macros, without the buffers of ``repair_design``.

.. list-table:: Whole block (``make synth``)
   :header-rows: 1
   :widths: 28 36 36

   * - Figure
     - Large
     - Small
   * - Cells
     - 1,600,323, of which 632 macros
     - 914,344, of which 650 macros
   * - Area
     - 1,163,350.2 µm²
     - 234,183.1 µm²
   * - Macros
     - 256 ``fakeram7_2048x39``, 312 ``fakeregfile_128x64``, 24
       ``fakeregfile_32x46``, 40 ``fakeregfile_64x64``
     - 576 ``fakeram_512x8``, 32 ``fakeregfile_128x64``, 30
       ``fakeregfile_32x46``, 12 ``fakeregfile_64x64``
   * - Worst slack, all paths
     - -5.7 ps, 6 of 265,419 endpoints failing
     - +133.8 ps, 0 of 146,562 endpoints failing
   * - Worst slack, between registers
     - -5.7 ps, 6 of 258,629 endpoints failing
     - +133.8 ps, 0 of 143,199 endpoints failing
   * - Buffers added by ``repair_design``
     - 155,960 on 528,235 nets
     - 79,685 on 351,946 nets

The six failing endpoints of the large block are bits of an accelerator
port's reorder order table, which miss by up to 5.7 ps from the snoop
engine's tracker table. The snoop engine picks a ready tracker and drives
its address to the arbiter, whose set-busy compare decides whether the
snoop goes first, so the pick reaches every port's grant and the order
table that the grant updates. None of these units changed, and the same
path met by 64.0 ps in an earlier run, so its slack moves with the mapping
of the units around it. Registering the snoop engine's issue candidate
would take it off the path. It has not been made, and the miss stands in
the known issues.

The S3 decision no longer sends the eviction buffer's answer through the
buffer's own logic. The buffer answers every kind of allocation from its
registers (``evict_ready_t``) and S3 picks the answer for its allocation,
so the paths from the tag pipeline's S3 register of the MSHR lookup
(``u_tag_pipe/s3_mshr_q``), which missed by up to 59.9 ps in the run
before, now meet by 215.7 ps or more in the MSHR file and 471.3 ps in the
walker. The run before had lost 80 to 150 ps on these paths against an
earlier run, although neither the tag pipeline nor the eviction buffer had
changed between the two. Synthesis of the two designs before and after the
home's memory answers and the MSHR file's run queue registers, and of the
design after the MSHR entry change, shows where. The walker's worst path
ran the same 1,143 ps through the tag pipeline in each run. The eviction
buffer's answer then took 157 ps in the first and 314 ps in the second
(slack +40.6 and -119.4 ps), through four more buffers and gates, and the
MSHR entry change brought the block back to -59.9 ps. The RTLIL of the
eviction buffer cut out of the two elaborations differed only in the
numbering of its process multiplexers, which changed with the other units,
and ABC mapped the answer differently. The answer from registers takes this
variation off the S3 paths.

Placement will add the wire delay that these figures leave out (see Timing
before placement).

The next table gives the endpoints and the worst path of each unit, by the
unit of the endpoint. ``ports`` stands for the block's output ports. In
every unit the worst path between registers is also the worst over all
paths. The worst path is that of the large build.

.. list-table:: Endpoints and worst path of each unit (``make synth``)
   :header-rows: 1
   :widths: 13 11 8 11 8 49

   * - Unit
     - Large: endpoints (failing)
     - Large: slack (ps)
     - Small: endpoints (failing)
     - Small: slack (ps)
     - Worst path (large build)
   * - ``au_axi_port``
     - 85,320 (6)
     - -5.7
     - 13,094 (0)
     - +133.8
     - ``u_snoop/track_q`` to ``g_port.u_port/u_rob.u_slots.u_order.head_q``
   * - ``au_mem_port``
     - 12,416 (0)
     - +45.9
     - 9,511 (0)
     - +190.1
     - ``u_dm_home/u_issue.u_write_queue.read_pointer_q`` to ``u_mem_port/u_host.u_ar_queue.storage_q``
   * - ``au_dm_home``
     - 23,421 (0)
     - +74.5
     - 18,220 (0)
     - +216.3
     - ``u_snoop/track_q`` to ``u_dm_home/state_q``
   * - ``au_mshr``
     - 27,470 (0)
     - +215.7
     - 30,276 (0)
     - +311.8
     - ``u_mshr/u_data/head_select_q`` to ``u_mshr/u_finish/u_finish_queue/tail_q``
   * - ``au_req_arb``
     - 1,948 (0)
     - +239.3
     - 1,939 (0)
     - +420.5
     - ``u_snoop/track_q`` to ``u_arb/u_replay.seen_line_q``
   * - ``au_tag_pipe``
     - 28,982 (0)
     - +330.5
     - 8,677 (0)
     - +596.6
     - ``u_snoop/track_q`` to ``u_tag_pipe/s1_op_q``
   * - ports
     - 4,740 (0)
     - +368.9
     - 2,230 (0)
     - +621.4
     - ``u_mshr/u_send/u_send_queue/head_q`` to ``d2h_req_o``
   * - ``au_snoop``
     - 5,446 (0)
     - +412.9
     - 5,446 (0)
     - +625.9
     - ``u_snoop/track_q`` to ``u_snoop/track_q``
   * - ``au_data_array``
     - 50,273 (0)
     - +462.4
     - 30,937 (0)
     - +659.0
     - ``u_tag_pipe/s3_mshr_q`` to ``u_data_array/gen_bank.u_bank/u_queue.storage_q``
   * - ``au_walk``
     - 2,506 (0)
     - +471.3
     - 1,350 (0)
     - +610.1
     - ``u_snoop/track_q`` to ``u_walk/in_pipe_q``
   * - ``au_evict``
     - 8,265 (0)
     - +477.3
     - 12,017 (0)
     - +442.9
     - ``u_tag_pipe/s3_mshr_q`` to ``u_evict/valid_q``
   * - ``au_bias``
     - 2,683 (0)
     - +581.2
     - 949 (0)
     - +823.1
     - ``u_regs/dm_base_q`` to ``u_bias/u_table.u_pipe_copy.g_macro.g_row.g_column.g_kind.u_macro/ren_in``
   * - ``au_host_agent``
     - 10,282 (0)
     - +881.9
     - 10,252 (0)
     - +988.0
     - ``u_host_agent/evict_go_o`` to ``u_host_agent/clean_next_busy_q``
   * - ``au_regs``
     - 1,475 (0)
     - +1116.3
     - 1,472 (0)
     - +1060.0
     - ``u_regs/access_q`` to ``u_regs/u_errlog.count_o``
   * - ``au_maint``
     - 192 (0)
     - +1369.3
     - 192 (0)
     - +1369.3
     - ``u_maint/cmd_q`` to ``u_maint/walk_req_o``

Most of these paths start in another unit, at one of three registers. The
snoop engine's tracker table (``track_q``) starts the snoop request to the
arbiter, whose pick reaches the accelerator ports, the tag pipeline's S1,
the replay queue, the walker's step count and the home. The tag pipeline's
S3 register of the MSHR lookup (``s3_mshr_q``) starts the S3 decision,
which reaches the data array and the eviction buffer. The home's write
queue starts the memory port's worst path.

A unit run (``make synth-large UNIT=<module>``) times the unit's ports
against the budget of the constraint file, so a port path that fails there
tells you only that the unit misses that budget. The block run times the
same paths against their real drivers and loads. Three port paths of the large build
missed their budget in unit runs, and all three meet in the block.

- The arbiter missed by -86 ps from ``snoop_op_i`` and ``walk_op_i`` to
  ``issue_o``. In the block ``issue_o`` ends in the tag pipeline's S1, where
  no endpoint has less than +330.5 ps (+596.6 ps in the small build).
- The tag pipeline missed by -234 ps from the S1 window test to
  ``bias_read_o``. In the block no path into the bias block has less than
  +581.2 ps (+823.1 ps), and the worst starts at the register block's window
  base.
- The MSHR file missed by -123.6 ps from ``merge_id_i`` through the merge
  acceptance and stage B's merge count to the run queue. ``merge_id_i`` is
  driven straight from ``s3_mshr_q``, and in the block no endpoint of the
  MSHR file has less than +215.7 ps (+311.8 ps).

The next tables give each piece of the split for one instance, with the
pieces below it, as the summary's ``module`` lines print them, and how many
instances the block has. They are of the run before the changes to the home,
the tag pipeline, the MSHR file, the walker, the bias block and the register
block, and the summary of ``make synth`` prints the current figures. The data array's row includes its banks. Its own
logic has 18,089 cells and 2,025.3 µm² in the large build and 8,579 cells
and 1,084.3 µm² in the small one. The top, ``au_dcoh``, has 187 cells
(17.5 µm²) of its own in the large build and 169 (15.9 µm²) in the small one.

.. list-table:: Pieces of the large block, one instance each (``make synth``)
   :header-rows: 1
   :widths: 26 8 14 14 38

   * - Module
     - In block
     - Cells
     - Area (µm²)
     - Macros
   * - ``au_data_array`` (with its banks)
     - 1
     - 307,721
     - 897,939.1
     - 256 ``fakeram7_2048x39``
   * - ``au_data_bank``
     - 8
     - 36,204
     - 111,989.2
     - 32 ``fakeram7_2048x39``
   * - ``au_mshr``
     - 1
     - 286,714
     - 42,162.3
     - 24 ``fakeregfile_128x64``
   * - ``au_dm_home``
     - 1
     - 155,312
     - 22,499.8
     - 8 ``fakeregfile_64x64``
   * - ``au_axi_port``
     - 4
     - 114,080
     - 21,738.3
     - 16 ``fakeregfile_128x64``, 8 ``fakeregfile_64x64``
   * - ``au_mem_port``
     - 1
     - 109,567
     - 14,335.3
     - none
   * - ``au_evict``
     - 1
     - 65,734
     - 9,837.1
     - 24 ``fakeregfile_32x46``
   * - ``au_host_agent``
     - 1
     - 64,345
     - 8,467.2
     - none
   * - ``au_tag_pipe``
     - 1
     - 61,439
     - 63,792.5
     - 208 ``fakeregfile_128x64``
   * - ``au_snoop``
     - 1
     - 30,531
     - 4,333.8
     - none
   * - ``au_req_arb``
     - 1
     - 20,528
     - 2,828.1
     - none
   * - ``au_walk``
     - 1
     - 12,254
     - 1,833.1
     - none
   * - ``au_regs``
     - 1
     - 8,704
     - 1,282.9
     - none
   * - ``au_bias``
     - 1
     - 6,048
     - 5,057.2
     - 16 ``fakeregfile_128x64``
   * - ``au_maint``
     - 1
     - 1,687
     - 223.2
     - none

.. list-table:: Pieces of the small block, one instance each (``make synth``)
   :header-rows: 1
   :widths: 26 8 14 14 38

   * - Module
     - In block
     - Cells
     - Area (µm²)
     - Macros
   * - ``au_mshr``
     - 1
     - 250,788
     - 33,910.2
     - 4 ``fakeregfile_128x64``
   * - ``au_data_array`` (with its banks)
     - 1
     - 153,867
     - 118,860.0
     - 576 ``fakeram_512x8``
   * - ``au_data_bank``
     - 4
     - 36,322
     - 29,443.9
     - 144 ``fakeram_512x8``
   * - ``au_dm_home``
     - 1
     - 118,168
     - 16,308.3
     - 12 ``fakeregfile_32x46``
   * - ``au_evict``
     - 1
     - 70,731
     - 9,906.9
     - none
   * - ``au_axi_port``
     - 1
     - 69,302
     - 12,114.7
     - 12 ``fakeregfile_32x46``, 8 ``fakeregfile_64x64``
   * - ``au_host_agent``
     - 1
     - 61,097
     - 8,145.1
     - none
   * - ``au_mem_port``
     - 1
     - 56,674
     - 9,242.0
     - 6 ``fakeregfile_32x46``, 4 ``fakeregfile_64x64``
   * - ``au_tag_pipe``
     - 1
     - 42,175
     - 11,994.3
     - 24 ``fakeregfile_128x64``
   * - ``au_snoop``
     - 1
     - 30,278
     - 4,512.2
     - none
   * - ``au_req_arb``
     - 1
     - 19,604
     - 2,753.2
     - none
   * - ``au_regs``
     - 1
     - 8,902
     - 1,313.9
     - none
   * - ``au_walk``
     - 1
     - 6,751
     - 963.9
     - none
   * - ``au_bias``
     - 1
     - 3,766
     - 1,553.0
     - 4 ``fakeregfile_128x64``
   * - ``au_maint``
     - 1
     - 1,687
     - 223.2
     - none

Run times
---------

The earlier run synthesized every piece of both builds in one ``make
synth`` with three Yosys jobs at a time, which took 1 hour 11 minutes of
wall time from elaboration to the last summary. The eight cores of the
development machine were shared with layout, simulation and soak runs at a
load of 9 to 13. Elaboration took 37 s for the large build and 15 s for the
small one, and the split a few seconds. The repeated run took 23 minutes
from its first Yosys job to the last summary.

The table gives the Yosys job of each piece in the runs before the changes
to the home, the tag pipeline, the MSHR file, the walker, the bias block and
the register block. The rows of ``au_dm_home``, ``au_bias`` and ``au_dcoh``
are those of the repeated run. Every other row is that of the earlier run,
whose netlist the repeated run reused. On the design as shipped, ``make
synth`` with two Yosys jobs took 34 minutes for both builds, and the runs of
``make synth-large`` and ``make synth-small`` after the walker's change took
27 and 15 minutes, beside layout runs.

.. list-table:: Yosys job of each piece (``make synth``)
   :header-rows: 1

   * - Module
     - Large: wall
     - Large: CPU
     - Large: peak (MB)
     - Small: wall
     - Small: CPU
     - Small: peak (MB)
   * - ``au_mshr``
     - 21 min 46 s
     - 9 min 33 s
     - 963
     - 4 min 5 s
     - 4 min
     - 566
   * - ``au_axi_port``
     - 16 min 37 s
     - 7 min 24 s
     - 678
     - 2 min 47 s
     - 2 min 51 s
     - 451
   * - ``au_mem_port``
     - 15 min 18 s
     - 8 min 56 s
     - 1,082
     - 1 min 20 s
     - 1 min 15 s
     - 563
   * - ``au_tag_pipe``
     - 7 min 29 s
     - 3 min 29 s
     - 378
     - 1 min 42 s
     - 1 min 45 s
     - 289
   * - ``au_dm_home`` (repeated run)
     - 6 min 56 s
     - 4 min 26 s
     - 627
     - 2 min 47 s
     - 2 min 11 s
     - 437
   * - ``au_host_agent``
     - 4 min 54 s
     - 2 min 57 s
     - 339
     - 5 min 20 s
     - 2 min 7 s
     - 263
   * - ``au_evict``
     - 3 min 39 s
     - 2 min 15 s
     - 377
     - 4 min 26 s
     - 2 min 22 s
     - 281
   * - ``au_data_bank``
     - 3 min 28 s
     - 1 min 20 s
     - 294
     - 1 min 6 s
     - 1 min 8 s
     - 273
   * - ``au_req_arb``
     - 2 min 37 s
     - 1 min 28 s
     - 210
     - 1 min 7 s
     - 58 s
     - 210
   * - ``au_snoop``
     - 2 min 5 s
     - 1 min 4 s
     - 240
     - 2 min 16 s
     - 59 s
     - 243
   * - ``au_walk``
     - 1 min 22 s
     - 37 s
     - 177
     - 43 s
     - 16 s
     - 170
   * - ``au_data_array``
     - 1 min 2 s
     - 40 s
     - 232
     - 48 s
     - 21 s
     - 178
   * - ``au_regs``
     - 39 s
     - 29 s
     - 178
     - 29 s
     - 26 s
     - 178
   * - ``au_bias`` (repeated run)
     - 12 s
     - 9 s
     - 170
     - 10 s
     - 7 s
     - 166
   * - ``au_maint``
     - 8 s
     - 4 s
     - 161
     - 11 s
     - 5 s
     - 161
   * - ``au_dcoh`` (repeated run)
     - 2 s
     - 2 s
     - 166
     - 3 s
     - 2 s
     - 164

CPU time is user and system time together. The Yosys jobs of the earlier
run took 48 minutes of processor time in all for the large build and 22
minutes for the small one, and the three jobs of the repeated run took
4 min 37 s and 2 min 20 s. In the repeated run, joining and timing took
about 16 minutes for the large block and 10 minutes for the small one, with
only the slow corner loaded. Of that, linking the joined netlist took
1 min 15 s (3.9 GB peak) and 50 s (2.3 GB), and ``syn/timing.tcl`` with
``repair_design`` took the rest.

Earlier runs
------------

A flat Yosys run of the whole block did not finish on the development
machine, so the block is split by unit (see Whole-block runs). The large
MSHR file did not finish ABC as one flat netlist with either script, so its
sub-modules are kept apart and it is mapped with the area script. The
memory port's speed script ran for over 70 minutes in the large build
without an end, so the memory port is mapped with the area script as well.
The first timing run of the small block ran out of memory with both corners
loaded, and the block is now timed at the slow corner alone.

The whole-block runs before the design as shipped found failing paths
between units, which a unit run cannot show. The small block met 450 MHz
in its third and fifth runs (+214.7 ps and +95.1 ps), and the large block
first met it on the design before the stall-gated flip preempt (+48.6 ps).
The table gives each failing path with the change that removed it.

.. list-table:: Failing paths of earlier whole-block runs
   :header-rows: 1
   :widths: 34 18 48

   * - Path
     - Build, worst slack, failing endpoints
     - Change
   * - From the MSHR file's memory queue head through the memory port's
       accept into the eviction buffer's RAM read registers, the home and
       the memory port's queues
     - Small, -469.9 ps, about 2,700
     - The MSHR file presents its memory reads from a one-entry output
       register, so the memory port's arbitration starts at flops (see
       Interface notes in the MSHR file guide).
   * - From the MSHR file's T-stage entry index (``t_id_q``) into the
       port's reorder buffer
     - Small, -136.7 ps, about 2,630
     - Not found again in the next run, which had the registered fill tag
       write and the RAM copies of the MSHR file's wide fields (see Entry
       reads in the MSHR file guide).
   * - From the walker's range register through the range compare of every
       candidate into the port, the arbiter's replay queue and the MSHR file
     - Small, -134.6 ps, about 1,410
     - The range compare has its own stage. S2 compares every way with the
       range, and S3 reads the registered result (see S3 decision for walk
       steps in the walker and maintenance engine guide).
   * - From ``s3_mshr_q`` through the S3 decision, the eviction buffer's
       ready and the MSHR allocation into the send queue, ending at the read
       register of the send-information copy, which was bypassed for a read
       in the allocation cycle
     - Small, -132.0 ps, 168
     - A new entry joins the send queue or the memory queue one cycle after
       its allocation, so the copies have no bypass (see Entry reads in the
       MSHR file guide). While the send queue is empty the request is shown
       from the allocation register, because the later request lowered the
       small build's read-miss rate from 0.499 to 0.495.
   * - From the MSHR file's data FIFO read pointer to the storage of the
       run queue (192 entries)
     - Large, -312.0 ps with 2,884, then -410.3 ps with 1,914 once the send
       stage was back
     - The data FIFO's head and runner stages B and C read their entry
       through one-hot select registers, and the run queue places its
       pushes from its registered tail and count (see Entry selects and
       queue writes in the MSHR file guide).
   * - From the tag pipeline's S3 operation register to the pending table
       of the port's write response path
     - Large, -159.7 ps with 832, then -67.6 ps with 164
     - A line completion is registered at the port input, and the write
       response table counts it a cycle later (see Latency and throughput
       in the accelerator ports guide).
   * - From the MSHR file's allocation list row register through the
       runner's fill request and the data array's fill ready into the run
       queue's push of a requeued entry
     - Large, -40.3 ps with 171
     - The run queue takes a data delivery and a requeue from registers a
       cycle later (see the MSHR file guide).
   * - From ``s3_mshr_q`` through the S3 decision and the eviction buffer's
       answer into the walker's hold address, the MSHR file's entry
       allocation, the home's tracker state and the arbiter's replay queue
     - Large, -119.4 ps with 19,821, then -59.9 ps with 1,182 once an MSHR
       allocation was applied last in the entry update
     - The eviction buffer answers every kind of allocation from its
       registers, and S3 picks the answer for its own allocation (see
       Eviction buffer in the eviction buffer and host agent guide).

Unit runs of the large build found one more path. The arbiter's compare
with the pending fill tag write missed the port budget by -341 ps. The MSHR
file now registers its fill tag write, and the arbiter loads its copy from
the same next value (see Fill tag writes in the request arbiter and tag
pipeline guide).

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
   * - Home trackers, M2S request credits, M2S request-with-data credits
     - 4, 2, 2
     - 32, 16, 8
   * - Bias table granules
     - 256
     - 16,384
   * - Memory write slots
     - 4
     - 16

The layout configuration builds arrays of more than 1,024 bits from the
platform's macros, where the shipped builds keep up to 4,096 bits in flops
(``FlopMaxBits`` in ``au_ram_macro_pkg``, lowered when ``AU_BUILD_PNR`` is
defined). The layout configuration's few slots bring the line-wide arrays
under 4,096 bits, and at the shipped limit they would be built from flops
although the shipped builds hold them in macros. The table lists every
array of the RAM wrappers and where each build keeps it.

.. list-table:: RAM wrapper arrays
   :header-rows: 1

   * - Array
     - Layout size
     - Layout
     - Small build
     - Large build
   * - Data bank rows
     - 64 x 576 per bank
     - Macros
     - Macros
     - Macros
   * - Tag rows
     - 64 x 100
     - Macros
     - Macros
     - Macros
   * - Memory port first beats
     - 64 x 256, 32 x 256
     - Macros
     - Macros
     - Not present
   * - Reorder buffer, write buffer data
     - 8 x 512 each
     - Macros
     - Macros
     - Macros
   * - Home line buffer
     - 4 x 512
     - Macros
     - Macros
     - Macros
   * - Eviction victim and write data
     - 4 x 512 each
     - Macros
     - Flops
     - Macros
   * - Snoop buffer
     - 2 x 512
     - Flops
     - Flops
     - Flops
   * - Write buffer mask
     - 8 x 64
     - Flops
     - Flops
     - Flops
   * - Bias table copies
     - 4 x 64 each
     - Flops
     - Macros
     - Macros
   * - MSHR merge list
     - 8 x 12
     - Flops
     - Macros
     - Macros
   * - MSHR entry tables (five)
     - 4 x 46 to 4 x 64
     - Flops
     - Flops
     - Macros
   * - Pseudo-LRU bits
     - 64 x 1
     - Flops
     - Flops
     - Macros

The last four rows stay in flops in the layout configuration although a
shipped build holds them in macros. Each holds 64 to 256 bits, which would
fill a small part of the smallest macro (32 words).

``syn/pnr/config.mk`` includes ``syn/config.mk`` and uses the
same constraint file, so the clocks (450 MHz core, 100 MHz APB), the
separate minimum and maximum delays on every port and the corners
(``CORNERS = WC BC``) are those of synthesis. It adds the define, a core
utilization of 30%, a placement density of 0.55, pins at least one track
apart, and a margin of 20 ps for the flow's setup and hold repair. When the
unit being laid out has a settings file of its own in ``syn/pnr/`` (for
example ``au_evict.mk``), the flow reads it last. These files hold the
following settings.

.. list-table:: Settings of single units
   :header-rows: 1

   * - Unit
     - Settings
     - Reason
   * - ``au_maint``, ``au_mem_write_table``, ``au_req_arb``, ``au_bias``
     - Hold margin of 65, 55, 50 and 40 ps, and for the maintenance engine
       and the bias block hold buffers up to 100% of the instances
     - Their clock trees start before the port clock's 100 ps at the fast
       corner (see Port clock). With the raised margin the repair of the
       maintenance engine and the bias block stopped at the default limit
       of 20%.
   * - ``au_req_arb``
     - Pins at least three tracks apart
     - At one track, detailed routing kept two spacing violations between
       the clock pin and its neighbours through 27 passes.
   * - ``au_walk``
     - Hold margin of 65 ps, hold buffers up to 60% of the instances
     - Its clock tree starts before the port clock's 100 ps, and its
       registered outputs need the margin as well (see Port clock). At
       40 ps and the default 20% the repair stopped at its buffer limit.
   * - ``au_snoop``, ``au_host_agent``, ``au_mem_master_cache``,
       ``au_mem_master_host``
     - Hold margin of 65 ps, and for the snoop engine hold buffers up to 60%
       of the instances
     - Registered outputs hold against 100 ps of port clock latency, and
       the repair after global routing sees the clock tree later than the
       extracted layout (see Port clock).
   * - ``au_tag_pipe``
     - Hold buffers up to 100% of the instances, hold margin of 65 ps, die
       of 175 µm by 175 µm, pins at least three tracks apart
     - 1,534 endpoints fail hold after clock tree synthesis, and their
       repair to the margin, which the registered outputs need (see Port
       clock), stopped at 60% of the instances (8,494 buffers). At 30%
       utilization global routing then ended congested, so the die is sized
       for the 4,271 pins and the buffers, as for the MSHR file.
   * - ``au_evict``
     - Hold buffers up to 40% of the instances, a fixed die of 125 µm by
       125 µm, macros kept 8 µm inside the die edge (``RTLMP_FENCE_LX`` to
       ``RTLMP_FENCE_UY``)
     - 2,335 endpoints fail hold after clock tree synthesis, most of them
       at the data inputs of the victim macros, and their repair takes
       8,048 buffers, more than the default 20%. With the macros against the
       edge, global routing overflowed in the strips between them and the
       pins. The die is the one that 30% utilization gave.
   * - ``au_regs``
     - Hold buffers up to 100% of the instances, hold margin of 65 ps
     - 606 endpoints fail hold after clock tree synthesis, the APB outputs
       need 500 ps of hold delay each, and the registered core outputs need
       the margin (see Port clock).
   * - ``au_dm_home``
     - Hold buffers up to 100% of the instances, core utilization of 20%,
       placement density of 0.45, detailed placement distance of 100 µm,
       global routing that passes a remaining overflow on to detailed
       routing (``-allow_congestion`` in ``GLOBAL_ROUTE_ARGS``), pins at
       least three tracks apart
     - About 4,000 endpoints fail hold after clock tree synthesis, by up to
       364 ps, and the repair stopped at the default 20% with 58% of the
       total negative slack left. With the raised limit it takes about
       30,000 buffers, which detailed placement could not place at 30% and
       0.55. At the lower density and the longer distance every cell is
       placed, and global routing then left an overflow of 21 tracks (see
       Layout results). With the pins one track apart, detailed routing
       left two spacing violations on M5 between ``clk_i`` and its
       neighbours at the die's edge.
   * - ``au_host_agent``
     - Die of 155 µm by 155 µm, pins at least three tracks apart, hold
       buffers up to 100% of the instances
     - The 3,224 pins set the die edge. With its pins two tracks apart,
       the router still had 4,580 violations among them in its second
       pass. The edge now gives every pin four tracks (48 nm on M4 and M5).
       2,842 endpoints fail hold after clock tree synthesis, and their
       repair takes 8,378 buffers, more than the default 20%.
   * - ``au_mshr``
     - Die of 170 µm by 170 µm, pins at least three tracks apart, hold
       buffers up to 80% of the instances, hold margin of 65 ps
     - The 4,080 pins set the die edge. The die of 30% utilization leaves
       them about two tracks each, and a die of 200 µm needed six levels of
       clock buffers. The repair takes about 17,000 hold buffers at the
       raised margin, which covers the registered outputs (see Port clock).
   * - ``au_data_array``
     - Banks left out of synthesis, their pins made ports of the array
       (``syn/pnr/au_data_array.tcl``), die of 390 µm by 390 µm, pins at
       least three tracks apart
     - The whole array is past what routes here, and a bank is laid out
       as a unit of its own (``au_data_bank``). The array's logic then
       has 8,008 pins for 9,519 cells, so its pins set the die edge.
   * - ``au_data_array``
     - Pins of each line data and mask bit placed together, in one of
       sixteen intervals of the die edge (``IO_CONSTRAINTS``,
       ``syn/pnr/au_data_array_pins.tcl``)
     - The array's data paths run from its input pins to its output pins,
       and the pin placer had put the two ends of a path on opposite edges
       of the 390 µm die (see Layout results).
   * - ``au_data_array``
     - Hold buffers up to 100% of the instances
     - The clock tree of the wide die starts at 328 ps at the fast corner,
       and the inputs from the banks and the requests fail hold by up to
       600 ps. With the outputs registered, the line-wide results of the
       banks end at flops as well, and at 40% the repair stopped at its
       limit (10,859 buffers) with hold still failing.
   * - ``au_data_bank``
     - Hold buffers up to 100% of the instances, core utilization of 20%,
       placement density of 0.45
     - 3,134 endpoints of the bank queue fail hold after clock tree
       synthesis, and their repair takes 27,974 buffers. The lower density
       leaves the buffers room, because detailed placement could not place
       the home's buffers at 30% and 0.55.
   * - ``au_axi_port``
     - Hold buffers up to 100% of the instances, core utilization of 20%,
       placement density of 0.45, detailed placement distance of 100 µm
       (``AU_DPL_MAX_DISPLACEMENT``)
     - About 3,700 endpoints fail hold after clock tree synthesis, most of
       them at the data inputs of the reorder and write data macros, and
       their repair takes 8,000 to 14,000 buffers. The lower density and
       the longer distance were set for the 18,793 buffers of the earlier
       constraints, when detailed placement could not place 471 of them at
       the tool's default distance of about 27 µm, and were kept.
   * - ``au_axi_port``
     - Each line-wide bus on an edge of its own, its bits spread along the
       edge (``IO_CONSTRAINTS``, ``syn/pnr/au_axi_port_pins.tcl``)
     - With the pins placed freely, global routing overflowed in the corner
       of the write data macros among the write data buses (see Layout
       results).
   * - ``au_mem_master_cache``, ``au_mem_master_host``,
       ``au_mem_write_table``
     - The memory master ``au_mem_master`` or the write table
       ``au_mem_write_table`` as the top, with the parameters that the memory
       ports give it (``VERILOG_TOP_PARAMS``), hold buffers up to 100% of the
       instances
     - The whole memory ports are past 40,000 cells, so each master and the
       write table are laid out as units of their own. Their ports feed their
       storage directly, as in the host agent, whose repair needed more than
       the default 20%.

The timing repair after clock tree synthesis stops with an error once its
hold buffers reach a share of the design's instances (20% by default). A
unit laid out alone can reach that limit, because most of its inputs need
hold buffers (see below). You can raise the limit with
``HOLD_BUFFER_PERCENT``, which ``syn/pnr/cts_hold.tcl`` passes to the repair
(``-max_buffer_percent``). You can lower the hold margin with
``HOLD_SLACK_MARGIN``. Neither setting lets a negative hold slack pass the
summary. ``AU_DPL_MAX_DISPLACEMENT``, also read by ``syn/pnr/cts_hold.tcl``,
sets how far the detailed placement of that step may move a cell, in µm.

You can run the layout with the following targets. Each run writes the flow's
folders under ``build/pnr/`` in a variant named after its top module.

.. code-block:: sh

   make pnr                       # every unit in PNR_UNITS, one after another
   make pnr-au_tag_pipe           # one unit as the top
   make pnr-au_data_array         # the data array's logic, without the banks
   make pnr-au_data_bank          # one data bank
   make pnr-tree-au_evict         # the unit's clock tree only, without repair
   make pnr-synth                 # synthesize the whole layout configuration
   make pnr NUM_CORES=3           # threads of each flow step (2 by default)
   make pnr-au_mshr HOLD_SLACK_MARGIN=0 HOLD_BUFFER_PERCENT=40

After the final report, ``syn/pnr_corners.tcl`` loads the finished layout
with its extracted parasitics, counts the signal and clock nets and those
with routed wires, and writes the worst setup and hold slack of each corner
to ``au_corners.rpt``, with recovery and removal checks included.
``syn/pnr_report.py`` then prints the summary. It reads the router's last
violation count from its log and checks it against the violations listed in
``5_route_drc.rpt``. It fails when a report is missing or holds a line it
cannot parse, and it fails the run when a net is left unrouted, a DRC
violation remains or a slack is negative at either corner. Both summaries
read the Yosys statistics with the same reader, in
``syn/report_common.py``, so a synthesis of the layout configuration is
counted as ``make synth`` counts it.

Port clock
----------

A unit laid out alone builds a clock tree of its own, and its flops and
macros see the clock tens to hundreds of picoseconds after it enters
``clk_i``, by unit and corner. In the block, the flops that drive the unit's inputs and take its
outputs hang on the same tree. The layout flow therefore sets
``AU_PORT_CLOCK_LATENCY`` to 100 ps in ``syn/pnr/config.mk``, and the
constraint file times every core port of the unit against the virtual clock
``core_clk_tree``, whose source latency is that figure. The port delays
themselves do not change. ``make synth`` does not set the variable, so
synthesis keeps the ideal port clock.

The figure comes from the clock trees of the units, built without the timing
repair that follows clock tree synthesis (``make pnr-tree-<unit>``, below).
Every unit of more than 8,000 cells has its earliest sink at 101.6 ps or
later at the fast corner, and every unit has it at 111.2 ps or later at the
slow corner. The larger units' trees start far later, so their inputs still
need hold buffers (see Layout results). These figures take their parasitics
from the placement, and the extracted layouts put the same trees about 40%
earlier: at the fast corner the eviction buffer's earliest sink is at 118.9
ps against 185.9 ps, the MSHR file's at 134.1 ps against 225.5 ps and the
host agent's at 130.6 ps against 207.9 ps. A unit whose tree starts near
100 ps in the table may therefore start before it once routed, and the
second hold check below covers that case.

.. list-table:: Clock tree insertion delay without timing repair (``make pnr-tree-<unit>``)
   :header-rows: 1

   * - Unit
     - Fast corner (``BC``), earliest to latest sink
     - Slow corner (``WC``), earliest to latest sink
   * - ``au_maint``
     - 59.5 to 73.2 ps
     - 111.2 to 132.3 ps
   * - ``au_mem_write_table``
     - 65.8 to 76.7 ps
     - 120.6 to 135.8 ps
   * - ``au_req_arb``
     - 72.4 to 93.9 ps
     - 124.7 to 150.4 ps
   * - ``au_bias``
     - 84.1 to 102.5 ps
     - 139.3 to 163.8 ps
   * - ``au_walk``
     - 84.7 to 101.5 ps
     - 138.1 to 161.3 ps
   * - ``au_regs``
     - 101.6 to 146.6 ps
     - 165.7 to 220.0 ps
   * - ``au_snoop``
     - 108.0 to 134.6 ps
     - 178.2 to 210.2 ps
   * - ``au_tag_pipe``
     - 112.4 to 169.3 ps
     - 189.6 to 260.7 ps
   * - ``au_evict``
     - 185.9 to 265.5 ps
     - 260.5 to 371.5 ps
   * - ``au_host_agent``
     - 207.9 to 319.5 ps
     - 311.2 to 443.2 ps
   * - ``au_mshr``
     - 225.5 to 340.7 ps
     - 333.6 to 461.4 ps
   * - ``au_axi_port``
     - 235.5 to 336.3 ps
     - 356.3 to 480.5 ps
   * - ``au_data_array`` (own logic)
     - 328.2 to 575.4 ps
     - 482.2 to 769.4 ps

The five smallest units have trees that start before 100 ps at the fast
corner. Their settings raise the margin of the hold repair
(``HOLD_SLACK_MARGIN``, 20 ps by default) by the difference, rounded up to
5 ps, so that their inputs also hold against their own earliest sink.

=========================== ================ ============
Unit                        Earliest sink    Hold margin
=========================== ================ ============
``au_maint``                59.5 ps          65 ps
``au_mem_write_table``      65.8 ps          55 ps
``au_req_arb``              72.4 ps          50 ps
``au_bias``                 84.1 ps          40 ps
``au_walk``                 84.7 ps          40 ps
=========================== ================ ============

The port clock also moves the hold check of every output by its latency. A
registered output must now hold until 211 ps after the clock edge (100 ps of
latency and 111 ps of minimum output delay), against 111 ps before, and
its flop's own tree gives it only part of that. The repair after global
routing sees the unit's tree later at the fast corner than the extracted
layout does, by 33 ps in the eviction buffer and 44 ps in the MSHR file
(in the MSHR file 63 ps against 43 ps at the root buffer alone). An output
that the repair leaves at its 20 ps margin can therefore fail after
routing, and the MSHR file's and the host agent's did. The settings of
these two units, the snoop engine, the walker, the tag pipeline, the
register block and the memory masters raise the margin to 65 ps.

The margin only steers the repair. The check that counts is made on the
finished layout of every unit: where the unit's earliest sink at a corner,
read from its extracted layout, is earlier than 100 ps,
``syn/pnr_corners.tcl`` times hold again with the port clock's latency
lowered to that sink, and the summary prints that slack and fails the
layout if it is negative. Otherwise the summary prints only the insertion
delay.

``make pnr-tree-<unit>`` builds a unit's clock tree in the variant
``tree_<unit>``, with the timing repair of the clock tree step skipped
(``SKIP_CTS_REPAIR_TIMING=1``), and prints the insertion delay of the
earliest and the latest sink at both corners, with parasitics estimated from
the placement. It runs synthesis, floorplan, placement and clock tree
synthesis only, in 2 to 18 minutes. A full layout writes the same reports,
``au_clock_tree_WC.rpt`` and ``au_clock_tree_BC.rpt``, from its extracted
parasitics.

Layout results
--------------

The whole layout configuration of the design as shipped synthesizes to
265,775 cells with the flow's area script (``make pnr-synth ABC_AREA=1``,
about 7 minutes and 3.9 GB), of which 120 are macros (48
``fakeram7_64x25``, 66 ``fakeregfile_32x46``, 6 ``fakeregfile_64x64``),
with 47,719.3 µm² of cell and macro area. Before
the line-wide arrays moved into macros it was 337,008 cells. About 30,000
cells route here in an hour, so ``make pnr`` lays out the units one by
one. The cell and pin counts below come from the flow's synthesis of each
unit as the top (``make pnr-<unit>``). The result is that of the layout
against the port clock where one has been made (see below), and otherwise
that of the earlier runs, which timed the ports against an ideal clock.

.. list-table:: Units at the layout sizes
   :header-rows: 1

   * - Unit
     - Cells (macros)
     - Pins
     - Result
   * - ``au_maint``
     - 1,689
     - 201
     - Met with the port clock
   * - ``au_mem_write_table``
     - 2,792
     - 609
     - Met with the port clock
   * - ``au_req_arb``
     - 5,328
     - 1,019
     - Met with the port clock (second run, pins three tracks apart)
   * - ``au_walk``
     - 8,066
     - 644
     - Met with the port clock
   * - ``au_bias``
     - 7,164
     - 572
     - Met with the port clock
   * - ``au_regs``
     - 9,228
     - 1,027
     - Met with the port clock (second run of the design as shipped, pins three tracks apart)
   * - ``au_snoop``
     - 9,105
     - 1,993
     - Met with the port clock
   * - ``au_data_array`` (logic)
     - 9,519
     - 8,008
     - Missed with the port clock: setup at the returns in two attempts,
       and hold at the new output registers in a third run of the
       registered design
   * - ``au_tag_pipe``
     - 9,910 (2)
     - 4,296
     - Met with the port clock (on a die of 175 µm)
   * - ``au_evict``
     - 16,443 (24)
     - 3,823
     - Met with the port clock
   * - ``au_mem_master_host``
     - 19,886 (6)
     - 3,015
     - Met with the port clock (from clock tree synthesis with a margin
       of 65 ps)
   * - ``au_mshr``
     - 20,075
     - 4,096
     - Missed on the design as shipped: global routing ended with an
       overflow in two runs (see below). The design before the run queue's
       late pushes met with the port clock
   * - ``au_host_agent``
     - 22,597
     - 3,224
     - Met with the port clock (second run)
   * - ``au_mem_master_cache``
     - 23,078 (4)
     - 3,656
     - Met with the port clock (from clock tree synthesis with a margin
       of 65 ps)
   * - ``au_axi_port``
     - 31,248 (24)
     - 2,558
     - Met
   * - ``au_data_bank``
     - 33,190 (24)
     - 2,486
     - Met with the port clock
   * - ``au_dm_home``
     - 39,089 (12)
     - 4,176
     - Met with the port clock (second run of the design as shipped, pins
       three tracks apart)

With the line-wide arrays in macros the port fell from 83,558 cells to
31,192 and the eviction buffer from 43,970 to 16,510, so both are laid out
whole. The data array stays at 58,351 cells, because its banks were in
macros already. Most of its cells are in the bank queues, which hold four
646-bit operations each in flops, as in the shipped builds. The array is
therefore laid out as one bank (``au_data_bank``) and its own logic
(``au_data_array`` with the banks left out). The table gives the largest
sub-modules of these units from a synthesis that keeps the hierarchy
(``SYNTH_HIERARCHICAL=1``), whose totals are higher than those of the flat
synthesis.

.. list-table:: Largest sub-modules
   :header-rows: 1

   * - Unit
     - Sub-module
     - Cells
   * - ``au_data_array``
     - Bank queue (``au_data_queue``), each of two
     - 24,681 and 26,694
   * - ``au_data_array``
     - Bank logic with SECDED, each of two
     - 7,424 and 7,414, and eight decoders of 404 to 461
   * - ``au_data_array``
     - Bank RAM wrapper (read data hold), each of two
     - 1,893
   * - ``au_data_array``
     - Array logic and arbiters
     - 5,771
   * - ``au_axi_port``
     - Reorder buffer, and its order table
     - 8,139 and 6,573
   * - ``au_axi_port``
     - Write response order table
     - 6,584
   * - ``au_axi_port``
     - Write data, and its address and operation queues
     - 5,466, 1,994 and 1,331
   * - ``au_evict``
     - Entry logic
     - 12,558
   * - ``au_evict``
     - Memory request (``au_evict_memory``)
     - 3,870
   * - ``au_dm_home``
     - Home logic
     - 6,297
   * - ``au_dm_home``
     - Intake, and its request-with-data buffer
     - 1,507 and 5,748
   * - ``au_dm_home``
     - Send, and its data response queue
     - 1,589 and 4,736
   * - ``au_dm_home``
     - Issue
     - 4,868

The memory ports synthesize to 45,350 cells as the top, past 40,000, so they
are laid out as their parts. Each master is ``au_mem_master`` as the top with
the parameters that the ports give it (three clients and 64 read slots for the
cache path, two clients and 32 read slots for the host path), and the write
table is ``au_mem_write_table`` with its four slots and five address checks.
The ports' own same-line compare between the clients and the masters is
combinational and is not laid out apart. Laying out the ports with the
masters left out, as for the data array, would give 13,294 pins, which would
need a die of about 640 µm.

The earlier runs timed every port against the ideal core clock. Five units
missed the layout requirement then, each at inputs that its ports drive
straight into flops or macros, which failed hold after clock tree synthesis
by up to the unit's insertion delay. Their hold repair needed 8,909 buffers
in the eviction buffer and 11,745 in the data array's logic, where it
stopped at its limit with hold still failing, 20,531 in the MSHR file and
18,793 in the accelerator port, after which global routing ended with
congestion, and 29,940 in the home, whose global routing then failed as
well. The runs below replace the earlier figures of the units laid out
again. They were made with the port clock (see Port clock) and the settings
in ``syn/pnr/`` as committed. Every unit has now been laid out against the port clock.

The home, the tag pipeline, the MSHR file, the walker, the maintenance
engine, the bias block and the register block changed in the design as
shipped and were laid out again, and their rows give those runs. The home
and the MSHR file changed once more, with the home's memory answers and the
run queue's late pushes, and their last rows are of that design. The home
meets, and the MSHR file did not get past global routing (see below). The
memory masters and the write table did not change, so their layouts stand,
as do those of the units that did not change. These runs went
up to global routing on one or two threads, up to three at a time, and then
through detailed routing one at a time, on two threads for the four small
units and seven for the others, beside whole-block synthesis, simulation and
CI runs.

Each unit was run in two steps on the shared eight-core machine: the flow
up to global routing on two threads, then ``make pnr-<unit> NUM_CORES=4``
for detailed routing, the final report and the summary. At most two flows
ran at a time, and never two detailed routings, beside simulation runs of
two to four jobs, at a load of 6 to 10. The later runs of the maintenance
engine, the bias block, the walker, the register block, the arbiter, the tag
pipeline, the memory masters and the home were made the same way, with
detailed routing on four threads and from the tag pipeline on seven, beside
simulations and a whole-block synthesis that ran at a lower priority. Times
are wall times of one step.

.. list-table:: Unit layouts with the port clock
   :header-rows: 1
   :widths: 16 24 16 16 28

   * - Unit
     - Run
     - Clock tree, fast and slow corner (ps)
     - Hold buffers after clock tree synthesis
     - Global and detailed routing
   * - ``au_evict``
     - Second, on a fixed die of 125 µm with the macros 8 µm inside its
       edge
     - 118.9 to 173.7, 190.3 to 282.9
     - 8,048 (+11.8% area) for 2,335 endpoints, worst -129.4 ps
     - No overflow and 271,943 µm in 5 minutes, then 27 minutes and 10.1 GB
   * - ``au_evict``
     - First on the design as shipped, with up to 40% hold buffers on the
       die of 125 µm
     - Not measured
     - Stopped at the 40% limit (9,302 buffers)
     - Not run
   * - ``au_evict``
     - Second on the design as shipped, with up to 60% hold buffers on the
       die of 125 µm
     - Not measured
     - 9,410
     - Overflow of 128 tracks (at most 3 on one edge of a cell). Not
       routed in detail
   * - ``au_evict``
     - Third on the design as shipped, with the settings in ``syn/pnr/``:
       a die of 132 µm, and global routing handing its overflow of 6
       tracks on to detailed routing
     - 118.3 to 183.0, 190.6 to 298.0
     - 9,305 for 2,350 endpoints
     - Overflow of 6 tracks and 331,229 µm in 17 minutes, then 23 minutes
       and 13.1 GB to no violation
   * - ``au_mshr``
     - On the design before the run queue's late pushes, with the settings
       in ``syn/pnr/``
     - 135.4 to 196.3, 226.1 to 302.9
     - 17,179 (repair count), and 546 more after global routing
     - No overflow and 321,825 µm, then 23 minutes and 19.3 GB
   * - ``au_mshr``
     - First on the design as shipped, with the settings in ``syn/pnr/``
     - Not measured
     - Not measured
     - Overflow of 270 tracks (at most 10 on one edge of a cell) and
       342,095 µm. Not routed in detail
   * - ``au_mshr``
     - Second on the design as shipped, on a die of 176 µm with the
       overflow handed on to detailed routing and no repair after global
       routing
     - Not measured
     - Not measured
     - Overflow of 141 tracks (at most 6), which the flow's incremental
       global routing after power recovery then refused. Not routed in
       detail
   * - ``au_mshr``
     - Third on the design as shipped, with the settings in ``syn/pnr/``
       and its line-wide buses spread over the four edges
     - 129.7 to 180.8, 218.6 to 287.9
     - 9,943 for 3,344 endpoints, and 698 more after global routing
     - No overflow and 386,889 µm in 21 minutes, then 78 minutes and
       17.7 GB
   * - ``au_mem_write_table``
     - First, at 30% utilization with a hold margin of 55 ps
     - 58.1 to 66.7, 113.4 to 128.0
     - 2,497 (+43.5% area) for 251 endpoints, worst -76.9 ps
     - No overflow and 32,382 µm in 1 minute, then 4 minutes and 2.8 GB
   * - ``au_axi_port``
     - Second, with each line-wide bus on an edge of its own
     - 137.7 to 248.5, 215.6 to 369.3
     - 13,752 (+14.1% area) for 3,804 endpoints, worst -330.7 ps
     - No overflow and 477,748 µm in 8 minutes, then 41 minutes and 20.3 GB
   * - ``au_host_agent``
     - First, on its die of 155 µm
     - 130.6 to 176.6, 217.6 to 279.4
     - 3,076 (+6.5% area) for 2,434 endpoints, worst -196.6 ps
     - No overflow and 280,513 µm in 6 minutes, then 27 minutes and 15.0 GB
   * - ``au_host_agent``
     - Second, from clock tree synthesis with a hold margin of 65 ps
     - 132.0 to 177.1, 220.1 to 279.9
     - 10,941 (+23.2% area) for 3,983 endpoints
     - No overflow and 292,606 µm, then 25 minutes and 16.5 GB
   * - ``au_snoop``
     - Second, up to 60% hold buffers with a hold margin of 65 ps
     - 81.8 to 103.6, 148.5 to 180.7
     - 6,806 (+32.8% area) for 2,497 endpoints
     - No overflow and 66,972 µm, then 15 minutes and 6.8 GB
   * - ``au_data_bank``
     - First, at the default margin (outputs at +85.0 ps after global
       routing)
     - 122.3 to 220.4, 163.8 to 349.4
     - 14,957 (+16.4% area) for 2,709 endpoints, worst -235.3 ps
     - No overflow and 363,824 µm in 8 minutes, then 31 minutes and 19.4 GB
   * - ``au_data_array`` (own logic)
     - Second, with the pins of each data bit placed together
     - Not measured
     - 8,554, and 591 more after global routing
     - No overflow and 272,072 µm in 11 minutes, then not run
   * - ``au_maint``
     - On the design as shipped, with the settings in ``syn/pnr/``
     - 51.6 to 73.5, 104.0 to 134.0
     - 1,290 (repair count), and 1 more after global routing
     - No overflow and 11,011 µm, then 5 minutes and 1.7 GB
   * - ``au_bias``
     - On the design as shipped, with the settings in ``syn/pnr/``
     - 64.4 to 78.9, 120.4 to 141.2
     - 1,751 (repair count), and 11 more after global routing
     - No overflow and 45,113 µm, then 12 minutes and 3.3 GB
   * - ``au_walk``
     - On the design as shipped, with the settings in ``syn/pnr/``
     - 81.3 to 94.6, 144.2 to 164.9
     - 2,932 for 1,300 endpoints, and 72 more after global routing
     - No overflow and 50,068 µm, then 24 minutes and 4.3 GB
   * - ``au_regs``
     - Second on the design as shipped, with the pins three tracks apart. The first kept one spacing violation between ``pclk_i`` and its neighbour through sixteen passes and was stopped
     - 81.8 to 106.2, 146.2 to 184.2
     - 4,968 (repair count), and 83 more after global routing
     - No overflow and 87,061 µm, then 23 minutes and 4.8 GB
   * - ``au_data_array`` (own logic)
     - Third, with the outputs registered, up to 40% and then 100% hold
       buffers
     - Not measured
     - 3,028 endpoints, worst -600.1 ps. At 40% stopped at 10,859
       buffers, at 100% ended at +72.9% area with hold failing by up to
       428.0 ps
     - Stopped in global routing
   * - ``au_req_arb``
     - First, with the pins one track apart
     - Not measured
     - 636 (repair count), and 3 more after global routing
     - No overflow and 48,651 µm, then stopped in detailed routing after
       27 passes with two spacing violations between the clock pin and
       its neighbours
   * - ``au_req_arb``
     - Second, with the pins three tracks apart
     - 62.5 to 79.9, 117.0 to 140.2
     - 537 (repair count), and 33 more after global routing
     - No overflow and 52,333 µm, then 7 minutes and 3.9 GB
   * - ``au_tag_pipe``
     - On the design as shipped, on a die of 175 µm with the pins three tracks apart
     - 164.2 to 219.5, 269.6 to 375.1
     - 7,177 for 1,572 endpoints, and 196 more after global routing
     - No overflow and 372,646 µm, then 36 minutes and 17.0 GB
   * - ``au_mem_master_host``
     - Second, up to 100% hold buffers with a hold margin of 65 ps
     - 133.1 to 163.8, 229.3 to 272.6
     - 12,483 (repair count), and 1,613 more after global routing
     - No overflow and 179,617 µm, then 16 minutes and 11.6 GB
   * - ``au_mem_master_cache``
     - Second, up to 100% hold buffers with a hold margin of 65 ps
     - 128.2 to 172.6, 181.7 to 276.8
     - 13,625 (repair count), and 1,034 more after global routing
     - No overflow and 248,361 µm, then 23 minutes and 13.6 GB
   * - ``au_dm_home``
     - First on the design as shipped, at 20% utilization, up to 100% hold
       buffers
     - 145.6 to 227.6, 231.7 to 377.5
     - Not recorded
     - Then 2 spacing violations left by detailed routing (``clk_i``
       beside ``host_line_i`` on M5)
   * - ``au_dm_home``
     - Second on the design as shipped, with the pins three tracks apart
     - 151.1 to 244.4, 240.1 to 391.5
     - 18,796 (repair count) for 3,391 endpoints
     - No overflow and 548,261 µm, then 57 minutes and 23.3 GB (4
       threads, beside other runs, with swap)

.. list-table:: Layout results with the port clock
   :header-rows: 1

   * - Unit
     - Routed nets
     - DRC
     - Slow corner setup, hold (ps)
     - Fast corner setup, hold (ps)
     - Result
   * - ``au_evict``
     - 32,966 of 32,966
     - 0
     - +258.7, +81.8
     - +604.9, +6.6
     - Met (third run of the design as shipped)
   * - ``au_mshr``
     - 35,949 of 35,949
     - 0
     - +64.4, +112.4
     - +492.3, +12.2
     - Met (third run of the design as shipped, with its line-wide buses
       spread over the four edges)
   * - ``au_mem_write_table``
     - 6,018 of 6,018
     - 0
     - +385.4, +86.0
     - +659.3, +41.4 (+59.7 with the port clock at the tree's 58.1 ps)
     - Met
   * - ``au_axi_port``
     - 49,606 of 49,606
     - 0
     - +186.1, +81.8
     - +790.0, +36.9
     - Met
   * - ``au_host_agent``
     - 30,302 of 30,302
     - 0
     - +25.9, +42.9
     - +500.7, -13.3
     - Missed hold
   * - ``au_host_agent`` (second run)
     - 38,317 of 38,317
     - 0
     - +80.2, +114.9
     - +525.1, +10.2
     - Met
   * - ``au_snoop``
     - 19,276 of 19,276
     - 0
     - +449.5, +95.7
     - +659.1, +34.4 (+52.6 with the port clock at the tree's 81.8 ps)
     - Met
   * - ``au_data_bank``
     - 51,250 of 51,250
     - 0
     - +221.3, +79.0
     - +1,073.8, +34.0
     - Met
   * - ``au_data_array`` (own logic)
     - Not routed
     -
     - -183.2 after global routing
     -
     - Missed setup
   * - ``au_maint``
     - 3,367 of 3,367
     - 0
     - +910.0, +97.3
     - +1,305.2, +52.0 (+56.5 with the port clock at the tree's 51.6 ps)
     - Met
   * - ``au_bias``
     - 9,537 of 9,537
     - 0
     - +259.5, +85.4
     - +601.6, +12.6 (+37.2 with the port clock at the tree's 64.4 ps)
     - Met
   * - ``au_walk``
     - 11,764 of 11,764
     - 0
     - +578.1, +100.7
     - +762.5, +34.7 (+53.4 with the port clock at the tree's 81.3 ps)
     - Met
   * - ``au_regs``
     - 16,414 of 16,414
     - 0
     - +867.8, +92.3
     - +1,295.9, +38.6 (+55.5 with the port clock at the tree's 81.8 ps)
     - Met
   * - ``au_data_array`` (own logic, third run)
     - Not routed
     -
     - Not timed
     - Hold -428.0 after clock tree synthesis
     - Missed hold
   * - ``au_req_arb``
     - 7,468 of 7,468
     - 0
     - +60.6, +82.6
     - +502.5, +26.8 (+48.4 with the port clock at the tree's 62.5 ps)
     - Met
   * - ``au_tag_pipe``
     - 22,935 of 22,935
     - 0
     - +60.3, +76.4
     - +502.4, +21.3
     - Met
   * - ``au_mem_master_host``
     - 38,071 of 38,071
     - 0
     - +161.1, +91.6
     - +526.5, +29.2
     - Met
   * - ``au_mem_master_cache``
     - 42,737 of 42,737
     - 0
     - +67.2, +103.9
     - +510.0, +25.0
     - Met
   * - ``au_dm_home``
     - 62,788 of 62,788
     - 0
     - +78.1, +69.8
     - +499.8, +31.4
     - Met

The clock tree columns give the insertion delay of the earliest and the
latest sink, read from the extracted layout (``au_clock_tree_BC.rpt`` and
``au_clock_tree_WC.rpt``). Hold buffers are counted from the instances
named by the repair, because the repair's own count restarts in long runs.

The eviction buffer's first run, at 30% utilization, repaired hold with
6,857 buffers for 2,294 endpoints (worst -125.0 ps, mostly at the data
inputs of the victim macros), but global routing ended with an overflow of
35 tracks in 33 routing cells. They lay on the bottom edge and on the right
edge beside a victim macro, in the strips between the macros, which the
macro placer had put against the edge, and the 3,823 pins. The second run
fixed the die at the same 125 µm and kept the macros 8 µm inside its edge
(``RTLMP_FENCE_*`` in ``au_evict.mk``). Global routing then had no
overflow, and detailed routing left 6,463, 1,072, 557, 19 and then one or
two violations for ten passes, and none in the 16th.

The MSHR file's first run, on its die of 170 µm with the default margin,
repaired hold with 8,646 buffers for 2,478 endpoints (worst -193.8 ps, at
the runner's data register and the data FIFO, which the data, memory
response and write buffer inputs feed directly). Global routing had no
overflow (290,984 µm), so the congestion of the earlier runs came from their
20,531 hold buffers, and detailed routing took 32 minutes (17.5 GB) to no
violation. The routed layout met setup at both corners and hold at the slow
one (+59.4 ps), but missed hold at the fast corner by 11.7 ps at 112 outputs,
all of ``evict_merge_o``. These outputs come straight from flops, whose
clock arrives at 134.6 ps in the extracted layout, and the repair after
global routing had put the same path at +32.6 ps. The second run, from
clock tree synthesis with a margin of 65 ps (``au_mshr.mk``), needed twice
the hold buffers and met.

On the design as shipped the MSHR file did not get past global routing.
Its first run, with the settings of the earlier layout on a die of 170 µm,
ended global routing with an overflow of 270 tracks in all, at most ten at
one place, in the corner where the line-wide data inputs and the fill
output (``wbuf_data_i``, ``mem_rsp_i``, ``fill_o``) have their pins. With
the overflow handed on to detailed routing (``-allow_congestion``), the
incremental global routing after the timing repair had not ended after 70
minutes and was stopped. The second run, on a die of 176 µm, had an
overflow of 141 tracks, at most six at one place, in the same corner. With
the overflow handed on and the repair after global routing skipped, the
flow's incremental global routing after power recovery, which does not
take ``-allow_congestion``, stopped on the overflow. The third run kept the
settings of the earlier layout and gave each line-wide bus an interval of
an edge (``syn/pnr/au_mshr_pins.tcl``): the data and memory answer inputs
on the left, the write buffer data and the eviction merge on the top, the
fill on the right and the memory requests on the bottom, at most 1,100 of
their pins on one edge. A first try with both the memory requests and the
eviction merge on the bottom edge asked for 288 pins in an interval with
room for 287 and stopped in pin placement. Clock tree synthesis repaired
hold with 9,943 buffers for 3,344 endpoints, global routing had no overflow
(386,889 µm), and detailed routing took 78 minutes and 17.7 GB beside
whole-block synthesis runs, to no violation. The layout met the
requirement.

The host agent's second run, the snoop engine's second and the data bank's
first met the requirement (``make pnr-au_host_agent``,
``make pnr-au_snoop``, ``make pnr-au_data_bank``). The snoop engine's own
tree starts at 81.8 ps at the fast corner, earlier than the 108.0 ps of its
probe, so the summary timed hold again at that latency.

The host agent's first run missed hold at the fast corner by up to 13.3 ps
at 27 outputs, every one of them driven straight from a flop
(``evict_go_o`` and ``recall_go_o``, twelve bits each, and three credit
returns), as in the MSHR file. Its second run repairs hold to a margin of
65 ps (``au_host_agent.mk``). The snoop engine and the walker stopped in the
hold repair after clock tree synthesis at the tool's buffer limit (20% of
the instances), the snoop engine with 2,318 buffers at a margin of 20 ps
and the walker with 1,383 at 40 ps, in both with registered outputs short
of the margin (``data_o``, ``err_o``, ``walk_op_o``, ``walk_range_o``). Their
second runs allow up to 60% and repair to 65 ps. The tag pipeline, the
register block and the two memory masters reached global routing at the
default margin with their registered outputs at +19.7, +20.0, +28.3 and
+20.0 ps, where the outputs of the MSHR file and the host agent failed after
routing, so they were restarted from clock tree synthesis with a margin of
65 ps before detailed routing. The data bank's outputs were at +85.0 ps and
the write table's at +55.4 ps (its margin is 55 ps), so both went on to
detailed routing as they were, and the write table met the requirement.

The accelerator port's first run, at 20% utilization and a placement
density of 0.45, repaired hold with 7,833 buffers for 3,647 endpoints (worst
-235.9 ps), against 18,793 in the earlier run, and detailed placement placed
every cell. Global routing still ended with congestion, an overflow of 63
tracks in 62 routing cells, at 14.7% average use and 482,381 µm of wire.
Every one of them lay in the corner of the write data macros, which the
macro placer had put along the bottom and left edges, among the nets of
``mshr_wbuf_data_o``, ``pipe_wbuf_data_o``, ``s_axi_wdata_i`` and the write
masks, whose pins the pin placer had put on the same two edges beside the
macros. The second run gives each line-wide bus an edge of its own and
spreads its bits along the edge (``syn/pnr/au_axi_port_pins.tcl``): the
write data outputs to the pipeline on the bottom edge, those to the MSHR
file on the left, the AXI write data on the top, and the read returns and
AXI read data on the right. Its hold repair took 13,752 buffers for 3,804
endpoints (worst -330.7 ps, at the data input of a reorder macro), and
global routing had no overflow (477,748 µm, 8 minutes). Detailed routing
left 10,427, 1,872, 1,171, 108, 3, 3 and then no violations, and the port
met the layout requirement.

The data array's own logic misses setup at its outputs in both runs. Its
die is 390 µm wide for the 8,008 pins, and the returns to the ports, the
eviction buffer and the snoop engine are combinational from the banks'
result inputs: each bank's result valid and victim flag set the return and
victim grants, which gate the 512 data bits of every bank into
``read_return_o``, ``victim_o`` and ``snoop_return_o``. An input-to-output
path has 40% of the period (889 ps) between the two port delays. In the
first run the pin placer put the two ends of a data bit on different edges,
so the path from ``result_o[529]`` of bank 0 to ``victim_o[412]`` crossed
the die twice. After global routing the repair made no progress for a
thousand iterations at -411.9 ps, with setup failing at 1,548 outputs, and
the run was stopped there. Hold was repaired with 8,489 buffers
for 750 endpoints, on a clock tree of seven levels. The second run places
the pins of each data and mask bit of every line-wide bus in one of sixteen
intervals of the edge (``syn/pnr/au_data_array_pins.tcl``), which brought
the worst path after global routing to -183.2 ps (``victim_o``), with 863
endpoints failing: 255 of ``victim_o``, 319 of ``read_return_o``, 256 of
``snoop_return_o`` and the address and error fields of the rest. The
grants still fan out from the arbiters to every interval of the edge. Its
hold repair fixed every endpoint only after global routing. The second run
was stopped before detailed routing, because routing does not recover a
setup miss of this size. The unit is listed as missed, and the path is left
to the design: a register on these returns, or a budget for them that
reflects the banks in the block, would remove it.

The design now registers these returns and the error event at the array's
outputs (see the data array document, Output registers), so each side of
the register has 70% of a period, at one more cycle of read hit latency.
The third run laid out that design with the second run's pins. It moves the
hold problem to the new registers: their data inputs come straight from the
banks' result pins, whose port clock arrives at 100 ps, while the registers'
own clock arrives 328 to 575 ps after the clock pin at the fast corner.
After clock tree synthesis 3,028 endpoints failed hold, worst -600.1 ps, at
``victim_o``, ``read_return_o``, ``snoop_return_o``, ``forward_q`` and
``err_o``. At up to 40% hold buffers the repair stopped at its limit
(10,859 buffers), and at up to 100% it ended at +72.9% of the cell area with
hold still failing by up to 428.0 ps (total -502,847 ps), the worst at
``err_o``, and made no progress in its last 150 iterations. The run was
stopped in global routing. In the block, the banks' result registers hang on
the same tree as the array's, so the path is a short one between flops of
one tree. Laid out alone, the array's logic needs either its own tree's
latency on the bank ports, which the single port clock does not give, or
the banks beside it, as abstracts of the bank's own layout. Neither was
done, and the unit is listed as missed.

Detailed routing needs far more memory than a unit's size suggests (with
four threads, the eviction buffer 10.1 GB, the host agent 15.0 GB, the MSHR
file 17.5 GB with 8,646 hold buffers and 18.6 GB with 17,657, the
accelerator port 20.3 GB), and it grows through the first pass,
so two large units cannot be in detailed routing at once on a machine of
23 GB.

Gate-level checks
-----------------

Two checks run on the synthesized netlist of the whole layout configuration,
outside CI. By default they take the netlist of the flow's area script
(variant ``au_dcoh_area``). Each target first runs
``make pnr-synth ABC_AREA=1``, which synthesizes the configuration when the
netlist is missing or older than the sources and otherwise only prints its
summary. The synthesis took 6 minutes and 3.7 GB in its last run.

.. code-block:: sh

   make gate-sim                          # top-level tests on the netlist
   make gate-sim GATE_TESTS="core_reset"  # other tests
   make gate-reset                        # reset from unknown values
   make gate-sim GATE_VARIANT=au_dcoh     # the netlist of the speed script

``make gate-sim`` flattens the netlist in Yosys, with each cell's function
read from the slow-corner Liberty files, and runs the named top-level tests
(``directed_read_write`` by default) on it in Verilator through
``dv/run_top.sh --build gate``. The generated C++ is compiled at ``-O0``
(``GATE_OPT``), because a compile at ``-O1`` was stopped after 24 of its
153 files when it had run longer than the rest of the check. The compiles
take their job slots from make, so you cap them with ``make -j2 gate-sim``
(``JOBS`` applies only when ``dv/run_top.sh`` is run alone). The RAM macros
are simulated by the models in ``dv/gate/au_gate_macros.sv``. A one-port
macro returns the old contents of the addressed word on every enabled
access, and a register file returns the old contents when a word is read
and written on the same edge, as the wrappers' behavioural models do. The
netlist has no configuration parameter, so the testbench is built with
``AU_BUILD_PNR`` and the parameter it passes is ignored. The testbench
backdoor into the RAM models is left out of this build, so the
error-injection tests cannot run on it.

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
The RTL simulation models
every RAM wrapper behaviourally, so it does not see where an array is kept.
The gate-level checks do, because the netlist holds the macros.

.. list-table:: Gate-level results, netlist of ``make pnr-synth ABC_AREA=1``
   :header-rows: 1

   * - Check
     - Result
   * - ``make gate-reset``
     - Passed on the netlist of 265,775 cells of the design as shipped. The
       30 control outputs were known on every one of the 400 core cycles
       after reset. The run without reset saw 12,000 unknown samples (every
       output on every cycle). Icarus cannot model the
       timing checks in the flops' specify blocks and warns about them,
       which does not affect a simulation without delays.
   * - ``make gate-sim``
     - Passed ``directed_read_write`` (2,247 cycles) and ``core_reset``
       (11,297 cycles), seed 1, with ``make gate-sim
       GATE_TESTS="directed_read_write core_reset"`` on the netlist of
       265,775 cells of the design as shipped. The build took 2,070 s at
       ``-O0`` on the shared machine, beside a CI run and a layout. The netlist of the design before
       the output registers (263,499 cells) ran the same tests in 2,190 and
       11,048 cycles, as the RTL did then. The cover points bound into
       ``au_dcoh`` and the corner tests' peek into the data banks read
       signals inside the design, so both are left out of the gate build.
