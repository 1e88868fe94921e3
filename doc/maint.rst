Walker and maintenance engine
=============================

The walker (``au_walk``) takes a range of lines from one of two clients and
runs it through the tag pipeline as walk steps. The flip engine is client 0
and the maintenance engine (``au_maint``) is client 1. Client 0 goes first
when both wait, and one walk runs at a time. A flip that asks for the walker
while a maintenance walk runs does not wait for it: the maintenance walk is
parked, the flip walks, and the maintenance walk then resumes (see Parking
a walk for a flip).

Walks
-----

A request names the operation (``OpWalkClean`` or ``OpWalkFlush``), the
first and last line of the range, and whether the range is blocked
(``blocked``). The flip engine sets ``blocked`` for the walk of its granule,
which no new miss can enter while the flip runs, and the maintenance engine
leaves it clear. The flag is passed to S3 on ``walk_range_o``. When the range has fewer lines than the
cache has sets, the walker issues one step per line, with the line's address.
Otherwise it issues one step per set, with the set number in the low address
bits, and every way of the set is matched against the range on
``walk_range_o``. A flip walk of a granule is therefore by line for granules
smaller than the cache's set count and by set otherwise, whichever is
shorter.

Steps leave on the arbiter's walk source (``walk_op_valid_o``,
``walk_op_ready_i``, ``walk_op_o``) at most once every ``StepGap`` (2)
cycles, and at most ``MaxSteps`` (4) are between their issue and their done
result. The walker reads the S3 result broadcast:

.. list-table:: Step outcomes
   :header-rows: 1

   * - Result
     - Meaning
     - Walker action
   * - ``OutcomeDone``
     - The step is finished.
     - Counts it.
   * - ``OutcomeRetry``, reason ``WaitNone``
     - A set step handled one way and more matching ways remain.
     - Issues the step again at once.
   * - ``OutcomeRetry``, another reason
     - A resource is missing or a miss holds the line or set.
     - Issues the step again after ``RetryGap`` (16) cycles.

Busy sets
---------

A step that finds a way of its set reserved by an MSHR (or, for a line
step, an MSHR of its line) comes back with ``WaitMshr``. New misses to the
set could keep it waiting for as long as they arrive, so the walker counts
these retries for each step in flight. When a step has come back
``HoldRetries`` (4) times with ``WaitMshr``, the walker raises
``walk_hold_o`` with the step's address on ``walk_hold_addr_o`` and keeps
it until that step is done. While it is raised, S3 replays every
accelerator operation of the held set that would allocate an MSHR, with
``WaitMshr``, so only the misses already in flight in the set remain.
Hits, merges into existing MSHRs and operations of other sets go on.
One set is held at a time. A step that reaches the count while another
set is held takes the hold when it is free.

A set step of a blocked walk does not wait for every reserved way. The MSHR
lookup also returns ``granule_ways``, the ways reserved by misses to lines
of the blocked granule (``block_base``, ``block_mask``), and a set step of a
blocked walk waits only for those. A way reserved by any other miss is filled
with a line outside the granule, and the line it displaced has already been
dropped or handed to the eviction buffer, which the flip waits for after its
walk (``FlipSettle``). Such a step therefore never waits for a host-memory
miss, whose fill may wait for the host. The flip starts its walk only when
no miss holds a line of the granule, and the granule is blocked for new
misses, so in practice a flip step never waits for an MSHR.

The wait of a step for MSHRs is therefore bounded. Before the hold it is
at most ``HoldRetries`` retries, each ``RetryGap`` cycles plus one trip
through the pipeline, and as the retry gap is shared by the ``MaxSteps``
steps in flight, at most ``HoldRetries * MaxSteps * (RetryGap + 10)`` (416)
cycles. Only ``WaitMshr`` results count towards the hold.

A step turned back for an eviction entry (``WaitEvict``) claims one. Every
step operation carries its step slot in ``walk_op_o.slot``, which S3 returns
in its result, and the walker shows one claim bit per slot on
``walk_claims_o``. A claim is set by a ``WaitEvict`` result of its step,
kept through ``WaitMshr`` and ``WaitBank`` results and cleared by any other
result, and a park for a flip clears every claim. Claims are served oldest
first. A new claim ranks behind every claim held when it is made, a kept
claim keeps its place, and a cleared claim leaves the order, so every
younger claim moves up one. ``walk_ranks_o`` gives for each slot the number
of claims older than its own (0 for a slot without a claim), and the
assertion ``claims_in_order`` checks that the order is total. While k steps
claim, the eviction buffer keeps k of its free entries from every
allocation without a claim (accelerator misses, direct writes, scrubs and
walk steps without a claim). A claimed step of rank r may take an entry
only while more than R + r entries are free, so the r older claims are left
their entries. R is ``EvictDmReserve`` for every step of a command, and 0
only for a device-memory line of a flip's walk, whose claims are all for
such lines. While a command's steps claim, an allocation of a
device-memory line without a claim also leaves the reserve (the eviction
buffer's ``claims_device_i``, the walk range's ``blocked`` bit, tells the
two walks apart), so no allocation takes an entry that an older
host-memory claim waits for.

Suppose a step finds F entries free at its first ``WaitEvict`` while k
steps claim, so that its claim ranks k. An allocation without a claim, or a
younger claim, takes an entry only if the step is still left more than
R + k free entries, and an older claim that takes an entry moves the step
up one. The step therefore takes an entry at its first try after the
(k + 1 + R - F)-th release of an entry since that ``WaitEvict``, and cannot
take one before it. With at least ``MaxSteps`` entries beyond R, that
release comes no later than the release of the ``NumEvicts`` - F entries in
use at the ``WaitEvict``. With fewer, the older claims each take one of the
entries released, and k + 1 + R - ``NumEvicts`` of the releases the step
waits for are of entries that older claims took after its claim. The try
comes at most one retry of every step in flight after that release, so the
wait for an entry is bounded by the release plus
``MaxSteps * (RetryGap + 10)`` (104) cycles.

After the hold the step waits only for the fills of the misses that held
ways of its set, one host round trip, and for an eviction entry. The time a
walk is parked for a flip is not part of a step's wait.

Step figures
------------

The walker keeps the longest step wait and the number of ``WaitMshr``
retries since the last clear, for the register ``WALK_STATS``
(``stats_o``, cleared by a one-cycle ``stats_clear_i``). Each of the
``MaxSteps`` slots that follow a step from its load to its done result has a
16-bit wait count. The done result is registered with its slot, and the
count, stopped by then, is compared with the longest in the next cycle, so
the compare does not lengthen the path from the S3 result. The retries are
counted one cycle after their result. Both figures saturate, and a clear
keeps what arrives in its own cycle. A step of a parked walk is timed again
from its reissue after the walk resumes.

Write-backs
-----------

A walk ends when every step is done and no write-back it caused is left in
the eviction buffer. S3 reports each line that a walk step hands to the
eviction buffer on ``wb_valid_i`` and ``wb_addr_i``. The walker keeps these
addresses in a CAM of ``NumEvicts`` entries, each with the client of its
walk, and clears an entry when the eviction buffer shows the same address on
its release output. An address cannot be in the eviction buffer twice, so a
release of that address belongs to the walk. A walk waits only for entries
of its own client, so a flip's walk never waits for the write-backs of a
parked maintenance walk.

Parking a walk for a flip
-------------------------

A maintenance walk waits for the host in two ways: a step can wait for the
fills of misses in its set, and a step that writes a host-memory line back
waits for a free eviction entry, that is for the host's GOs. The flip engine
must not wait for either, so the walker gives a running maintenance walk up
as soon as the flip engine asks for a walk.

#. In the cycle after ``req_valid_i[0]`` rises during a maintenance walk,
   the walker enters ``WalkYield``. It loads no more steps, lets a step
   already in its step register be taken by the arbiter, and waits for the
   results of the steps in the pipeline (``in_pipe_q``). The arbiter's walk
   source and the S3 latency bound this wait to a few cycles.
#. When no step of the walk is in the pipeline, the walker parks it: it
   copies the walk's operation, range, cursor, step count and step slots
   (with their addresses and ``WaitMshr`` counts) into its parked context,
   empties the retry queue, drops ``walk_hold_o``, and grants the flip in
   the same cycle (``req_ready_o[0]``). ``busy_o`` stays high.
#. The flip's walk runs as any other walk. It ends without waiting for the
   parked walk's write-backs.
#. In the cycle the flip's walk ends (``done_o[0]``), the parked walk
   resumes in ``WalkRun`` with its context. Its steps that were not done are
   issued again first, and new steps follow from the cursor. A step that
   last waited for a resource is issued again no earlier than ``RetryGap``
   cycles after that result.

Every step of a parked walk had a result before the park, so none is
handled twice at once, and a step done before the park is not issued again.
A maintenance command is delayed by every flip walk that starts while it
runs, and ends once its own walk does. ``MAINT_STATUS.BUSY`` stays set
while its walk is parked. Only one walk can be parked, and the flip engine
never parks its own walk.

S3 decision for walk steps
--------------------------

``au_walk_decide`` decides walk steps in S3, beside the accelerator decision
of the tag pipeline, which sends no request for a walk step. The range
compare has its own register stage. In S2 the raw tag of every way is
compared with both ends of ``walk_range_o``, beside the tag compare and the
window test, and S3 reads the registered result and the registered
``by_set`` flag, so no S3 path starts at the walker's range register. Raw
tags are enough because a tag error sends the step back anyway. The walker
writes its range when it takes a request, at least three cycles before its
first step can reach S2, and keeps it until every step is done and every
write-back has left, so the registered result always belongs to a step of
the running walk. The same stage registers whether the operation in S2
lies in the held set. ``au_walk_decide`` then applies these rules in order:

#. A tag error in the set sends the step back at once, after S4 has written
   the corrected set.
#. A line step whose line has an MSHR, and a set step whose set has a way
   reserved by an MSHR, retry with ``WaitMshr``. A set step of a blocked
   walk counts only ways reserved by misses to the blocked granule.
#. A line step handles the way that holds its line. A set step handles the
   first unreserved way whose line lies in the range and needs work, and
   retries with ``WaitNone`` while another such way remains.
#. A clean step needs work on a modified way, a flush step on every valid
   way.
#. A host-memory line goes to the eviction buffer and its way is
   invalidated. A modified line leaves as DirtyEvict and an E line as
   CleanEvict, both with a victim read. The eviction buffer sends the E line
   as CleanEvictNoData unless ``CACHE_CTRL.CLEAN_EVICT`` is set. An S line
   leaves as CleanEvictNoData.
#. A line of the device-memory window is a device-bias line (host-bias
   lines are never cached). A modified one leaves as ``EvictDevice`` with a
   victim read and is written to memory through the cache-path master. A
   clean step then writes the way E, and a flush step invalidates it. A
   flush step invalidates a clean device-bias line without an eviction
   entry or a message.
#. When the eviction buffer has no entry, or the bank cannot take the
   victim read, the step retries with ``WaitEvict`` or ``WaitBank`` and
   nothing is written. A step that needs no entry never waits for one.
#. Every line handed to the eviction buffer is reported to the walker on
   ``walk_wb_valid_o`` and ``walk_wb_addr_o`` of the tag pipeline.

A flip to host bias relies on these rules: its flush walk leaves no line of
the granule in the cache and hands every modified one to the cache-path
master, without a host message. The window test of each way is made in S2
from the raw tags, beside the tag compare.

Maintenance engine
------------------

``au_maint`` takes one command at a time from the register block, turns it
into a walk request and reports ``busy`` and a one-cycle ``done``.

.. list-table:: Commands
   :header-rows: 1

   * - Command
     - Walk
   * - Clean
     - ``OpWalkClean``
   * - Invalidate, clean and invalidate
     - ``OpWalkFlush``
   * - Whole cache
     - Lines 0 to the last line address, so always by set
   * - Range
     - ``base`` to ``base + lines - 1``, clipped at the last line address

An empty range and ``MaintNone`` end at once with ``done``, without a walk.
The register block refuses both, so they are seen only in the unit test.
``busy`` is high from the cycle after the command is taken, and ``done``
pulses in the first cycle in which ``busy`` is low again.

Tests
-----

``dv/unit/maint/run.sh`` runs ``tb_au_maint`` on the large and small builds
and on a grid point with 64 sets, 4 ways and 3 eviction entries. The bench
connects a real ``au_maint`` to client 1 and drives client 0 itself. A
stand-in for the tag pipeline decides each step three cycles after the
arbiter takes it, with rules like those above (except that a clean keeps a
device-memory line in E and an E line reads no data), over a cache model filled with lines
in random states, and models MSHRs that reserve ways and an eviction buffer
that releases its entries after random delays and follows the walker's
claims (see below). While ``walk_hold_o`` is raised, the stand-in opens no miss in the held set. At the end of every walk
the bench checks that every line or set step was done exactly once and none
is left waiting for its retry, that no write-back of the walk is still in
the eviction buffer, that every line of the range is clean (or gone after a
flush), that every line of the range that needed an eviction entry was
handed over exactly once and every dirty one written back exactly once,
that no line was handed over twice, and that every line outside the range
is unchanged. The walks cover one line, a short range across a set wrap, one
line short of the set count, exactly the set count, an unaligned range past
it and a range larger than the cache, with both operations, under miss and
eviction traffic with a nearly full eviction buffer, each maintenance
command by range and for the whole cache, a range that runs past the top of
the address space, empty commands, both clients at once, and a core reset
during a walk.

Two walks check the parking of a maintenance walk. In each, a clean command
runs while the bench's eviction buffer keeps every write-back of the
maintenance walk and gives it at most ``NumEvicts - 2`` entries, as a host
that holds its GOs would, so the walk's steps wait for entries. The first
walk is by set with a flip walk by line, the second by line with a flip walk
by set, over a range apart from the maintenance range. The bench requires
the flip to be granted within 64 cycles of its request, the maintenance
walk to have been parked with no step in the pipeline, and the flip walk to
end while the held entries are still held. It then releases the entries and
checks the command like any other, so every step of the resumed walk must
be done exactly once. The bench follows the walk's context, its hold and
its step timing across the park. On seed 1 the grant came at most 8 cycles
after the request.

The bench also checks the step figures after every walk. It times each
step from the first cycle the walker offers it to its done result, expects
``LONGEST_WAIT`` to be one or two cycles longer than its own longest, and
``BUSY_RETRIES`` to equal the ``WaitMshr`` results it gave. It then clears
the figures and checks that both read zero. One walk holds its only step
past both counter ranges, first not taken for 66,000 cycles and then turned
back for an MSHR 33,000 times, and both figures must read saturated.

In every walk the bench follows each step and the hold through the
walker's ports. A step may be issued again only after a retry result,
never while it is in the pipeline or after it is done, and a step that
waited for a resource no earlier than ``RetryGap`` cycles after its result.
The bench predicts ``walk_hold_o`` and ``walk_hold_addr_o`` from Busy sets
and compares them in every cycle. The hold rises in the cycle after the
``HoldRetries``-th ``WaitMshr`` result of a step while no set is held, or
after a later ``WaitMshr`` result of a step that has reached the count once
the hold is free, and falls in the cycle after the held step's done result.
A step that takes the hold with its count, and was turned back for nothing
but MSHRs, must take it within the 416 cycles of Busy sets from its first
issue. Retries for other reasons (a resource, or another way of the set)
come between the counted ones and are not bounded, so the check leaves such
steps out.

Two walks are aimed at busy sets:

* A flush by set over twice the set count, in which a stream of misses on
  the two top ways keeps sets 1, 2, 3 and the last set reserved until the
  walker holds them. Each of the four steps must take the hold exactly once
  and at least one of them only after waiting for another set's hold, and
  the stand-in must have turned misses away from a held set.
* A clean of 12 lines through the maintenance engine, in which the second,
  third and fourth line wait for misses that end 500, 1,100 and 1,700
  cycles after the command. Each of the three line steps must take the hold
  exactly once, two of them after waiting.

The step figures check that follows each of them compares ``BUSY_RETRIES``
with the ``WaitMshr`` results. On seed 1 the two walks gave:

.. list-table:: Busy-set walks of the unit bench, seed 1
   :header-rows: 1

   * - Configuration
     - Walk
     - Holds
     - Taken after waiting
     - ``BUSY_RETRIES``
     - Longest wait to a hold taken at once (cycles)
   * - large
     - Set steps
     - 4
     - 2
     - 23
     - 94
   * - large
     - Line steps
     - 3
     - 2
     - 127
     - 82
   * - small
     - Set steps
     - 4
     - 2
     - 21
     - 89
   * - small
     - Line steps
     - 3
     - 2
     - 126
     - 83
   * - grid point
     - Set steps
     - 4
     - 2
     - 21
     - 86
   * - grid point
     - Line steps
     - 3
     - 2
     - 127
     - 80

The stand-in returns each step's operation as issued, its slot included,
which the walker's assertion ``result_slot_carried`` checks. In every walk
the bench requires each step to be issued in a slot below ``MaxSteps``, no
two steps in flight to share a slot, and a step issued again after a retry
or a park to keep its slot. It predicts ``walk_claims_o`` and
``walk_ranks_o`` from Busy sets and compares them in every cycle, as it does
the hold, and some claim must reach rank 3. The stand-in's eviction buffer
lets a claimed step of rank r take an entry while more than r are free, as
S3 does, and a step without a claim or any other allocation only an entry
that the claims leave open. It keeps no device-memory reserve, so R is 0 in
the bound of Busy sets. In the walks under traffic it also turns back one
in ten steps that would read a modified line with ``WaitBank``, and at
least one claim must be kept through a ``WaitMshr`` or ``WaitBank`` result.

A last pair of walks checks the bound for an eviction entry. A stand-in
accelerator takes every entry that the claims leave open, in each cycle in
which no walk step is in S3, and frees each one 30 to 300 cycles later.
Meanwhile the maintenance engine cleans 96 dirty host-memory lines (48 on
the grid point) with one line step each, in a buffer of ``NumEvicts``
entries. For every step turned back only for eviction entries, the bench
notes the claims held (k) and the free entries (F) at its first
``WaitEvict`` and counts the releases after it up to the (k + 1 - F)-th,
from which on Busy sets lets the step take an entry. No try
of the step after that release may turn it back, none before it may give
it an entry, and the step must take its entry within 104 cycles of it. No
claim of the walk may end without an entry. On the grid point, whose 3
entries are fewer than ``MaxSteps``, a step that claims behind three others
also waits for one entry taken by an older claim, and at least one step
must do so. The same walk then runs with the stand-in ignoring claims and
ranks, and at least one step must wait past the bound, which shows that
the check can fail. The grid point also fails when the stand-in keeps the
claims but ignores the ranks, so that claims are served in the order they
reach S3: on seed 1 steps took entries before the releases due to them and
were turned back after them. Seeds 1 to 5 gave these waits, counted
from a step's first ``WaitEvict`` to the result that takes an entry:

.. list-table:: Eviction waits of the unit bench, seeds 1 to 5
   :header-rows: 1

   * - Configuration
     - Steps that waited per seed, with claims
     - Longest wait, with claims (cycles)
     - Longest after the due release, with claims (cycles)
     - Longest wait, claims ignored (cycles)
     - Past the bound per seed, claims ignored
   * - large
     - 83 to 90
     - 91
     - 41
     - 1,141
     - 33 to 49
   * - small
     - 95 or 96
     - 118
     - 48
     - 4,456
     - 72 to 80
   * - grid point
     - 48
     - 241
     - 53
     - 11,056
     - 38 to 45

With claims no step was turned back after its due release or took an
entry before it. On the large and small builds no step needed more
releases than the entries in use at its first ``WaitEvict``. On the grid
point 29 to 36 of the 48 steps of each seed also waited for an entry taken
by an older claim.

Three top-level tests issue commands through the registers.
``maint_clean_range`` cleans a range of dirty lines and checks with the host
model's counters that each was written back once and given up, that the
host memory image holds the written data, and that dirty lines outside the
range still hit. ``maint_invalidate_whole`` invalidates the whole cache with
dirty and clean lines in it and checks the write-backs, the clean evictions
and that every line misses afterwards. ``maint_traffic`` runs clean,
clean-and-invalidate and invalidate commands during random traffic on every
port, and the usual end-of-test checks find any lost write.
``maint_random_peer`` issues twelve commands of random kind and range, some
for the whole cache, while every port and the second caching agent run
random traffic, and checks each command at its end (see the verification
guide, section Maintenance under traffic).
``walk_busy_set`` cleans the whole cache while every port sends a queue of
read and write misses to 4 x ``NumWays`` lines of one set. It clears
``WALK_STATS`` before the command and reads it over APB after the command
has ended. It checks that steps were turned back for reserved ways
(``BUSY_RETRIES`` above zero) and that ``LONGEST_WAIT`` is within the bound
of Busy sets with a host round trip of at most 114 cycles: 416 cycles plus
twice the round trip and 50 cycles for each fill and write-back, 744 cycles
in all. The register counts from the load of a step, at least one cycle
before its first issue, so it is never shorter than the wait from the first
issue. That one step per set was done is checked by the unit bench,
not by this test. Built without coverage (``COVERAGE=0``, seed 1), the test
read a longest wait of 580 cycles and 5 busy-set retries in
``make top-small``, and 292 cycles and 9 retries in ``make top-large``.

Every top-level test of the design builds also ends with a maintenance
command: the end-of-test drain cleans and invalidates the whole cache
through the registers before the host memory image is compared.
