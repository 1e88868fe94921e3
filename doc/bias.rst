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
that ends in cycle t+1 is shown as ended, with its new bias, so a lookup that
shows a flip running is always followed, in a later cycle, by that flip's
``flip_end_valid_o``. The home can therefore start waiting for the end in
the cycle after the answer without missing it. A software flip that is
still checking its bias is not shown.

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
of a software flip that is still checking its bias waits until the check
ends. Caching reads cancel flips to device bias at the M2S port and at their
lookup, without a request (see Lookups).

A software flip first checks the granule's bias (``FlipCheck``). In its
first cycle the engine raises ``home_lookup_hold_o``, in the second it reads
the home copy, which the home leaves free, and in the third it compares the
bit with the bias asked for. A granule that already has that bias is not
blocked, nothing is sent or walked, the bias is not written, and the flip
goes to ``FlipEnd`` and is reported done: ``flip_end_valid_o`` and
``flip_status_o.done`` pulse five cycles after the request was taken. A
granule with the other bias goes on to ``FlipSetup``. Only the engine writes
the table, so the bit cannot change between the check and the end of the
flip. A flip requested by the home (always to host bias, after a lookup that
found device bias) skips the check.

.. list-table:: Flip states
   :header-rows: 1

   * - State
     - Work
   * - ``FlipCheck``
     - Software flips only: holds the home's lookups for a cycle, reads the
       granule's bias and ends the flip at once when the granule has the bias
       asked for. The granule is not blocked, busy is set.
   * - ``FlipSetup``
     - Computes the granule's first line and line mask from the window base
       and the granule size. The granule is blocked from here on.
   * - ``FlipDrain``
     - Waits ``DrainCycles`` (8) cycles, so that operations that were looked
       up before the block have left S3, then waits until no MSHR, eviction
       entry or home access holds a line of the granule.
   * - ``FlipWalk``
     - Flip to host: asks the walker for a flush walk of the granule and
       waits for its end.
   * - ``FlipSettle``
     - Flip to host: waits again for the MSHR, eviction and home checks,
       because a miss to another granule may have chosen a victim in this
       one during the walk.
   * - ``FlipRecall``
     - Flip to device: sends one RdOwnNoData per line and waits for every
       GO.
   * - ``FlipEnd``
     - Writes the bias unless the flip was cancelled or failed or found the
       bias it asks for, and reports.

The MSHR file, the eviction buffer and the home compare their lines with
``block_base_o`` and ``block_mask_o`` while ``block_valid_o`` is high and
drive ``mshr_in_granule_i``, ``evict_in_granule_i`` and
``home_in_granule_i``.

Recalls
~~~~~~~

A recall takes one of ``RecallSlots`` (64) slots, and its CQID is
``{CqidRecall, slot}``. A priority encoder over the free slots picks the
slot, and a GO frees it, so CQIDs stay unique even when GOs return out of
order. The host request agent routes every H2D response of class
``CqidRecall`` to ``recall_go_valid_i``. A GO-Err marks the flip failed, and
a GO for a free or out-of-range slot is logged as a protocol error and
otherwise ignored. A cancel or a failure stops new recalls, and the engine
ends only when every slot is free.

Reports
-------

``flip_end_valid_o`` pulses one cycle after ``FlipEnd`` for every flip,
completed, cancelled or ended by its check, with the granule on
``flip_end_granule_o``. ``flip_status_o.done`` and
``flip_status_o.cancelled`` pulse in the same cycle for flips that came from
software only (done for a flip that found the bias it asks for), and
``flip_status_o.busy`` is high while any flip runs, its check included. Error events (``ErrGoError`` and ``ErrProtocol``)
leave on ``err_valid_o`` and ``err_o`` toward the error log input
``ErrSrcBias``.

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
request that waits behind the check), the hold before each check, a flip
forced by a host access with a merged second request, software flips of
several granules in a row with host flips between them, GO-Err on a recall,
a GO for no recall, a 2 MiB granule, and a core reset during a flip.
