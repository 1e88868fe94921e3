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

Unit runs of the large build (``make synth-large UNIT=<module>``) were
made for the arbiter and the tag pipeline after the fill tag write was
registered. The arbiter has 19,878 cells, -86 ps on paths from
``snoop_op_i`` and ``walk_op_i`` to ``issue_o`` against the port budget of
the constraint file (it had -341 ps from the pending fill address before),
and +827 ps between registers. The tag pipeline, with the walk range
compare still in S3, has 60,611 cells, -387 ps on paths from the range
input and +603 ps between registers. Port budgets are assumptions of a
unit run, and the whole-block runs below time the same paths against
their real drivers.

The figures below are of the first split runs on the committed design.
Cells and area are those of the synthesized netlists, without the buffers
of ``repair_design``. Slack is the worst setup slack at the slow corner
before placement.

.. list-table:: Whole small block, split run (``make synth-small``)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 710,367, of which 650 macros
   * - Area
     - 207,176 µm²
   * - Macros
     - 576 ``fakeram_512x8``, 32 ``fakeregfile_128x64``, 30
       ``fakeregfile_32x46``, 12 ``fakeregfile_64x64``
   * - Worst slack, all paths
     - -469.9 ps, 7,741 of 120,524 endpoints failing
   * - Worst slack, between registers
     - -469.9 ps, 7,741 of 117,161 endpoints failing
   * - Buffers added by ``repair_design``
     - 73,297 on 209,207 nets

Every failing endpoint of the small block lies on a path between units
that starts at one of three registers. By unit of the endpoint, the
eviction buffer has 1,070 failing endpoints (worst -469.9 ps), the
device-memory home 733 (-347.8 ps), the memory port 1,841 (-223.2 ps),
the MSHR file 194 (-191.6 ps), the accelerator port 2,726 (-136.7 ps) and
the arbiter 1,177 (-129.1 ps). Every other unit meets 450 MHz: the data
array with 86.7 ps to spare, the walker 129.1 ps, the tag pipeline
186.5 ps (its S1 window and granule logic and the S3 walk range compare
included), the snoop engine 418.8 ps, and the rest more than 700 ps. The
unit runs could not show these paths, because they judged each unit's
ports against the budget of the constraint file. The table names the unit
of the endpoint, and ``ports`` stands for the block's output ports.

.. list-table:: Worst path of each unit of the small block (``make synth-small``)
   :header-rows: 1
   :widths: 14 10 10 10 56

   * - Unit
     - Endpoints
     - Failing
     - Slack (ps)
     - Worst path
   * - ``au_evict``
     - 12,006
     - 1,070
     - -469.9
     - ``u_mshr/u_memory_queue.head_q[1]`` to ``u_evict/u_write_ram.rdata_o[274]``
   * - ``au_dm_home``
     - 14,349
     - 733
     - -347.8
     - ``u_mshr/u_memory_queue.head_q[1]`` to ``u_dm_home/state_q[35]``
   * - ``au_mem_port``
     - 9,510
     - 1,841
     - -223.2
     - ``u_mshr/u_memory_queue.head_q[1]`` to ``u_mem_port/u_cache.u_ar_queue.storage_q[21]``
   * - ``au_mshr``
     - 10,660
     - 194
     - -191.6
     - ``u_mshr/u_memory_queue.head_q[1]`` to ``u_mshr/u_memory_queue.count_o[5]``
   * - ``au_axi_port``
     - 13,074
     - 2,726
     - -136.7
     - ``u_mshr/t_id_q[1]`` to ``g_port[0].u_port/u_rob.u_slots.u_order.head_q[50]``
   * - ``au_req_arb``
     - 1,913
     - 1,177
     - -129.1
     - ``u_walk/walk_range_o[37]`` to ``u_arb/u_replay.op_q[878]``
   * - ``au_data_array``
     - 29,293
     - 0
     - +86.7
     - ``u_walk/walk_range_o[37]`` to ``u_data_array/gen_bank[0].u_bank/u_queue.storage_q[1][605]``
   * - ``au_walk``
     - 782
     - 0
     - +129.1
     - ``u_walk/walk_range_o[37]`` to ``u_walk/u_retry.storage_q[82]``
   * - ``au_tag_pipe``
     - 8,641
     - 0
     - +186.5
     - ``u_mshr/t_id_q[1]`` to ``u_tag_pipe/s1_op_q[72]``
   * - ``au_snoop``
     - 5,292
     - 0
     - +418.8
     - ``u_mshr/t_id_q[1]`` to ``u_snoop/track_q[472]``
   * - ``ports``
     - 2,230
     - 0
     - +469.7
     - ``u_mshr/u_send_queue.head_q[0]`` to ``d2h_req_o[23]``
   * - ``au_bias``
     - 864
     - 0
     - +750.3
     - ``u_regs/dm_base_q[0]`` to ``u_bias/u_table.pipe_granule_q[14]``
   * - ``au_host_agent``
     - 10,252
     - 0
     - +983.1
     - ``u_host_agent/evict_go_o[14]`` to ``u_host_agent/clean_next_busy_q``
   * - ``au_regs``
     - 1,466
     - 0
     - +1140.1
     - ``u_regs/u_errlog.event_valid_q[1]`` to ``u_regs/u_errlog.count_o[21]``
   * - ``au_maint``
     - 192
     - 0
     - +1369.3
     - ``u_maint/cmd_q[7]`` to ``u_maint/walk_req_o[45]``

In the second run the large block (``make synth-large``) had no whole-block figure. Every
piece but the MSHR file was synthesized, and the MSHR file was still in ABC
(area script) after about 70 minutes, 1 hour 48 minutes after its job
started, when the run was stopped, at a load of about
40 on eight cores, where each Yosys job got a fifth of a core. Its unit run
at default parameters, which are those of the large build, took 57 minutes
before. Running ``make synth-large`` again keeps the finished netlists,
synthesizes the MSHR file and times the block.

The tables give each piece for one instance, with how many instances the
block has. The data array's row counts its own logic, and each of its
banks is counted in the bank's row. The top, ``au_dcoh``, has 45 cells of
its own in the large build and 27 in the small one.

.. list-table:: Split modules of the large build, one instance each
   :header-rows: 1
   :widths: 22 8 14 14 42

   * - Module
     - In block
     - Cells
     - Area (µm²)
     - Macros
   * - ``au_mshr``
     - 1
     - not finished
     -
     -
   * - ``au_data_array`` (own logic, without the black boxes)
     - 1
     - 17,673
     - 1,984
     - none
   * - ``au_data_bank``
     - 8
     - 36,837
     - 112,095
     - 32 ``fakeram7_2048x39``
   * - ``au_axi_port``
     - 4
     - 115,731
     - 21,805
     - 16 ``fakeregfile_128x64``, 8 ``fakeregfile_64x64``
   * - ``au_tag_pipe``
     - 1
     - 60,094
     - 63,590
     - 208 ``fakeregfile_128x64``
   * - ``au_dm_home``
     - 1
     - 93,561
     - 13,246
     - 12 ``fakeregfile_32x46``
   * - ``au_req_arb``
     - 1
     - 20,480
     - 2,853
     - none
   * - ``au_regs``
     - 1
     - 8,619
     - 1,276
     - none
   * - ``au_mem_port``
     - 1
     - 64,987
     - 9,024
     - none
   * - ``au_evict``
     - 1
     - 64,611
     - 9,771
     - 24 ``fakeregfile_32x46``
   * - ``au_snoop``
     - 1
     - 26,319
     - 3,962
     - none
   * - ``au_bias``
     - 1
     - 5,188
     - 4,944
     - 16 ``fakeregfile_128x64``
   * - ``au_host_agent``
     - 1
     - 64,345
     - 8,467
     - none
   * - ``au_walk``
     - 1
     - 10,401
     - 1,553
     - none
   * - ``au_maint``
     - 1
     - 1,687
     - 223
     - none
   * - ``au_dcoh`` (own logic)
     - 1
     - 45
     - 3
     - none

.. list-table:: Split modules of the small build, one instance each
   :header-rows: 1
   :widths: 22 8 14 14 42

   * - Module
     - In block
     - Cells
     - Area (µm²)
     - Macros
   * - ``au_mshr``
     - 1
     - 103,690
     - 14,291
     - 4 ``fakeregfile_128x64``
   * - ``au_data_array`` (own logic, without the black boxes)
     - 1
     - 8,722
     - 1,093
     - none
   * - ``au_data_bank``
     - 4
     - 35,525
     - 29,312
     - 144 ``fakeram_512x8``
   * - ``au_axi_port``
     - 1
     - 69,179
     - 12,108
     - 12 ``fakeregfile_32x46``, 8 ``fakeregfile_64x64``
   * - ``au_tag_pipe``
     - 1
     - 42,176
     - 11,991
     - 24 ``fakeregfile_128x64``
   * - ``au_dm_home``
     - 1
     - 95,095
     - 13,327
     - 12 ``fakeregfile_32x46``
   * - ``au_req_arb``
     - 1
     - 19,600
     - 2,732
     - none
   * - ``au_regs``
     - 1
     - 8,829
     - 1,301
     - none
   * - ``au_mem_port``
     - 1
     - 52,042
     - 8,773
     - 6 ``fakeregfile_32x46``, 4 ``fakeregfile_64x64``
   * - ``au_evict``
     - 1
     - 71,839
     - 9,838
     - none
   * - ``au_snoop``
     - 1
     - 26,319
     - 3,962
     - none
   * - ``au_bias``
     - 1
     - 3,092
     - 1,463
     - 4 ``fakeregfile_128x64``
   * - ``au_host_agent``
     - 1
     - 61,097
     - 8,145
     - none
   * - ``au_walk``
     - 1
     - 4,873
     - 679
     - none
   * - ``au_maint``
     - 1
     - 1,687
     - 223
     - none
   * - ``au_dcoh`` (own logic)
     - 1
     - 27
     - 2
     - none

Run times
---------

The runs shared the eight cores and 24 GB of the development machine with
other work at a load of 35 to 40, with three to six synthesis jobs at a
time. Elaboration took 4 minutes 20 seconds for the large build and 1
minute for the small one, and the split a few seconds.

.. list-table:: Wall time of the Yosys job of each piece
   :header-rows: 1

   * - Module
     - Large
     - Small
   * - ``au_mshr``
     - not finished
     - 7 min 47 s
   * - ``au_data_bank``
     - 12 min 55 s
     - 4 min 17 s
   * - ``au_axi_port``
     - 1 h 18 min
     - 8 min 37 s
   * - ``au_tag_pipe``
     - 34 min 12 s
     - 6 min 37 s
   * - ``au_dm_home``
     - 35 min 41 s
     - 11 min 8 s
   * - ``au_req_arb``
     - 17 min 30 s
     - 4 min 39 s
   * - ``au_regs``
     - 5 min 38 s
     - 1 min 25 s
   * - ``au_mem_port``
     - 28 min 8 s
     - 8 min 54 s
   * - ``au_evict``
     - 9 min 30 s
     - 9 min 39 s
   * - ``au_snoop``
     - 3 min 29 s
     - 3 min 14 s
   * - ``au_bias``
     - 34 s
     - 28 s
   * - ``au_host_agent``
     - 8 min 50 s
     - 7 min 21 s
   * - ``au_walk``
     - 1 min 15 s
     - 35 s
   * - ``au_maint``
     - 15 s
     - 14 s
   * - ``au_data_array``
     - 2 min 29 s
     - 1 min 16 s
   * - ``au_dcoh``
     - 10 s
     - 9 s

The small block's whole-block timing step (netlist join, link, then
``syn/timing.tcl`` with ``repair_design``) took about 3 minutes to link and
about 20 minutes to the reports, with only the slow corner loaded.

The Yosys jobs took at most 1.4 GB each (the small MSHR file). The first
timing run of the small block was killed by the kernel when the machine ran
out of memory, with 3.1 GB resident, and was run again with only the slow
corner loaded.

MSHR file of the large build
----------------------------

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

Earlier attempts
----------------

Before the split, a flat run of the large block did not finish its coarse
memory passes in 50 minutes, a flat run of the small block ran out of
memory in ABC (449,076 gates, 63 MB), and a run of the small block with
every module kept (``SYNTH_HIERARCHICAL=1``) took about 75 minutes and
timed 784,710 cells with +56.7 ps, on a tree before the pipeline side of
device memory was merged. Units were also run one at a time at their
default parameters (``make synth-large UNIT=<module>``). The split runs
replace those figures.

Second run of the small block
-----------------------------

The small block was synthesized and timed again (``make synth-small``,
``SYNTH_JOBS=3``, ``NUM_CORES=2``) after the walker range compare moved to
its own register stage, the MSHR file took RAM copies of its wide fields
and the fill tag write was registered, but before the MSHR file's memory
read register. It has 742,759 cells (650 macros: 576 ``fakeram_512x8``,
32 ``fakeregfile_128x64``, 30 ``fakeregfile_32x46``, 12
``fakeregfile_64x64``) and 210,727 µm², and misses 450 MHz by -132.0 ps,
with 168 of 124,470 endpoints failing. Every failing endpoint is in the
MSHR file. The worst path starts at the tag pipeline's S3 register of the
MSHR lookup, runs through the S3 decision, the eviction buffer's ready
and the MSHR file's allocation into its send queue, and ends at the read
register of the send-information RAM copy, which is bypassed for a read in
the allocation cycle. Every other unit meets the clock: the eviction
buffer with +184.0 ps, the port +214.7 ps, the arbiter +310.3 ps, the
home +414.7 ps, the walker +420.1 ps, the data array +422.8 ps, the
memory port +433.1 ps, the snoop engine +597.3 ps and the tag pipeline
+632.7 ps. The failing paths of the first run are listed below.

Third run of the small block
----------------------------

The small block was synthesized and timed a third time (``make
synth-small``, ``SYNTH_JOBS=3``, ``NUM_CORES=2``) after a new MSHR entry
was queued for its request one cycle after its allocation, which removed
the bypass of the RAM copies, and with the MSHR file's memory read register
in place. It meets 450 MHz before placement. The worst setup slack is
+214.7 ps, and none of the 124,215 endpoints fails (+214.7 ps over the
120,852 endpoints between registers). It has 741,672 cells, with the same
650 macros as the second run, and 210,551 µm². ``repair_design`` added
76,602 buffers on 223,729 nets. The MSHR
change of this run was taken back for a time, because the large build hung
with it in ``dm_random_mixed`` seed 7. That hang was a fault of the
device-memory home (see Hazard in the device-memory home guide), and the
change is in the design again.

.. list-table:: Worst path of each unit, third run of the small block (``make synth-small``)
   :header-rows: 1
   :widths: 16 12 12 60

   * - Unit
     - Endpoints
     - Slack (ps)
     - Worst path
   * - ``au_axi_port``
     - 13,074
     - +214.7
     - ``u_snoop/track_q[236]`` to ``g_port[0].u_port/u_rob.u_slots.u_order.head_q[63]``
   * - ``au_mshr``
     - 14,084
     - +251.2
     - ``u_mshr/mem_req_o[590]`` to ``u_mshr/u_memory_info.u_ram.rdata_o[10]``
   * - ``au_req_arb``
     - 1,923
     - +308.1
     - ``u_tag_pipe/s3_mshr_q[4]`` to ``u_arb/u_replay.older_q[103]``
   * - ``au_dm_home``
     - 14,349
     - +359.1
     - ``u_snoop/track_q[236]`` to ``u_dm_home/state_q[23]``
   * - ``au_evict``
     - 12,006
     - +396.8
     - ``u_tag_pipe/s3_mshr_q[4]`` to ``u_evict/entry_q[45]``
   * - ``au_walk``
     - 1,029
     - +420.1
     - ``u_snoop/track_q[236]`` to ``u_walk/slot_tries_q[0]``
   * - ``au_data_array``
     - 29,293
     - +422.8
     - ``u_tag_pipe/s3_mshr_q[4]`` to a bank queue slot
   * - ``ports``
     - 2,230
     - +531.0
     - ``u_mshr/u_send_queue.head_q[1]`` to ``d2h_req_o[60]``
   * - ``au_snoop``
     - 5,292
     - +597.3
     - Within the snoop trackers
   * - ``au_mem_port``
     - 9,510
     - +599.4
     - ``u_dm_home/u_issue.second_tracker_o[0]`` to the host-path AW queue
   * - ``au_tag_pipe``
     - 8,651
     - +632.7
     - ``u_tag_pipe/s3_mshr_q[4]`` to ``u_tag_pipe/s4_entries_q[170]``
   * - ``au_host_agent``, ``au_bias``, ``au_regs``, ``au_maint``
     - 12,774
     - +983.1 or more
     - Within each unit, or from registers of the register block

The S3 path of the second run, from ``s3_mshr_q`` through the MSHR
allocation into its send queue, now ends at the queue's input register
and no longer appears among the worst paths. The MSHR file's memory read
register is timed here for the first time, and the path from it through the
memory queue into the memory copy's read register is the file's worst.

Three later changes of the MSHR file were made after this run elaborated
the design and are not in its figures. While the send queue is empty, a
new entry's request is now shown from the allocation register, so that it
leaves in the cycle after its allocation again (with the request one cycle
later the small build's read-miss rate fell from 0.499 to 0.495 in
``perf_read_miss_one_port``, ``make test``). A GO in the cycle that fails the entry at the
head of the data FIFO now withdraws that entry's fill request, a path from
``go_valid_i`` to ``fill_valid_o``. Data that the host agent offers in the
cycle of a failing GO stays expected. The small block has not been timed
with them.

Fourth run of the small block
-----------------------------

The small block was synthesized a fourth time (``make synth-small
SYNTH_JOBS=2 NUM_CORES=2``) on the MSHR file with the send stage of the
third run, the request shown from the allocation register, the GO check
that withdraws a fill request in the GO's cycle, and data offered before
its GO only in a cycle in which the fill path takes it. That last change
adds a path from ``fill_ready_i`` to ``fill_valid_o``. The run elaborated
the design before the MSHR file was split into its stage modules.

The MSHR piece, with its sub-modules kept apart and the flow's area script,
has 240,535 cells and 32,845.0 µm² and took 47 minutes of wall time (439 s
of processor time, 0.5 GB peak) at a machine load of about 30 on eight
cores. The run stopped in the memory port's synthesis, whose speed script
was still in ABC, so it has no slack figure.

Fifth run of the small block
----------------------------

The small block was synthesized a fifth time (``make synth-small
SYNTH_JOBS=3 NUM_CORES=2``) on the design as shipped: the MSHR file with the
send stage of the fourth run, split into its stage modules, the home's
separate memory read and write paths and tracker classes, the event-driven
snoop waits and the flip cancel at lookup. The memory port was mapped with
the flow's area script as well as the MSHR file (``SYNTH_AREA_MODULES``),
because its speed script had run for over 70 minutes in the large build
without an end. The block meets 450 MHz before placement.

.. list-table:: Fifth run of the small block (``make synth-small``)
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - Cells
     - 893,396, of which 650 macros (576 ``fakeram_512x8``, 32
       ``fakeregfile_128x64``, 30 ``fakeregfile_32x46``, 12
       ``fakeregfile_64x64``)
   * - Area
     - 231,735.8 µm²
   * - Worst setup slack, every path
     - +95.1 ps, none of 144,271 endpoints failing
   * - Worst setup slack, between registers
     - +95.1 ps, none of 140,908 endpoints failing
   * - Worst path
     - From the snoop engine's tracker table into the order tracker of the
       port's reorder buffer
   * - MSHR file
     - 252,397 cells, worst +149.3 ps, from the data FIFO's read pointer to
       the run queue

Fifth run of the large block
----------------------------

The large block was synthesized and timed to the end (``make synth-large
SYNTH_JOBS=4 NUM_CORES=2``) on the design of the fifth run of the small
block: the MSHR file with its send stage, split into its stage modules, the
home with 64 trackers in two classes and separate memory paths, the memory
port with 64 write table slots, the event-driven snoop waits and the flip
cancel at lookup. The MSHR file and the memory port were mapped with the
flow's area script. The pieces took 2 minutes (data bank) to 43 minutes
(home) of wall time each at a machine load of about 20, and joining and
timing the netlist about 45 minutes. ``repair_design`` inserted 156,284
buffers on 532,140 nets.

.. list-table:: Fifth run of the large block (``make synth-large``)
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - Cells
     - 1,607,255, of which 632 macros (256 ``fakeram7_2048x39``, 312
       ``fakeregfile_128x64``, 24 ``fakeregfile_32x46``, 40
       ``fakeregfile_64x64``)
   * - Area
     - 1,162,972.8 µm²
   * - Worst setup slack, every path
     - -410.3 ps, 2,078 of 262,562 endpoints failing
   * - Worst setup slack, between registers
     - -410.3 ps, 2,078 of 255,772 endpoints failing
   * - MSHR file (298,257 cells)
     - 1,914 failing endpoints, worst -410.3 ps, from the data FIFO's read
       pointer to the run queue's storage
   * - Accelerator port (116,805 cells each)
     - 164 failing endpoints, worst -67.6 ps, from the tag pipeline's S3
       register to the pending table of the write response path
   * - Home (154,094 cells)
     - No failing endpoint, worst +92.0 ps
   * - Memory port (109,502 cells)
     - No failing endpoint, worst +63.2 ps
   * - Every other unit
     - No failing endpoint. The data array has +69.7 ps, the walker
       +123.4 ps, the arbiter +184.7 ps, the eviction buffer +194.4 ps and
       the tag pipeline +346.4 ps.

These are the two paths of the fourth run. The send stage made the MSHR
path worse (-410.3 ps against -312.0 ps), and the port path is shorter
(-67.6 ps against -159.7 ps). Both are changed in the design that follows
(see the MSHR file's guide, Entry selects and queue writes, and the
accelerator port's guide).

The changed units were synthesized alone at the large build's sizes.
``make synth-large UNIT=au_mshr ABC_AREA=1 NUM_CORES=1`` (about 72 minutes)
gives 240,009 cells and 37,358.1 µm² with +663.9 ps between registers and
none of 26,640 endpoints failing. The run queue has +682.3 ps from the merge
list RAM to its storage. Judged against the unit run's port budget, 1,524
endpoints fail by up to -123.6 ps, all from ``merge_id_i`` through the merge
acceptance and stage B's merge count to the run queue. In the whole block
that input comes from the tag pipeline's ``s3_mshr_q`` register, and the
path has not been timed there. ``make synth-large UNIT=au_axi_port
NUM_CORES=1`` (23 minutes) gives 113,669 cells and 21,737.0 µm² with no
failing endpoint (+67.0 ps on every path, +581.9 ps between registers). The
new completion register reaches the write response table with +877.5 ps.

A sixth run of the large block and of the small block on the design as
shipped were started, with the large block's unchanged pieces taken from
the fifth run (their split netlists were the same apart from Yosys's
generated names and source line numbers), and both were stopped in their
timing step, so neither has a figure.

Fourth run of the large block
-----------------------------

The large block was synthesized and timed to the end (``make synth-large
SYNTH_JOBS=3 NUM_CORES=2``, then again with ``SYNTH_AREA_MODULES="au_mshr
au_mem_port"`` for the memory port alone after its speed script had run for
over 70 minutes). The design was the one before the MSHR send stage came
back, the home took separate memory paths and tracker classes, the snoop
waits became event-driven and the flip cancel moved to the lookup. Joining
and timing the netlist took about 40 minutes. ``repair_design`` inserted
150,459 buffers on 502,780 nets.

.. list-table:: Fourth run of the large block (``make synth-large``)
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - Cells
     - 1,544,975, of which 632 macros (256 ``fakeram7_2048x39``, 312
       ``fakeregfile_128x64``, 24 ``fakeregfile_32x46``, 40
       ``fakeregfile_64x64``)
   * - Area
     - 1,155,989.2 µm²
   * - Worst setup slack, every path
     - -312.0 ps, 3,716 of 258,802 endpoints failing
   * - Worst setup slack, between registers
     - -312.0 ps, 3,716 of 252,012 endpoints failing
   * - MSHR file
     - 2,884 failing endpoints, worst -312.0 ps, from the data FIFO's read
       pointer to the run queue's storage (192 entries)
   * - Accelerator port
     - 832 failing endpoints, worst -159.7 ps, from the tag pipeline's S3
       operation register to the pending table of the write response path
   * - Every other unit
     - No failing endpoint. The home (64 trackers, 136,558 cells) has +14.6
       ps and the memory port (64 write table slots, 101,947 cells)
       +310.3 ps

The two failing groups are the wide versions of paths that pass in the
small block: the MSHR file's data FIFO head decides which of 192 run queue
entries to write, and the write response path compares the S3 operation
with every pending write of the port. Neither has been fixed, and the large
block has not been timed with the send stage.

Third run of the large block
----------------------------

The large block was synthesized again (``make synth-large``,
``SYNTH_JOBS=3``, ``NUM_CORES=2``) on the current design, with the modules
below the MSHR file kept apart in its job (``SYNTH_KEPT_MODULES``). The
MSHR file then finished in 54 minutes 45 seconds of wall time (967 s of
processor time, 1.4 GB peak) at a machine load of about 25 on eight cores.
Every other piece finished as well, the accelerator port in 52 minutes and
the rest in under 25. The joined block was in ``syn/timing.tcl``, after
the flow had joined the netlists, when these figures were recorded, so the
large block still has no slack figure.

.. list-table:: Pieces of the large block (``make synth-large``), one instance each
   :header-rows: 1
   :widths: 24 16 16 44

   * - Piece
     - Cells
     - Area (µm²)
     - Macros
   * - ``au_mshr``
     - 266,257
     - 39,875.9
     - 24 ``fakeregfile_128x64``
   * - ``au_axi_port`` (one of 4)
     - 115,472
     - 21,831.6
     - 16 ``fakeregfile_128x64``, 8 ``fakeregfile_64x64``
   * - ``au_dm_home``
     - 94,889
     - 13,315.3
     - 12 ``fakeregfile_32x46``
   * - ``au_evict``
     - 64,611
     - 9,771.3
     - 24 ``fakeregfile_32x46``
   * - ``au_tag_pipe``
     - 60,745
     - 63,696.4
     - 208 ``fakeregfile_128x64``
   * - ``au_data_bank`` (one of 8)
     - 36,837
     - 112,094.5
     - 32 ``fakeram7_2048x39``
   * - ``au_snoop``
     - 26,319
     - 3,962.3
     - None
   * - ``au_req_arb``
     - 19,878
     - 2,795.8
     - None
   * - ``au_walk``
     - 11,790
     - 1,767.4
     - None
   * - ``au_regs``
     - 8,619
     - 1,276.1
     - None
   * - ``au_bias``
     - 5,188
     - 4,942.9
     - 16 ``fakeregfile_128x64``
   * - ``au_maint``
     - 1,687
     - 223.2
     - None

The memory port, the host agent, the data array without its banks and the
top were synthesized, and their cells were not read before these figures
were recorded.

Failing paths
-------------

The failing paths of the small block, grouped by start point. The slack
is the worst of the group, and the count is that of failing endpoints.

.. list-table::
   :header-rows: 1
   :widths: 28 34 12 26

   * - Start point
     - End points
     - Slack, endpoints
     - Note
   * - MSHR file, memory queue head (``u_mshr`` ``u_memory_queue.head_q``)
     - Eviction buffer write and victim RAM read data registers
       (``u_evict`` ``u_write_ram.rdata_o``, ``u_victim_ram.rdata_o``,
       1,024 endpoints), the device-memory home's state and second-beat
       registers (``u_dm_home`` ``state_q``, ``second_data_q``), the memory
       port's AR and AW queues (``u_mem_port`` ``u_cache``), the eviction
       buffer's memory arbiter and send arbiter, the MSHR file's own
       queue and entries, the memory port's write table and host queues
     - -469.9 ps, about 2,700
     - The worst path (in ``au_unit_paths.rpt``) runs through 26 cells
       of the MSHR file, where the queue head selects the memory request
       that goes out, then 16 cells of the memory port's accept logic, and
       back through 20 cells of the eviction buffer to the load enable of
       its RAM read data registers, with buffer trees on the wide fanouts.
       The request and its accept must be cut by a register on one side
       of the memory port. The MSHR file now presents its memory read from
       a one-entry output register, so the port's arbitration starts at
       flops. The block has not been timed again since that change.
   * - MSHR file, T-stage entry index (``u_mshr`` ``t_id_q``)
     - The accelerator port's reorder buffer (``u_rob``, its slots and
       per-ID order in ``au_axi_order``)
     - -136.7 ps, about 2,630
     - The entry index selects the entry whose return reaches the port,
       and the port decides the slot release in the same cycle. In the RTL
       the index reaches no output of the MSHR file through logic alone
       (the tag write, release, logs and write completions leave from
       registers), so the path needs the report of a new run to be placed.
       It is not changed yet.
   * - Walker range register (``u_walk`` ``walk_range_o``)
     - The port's write response (``u_wr_resp``), the arbiter's replay
       queue (``u_replay``), the MSHR file's send queue and entries
     - -134.6 ps, about 1,410
     - The range compare of every candidate runs in the cycle after the
       register. A fix is in hand elsewhere.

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
   * - ``au_tag_pipe``
     - Hold buffers up to 40% of the instances
     - 973 endpoints fail hold after clock tree synthesis, and their repair
       takes 3,509 buffers, more than the default 20% of the instances.
   * - ``au_evict``
     - Hold buffers up to 40% of the instances
     - 3,204 endpoints fail hold after clock tree synthesis, the longest
       of them into the data inputs of the victim macros. The raised limit
       is not enough either (see Layout results).
   * - ``au_regs``
     - Hold buffers up to 40% of the instances
     - 761 endpoints fail hold after clock tree synthesis, and the APB
       outputs need 500 ps of hold delay each.
   * - ``au_dm_home``
     - Hold buffers up to 100% of the instances
     - 3,972 endpoints fail hold after clock tree synthesis, by up to
       307 ps, and the repair stopped at the default 20% with 58% of the
       total negative slack left. With the raised limit it takes 31,064
       buffers, which detailed placement cannot place (see Layout results).
   * - ``au_host_agent``
     - Die of 155 µm by 155 µm, pins at least three tracks apart
     - The 3,224 pins set the die edge. With its pins two tracks apart,
       the router still had 4,580 violations among them in its second
       pass. The edge now gives every pin four tracks (48 nm on M4 and M5).
   * - ``au_mshr``
     - Die of 170 µm by 170 µm, pins at least three tracks apart, hold
       buffers up to 80% of the instances
     - The 4,080 pins set the die edge. The die of 30% utilization leaves
       them about two tracks each, and a die of 200 µm needed six levels of
       clock buffers, with hold failing by up to 290 ps. The repair takes
       about 20,500 hold buffers. Global routing is still congested in one
       corner (see Layout results).
   * - ``au_data_array``
     - Banks left out of synthesis, their pins made ports of the array
       (``syn/pnr/au_data_array.tcl``), die of 390 µm by 390 µm, pins at
       least three tracks apart
     - The whole array is past what routes here, and a bank is laid out
       as a unit of its own (``au_data_bank``). The array's logic then
       has 8,008 pins for 9,519 cells, so its pins set the die edge.

The timing repair after clock tree synthesis stops with an error once its
hold buffers reach a share of the design's instances (20% by default). A
unit laid out alone can reach that limit, because most of its inputs need
hold buffers (see below). You can raise the limit with
``HOLD_BUFFER_PERCENT``, which ``syn/pnr/cts_hold.tcl`` passes to the repair
(``-max_buffer_percent``). You can lower the hold margin with
``HOLD_SLACK_MARGIN``. Neither setting lets a negative hold slack pass the
summary.

You can run the layout with the following targets. Each run writes the flow's
folders under ``build/pnr/`` in a variant named after its top module.

.. code-block:: sh

   make pnr                       # every unit in PNR_UNITS, one after another
   make pnr-au_tag_pipe           # one unit as the top
   make pnr-au_data_array         # the data array's logic, without the banks
   make pnr-au_data_bank          # one data bank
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

Layout results
--------------

The whole layout configuration synthesizes to 253,012 cells with the
flow's area script (``make pnr-synth ABC_AREA=1``, 23 minutes, 3.5 GB), of
which 120 are macros (48 ``fakeram7_64x25``, 66 ``fakeregfile_32x46``,
6 ``fakeregfile_64x64``), with 44,911 µm² of cell and macro area. Before
the line-wide arrays moved into macros it was 337,008 cells. About 30,000
cells route here in an hour, so ``make pnr`` lays out the units one by
one. The cell and pin counts below come from the flow's synthesis of each
unit as the top (``make pnr-<unit>``).

.. list-table:: Units at the layout sizes
   :header-rows: 1

   * - Unit
     - Cells (macros)
     - Pins
     - Result
   * - ``au_maint``
     - 1,687
     - 200
     - Met
   * - ``au_req_arb``
     - 5,328
     - 1,019
     - Met
   * - ``au_walk``
     - 5,689
     - 641
     - Met
   * - ``au_bias``
     - 7,163
     - 569
     - Met
   * - ``au_regs``
     - 8,765
     - 1,027
     - Met
   * - ``au_snoop``
     - 8,847
     - 1,915
     - Met
   * - ``au_data_array`` (logic)
     - 9,519
     - 8,008
     - Missed hold after clock tree synthesis
   * - ``au_tag_pipe``
     - 9,780 (2)
     - 4,271
     - Met
   * - ``au_evict``
     - 16,510 (24)
     - 3,818
     - Missed hold after clock tree synthesis
   * - ``au_mshr``
     - 19,983
     - 4,080
     - Congested in global routing
   * - ``au_dm_home``
     - 37,998 (12)
     - 4,166
     - Missed hold after clock tree synthesis, then failed detailed
       placement
   * - ``au_host_agent``
     - 22,597
     - 3,224
     - Not run
   * - ``au_axi_port``
     - 31,192 (24)
     - 2,558
     - Not run
   * - ``au_data_bank``
     - 33,190 (24)
     - 2,486
     - Not run
   * - ``au_mem_port``
     - 43,241 (10)
     - 5,346
     - Not run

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

The memory ports (43,241 cells) are slightly past 40,000 cells and stay
whole in ``PNR_UNITS``. Their two masters are the split if they do not
route whole.

The units were laid out one target per unit, at most two at a time with
three threads each, on a machine shared with synthesis and simulation runs
at a load of 20 to 35. From the bias block on, the units were laid out
one at a time with two threads each, beside a synthesis of the whole block,
at a load of 10 to 13. Each unit's data inputs mostly enter flops or macros
directly, and the minimum input delay (5% of the period, 111 ps) is less
than the clock tree's insertion delay at the fast corner, so after clock
tree synthesis many input paths fail hold. The flow's repair fixes them
with hold buffers. In the whole block these inputs come from flops on the
same clock tree, so the buffers are an artefact of laying out a unit alone.
The tag pipeline, the MSHR file, the eviction buffer, the register
block and the home need more than the default 20% of buffers. In the
eviction buffer the repair stalls at the data inputs of the macros, which
its ports drive directly, and the register block's APB outputs must hold
for 5% of the 10 ns APB period (500 ps).

.. list-table:: Unit layouts
   :header-rows: 1

   * - Unit
     - Run
     - Result
   * - ``au_maint``
     - ``make pnr-au_maint NUM_CORES=3``
     - Detailed routing took 42 minutes (1.8 GB peak) and ended with no
       violation after 16 passes, the whole run 53 minutes.
       ``syn/pnr_report.py`` on the final layout, with parasitics from its
       extracted SPEF: every one of the 2,192 nets routed, 0 DRC
       violations, slow corner setup +1161.0 ps and hold +29.1 ps, fast
       corner setup +1375.7 ps and hold +6.6 ps. The maintenance engine
       meets the layout requirement.
   * - ``au_walk``
     - ``make pnr-au_walk NUM_CORES=3``
     - The die is 54 µm square. Clock tree synthesis repaired hold at 108
       endpoints with 27 buffers, with setup met. Detailed routing took 63 minutes
       (3.2 GB peak). Its passes left 1,406, 182, 103, one and no
       violations. ``syn/pnr_report.py`` on the final layout, with
       parasitics from its extracted SPEF: every one of the 6,664 nets
       routed, 0 DRC violations, slow corner setup +577.1 ps and hold
       +36.4 ps, fast corner setup +741.2 ps and hold +22.9 ps. The walker
       meets the layout requirement.
   * - ``au_bias``
     - ``make pnr-au_bias NUM_CORES=2``
     - The die is 58 µm square. Clock tree synthesis repaired hold at 77
       endpoints with 33 buffers, with setup met. Global routing took
       4 minutes. Detailed routing took 22 minutes (3.3 GB peak), and its
       passes left 1,944, 212, 95 and no violations, with no antenna
       violation. The whole run took 32 minutes from the start of synthesis.
       ``syn/pnr_report.py`` on the final layout, with parasitics from its
       extracted SPEF: every one of the 7,754 nets routed, 0 DRC
       violations, slow corner setup +234.5 ps and hold +34.0 ps, fast
       corner setup +584.4 ps and hold +19.0 ps. The bias block meets the
       layout requirement. An earlier version, before the flip preempt and
       the recall drain, met it as well (7,127 nets, slow corner +263.7 and
       +44.2 ps, fast corner +604.8 and +18.3 ps).
   * - ``au_req_arb``
     - ``make pnr-au_req_arb NUM_CORES=3``
     - The whole run took 36 minutes. ``syn/pnr_report.py`` on the final
       layout, with parasitics from its extracted SPEF: every one of the
       7,037 nets routed, 0 DRC violations, slow corner setup +82.7 ps and
       hold +32.5 ps, fast corner setup +531.6 ps and hold +34.1 ps. The
       arbiter meets the layout requirement.
   * - ``au_data_array`` (own logic)
     - ``make pnr-au_data_array NUM_CORES=2``, then from clock tree
       synthesis with ``HOLD_BUFFER_PERCENT=40`` (now in
       ``au_data_array.mk``)
     - The die is 390 µm square for the 8,008 pins. After clock tree
       synthesis the inputs from the banks failed hold, the worst by
       281.4 ps at the snoop forward register (``forward_q``). The first
       run stopped at the tool's buffer limit with 5,878 hold buffers
       (+17.6% area) and the worst unchanged at -281.4 ps. The second
       stopped at the raised limit with 11,745 hold buffers (+35.1% area),
       the worst at -163.7 ps (the snoop slot arbiter's mask) and the total
       at -15,748 ps. Setup was met in both. No routed figure exists, and
       the unit goes into the known issues.
   * - ``au_regs``
     - ``make pnr-au_regs NUM_CORES=3``, then from clock tree synthesis
       with ``HOLD_BUFFER_PERCENT=40``
     - After clock tree synthesis 761 endpoints failed hold, the worst by
       387.5 ps at ``prdata_o``, whose APB outputs must hold for 500 ps.
       The repair stopped at the buffer limit with 2,193 hold buffers
       (+11.1% area) and ``prdata_o[9]`` still failing by 317.1 ps, with
       setup met. The second attempt, from clock tree synthesis with
       ``HOLD_BUFFER_PERCENT=40`` (now in ``au_regs.mk``), repaired hold
       with 4,288 buffers (+21.7% area) to the 20 ps margin (worst hold
       slack +20.0 ps). Global routing (6 minutes) found no setup or hold
       violation. A third run with the same settings went through detailed
       routing (about 80 minutes) to no violation. ``syn/pnr_report.py`` on
       the final layout, with parasitics from its extracted SPEF: every one
       of the 15,217 nets routed, 0 DRC violations, slow corner setup +799.6
       ps and hold +51.8 ps, fast corner setup +1323.3 ps and hold +25.4 ps.
       The register block meets the layout requirement.
   * - ``au_snoop``
     - ``make pnr-au_snoop NUM_CORES=3``
     - The die is 68 µm square. Clock tree synthesis repaired hold at 957
       endpoints with 663 buffers (+3.3% area) to the 20 ps margin, with
       setup met, and global routing (19 minutes) found no setup or hold
       violation. Detailed routing took 75 minutes (4.5 GB peak). Its
       passes left 1,389, 99 and 28 violations, then one for nine passes,
       and none after the thirteenth, with no antenna violation. The whole
       run took about two hours from the start of synthesis.
       ``syn/pnr_report.py`` on the final layout, with parasitics from its
       extracted SPEF: every one of the 12,340 nets routed, 0 DRC
       violations, slow corner setup +550.4 ps and hold +46.7 ps, fast
       corner setup +727.7 ps and hold +37.0 ps. The snoop engine meets
       the layout requirement.
   * - ``au_evict``
     - ``make pnr-au_evict NUM_CORES=3``, then from clock tree synthesis
       with ``HOLD_BUFFER_PERCENT=40`` (now in ``au_evict.mk``)
     - The die is 125 µm square at 30% utilization, with its 24 macros.
       After clock tree synthesis 3,204 endpoints failed hold, the worst
       by 248.5 ps (the reset of ``in_granule_o``). The repair then worked
       mostly on the data inputs of the victim macros, which the ports
       drive directly, and its worst endpoint stayed there. The first run stopped at the buffer limit with
       4,457 hold buffers (+6.6% area) and the worst at -165.8 ps. The
       second stopped at the raised limit with 8,909 hold buffers (+13.2%
       area), the worst at -118.6 ps (``wdata_in`` of a victim macro) and
       the total at -104,160 ps. Setup was met in both. No routed figure
       exists, and the unit goes into the known issues.
   * - ``au_tag_pipe``
     - ``make pnr-au_tag_pipe NUM_CORES=2``, with hold buffers up to 40%
       (``au_tag_pipe.mk``)
     - The die is 78 µm square. After clock tree synthesis 973 endpoints
       failed hold, the worst by 142.4 ps (``s3_wdata_q``). The repair fixed
       them with 3,509 buffers (+12.5% area) to the 20 ps margin, with setup
       met. Global routing took 5 minutes and left 128,558 µm of wire, and
       the repair after it found no setup or hold violation. Detailed
       routing took 53 minutes (5.4 GB peak). Its passes left 4,049, 631,
       392 and 5 violations, then two for most of the next 18 passes, and
       none after the 23rd, with no antenna violation. The whole run took
       68 minutes from the start of synthesis. ``syn/pnr_report.py`` on the
       final layout, with parasitics from its extracted SPEF: every one of
       the 18,193 nets routed, 0 DRC violations, slow corner setup +73.8 ps
       and hold +35.1 ps, fast corner setup +519.5 ps and hold +12.7 ps. The
       tag pipeline meets the layout requirement.
   * - ``au_mshr``
     - ``make pnr-au_mshr NUM_CORES=2`` on a die of 200 µm with hold
       buffers up to 40%, then from the floorplan on a die of 170 µm with
       hold buffers up to 80% (now in ``au_mshr.mk``)
     - The first run, on the die of 200 µm that gives every pin four tracks,
       needed six levels of clock buffers. After clock tree synthesis 3,188
       endpoints failed hold, the worst by 290.2 ps at the data FIFO and the
       runner's data register, which the data, memory response and write buffer
       inputs feed directly. The repair stopped at the raised limit with 10,945
       hold buffers (+24.6% area), the worst at -148.7 ps and the total at
       -83,277 ps, with setup met. That run took 7 minutes (0.9 GB peak). The
       second run shrank the die to 170 µm, which leaves 3.4 tracks per pin,
       and raised the limit to 80%, because the repair had still been
       converging. Its clock tree had five levels, 2,875 endpoints failed hold
       (worst -285.0 ps), and the repair fixed them with 20,531 buffers (+46.8%
       area) to the 20 ps margin, with setup met. Global routing then stopped
       with congestion after 10 minutes (1.3 GB peak), at 12.6% average use and
       374,124 µm of wire, with an overflow of 620 tracks in 335 routing cells.
       Every one of them lies in one corner of the die, about 18 µm on a side,
       among the pins of ``wbuf_data_i``, ``mem_rsp_i`` and ``fill_o``. That
       run took 16 minutes from the floorplan. No routed figure exists, and the
       unit goes into the known issues.
   * - ``au_dm_home``
     - ``make pnr-au_dm_home NUM_CORES=2``, then from clock tree synthesis
       with hold buffers up to 100% (now in ``au_dm_home.mk``)
     - The unit now synthesizes to 37,998 cells with 4,166 pins, against 22,363
       cells and 3,527 pins in an earlier synthesis. The die is 149 µm square
       at 30% utilization, which leaves 2.9 tracks per pin. The clock tree had
       six levels. After clock tree synthesis 3,972 endpoints failed hold, the
       worst by 307.1 ps at the reset of a read queue pointer (``u_issue``),
       with setup met. The first run stopped at the tool's buffer limit with
       8,529 hold buffers (+9.0% area), the worst at -232.9 ps (``wdata_in`` of
       a line buffer macro) and the total at -456,919 ps of -792,788 ps. It
       took 13 minutes from the start of synthesis (1.0 GB peak). The second,
       from clock tree synthesis on, repaired hold with 31,064 buffers (+32.9%
       area) to the 20 ps margin, but the detailed placement after the repair
       could not place 756 instances, all of them hold buffers but one clock
       load cell, and the step stopped with an error after 7 minutes (0.9 GB
       peak). No routed figure exists, and the unit goes into the known issues.
   * - ``au_host_agent``, ``au_axi_port``, ``au_data_bank``, ``au_mem_port``
     - Not run in this design
     - These runs did not fit in the time available. The three rows below
       are runs of earlier versions of the host agent, the MSHR file and
       the arbiter.
   * - ``au_host_agent``
     - ``make pnr-au_host_agent NUM_CORES=4``, resumed at detailed routing
     - A new synthesis of the unit gave a netlist identical to that of the
       earlier run, whose detailed routing had been killed by the kernel
       for lack of memory (7.4 GB). This run therefore took the earlier
       run's results up to global routing and started at detailed routing.
       Its pins are placed two tracks apart, as they were before the
       change described for the MSHR file. Clock tree synthesis met setup
       and repaired hold with 5,167 buffers (+11.2% area) to the 20 ps
       margin. Global routing took 62 minutes (1.0 GB peak) and left
       242,617 µm of wire, and the repair after it found no setup or hold
       violation (worst setup slack +131.3 ps). In detailed routing, pin
       access took 24 minutes and the first pass 77 minutes, which ended
       with 5,857 violations at a peak of 9.5 GB. The second pass had
       brought them to 4,580 at 40% of the layout (9.7 GB) when the run
       was stopped by hand, 2 hours 12 minutes after its start. At that
       rate it would have needed at least two more hours, and its memory
       was needed for the gate-level checks. No routed figure exists.
   * - ``au_mshr``
     - ``make pnr-au_mshr NUM_CORES=3 HOLD_SLACK_MARGIN=0``, then with
       ``HOLD_BUFFER_PERCENT=40``
     - This is the MSHR file before the send of a newly allocated entry
       moved one cycle later. Its pins are placed one track apart (4,080
       pins for 8,344 positions). The first run found 2,796 endpoints
       failing hold after clock tree synthesis (worst -161.1 ps) and
       stopped at the tool's buffer limit (5,108 hold buffers, worst hold
       slack -83.7 ps). The second, from clock tree synthesis on, repaired
       hold with 5,758 buffers (+12.7% area, worst hold slack +0.01 ps)
       with setup met (+125.1 ps). Global routing took 31 minutes (1.1 GB
       peak) and left 189,920 µm of wire, and the repair after it found no
       setup or hold violation (worst setup slack +84.8 ps). Detailed
       routing was held at its start while the other two units were in
       detailed routing, and the run was stopped there by hand an hour
       later, because at the host agent's pace it could not have finished
       in the time left. No routed figure exists.
   * - ``au_req_arb``
     - ``make pnr-au_req_arb``
     - Clock tree synthesis repaired hold with 161 buffers. The repair
       after global routing fixed the two setup endpoints that failed
       (``issue_o``). Detailed routing ended with no violation and no
       antenna violation. ``syn/pnr_report.py`` on the final layout, with
       parasitics from its extracted SPEF: every one of the 7,016 nets
       routed, 0 DRC violations, slow corner setup +32.7 ps and hold
       +38.5 ps, fast corner setup +505.3 ps and hold +34.0 ps. The
       arbiter met the layout requirement. This is the arbiter of 5,260
       cells, before later changes to the package and the common cells
       brought it to 5,328.

Detailed routing needs far more memory than a unit's size suggests (the
arbiter 3.2 GB, the tag pipeline 6.0 GB, the host agent 9.7 GB), and it
grows through the first pass, so a large unit must have that memory to
itself for several hours.

Gate-level checks
-----------------

Two checks run on the synthesized netlist of the whole layout configuration,
outside CI. By default they take the netlist of the flow's area script
(variant ``au_dcoh_area``). Each target first runs
``make pnr-synth ABC_AREA=1``, which synthesizes the configuration when the
netlist is missing or older than the sources and otherwise only prints its
summary. The synthesis takes about 25 minutes and 3.5 GB.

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
153 files when it had run longer than the rest of the check. The RAM macros are simulated by the models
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
With the line-wide arrays in macros, ``directed_read_write`` and
``core_reset`` pass again. The RTL simulation models every RAM wrapper
behaviourally, so it does not see where an array is kept. The gate-level
checks do, because the netlist holds the macros.

.. list-table:: Gate-level results, netlist of ``make pnr-synth ABC_AREA=1``
   :header-rows: 1

   * - Check
     - Result
   * - ``make gate-reset``
     - Passed on the netlist of 253,012 cells with the line-wide arrays in
       macros. The 30 control outputs were known on every one of the 400
       core cycles after reset. The run without reset saw 12,000 unknown
       samples (every output on every cycle). Both runs took 17 minutes
       together on the shared machine. Icarus cannot model the timing
       checks in the flops' specify blocks and warns about them, which
       does not affect a simulation without delays.
   * - ``make gate-sim``
     - Passed ``directed_read_write`` (2,187 cycles) and ``core_reset``
       (10,892 cycles), seed 1, on the same netlist
       (``make gate-sim GATE_TESTS="directed_read_write core_reset"``).
       The build took 2,847 s at ``-O0`` on the shared machine (1,056 CPU
       seconds), and the tests 28 s and 118 s. The cover points bound
       into ``au_dcoh`` and the corner tests' peek into the data banks
       read signals inside the design, so both are left out of the gate
       build.
