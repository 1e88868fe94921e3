Request arbiter and tag pipeline
================================

Every operation that reads or changes the cache state enters through the
request arbiter (``au_req_arb``) and runs through the four stages of the tag
pipeline (``au_tag_pipe``). One operation enters per cycle, and the pipeline
never stalls. An operation that cannot finish goes to the replay queue, or,
if it is not an accelerator operation, back to its own tracker.

Stages
------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - S0
     - The arbiter picks one source and applies the same-set interlock and
       the replay admission rule. Nothing else is done here.
   * - S1
     - The tag set, its pseudo-LRU bits and the bias bit of the line's
       granule are read. The MSHR, eviction, replay and device-memory home
       lookups are presented with the line address, the line is tested
       against the device-memory window, and a write reads its data and
       byte mask from the port's write buffer.
   * - S2
     - The raw tags of every way are compared, with the ways reserved by
       MSHRs masked out, while the SECDED syndromes of every way are
       computed. The bias table and the write buffer answer in this stage,
       and the line of every way is tested against the window.
   * - S3
     - The decision (below). Requests to the MSHR file, the eviction buffer
       and the data array leave in this cycle, and the result is broadcast
       on ``result_o``.
   * - S4
     - The tag set and the pseudo-LRU bits are written when they change.

A read hit reaches the data array three cycles after S0, so with the port
cycle and the four data array cycles the first R beat leaves nine cycles
after AR when the R channel is idle.

Source priority
---------------

Sources are picked in this order: snoops, host accesses, walk steps, scrub
requests, the replay queue, and the accelerator ports in round robin. A
source whose set is blocked does not hold up a lower one. Nothing is issued
before the reset sequencer has finished (``init_done_o``).

A candidate is blocked while an operation of the same set is in S1 to S4, or
while a fill tag write of that set is pending.
This interlock replaces every bypass path: the tag and pseudo-LRU RAMs return
the old data for a read in the cycle of a write, and no two operations of one
set are ever in flight together.

The arbiter compares the candidates with its own registered copies of the
stage addresses and of the pending fill tag write, so the pick starts at
flops. The stage copies are loaded from the operation it issues and from the
stages that move down. The fill copy is loaded from the MSHR file's next
pending fill tag write (``fill_next_valid_o``, ``fill_next_addr_o``), the
value that the MSHR file's own tag write register takes at the same edge.
Both copies match what the tag pipeline sees in every cycle.

A port operation is admitted only while the free replay entries outnumber the
port operations in S1 to S3 (``stage_accel_o``). Every operation that may
still need a new entry therefore finds one, and the queue never overflows.

State array
-----------

All ways of a set are one row of an ``au_ram_1r1w``. Each way holds its tag,
its MESI state and its poison bit, protected by its own SECDED check bits.
The row is written with a per-way mask, so a write touches only the ways that
change. The pseudo-LRU bits of a set are a second ``au_ram_1r1w``.

After reset the sequencer writes every set invalid, one set per cycle, and
clears the pseudo-LRU bits. This takes ``NumSets`` cycles, after which
``init_done_o`` rises. An all-zero way is invalid and carries valid check
bits.

S3 decision
-----------

An accelerator operation is decided by the first rule that applies:

#. A tag error in any way of the set cancels the decision. S4 writes the
   corrected set, and the operation replays with ``WaitRetry``.
#. A line of the device-memory window whose granule is blocked by a flip
   replays with ``WaitGranule``.
#. A line held by a host access of the device-memory home replays with
   ``WaitLine``.
#. A port operation whose line has an entry in the replay queue replays
   behind it (``WaitLine``).
#. A line in the eviction buffer replays (``WaitLine``).
#. A line with an MSHR is merged into it when the MSHR allows a merge, holds
   a way and the policy is not device-memory-direct. Otherwise, or when the
   MSHR refuses, the operation replays (``WaitLine``).
#. A hit with the device-memory-direct policy evicts the line (DirtyEvict
   with a victim read for M, CleanEvictNoData otherwise), invalidates the way
   and replays (``WaitLine``). A device-bias line in M leaves as
   ``EvictDevice`` with a victim read. A device-bias line in E is only
   invalidated, and the operation replays with ``WaitRetry``.
#. A read hit reads the data array with the way's poison bit. A write hit in
   M or E writes the array with the buffered data, completes on
   ``write_done_o`` in S3 and sets M. A write hit in S opens an upgrade MSHR
   on the way.
#. A write-back miss picks a victim among the unreserved ways (an invalid
   way first, then pseudo-LRU), evicts a valid victim and allocates an MSHR
   on the way. With no unreserved way it replays (``WaitMshr``). An M
   victim is a DirtyEvict and an E victim a CleanEvict while
   ``cfg_clean_evict_i`` is set (register ``CACHE_CTRL.CLEAN_EVICT``), and
   both read their data from the array. Every other clean victim is a
   CleanEvictNoData and reads no data.
#. A streaming or direct miss allocates an MSHR without a way (RdCurr for a
   read), an ItoMWr eviction entry for a full write, or both an MSHR and a
   write-out eviction entry for a partial write.

Lines of the device-memory window follow their bias bit. A host-bias line
is never allocated: a write-back operation to it takes the streaming flows
of the last rule, so it sends RdCurr, ItoMWr, or RdOwn with a write-out. A
device-bias line is cached without a host message:

.. list-table:: Device-bias lines
   :header-rows: 1

   * - Case
     - Request of the S3 decision
   * - Write-back miss
     - MSHR with ``device`` set, on the victim way, of kind RdShared (read),
       RdOwn (partial write) or RdOwnNoData (full write). The MSHR file
       fills it from the cache-path master and grants E, or M once a write
       has merged, so a device-bias line is never in S.
   * - Streaming or direct read miss
     - MSHR with ``device`` set, no way, kind RdCurr
   * - Streaming or direct write miss
     - ``EvictDevice`` entry with the write's data, byte mask, port and slot,
       and ``data_from_array`` clear. The eviction buffer writes it with
       WSTRB and answers the write after the B.
   * - Victim in the window
     - Dropped without an entry when clean. In M, an ``EvictDevice`` entry
       with ``data_from_array`` set, a full mask and a victim read.

Every line found in the tag array inside the window is a device-bias line,
because host-bias lines are never allocated and a flip to host bias flushes
its granule before it sets the bias. The victim's window test therefore
needs no bias read.

When an MSHR, an eviction entry or the bank is missing, none of the requests
of the decision is sent, and the operation replays with ``WaitMshr``,
``WaitEvict`` or ``WaitBank``.

Poison follows the line. A read hit of a poisoned line is marked
``poisoned`` toward the data array, which answers SLVERR. A write to a
poisoned line is answered OKAY. A full-line write clears the poison bit and
a partial write leaves it set.

A scrub request poisons the named way when it holds a modified copy of the
line and invalidates it when the copy is clean. A clean host-memory line
leaves through a ``CleanEvictNoData`` eviction entry with no victim read, so
the host stops counting it as held. When no entry is free, nothing is
written and the scrub is dropped, like one that finds the data array's scrub
queue full. A clean line of the window is a device-bias line and is
invalidated without an entry. The scrub is also dropped when the way no
longer holds the line, is reserved, or the line has an MSHR or eviction
entry.
A snoop is decided by ``au_snoop_decide`` in its own branch, described with the
snoop engine, and a walk step by ``au_walk_decide`` (see Walker and maintenance
engine).

Host accesses
-------------

The device-memory home sends ``OpHostRead`` and ``OpHostWrite`` on the
arbiter's host source. ``au_home_decide`` decides them in S3, by the first
rule that applies:

.. list-table::
   :header-rows: 1

   * - S3 finds
     - Outcome
   * - A tag error in the set
     - ``OutcomeRetry``, after S4 has written the corrected set
   * - An MSHR or an eviction entry of the line
     - ``OutcomeRetry`` (``WaitMshr``, ``WaitEvict``)
   * - The line held by a host write of another home tracker
     - ``OutcomeRetry`` (``WaitLine``)
   * - A hit in M, snoop slot of the bank busy
     - ``OutcomeRetry`` (``WaitBank``)
   * - A hit in M
     - ``OutcomeDone``. The line is read through the bank's snoop slot with
       the top tracker bit (``SlotHomeBit``) set, and returned dirty. A write
       invalidates the way.
   * - A hit in E, or a miss
     - ``OutcomeDone``. The line is returned clean one cycle later. A write
       invalidates the way.

The home answers the S1 lookup (``home_lookup_addr_o``) with two bits. The
first, ``home_lookup_hit_i``, covers every line a host access holds and makes
accelerator operations replay. The second, ``home_lookup_wr_hit_i``, covers
only lines held by host writes, leaves out the tracker given on
``home_lookup_id_o`` (the tracker field of the operation in S1), and is used
only by ``au_home_decide``. A host write that took a dirty line holds the
merged line until memory has answered it, so a host access that passed it
would read memory's older copy, or write bytes that the merged line then
overwrites. Both bits are registered into S2 and S3 like the other lookups.

The tag pipeline returns exactly one ``host_line_t`` for every
``OutcomeDone`` of a host access (``host_line_valid_o``). The top level
steers snoop slot lines with the top tracker bit set to the tag pipeline
(``home_slot_*``) instead of the snoop engine. A clean line goes out in the
cycle after its decision, and a dirty line from the snoop slot waits
(``home_slot_ready_o`` low) in that cycle. Host accesses are never blocked
by a flip, because the home waits for flips itself.

Tag errors
----------

A way with a correctable error is written back corrected. A way with an
uncorrectable error is written invalid, and the data of that way is lost. One
event is reported per operation on ``err_o``: ``ErrTagFatal`` when any way
was uncorrectable, otherwise ``ErrTagCorrected``. The set is the low bits of
``addr`` (the operation's line address).

.. list-table:: Tag error info field
   :header-rows: 1

   * - Bits
     - Content
   * - 15:12
     - First way with an error
   * - 11
     - More than one way had an error
   * - 7:0
     - Syndrome of that way

Fill tag writes
---------------

A fill tag write from the MSHR file writes one way. The MSHR file presents
it from a register, loaded from the head of its finish queue. It is performed
in a cycle in which no operation of its set is in S1 to S3 and S4 does not
write the tag array, and ``tag_write_ready_o`` is high in exactly that cycle.
From its first cycle the arbiter's fill copy keeps new operations away from
the set, so the wait is at most four cycles. ``fill_pending_o`` passes the
write on to the arbiter, which checks its copy against it.

Fill tag write in its first cycle
---------------------------------

The tag pipeline can perform a fill tag write in the first cycle in which
the MSHR file presents it. The MSHR file registers the write, and the
arbiter loads its copy from the same next value, so the copy and the write
the tag pipeline sees are equal in every cycle (assertions
``fill_copy_valid`` and ``fill_copy_addr`` of the arbiter). No operation of
the set is issued while the write is pending (``issue_clear_of_fill``).

A copy that lagged by one cycle would let an operation of the set be picked
in the first cycle of the write. That would lose no data, because the tag
pipeline checks S1 to S3 itself. When the set is clear and S4 does not write
the tag array, the write is performed in that cycle, and the operation reads
the written set in S1. Otherwise the write waits, and the operation holds it
until it has left S3, like an operation picked just before the write became
pending. The exact copy is kept because it lets the arbiter assert the
interlock and bounds the write's wait at four cycles.

Replay queue
------------

The queue holds ``ReplaySlots`` accelerator operations. An operation keeps
its entry while it runs again, so an operation that replays once more
returns to its own entry (``replay_id``) and keeps its age. The entry is
freed when the result says ``OutcomeDone``.

Only the oldest entry of a line may leave, and among those the oldest whose
set passes the interlock is picked. An entry leaves only after its wait
reason has been cleared:

.. list-table::
   :header-rows: 1

   * - Reason
     - Cleared by
   * - ``WaitLine``
     - A release of the line by the MSHR file, the eviction buffer or the
       device-memory home, or the completion of an older entry of the line
   * - ``WaitMshr``, ``WaitEvict``
     - Any release, or a backstop tick every 64 cycles
   * - ``WaitBank``
     - Any release, or a tick every 4 cycles
   * - ``WaitGranule``
     - Any flip end (``flip_end_valid_i``). Every waiting entry is woken,
       since the queue is short and a woken entry of another granule only
       looks up its bias again.
   * - ``WaitRetry``
     - Nothing; the entry is ready at once

A release can happen while the operation is between S0 and its S3 decision,
after its lookup saw the MSHR or eviction entry. The arbiter records the
releases and flip ends it sees for each operation in S0 to S3, and an
operation that replays after a matching release or any flip end is ready at
once, so no wake-up is lost. The
backstop tick covers an MSHR file or eviction buffer that refuses an
allocation without a release to follow.

Unit test
---------

``dv/unit/tag/run.sh`` runs ``tb_au_tag_pipe`` (the arbiter and the tag
pipeline together) on the large and small builds and on a tiny point with 4
ways, 16 sets, two ports and four replay entries. The bench stands in for
the MSHR file, the eviction buffer, the data array, the bias table and the
device-memory home, and keeps its own reference of every line. It checks
each read's data, each write's completion, the tag array against its tables
and the final contents of every line.

Random traffic runs in phases, and each phase must accept more than one
operation per 40 cycles. It prints its count against that figure. The
scarce-resource phase refuses MSHRs and eviction entries at random, keeps
each data bank busy half of the time and lets a miss take up to 84 cycles.
The large and small builds refuse 60% of the allocations for 6000 cycles.
The tiny point refuses half of them and runs for 12000 cycles. Its four
replay entries fill with misses that were refused at random, and because no
release follows such a refusal, they wait for the 64-cycle backstop tick. At
a refusal rate of 60% the tiny point accepts about one operation in 38
cycles, so about a third of the seeds fall short of the figure however long
the phase runs. The longer phase is needed because a few waits of over a
thousand cycles sway a short one.

The device-memory phases turn on a window of one 2 MiB unit with 64 KiB
granules, decoded by the bench itself, with two thirds of the granules in
device bias. Directed cases cover the host accesses of the home (a dirty
line read through the snoop slot and kept, a write that takes it, clean and
absent lines answered one cycle after the decision, retries behind a miss
in flight and a busy snoop slot, a read and a write of a dirty line held by
a host write, which retry with ``WaitLine`` and leave the line in M, and the
same accesses going ahead while a host read holds the line), walk clean and
flush of device lines, set steps of a blocked walk, direct accesses to a
device-bias line, and a scrub of a clean device-bias line, which must leave
without an eviction entry. A set step of a blocked walk over the window must
write back and invalidate a dirty device line while a miss to a host-memory
line, which never ends, reserves another way of the set. A set step of an
unblocked walk must wait for that miss with ``WaitMshr``, and so must a
blocked one while a miss to a line of its range reserves a third way, until
that miss has ended. The bench answers ``granule_ways`` with the ways
reserved by misses to lines of the blocked walk's range. The scrub phase before
them checks that a scrub of a clean host-memory line takes exactly one
``CleanEvictNoData`` entry, and that it leaves the line as it was while no
entry is free. A host access must retry with ``WaitLine`` and without a
snoop slot read exactly when a host write held its line in S1. Under random
traffic the bench then
blocks a granule now and then and ends the block with a flip end, holds
random lines as the home would, half of them as host writes, releases them
later, and turns idle host-bias granules to device bias. It checks that an operation whose bias
answer showed its granule blocked, or whose line the home held, replays
without any request, that a host-bias line is never allocated or cached,
and that device-bias lines fill, write and leave as ``EvictDevice`` without
a host request. The bench never flips a granule to host bias, because that
needs the flush walk of the real flip engine. That flow runs only in the
top-level tests.

Claims
~~~~~~

The eviction answer (``evict_alloc_ready_i``) comes from the bench's own
model of the eviction buffer. The model follows the rules of Eviction buffer
and host agent (Eviction buffer), from its free entries, the claims it
drives on ``walk_claims_i`` and the blocked bit of ``walk_range_i``. While
claims are held and the range is not blocked, ``device`` also leaves the
reserve. The bench keeps its claimed slots oldest first and drives
``walk_ranks_i`` from that order. A slot with a step in the pipeline keeps
its claim, so its rank can only move up.

In the device-memory phase under traffic, walk line steps are added to the
accelerator traffic, and each idle slot sets or clears its claim now and
then. Each bit of the answer is also refused on its own. The steps belong
to a command over every line (range not blocked), except while a granule is
blocked. The block then starts a flip's walk over the granule with the
blocked bit set, and its steps flush lines of that granule only. A flip's
walk starts only while the walker is idle, clears every claim as a park
does, and ends the block once its last step is done.

For each walk step in S3 the bench works out the decision from the set as
it holds it and from the answer bit the step must use, as follows.

.. list-table::
   :header-rows: 1

   * - Step
     - Answer used
   * - Claim of rank k, device-memory line of a flip's walk
     - ``claimed_device[k]``
   * - Claim of rank k, any other line (a device-memory line of a command
       included)
     - ``claimed_host[k]``
   * - No claim
     - ``device`` or ``host``, by the line

Every eviction allocation in S3 is checked against the bit it must use. An
accelerator operation that replays with ``WaitEvict`` must meet an answer
that refuses its kind. The summary counts the steps that the blocked bit
decided: claimed steps of a command refused while ``claimed_device`` was
high, and claimed steps of a flip that took an entry while ``claimed_host``
was low.

The directed claims cases hold eviction entries to set the free count
exactly, and make each claim one cycle after the one before, so that the
order of the ranks is known:

* With one entry more than the reserve free and as many claims, a step
  without a claim is refused with ``WaitEvict`` and a claimed step takes the
  entry, once for a host-memory line and once for a device-memory line.
* A step of rank 1 is refused while only rank 0 is answered, the step of
  rank 0 takes the entry, and the second claim takes the next free entry
  once it has moved up to rank 0. The older claim is made in the higher
  slot, so that ranks and slots differ.
* With the reserve free and held by as many claims, only ``claimed_device``
  is answered. A command's claimed step of a dirty device-memory line must
  return with ``WaitEvict`` and leave the line, and the same step of a
  flip's walk, with its granule blocked, must take the entry as
  ``EvictDevice``. The tiny point has no reserve, so both claimed answers are
  the same there, and the case refuses ``claimed_host[0]`` itself, as the
  random answer does now and then.
* An accelerator miss with a dirty victim replays with ``WaitEvict`` while
  only the claimed answers are high, and goes on once the claims end.
