MSHR file
=========

The MSHR file (``au_mshr``) holds one entry per line miss or upgrade. An
entry is allocated by the tag pipeline at S3, sends its request to the host
request agent, takes the GO and the H2D data in either order, writes the line
into its reserved way, runs the operations that merged into it, writes the
final tag and frees itself. ``Cfg.NumMshrs`` entries are kept in flops, and
each can hold ``Cfg.MshrMerges`` merged operations besides its primary. The
fields that are written only at allocation and read by entry id are kept in
RAM copies as well.

Structure
---------

Work moves between a few queues of entry ids instead of being found by
scanning the entries. An id is in at most one queue or stage at a time, and
each queue holds ``NumMshrs`` ids, so no queue can overflow.

.. list-table::
   :header-rows: 1

   * - Part
     - Contents
   * - Entries
     - Flops holding the line address, request kind, way, merge count, index
       of the next operation to answer, and the request's progress (sent, GO,
       granted state, GO-Err, data taken, line filled, installed in S,
       written, poison, closing).
   * - Entry information
     - Six ``au_mshr_info_ram`` copies of the line address, eviction entry
       and primary operation, written at allocation, one for each reader
       listed below. Each copy holds only the fields its reader uses.
   * - Lookup
     - Flop CAM over every entry's line address, answered combinationally for
       S1 (``au_mshr_lookup``). ``reserved_ways`` is the OR of the ways held by
       entries in the looked-up set.
   * - Merge list
     - One ``au_ram_1r1w`` row per entry and merge position. The primary stays
       in the entry.
   * - Free list
     - A counter hands out ids 0 to ``NumMshrs - 1`` after reset. Freed ids go
       through a FIFO and are used after the fresh ones run out.
   * - Send queue
     - Ids whose request must go out, in allocation order, each joining in
       the cycle after its allocation unless its request is taken from the
       allocation register. An upgrade step puts its id back here.
   * - Memory queue
     - Ids of device-bias misses, in allocation order, waiting for their
       read on the cache-path memory master or for their grant.
   * - Data FIFO
     - Two lines waiting for the fill path, from H2D data or from the memory
       master. The two sources take turns when both are waiting.
   * - Run queue
     - Ids whose GO and data have both arrived (or GO alone for RdOwnNoData,
       or a GO-Err), and ids with operations left. It takes a GO per lane, a
       data delivery and a runner requeue in the same cycle. The data
       delivery and the requeue arrive from registers, one cycle after the
       fill path took their request.
   * - Runner
     - ``au_mshr_runner``, three stages and the fill path arbitration. A
       reads the entry's next operation from the merge list and the entry's
       line and primary from its information copy,
       B answers a read, answers an error, takes the upgrade step or reads the
       write buffer, and C writes the write data one cycle later.
   * - Finish queue and tag stage
     - Ids that need their upgrade step or their final tag write. The tag
       stage frees the entry and pulses ``release_valid_o``.

Modules
-------

``au_mshr`` holds the entry flops and their update, the run queue with its
delivery and requeue registers and its copy ``u_run_info``, the registered
side outputs and the checks that span the stages. Each stage is a module of
its own, connected to the others through ``au_mshr``.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``au_mshr_alloc``
     - Merge eligibility, the lookup (``au_mshr_lookup``), the free list,
       the allocation register of the next cycle, merge acceptance and the
       merge list
   * - ``au_mshr_send``
     - The send queue, the request shown from the allocation register, the
       memory queue, the memory read register, and the copies
       ``u_send_info`` and ``u_memory_info``
   * - ``au_mshr_data``
     - The GO checks, the intake of H2D and memory data, the data FIFO, the
       decisions for its head (fill, forward, drop, hand to the eviction
       buffer) and the copies ``u_pop_info`` and ``u_poison_info``
   * - ``au_mshr_runner``
     - Stages A to C and the fill path arbitration
   * - ``au_mshr_finish``
     - The finish queue, the tag stage and the copy ``u_tag_info``

Entry reads
-----------

An entry's flops are read by id only for the narrow fields (kind, way,
progress bits, merge count and next index). The line address, the eviction
entry and the primary operation are read from RAM copies, so that no reader
selects a 46-bit line from every entry's flops. The address flops stay,
because the lookup, the snoop mark and the granule check compare every entry
at once. The copies are written in the allocation cycle, and every reader
reads its copy one cycle ahead, at the id that it will hold in the next
cycle.

.. list-table::
   :header-rows: 1

   * - Copy
     - Read at
     - Used for
   * - ``u_send_info``
     - The send queue's next head (``next_id_o``)
     - ``req_o.addr``
   * - ``u_memory_info``
     - The memory queue's next head
     - The line of the memory read register (``mem_req_o.addr``)
   * - ``u_pop_info``
     - The data FIFO's next head
     - ``fill_o`` of a data delivery, the forward decision,
       ``evict_merge_o.id``
   * - ``u_poison_info``
     - The id of the line entering the data FIFO
     - ``err_o.addr`` of ``ErrPoisonedFill``
   * - ``u_run_info``
     - The run queue's head, when stage B loads it
     - Stage B's line and primary, and stage C's line
   * - ``u_tag_info``
     - The finish queue's head, when the tag stage loads it
     - ``tag_write_o.addr``, ``release_addr_o``, the GO-Err log and the
       cancelled eviction entry

The id queues compute their next head from the pushes and the pop of the
current cycle, and the data FIFO's next head is its second line or the line
being pushed. A copy is read only in a cycle that has such an id, because an
idle id can lie outside the RAM.

A new entry joins the send queue or the memory queue from a register, one
cycle after its allocation. The RAM returns the old row for a read of the
row being written, and an id pushed in the allocation cycle would be read
in that cycle. Queuing it a cycle later means that no copy is ever read at
the row it writes, so the copies have no bypass, and the allocation, which
starts at the tag pipeline's S3 decision, stops at the RAM write and the
register. ``au_mshr_info_ram`` asserts that no read meets the write of its
row.

While the send queue is empty, the new entry's request is shown straight
from that register, with the line captured at allocation, so a host request
still leaves in the cycle after its allocation. If the host agent does not
take it, the id enters the queue at its head and the same request is shown
from the queue in the next cycle. A memory read leaves two cycles after its
allocation at the earliest.

Entry selects and queue writes
------------------------------

The data FIFO's head and runner stages B and C read their entry's flops
through a one-hot select register instead of a multiplexer on the id. The
FIFO's select is loaded with its next head, stage B's with the run queue's
head when stage B takes it, and stage C's with stage B's. Each is zero
while its stage is empty. The entry is then an AND-OR tree that starts at
flops, so that the fill path's arbitration, the data FIFO's pop and the
runner's requeue do not wait for a multiplexer over every entry. The
assertions ``head_select_matches``, ``b_select_matches`` and
``c_select_matches`` check each select against its id.

An id queue (``au_mshr_id_queue``) places the pushes of a cycle at its tail
and the places after it, in port order. For the run queue that order is the
GO of each lane, the data delivery, the runner's requeue and the memory
grant. The places, the next tail and the next count are computed from the
registered tail and count, and the push valids only pack the pushes into
slots and select among those values, so no push valid passes through an
adder or the wrap of a queue depth that is not a power of two. The
assertion ``push_stored`` checks that every push lands at the tail plus
the number of valid pushes before it, and ``count_matches_pointers`` that
the count agrees with the pointers.

A GO never queues the entry whose data leaves the data FIFO in the same
cycle, because such an entry has data that has not filled its way, and the
data delivery queues it instead (``go_push_not_with_pop``). The GO pushes
therefore do not depend on the fill path. The one-hot selects, the
placement of the pushes and this rule keep the MSHR file's behaviour at its
ports cycle for cycle.

The data delivery and the runner's requeue do depend on the fill path,
because a delivery leaves the data FIFO and an answer completes stage B or
C only when ``fill_ready_i`` is high, and the data array derives that ready
from the request. Both are therefore pushed from registers in the next
cycle (``delivered_valid_q`` and ``requeue_valid_q``), so the run queue's
push starts at flops and the GO inputs. Such an entry reaches stage A one
cycle later than a push in the same cycle would bring it. An id in one of
these registers is in no queue or stage, and its entry has its GO and is
not closing (``delivered_entry_ready``, ``requeued_entry_open``). The two
registers never hold the same id (``late_pushes_distinct``), and the runner
makes no event for an id waiting in the requeue register
(``requeued_not_running``).

An entry's update applies the allocation after every other update, because
the tag pipeline's S3 decision arrives late in the cycle. The allocation
then passes one select on its way to the entry flops. No other update can
meet the entry that is allocated, because that entry is free
(``alloc_alone``), so the order does not change the result.

Normal operation
----------------

The common path takes one fill-path slot. The host data is sent as
``FillLine`` into the reserved way as soon as it arrives, with ``forward``
set when the primary is a read, so the read is answered by the same request.
After the GO, the entry passes once through the runner, which finds nothing
left to do, and then through the tag stage, which writes the granted state
(or M when a write was applied) with the poison bit of the fill. An entry
frees about seven cycles after its data when the GO came first, and one
cycle sooner after a GO that comes last, when the fill path and the tag
write port are free.

Merged operations run in arrival order once GO and data are in. A read is a
``FillRead``. A write reads the port's write buffer, then sends
``FillWrite`` with the buffer's data and mask, and is answered on
``write_done_o`` in the cycle after the fill path takes it. Each entry has at
most one operation in the runner at a time, so its operations reach the fill
path in order. An entry with operations left is queued again from the
requeue register, so stage B takes one entry's operations at most once every
three cycles. Different entries interleave and fill the cycles between.

An entry without a way sends the data elsewhere: RdCurr forwards it to the
primary read with ``FillForward``, and a partial streaming write hands it to
its eviction entry on ``evict_merge_o`` at once and answers the write after
the GO.

Merges
------

A merge is accepted while the entry has a way, holds fewer than
``MshrMerges`` merged operations, has no GO-Err, has not started its final
tag write, and no snoop waits for it. A snoop that finds the entry holding
its GO marks it (``snoop_valid_i``) in S3, and the mark is cleared when the
entry writes S for an upgrade step or is freed. The runner decides that an entry is finished only from the merge
count of the current cycle, so an operation merged in that very cycle is run
and the final tag write waits for it. A merge always reaches the entry
that its S1 lookup found. A final tag write frees an entry, and the tag
pipeline takes it only while the set has no operation in S1 to S3. An entry
freed without a tag write has no way or has had a GO-Err, and it refuses
merges from the cycle after its GO. ``write_merge_ok``
equals ``can_merge``, because a write under S is handled by the upgrade step.

Upgrade in place
----------------

An entry granted S that reaches a merged write first answers every operation
before the write. It then writes S with the fill's poison bit into the tag
array, puts its id back into the send queue, and sends RdOwn, or RdOwnNoData
when that write covers the whole line. The new GO and data are awaited as for
a miss. The new data is written with ``FillLine`` without a forward, and the
remaining operations run from the write on. While the entry waits for the new
GO, ``has_go`` is low.

Device-bias lines
-----------------

An allocation with ``device`` set belongs to a line of a device-bias granule.
Its id goes to the memory queue instead of the send queue, so the entry sends
no D2H request, and ``expect_go_o`` and ``expect_data_o`` stay low for it.
The head of the memory queue is served as follows.

.. list-table::
   :header-rows: 1

   * - Kind
     - Memory read
     - Granted state
   * - ``MissRdShared``, ``MissRdOwn``
     - Line read on ``mem_req_o`` with the entry id as tag
     - E when the data is taken
   * - ``MissRdOwnNoData``
     - None
     - E at once, when the id leaves the queue
   * - ``MissRdCurr`` (no way)
     - Line read as above
     - I when the data is taken, and nothing is installed

The memory data enters the data FIFO like H2D data, and the grant is
recorded in the same cycle, so from then on the entry runs exactly as a host
miss that has its GO and data: ``FillLine`` with the forward to a primary
read, the merged operations in order, and the final tag write. A read miss
ends in E, or in M once a merged write has been applied. ``MissRdCurr``
forwards the line to its read with ``FillForward`` and writes no tag.
Device-bias lines are never granted S, so an entry for one never takes the
upgrade step, and ``upgrade`` and ``to_evict`` must be low with ``device``.

A read answered with ``error`` (SLVERR or DECERR) or ``poison`` installs the
line poisoned and logs ``ErrPoisonedFill``, as poisoned H2D data does. A
forwarded read then gets ``error``.

Granule check
~~~~~~~~~~~~~

While ``block_valid_i`` is high, ``in_granule_o`` is high when a valid entry
holds a line with ``(addr & block_mask_i) == block_base_i``. The compare runs
on the entry flops and is registered, so ``in_granule_o`` follows an
allocation or a release one cycle after the entry changes. The flip engine
drains for longer than that before it looks.

Errors and poison
-----------------

A GO-Err, and a GO whose state does not fit the request (the fitting ones
are GO-S or GO-E for RdShared, GO-E or GO-M for RdOwn and RdOwnNoData, GO-I
for RdCurr), answer every operation that was not yet answered, once: reads
with ``FillForward`` and ``error``, writes with ``write_done_o`` and
``error``. A miss then writes its way invalid. An upgrade, or an in-place
upgrade after its S write, writes no tag. An entry without a way writes
nothing. The event is logged as
``ErrGoError`` (or ``ErrProtocol`` for a mismatched grant) when the entry is
freed.

No data of an entry failed by a GO-Err or by a GO that does not fit its
request reaches a way, answers a read or goes to an eviction entry. This
holds for data that leaves the data FIFO in the GO's own cycle as well. The
assertion ``no_fill_of_failed_entry`` of ``au_mshr`` checks it on every
data delivery the fill path takes.

A failed entry whose data is in the data FIFO, or enters it in the cycle of
the GO, is put on the run queue only when that data leaves the FIFO. The
data is then dropped. The entry therefore runs its error answers once and is
never freed while the FIFO holds its id. The GO is compared with the request
of the line at the head of the FIFO, and a failing GO withdraws the delivery
from the fill path in that cycle (``data_cancel``), so the fill path's
arbitration does not wait for the GO.

A request on the fill path must not change before it is taken, so a
delivery that was shown and not taken could not be withdrawn. Data whose
entry has no GO yet is therefore shown only in a cycle in which
``fill_ready_i`` is high, and is never held. While it waits for the fill
path, the path stays granted to it as it would to a held delivery. Data
whose entry already has its GO is shown and held as usual, because no
second GO can fail it.

Data sent after the GO finds ``expect_data_o`` low, so the host agent drops
it and logs a protocol error. Data that the host agent offered in the GO's
cycle and that the file could not take stays expected (``data_owed``), is
taken later and is dropped like data that was in the FIFO.

Poisoned H2D data is installed with ``poison`` set on ``FillLine``, forwarded
reads get ``error``, and ``ErrPoisonedFill`` is logged when the data is taken.
Later ``FillRead`` requests carry the entry's poison bit. A write to a
poisoned line is answered OKAY. A write whose mask covers the whole line clears
the poison, and a partial write leaves it set. The final tag write carries
the resulting bit.

Interface notes
---------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Behaviour
   * - ``alloc_ready_o``
     - High while an id is free. It depends on registered state only.
   * - ``merge_accept_o``
     - Combinational from ``merge_valid_i``, ``merge_id_i`` and the entry.
   * - ``expect_go_o[i]``
     - High from the cycle after the request is taken until the GO arrives.
   * - ``expect_data_o[i]``
     - High from the cycle after the request is taken until the data
       arrives, for requests that bring data, and low after a GO-Err or a
       GO that does not fit. It stays high until the data is taken when
       that data was offered on ``data_valid_i`` and not taken in the GO's
       cycle, so that the host agent need not withdraw its offer.
   * - ``data_ready_o``
     - Low when the data FIFO is full, and for one cycle after an entry with
       a GO-Err is freed, so that its log and a poison log never meet.
   * - ``fill_valid_o``
     - Data deliveries and runner requests alternate under contention. A
       request that is not taken is held unchanged. A data delivery whose
       entry has no GO is raised only with ``fill_ready_i``, which must
       therefore not depend on ``fill_valid_o``. A data delivery shown for
       the first time is withdrawn when a GO that fails its entry arrives
       in the same cycle.
   * - ``tag_write_valid_o``
     - Raised only after every fill-path request of the entry was taken. The
       entry is freed in the cycle ``tag_write_ready_i`` is high, and
       ``release_valid_o`` pulses in the next cycle.
   * - ``tag_write_o``
     - Registered, loaded from the head of the finish queue.
   * - ``fill_next_valid_o``, ``fill_next_addr_o``
     - The values ``tag_write_valid_o`` and ``tag_write_o.addr`` take at
       the next edge, for the arbiter's copy of the pending fill tag write.
   * - ``write_done_o``, ``evict_merge_o``, ``err_o``
     - Registered, one per cycle, no ready. The address of a poison log
       comes from the output register of ``u_poison_info``.
   * - ``mem_req_valid_o``
     - A line read, held unchanged until ``mem_req_ready_i``. It comes from
       a one-entry output register, which takes the next read from the
       memory queue in the cycle the current one is taken, so one read can
       go out every cycle.
   * - ``mem_rsp_ready_o``
     - Low while the data FIFO is full, in the cycle after a GO-Err entry
       is freed, and when H2D data has its turn. The memory port keeps the
       response at the head of its queue meanwhile.

Unit test
---------

You run the unit test with ``bash dv/unit/mshr/run.sh``. It builds the large
and small builds and a tiny one (eight entries, three merges, four ways, two
ports, two GO lanes), and prints ``N passed, N failed`` for each. The
testbench models the tag pipeline's lookups, allocations and merges with the
set interlock, a host that answers GO and data in random order after random
delays with random GO-Err and poison, a fill path and write buffers with random
backpressure, the tag write port gated by the set interlock, and a memory
master that answers device-bias reads out of order after random delays with
random errors and poison. About a third of the allocations that may be
device-bias lines are. A reference
of each entry's duty checks every action as it happens: exactly one answer per
operation, operations in merge order, the fill and final tag contents, the
upgrade sequence, GO-Err answering only unanswered operations, poison, the
expect bits, the lookup answer, and that an entry marked by a waiting snoop
accepts no merge until its upgrade step or its release. For device-bias
lines it checks that no D2H request is sent, that exactly one memory read
goes out per entry that needs one and is answered once, and that the fill
and tag write follow the grant described above. A full-line write to a
device-bias line is granted without a message, so the reference accepts the
grant at its first visible effect. The granule check is compared against the
reference whenever the answer has been steady for four cycles. Each run ends
with a reset in mid-traffic and a second traffic phase.
