Bias table and flip engine
==========================

The bias table (``au_bias``) keeps one bit per granule of the device-memory
window, 1 for device bias, and the flip engine changes those bits. The table
has two copies with the same contents. The pipeline reads one copy in S1 and
the device-memory home reads the other, so neither has to wait for the
other. Both copies are written together.

Table
-----

Each copy is an ``au_ram_1r1w`` of ``BiasGranules / W`` words of W bits,
where W is 64 or ``BiasGranules / NumSets``, whichever is larger. After
reset, ``au_bias_table`` clears one word of both copies per cycle, so the
clear takes at most ``NumSets`` cycles and ends before the tag array's own
sequencer. ``init_done_o`` rises when it has finished, and the top level
waits for both.

The tag pipeline reads the bias beside the tag set in S1, one cycle after
the arbiter's pick, because the granule number needs the window base
subtracted and S0 has no time left for it. Only lines inside the window are
read, since other lines have no granule. The answer is read in S2 and
used in S3. ``DrainCycles`` covers the two stages from the answer to the
decision.

The flip engine writes one bit with the RAM's bit mask, so no
read-modify-write is needed. The RAM returns the old word to a read issued in
the cycle of a write, so each read port forwards the bit written in its read
cycle.

.. list-table:: Lookups
   :header-rows: 1

   * - Port
     - Issued
     - Answered
     - Answer
   * - Pipeline (``pipe_read_i``)
     - S1
     - S2
     - ``pipe_device_o``, and ``pipe_blocked_o`` when the granule is under a
       flip
   * - Device-memory home (``home_lookup_valid_i``)
     - Cycle t
     - Cycle t+2
     - ``home_lookup_device_o`` and ``home_lookup_flip_o`` (0 none, 1 flip to
       host, 2 flip to device)
   * - Flip engine's bias check
     - The cycle after ``home_lookup_hold_o``, which the home leaves free
     - The next cycle
     - The home copy's bit, inside the engine
   * - Register query (``query_valid_i``)
     - A cycle without a home lookup or a bias check
     - Two cycles later
     - ``answer_device_o``

A home lookup answer reflects every table write up to cycle t+1. A flip
that ends in cycle t+1 is shown as ended, with its new bias, and so is a
flip to device bias in its fence (see Flip engine), which has written its
bias. A lookup that shows a flip running is therefore always followed, in a
later cycle, by that flip's ``flip_end_valid_o``. The home can therefore start waiting for the end in
the cycle after the answer without missing it. A flip that is still
checking its bias is not shown.

A home lookup with ``home_lookup_caching_i`` set (a read with SnpData or
SnpInv) that shows a flip to device bias running in a host-bias granule
cancels that flip in cycle t+1, the cycle whose state the answer shows. The
flip is then in its setup, drain or recall state, never in its end state,
so it writes no bias, and the home serves the read at once without a flip
request. A cancel therefore waits for nothing, neither the flip request
register nor a flip of another granule. A lookup whose cycle t+1 is the
flip's end cycle finds the new device bias instead.

A read reaches its lookup at least four cycles after it crosses the M2S
port, and later when it waits for a tracker, so the home also reports every
caching read of the lines given by ``block_base_o`` and ``block_mask_o`` in
the cycle it crosses the port (``m2s_cancel_i``). That report cancels a flip
to device bias from its setup to the cycle before its end (the bias check
computes the range, and only software flips go to device bias), so a read
that crosses the port from the setup cycle up to the cycle after the last
GO reaches the engine cancels the flip.

Flip engine
-----------

``au_bias_flip`` runs one flip at a time. It takes a request from the
device-memory home ahead of one from software. A home request for the
granule of the running flip is taken at once. It cancels a flip to device
bias and is merged into a flip to host bias. A home request for the granule
of a flip that is still checking its bias waits until the check ends. A home
request for another granule waits until the engine is idle. While it waits
and the home's intake is stalled (``home_stalled_i``, see the device-memory
home's Intake), it cancels a running flip to device bias from the flip's
setup to the cycle before its end, as a port cancel does. While the intake
moves, the flip goes on and the request waits for its end. Caching reads
cancel flips to device bias at the M2S port and at their lookup, without a
request (see Lookups).

Every flip first checks the granule's bias (``FlipCheck``). In its
first cycle the engine raises ``home_lookup_hold_o``, in the second it reads
the home copy, which the home leaves free, and in the third it compares the
bit with the bias asked for. A granule that already has that bias is not
blocked, nothing is sent or walked, the bias is not written, and the flip
goes to ``FlipEnd``: ``flip_end_valid_o`` pulses five cycles after the
request was taken, with ``flip_status_o.done`` for a software flip. A
granule with the other bias goes on to ``FlipSetup``. Only the engine writes
the table, so the bit cannot change between the check and the end of the
flip. A flip requested by the home always asks for host bias after a lookup
that found device bias, so its check ends it only when a software flip to
host bias ended in between.

The check also computes the granule's first line. A granule that begins at
or above 2\ :sup:`52` holds no line of the window, and its flip ends in the
same way as one that finds the bias it asks for, without a block, a message
or a table write. The register block refuses such a granule and the home
never asks for one, but the engine ends the flip itself because the
granule's line range would otherwise wrap to line 0.

.. list-table:: Flip states
   :header-rows: 1

   * - State
     - Work
   * - ``FlipCheck``
     - Holds the home's lookups for a cycle, reads the granule's bias and
       ends the flip at once when the granule has the bias asked for or
       begins at or above 2\ :sup:`52`. The granule is not blocked, busy is
       set.
   * - ``FlipSetup``
     - Computes the granule's first line and line mask from the window base
       and the granule size. The granule is blocked from here on.
   * - ``FlipDrain``
     - Waits ``DrainCycles`` (8) cycles, so that operations that were looked
       up before the block have left S3, then waits until no MSHR, eviction
       entry or home access holds a line of the granule. A flip to device
       also waits until no cancelled flip's recall is outstanding. A
       cancelled flip goes to ``FlipEnd`` after the count.
   * - ``FlipWalk``
     - Flip to host: asks the walker for a flush walk of the granule, marked
       ``blocked``, and waits for its end.
   * - ``FlipSettle``
     - Flip to host: waits again for the MSHR, eviction and home checks,
       because a miss to another granule may have chosen a victim in this
       one during the walk.
   * - ``FlipRecall``
     - Flip to device: sends one RdOwnNoData per line and waits for every
       GO. A cancelled or failed flip goes to ``FlipEnd`` at once.
   * - ``FlipEnd``
     - Writes the bias unless the flip was cancelled or failed or found the
       bias it asks for, and reports. A completed flip to device bias goes on
       to ``FlipFence`` and reports from there.
   * - ``FlipFence``
     - Flip to device: keeps the granule blocked after the bias write until
       ``home_pending_i`` is low, at least two cycles, and then reports.

The MSHR file, the eviction buffer and the home compare their lines with
``block_base_o`` and ``block_mask_o`` while ``block_valid_o`` is high and
drive ``mshr_in_granule_i``, ``evict_in_granule_i`` and
``home_in_granule_i``. The home also drives ``home_pending_i``, which is
high while an access of those lines that it decided as host bias has not
been taken by the host-path master.

A flip to host bias does not wait for the host. Its walk request is marked
``blocked``, so a set step of the walk waits only for misses to lines of the
granule, which cannot be in flight by then, and passes ways reserved by
host-memory misses. A maintenance walk that holds the walker is parked
within a few cycles, even while it waits for the host, and the walk's dirty
lines are written to device memory through eviction entries that the
cache-path master frees (see the walker document). ``FlipSettle`` then waits only for
device-memory evictions of the granule.

Fence after a flip to device bias
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After the recall of a line has its GO, the host holds no copy and may send a
MemWr of the line at once. Host guarantee 7 does not order it, because it
follows the GO. While the granule still has host bias, the home decides the
write as a host-bias access and queues it for the host-path master, whose AW
the memory may hold. If the granule were unblocked with the bias write, an
accelerator read could then miss on the line, find no write of it in the
memory ports' write table (which holds only writes it has taken), read the
old line and install it clean. The host's write would reach memory later,
and a partial write and eviction of the cached line would write over the
host's bytes.

A completed flip to device bias therefore goes from ``FlipEnd`` to
``FlipFence``. The bias has been written, lookups see device bias and no
running flip, and the granule stays blocked (``active_o``, ``block_valid_o``
and ``pipe_blocked_o`` as before) until ``home_pending_i`` is low. The home
drives that signal from one register, a cycle behind its trackers, and the
last host-bias decision of the granule is the lookup answered in the
``FlipEnd`` cycle, so the engine reads the signal from the second cycle of
the fence on (``FenceDelay``). It then goes to ``FlipIdle``, and
``flip_end_valid_o``, ``granule_wake_o`` and the report follow a cycle
later, as they follow ``FlipEnd`` in other flips.

.. list-table:: Fence timing, E being the ``FlipEnd`` cycle of the bias write
   :header-rows: 1

   * - Case
     - Last blocked S1 read
     - ``flip_end_valid_o`` and report
   * - No host-bias access of the granule left in the home after cycle E
     - E + 1
     - E + 3
   * - The host-path master takes the last one in cycle T, T ≥ E
     - T + 1
     - T + 3

Accesses that reach a lookup after the bias write find device bias, so the
set the fence waits for only shrinks. The wait is bounded by the memory
accepting those accesses: the home issues each within one round of its issue
arbiter while its memory queue of the kind has room, and the master takes it
once it has a write table slot and room for AW and W (a read slot and room
for AR). When the memory holds AW, or withheld S2M credits back the memory
answers up into the home, the fence lasts as long.

During the fence the engine takes no request. A home request for the
granule, from a caching read that found device bias, waits like one for
another granule and starts a flip to host bias once the fence has ended, and
a software request waits with ``flip_status_o.busy`` high. No cancel reaches
the flip: the port and lookup cancels end with ``FlipRecall``, and a home
request of the fence's granule is not taken as a cancel or a merge.

.. list-table:: Fence invariants (concurrent assertions)
   :header-rows: 1

   * - Assertion
     - Property
   * - ``fence_after_device_write``
     - The fence belongs to a completed flip to device bias with no recall
       outstanding.
   * - ``fence_follows_write``
     - The fence starts only in the cycle after a bias write of device bias.
   * - ``unblock_without_pending``
     - The fence ends only in a cycle in which ``home_pending_i`` is low,
       after its first cycle.
   * - ``fence_holds_block``
     - The granule is blocked for the whole fence.
   * - ``end_broadcast_after_fence``
     - ``flip_end_valid_o`` comes only with the engine idle.

Recalls
~~~~~~~

A recall takes one of ``RecallSlots`` (64) slots, and its CQID is
``{CqidRecall, slot}``. A priority encoder over the free slots picks the
slot, and a GO frees it, so CQIDs stay unique even when GOs return out of
order. The host request agent routes every H2D response of class
``CqidRecall`` to ``recall_go_valid_i``. A GO-Err marks the flip failed, and
a GO for a free or out-of-range slot is logged as a protocol error and
otherwise ignored. A cancel or a failure stops new recalls and ends the flip
without waiting for the slots that are still busy.

Those slots drain after the flip. In the flip's ``FlipEnd`` cycle, when a
slot is still busy, the engine copies the granule and its first line into
its drain registers and raises ``drain_valid_q``, which stays high exactly
while a slot is busy. While it is high, ``pipe_blocked_o`` also answers for
the drain granule, and a flip to device bias waits in ``FlipDrain``, so
every busy slot belongs to one flip. A GO-Err during the drain is logged
with the drain granule's first line and fails no other flip. The drain is
not a flip: the engine takes other flips, ``flip_status_o.busy`` stays low
when nothing else runs, and the MSHR, eviction and home checks still follow
``block_valid_o``.

Operations that the pipeline sent back blocked wait in the replay queue
until ``granule_wake_o`` pulses. It pulses with every flip end broadcast and
also in the first cycle after a drain, because the drain granule is
unblocked without a flip ending. Without the second pulse, an accelerator
read of a granule whose cancelled flip had recalls left waited for a later
flip that might never come (``cover_granule_wake_in_flight`` hung in its
fifth trial).

.. list-table:: Drain invariants (concurrent assertions)
   :header-rows: 1

   * - Assertion
     - Property
   * - ``drain_holds_slots``
     - The drain is on only while a slot is busy.
   * - ``busy_slots_owned``
     - A busy slot belongs to the drain or to the flip in ``FlipRecall`` or
       ``FlipEnd``.
   * - ``drain_only_after_cancel``
     - The drain starts only after the ``FlipEnd`` of a cancelled or failed
       flip.
   * - ``drain_granule_stable``
     - The drain granule does not change while the drain is on.
   * - ``recall_not_while_draining``
     - No flip is in ``FlipRecall`` during a drain.
   * - ``preempt_cancels``
     - A home request of another granule cancels a running flip to device
       bias in the next cycle while the home's intake is stalled.
   * - ``preempt_only_stalled``
     - A flip is not cancelled in a cycle without a stalled intake, a home
       request of its own granule, a caching lookup or a port cancel.
   * - ``blocked_answer``
     - The pipeline answer is blocked for the running flip's granule and for
       the drain granule, and for no other.

Hazard: a flip to device bias behind host reads
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The host may keep the GO of a recall, or of a host-bias miss that the flip
waits for, until its own M2S read of the same line has been answered (host
guarantee 7). Caching reads of device-bias granules wait in the home's read
trackers for the engine, and the M2S request buffer returns a credit only
when a message moves into a tracker. Enough of them, sent during a flip to
device bias of another granule, take every read tracker and every credit,
so the host's reads of the flipping granule neither cancel the flip at the
port nor reach a lookup. The flip used to wait for GOs that the host kept
behind those reads, and the engine never started the flips to host bias
that the waiting reads needed. The same held after a cancel, because a
cancelled flip still waited for every GO. The home's waiting flip request
now cancels the flip once the home's intake has stalled, and a cancelled
flip leaves its GOs to the drain, so the engine runs the flips to host bias,
the waiting reads finish, and the trackers come free for the reads of the
flipping granule. The drain block
keeps accelerator requests away from lines whose recall is outstanding. A
flip to host bias of a granule that already had host bias, which a home
request could start when a software flip to host bias ended after its
lookup, would wait for host-bias misses in the same way, so the bias check
now runs for home flips too. The device-memory protocol model shows both
hangs with its ``FIX_PREEMPT`` and ``FIX_DRAIN`` constants cleared.

The cancel used to come as soon as a home request of another granule waited,
so under steady host reads of device-bias granules a software flip to device
bias could be cancelled again and again while trackers were free. The hang
needs a host read that cannot enter the home. Such a read waits in an M2S
buffer, or at the host because the buffers hold every credit of its
channel, so a buffer head waits for as long as the hang lasts. The home
therefore counts how long each buffer head has waited and raises
``home_stalled_i`` after ``StallCycles`` (256) cycles. A tracker that waits
for memory is held about 12 + L cycles (L being the memory latency, 60 at
most in the testbench), and 7 more with a host operation, so a head that
waits 256 cycles waits behind trackers that wait for something other than
memory, such as the flip engine or S2M credits. The count delays the cancel
of a hung flip by 256 cycles, which is short beside the flips to host bias
that the waiting reads need. While the intake moves, every host read of the
flipping granule enters the home, where it is served at once or cancels the
flip, so the flip cannot hang for want of a tracker. The device-memory protocol model's
``PREEMPT_NARROW`` constant gives the narrow rule, and the model shows no
hang with it.

Reports
-------

``flip_end_valid_o`` pulses one cycle after ``FlipEnd`` for every flip,
completed, cancelled or ended by its check, with the granule on
``flip_end_granule_o``, and for a completed flip to device bias one cycle
after the end of its fence instead. ``flip_status_o.done`` and
``flip_status_o.cancelled`` pulse in the same cycle for flips that came from
software only (done for a flip that found the bias it asks for). A
cancelled software flip that leaves recalls to the drain owes its report
(``report_owed_q``) instead, and ``flip_status_o.cancelled`` pulses, with
the drain granule, two cycles after the last GO, or three when another
flip's report takes that cycle. ``flip_status_o.busy`` is high while any
flip runs, its check and fence included, and not during a drain. Error events
(``ErrGoError`` and ``ErrProtocol``) leave on ``err_valid_o`` and ``err_o``
toward the error log input ``ErrSrcBias``.

Unit test
---------

``dv/unit/bias/run.sh`` runs ``tb_au_bias`` on the large and small builds and
on a grid point with 64 sets, 1,024 granules and two response lanes. The
bench keeps its own bias bits and flip state and checks every pipeline,
home and query answer against them, with stand-ins for the walker, the host
agent and the MSHR, eviction and home checks. It covers the table reset and a
sweep of both copies, flips both ways behind held misses, evictions and home
accesses, a victim that leaves after the walk, cancels by a home request
during recalls and before them, cancels by caching lookups while the flip
waits for a miss, during its recalls, after its last recall, and in each
cycle from three before to three after its last GO (the flip ends cancelled
when the table sees the lookup by the cycle after the GO, and completes
otherwise), caching reads at the M2S port in each cycle from three before to
three after the last GO (cancelled up to the cycle after the GO), while the
flip waits for a miss, in its setup cycle (cancelled) and in the last cycle
of its check (not cancelled), caching lookups in each cycle
from the start of a software flip
through its check, setup and drain (only those that see the flip running
cancel it), a caching lookup of another granule, flips to the bias a granule
already has (to host with held lines, to device twice, and with a home
request that waits behind the check), the hold before each check, a home
flip of a host-bias granule that holds misses (it ends at its check), a flip
forced by a host access with a merged second request, software flips of
several granules in a row with host flips between them (which preempt them
when the bench stalls the home's intake at random), a home request that
waits 300 cycles beside a flip to device bias whose GOs the host holds
without cancelling it while the intake moves, and preempts it once the intake
stalls (the flip ends cancelled with every slot busy, the other granule
flips to host bias, pipeline reads of the draining granule are answered
blocked, and a software flip of it sends no recall until the GOs are
released and then completes), GO-Err on a recall, a GO for no recall, a
2 MiB granule, flips with the window 4 MiB below 2\ :sup:`52` (granules
that begin at 2\ :sup:`52` and past it end at their check, and the last
granule below it recalls and walks up to the last line, at 64 KiB and at
2 MiB), and a core reset during a flip. Every walk request must be a flush
of the granule's lines with ``blocked`` set. The bench's model ends a
cancelled flip with its outstanding recalls as the drain and checks the
blocked answer against it.

A stand-in for the home drives ``home_pending_i`` high in 30% of the cycles
from the first flip on, so every completed flip to device bias has a
fence of two cycles or more. The model writes the bias two cycles after the
last GO, expects lookups to show device bias and no running flip from then
on, pipeline reads of the granule to be answered blocked, no request to be
taken, and the flip to end in the cycle after the first cycle, from the
second after the write, in which the stand-in was low. A directed case holds
the stand-in high for 170 cycles after the write of granule 33, while a home
request of granule 33 and a software request of granule 34 wait: both are
taken only after the stand-in falls, in that order, and granule 33 ends in
host bias and granule 34 in device bias.
