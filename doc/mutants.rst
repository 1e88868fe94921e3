Mutants
=======

Mutation testing checks that the tests notice a wrong line of RTL. The block
has 30 mutants, spread over the units by a fixed share, and each is a single
changed line that its unit's own test must fail on. They are kept in one
table, ``dv/mutants/mutants.tsv``, with the old and the new text of the line
and the test that must catch it. Every row is a deliberate test bug. It is
applied to a copy of the RTL under the build folder and never to the files
that ship.

A unit's mutants are drawn once, in the change to the main branch in which
its own tests first pass, and the table is committed before they are run.
Later draws only add rows. A row leaves the table only when its mutant does
not build or its line no longer holds the old text. An edit that moves a
drawn line without changing its text keeps the row, and the row's line
number is updated to follow it.
When rows have left, ``python3 dv/mutants/draw.py UNIT --top-up`` draws the
rows that the unit lacks of its share, class by class, in the same seeded
order, skipping the lines that rows already hold. The new rows take the next
free numbers.

Running the mutants
-------------------

.. code-block:: sh

   make mutants                       # every enabled unit
   bash dv/mutants/run.sh data        # the rows of one unit
   MUTANT_TIMEOUT=600 make mutants    # a shorter wall-clock limit

For each row, ``dv/mutants/run.sh`` copies ``rtl/`` to
``build/mutants/<id>/rtl``, checks that the line still holds the old text,
writes the new text in its place and runs the row's test against the copy,
with ``RTL_ROOT`` pointing at the copy and ``BUILD_DIR`` at
``build/mutants/<id>/build``. ``make mutants`` first runs ``make unit``, so
every test is known to pass on the design and the object cache is filled.
Every mutant is a job of the calling make, so as many run at once as
``make -j`` allows, and they share the object cache of the main build. A
unit bench builds and runs its configurations one after another under a
mutant and stops at the first that fails, because one failure kills it. The
test output is kept in ``build/mutants/<id>/test.log`` with the build and
run logs of each configuration, and the build objects are removed once the
verdict is written. The script prints one line per mutant with its wall and
CPU seconds, and ends with ``mutants: N passed, N failed, N waived or
equivalent``, where a pass is a killed mutant.

.. list-table:: Verdicts
   :header-rows: 1

   * - Test outcome
     - Verdict
     - Counts as
   * - Exit 1 (a check, an assertion or the cycle watchdog failed)
     - killed by check, killed by assertion or killed by watchdog
     - passed
   * - Exit 0
     - survived
     - failed
   * - Wall-clock limit reached (``MUTANT_TIMEOUT``, 900 s by default)
     - survived
     - failed
   * - Exit 2 (the test did not build because of the mutant)
     - does not build (Verilator error or C++ compile error), so the row
       is removed
     - failed
   * - Exit 2 (the build ran out of disk or its compiler was killed)
     - does not build (disk full or compiler killed), so the run is
       repeated with more disk or memory and the row stays
     - failed
   * - Line differs from the old text
     - line gone, so the row is removed
     - failed

A wall-clock time-out is never a kill, because it cannot tell a hang from a
slow machine. A mutant that makes a test hang is killed only by the
testbench's own cycle watchdog. The script exits non-zero when any row failed
that is not accepted, or when more than two rows are waived.

Survivors
---------

A survivor gets a new test case in its unit's testbench that fails on the
mutant and passes on the RTL, and the table is run again. The RTL is never
changed to make a mutant fail. If the mutant cannot change any output, it is
proved equivalent with eqy on the mutated cell against the original, the
proof script is kept beside the table, and the row's status becomes
``equivalent`` with the reason naming the proof. ``dv/mutants/prove.sh ID``
builds the mutated copy of row ``ID`` under ``build/eqy/ID`` and runs
``dv/mutants/eqy/ID.eqy`` on it. It exits 0 only when eqy proves every
partition equivalent. Only where such a proof
cannot be set up is the row marked ``waived``, with the argument in its
reason column. At most two rows may be waived.

How the draw works
------------------

``dv/mutants/draw.py UNIT`` draws a unit's share and appends its rows. It
refuses a unit that already has rows. The shares, the RTL folders, the seeds
and the test commands are in ``dv/mutants/units.tsv``. ``draw.py --list
UNIT`` prints the classified candidate lines without drawing.

The candidates are the logic lines of the unit's ``.sv`` files. Blank and
comment lines, declarations, parameters, type definitions, module headers and
port lists, ``include`` and ``import`` lines, assertion macros, code under
``ifndef SYNTHESIS``, bare ``begin``, ``end`` and ``always`` lines, and
``endmodule`` are left out. Each candidate is classed as control or
datapath:

* control: ``if``, ``case`` and ``for`` lines, case items, and assignments or
  port connections whose signal name contains one of the words ``valid``,
  ``ready``, ``state``, ``enable``, ``count``, ``pointer``, ``fire``,
  ``push``, ``pop``, ``grant``, ``request``, ``req``, ``advance``,
  ``issue``, ``done``, ``free``, ``start``, ``started``, ``active``,
  ``flush``, ``write``, ``release``, ``consume``, ``credit``, ``available``,
  ``owed``, ``path``, ``upper``, ``eligible``, ``writeback``, ``merge``,
  ``needs``, ``taken``, ``busy``, ``stall``, ``full``, ``empty``, ``kind`` or
  ``next``, unless it also contains ``data``, ``wdata``, ``rdata`` or
  ``payload``;
* datapath: every other line.

A line that continues a statement takes the class of the line that starts it.
The ``control`` column of ``units.tsv`` says how many of the unit's share come
from control lines. Over all units that is 15 of the 30.

Each class is numbered and shuffled with ``shuf`` and a fixed random source,
the equivalent of ``shuf --random-source=<(yes SEED)`` with the unit's seed.
The draw walks the shuffled list and takes each line to which an operator
applies, until the class has its count. A line that takes no operator is
passed over.

Operators
---------

The operators are tried in this order, and the ones that apply to the line
form its list. One of them is chosen from a SHA-256 hash of the seed, the file
and the line number, and then one of its places on the line in the same way.
The assignment operator of the statement is never changed.

================== =====================================================
Operator           Fault
================== =====================================================
``eq-ne``          ``==`` and ``!=`` swapped
``and-or``         ``&&`` and ``||`` swapped
``drop-not``       a ``!`` or ``~`` removed
``lt-le``          ``<`` and ``<=`` swapped
``gt-ge``          ``>`` and ``>=`` swapped
``plus-minus``     a binary ``+`` and ``-`` swapped, outside brackets
``const-flip``     ``1'b1`` and ``1'b0``, or ``'1`` and ``'0``, swapped
``or-and``         a single ``|`` and ``&`` swapped, also as reductions
``xor-or``         ``^`` replaced by ``|``
``index-plus-one`` a single index ``[i]`` replaced by ``[i + 1]``
================== =====================================================

Adding a unit
-------------

When a unit's own tests first pass, you add its mutants in the same change:

#. Check its row in ``units.tsv``: the RTL folder and the test command. In the
   command, ``{cell}`` is replaced by the mutated file's name without ``au_``
   and ``.sv``.
#. Make sure its test runner follows the convention below.
#. Run ``python3 dv/mutants/draw.py UNIT`` once, review the new rows and
   commit the table.
#. Set the unit's ``enabled`` column to ``yes`` and run ``make mutants``.

A test runner that a mutant can use must:

* read every RTL file, include folder and file list from ``RTL_ROOT``
  (default ``rtl``, relative to the repository unless absolute). The paths in
  a ``.f`` list start with ``rtl/``, so they are resolved against the parent
  of ``RTL_ROOT``;
* build into ``BUILD_DIR`` (default ``build``) so that mutants running at once
  do not share a build folder;
* take its compile jobs from the calling make, or ``JOBS`` when run alone
  (the unit bench runner ``dv/unit/bench.sh`` and ``dv/run_top.sh`` do);
* exit 2 when a build fails, 1 when a test fails (a check, an assertion or the
  cycle watchdog), and 0 when every test passes;
* behave as before when none of these variables is set.

Results
-------

The table holds the 30 rows of every unit: the common cells, the data
array, the accelerator port, the MSHR file, the tag pipeline, the arbiter,
the eviction buffer, the host agent, the snoop engine, the register block,
the bias table and flip engine, the walker and maintenance engine, the
device-memory home and the memory ports. The verdicts below are those of
``make mutants`` on the design as it is committed: 27 rows killed, two
waived and one proved equivalent. M32 survived its first run and was
killed once the eviction and host agent bench checked the address and
info of every protocol error, not only its class. An earlier version of
M19 once ran past the wall-clock limit, because another configuration of
its bench looped with no cycle watchdog. Every bench now has a cycle
watchdog, and a mutant's configurations run one after another.

Rows keep their text when the lines around them move, and then name the new
line number. This happened to M03 to M05, M09 to M11 and M17 to M20 when the
snoop engine was added, to M09 to M11 again when the MSHR file was split
(M10 and M11 now lie in ``au_mshr_runner.sv``), to M13 and M14 when the tag
pipeline took the CleanEvict selection, to M03 and M05 once more for a
RAM parameter of the data bank, and to M09, M13 to M18 when the
device-memory paths joined the pipeline, the MSHR file and the eviction
buffer, to M09 to M11 once more when the MSHR file moved the fields it
reads by index into RAM copies, and to M09 and M16 when the MSHR file
registered its fill tag write and the arbiter took its copy, to M09 to M11
when the MSHR file began to drop the data of a failed entry, and to M09
again when it registered its memory read. M24 to M26
were drawn as M22 to M24 and M27 to M30 as M21 to M24 on branches of their
own, and were renumbered when the branches were joined. The lines of M19
and M20 in the host agent were rewritten when the
agent took the recall requests, so both rows left the table, and M31 and
M32 were drawn for the host agent with ``--top-up``.
M29 followed its text into ``au_dm_issue.sv`` when the device-memory home
was split into its stages, and M13, M14 and M26 moved when the walker took
the hold of a busy set, and M26 again when the walker took a released
write-back slot in the cycle of its release. The line of M30 was rewritten by the split (the
tag of the second issue stage is now selected once, in the tracker table,
for both S2M queues), so the row left the table and M33 was drawn for the
home with ``--top-up``. M13 and M14 moved again when a scrub of a clean
host-memory line began to take an eviction entry, M23 when the register
block took the walk figures, and M26 when the walker took its step figures.
M21 and M22 moved when a snoop began to wait for the eviction buffer's
snoop stage in its tracker, and M29 and M33 when the home took its
tracker classes. M17, M18, M21 and M22 moved when each snoop wait began to
end on its own event, M09 to M11 when the MSHR file took its send stage
back and was split along its stages, M24 and M25 when the flip engine took
the cancel from a caching lookup and the check of a software flip's bias,
M29 and M33 once more when the home took separate memory read and
write paths and the lookup cancel, and M24, M25 and M33 when the flip
preempt began to wait for a stalled home intake. M24 was proved equivalent
again on its moved line. M24, M25 and M33 moved once more when a flip to
device bias began to wait for the home's host-bias accesses after its bias
write, and M24 was proved equivalent again. M17, M18 and M26 moved when walk
steps began to claim eviction entries.

M07 first survived and was killed by a new case in the port bench. M11
survived both the MSHR bench and a new case in it, and is waived with the
reason given in the table. Since the MSHR file's run queue takes a data
delivery and a requeue a cycle late, the tiny MSHR bench fails with M11 on
its check that a failed GO met its data waiting for the fill path at least
once. M11 is therefore reported killed, but by a count of cases and not by
a functional check, so its waiver stays in the table. M24 survives the bias bench because the default
it changes is overwritten field by field, and ``dv/mutants/prove.sh M24``
proves it equivalent. M27 reads past the end of an array, which no
simulation can tell apart, and its equivalence proof fails only because
Yosys reads the bit as undefined, so it is waived too. No further row can
be waived.

.. list-table:: Mutants and verdicts
   :header-rows: 1

   * - Id
     - Unit
     - Line
     - Class
     - Operator
     - Verdict
   * - M01
     - common
     - ``au_secded_pkg.sv`` 42
     - control
     - ``eq-ne``
     - killed by check
   * - M02
     - common
     - ``au_ram_1rw.sv`` 33
     - datapath
     - ``index-plus-one``
     - killed by check
   * - M03
     - data
     - ``au_data_bank.sv`` 286
     - control
     - ``const-flip``
     - killed by assertion
   * - M04
     - data
     - ``au_data_queue.sv`` 35
     - control
     - ``plus-minus``
     - killed by assertion
   * - M05
     - data
     - ``au_data_bank.sv`` 366
     - datapath
     - ``and-or``
     - killed by check
   * - M06
     - port
     - ``au_axi_rd_req.sv`` 123
     - control
     - ``drop-not``
     - killed by check
   * - M07
     - port
     - ``au_axi_rob.sv`` 157
     - control
     - ``and-or``
     - killed by assertion (after the port bench drove noise on idle read returns)
   * - M08
     - port
     - ``au_axi_rob.sv`` 182
     - datapath
     - ``and-or``
     - killed by check
   * - M09
     - mshr
     - ``au_mshr_data.sv`` 298
     - control
     - ``const-flip``
     - killed by check
   * - M10
     - mshr
     - ``au_mshr_runner.sv`` 242
     - datapath
     - ``const-flip``
     - killed by check
   * - M11
     - mshr
     - ``au_mshr_runner.sv`` 322
     - datapath
     - ``and-or``
     - killed by check (waived in the table, see below)
   * - M12
     - tag
     - ``au_tag_init.sv`` 34
     - control
     - ``drop-not``
     - killed by check
   * - M13
     - tag
     - ``au_tag_decide.sv`` 265
     - datapath
     - ``eq-ne``
     - killed by check
   * - M14
     - tag
     - ``au_tag_decide.sv`` 255
     - datapath
     - ``const-flip``
     - killed by check
   * - M15
     - arb
     - ``au_req_replay.sv`` 276
     - control
     - ``const-flip``
     - killed by assertion
   * - M16
     - arb
     - ``au_req_arb.sv`` 170
     - datapath
     - ``gt-ge``
     - killed by assertion
   * - M17
     - evict
     - ``au_evict.sv`` 708
     - control
     - ``index-plus-one``
     - killed by assertion
   * - M18
     - evict
     - ``au_evict.sv`` 659
     - datapath
     - ``const-flip``
     - killed by assertion
   * - M21
     - snoop
     - ``au_snoop.sv`` 367
     - control
     - ``and-or``
     - killed by check
   * - M22
     - snoop
     - ``au_snoop.sv`` 334
     - datapath
     - ``index-plus-one``
     - killed by check
   * - M23
     - regs
     - ``au_regs.sv`` 590
     - datapath
     - ``const-flip``
     - killed by check
   * - M24
     - bias
     - ``au_bias_flip.sv`` 463
     - control
     - ``const-flip``
     - equivalent, proved with eqy (``dv/mutants/eqy/M24.eqy``)
   * - M25
     - bias
     - ``au_bias_flip.sv`` 379
     - datapath
     - ``plus-minus``
     - killed by check
   * - M26
     - maint
     - ``au_walk.sv`` 446
     - control
     - ``eq-ne``
     - killed by watchdog
   * - M27
     - memport
     - ``au_mem_port.sv`` 171
     - control
     - ``lt-le``
     - waived: reads past the last client, see its reason in the table
   * - M28
     - memport
     - ``au_mem_port.sv`` 140
     - datapath
     - ``index-plus-one``
     - killed by check
   * - M29
     - dmhome
     - ``au_dm_issue.sv`` 244
     - control
     - ``const-flip``
     - killed by check
   * - M31
     - host
     - ``au_host_agent.sv`` 486
     - control
     - ``and-or``
     - killed by assertion
   * - M32
     - host
     - ``au_host_err_queue.sv`` 44
     - datapath
     - ``const-flip``
     - killed by check (once the eviction and host agent bench checked the address and info of protocol errors)
   * - M33
     - dmhome
     - ``au_dm_home.sv`` 544
     - datapath
     - ``index-plus-one``
     - killed by check (once the bench ended flips while lookups of their granule were in flight)
