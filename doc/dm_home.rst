Device-memory home
==================

The device-memory home (``au_dm_home``) is the home agent of the card's
memory toward the host. It takes M2S requests on both M2S channels, decides
for each where its line lives, and answers each well-formed one with exactly
one S2M message.
Requests wait in trackers, one per outstanding request, so a request that
waits for a flip holds up no other.

The home is split into a tracker table and four stages around it:

=================== ==========================================================
Module              Contents
=================== ==========================================================
``au_dm_home``      Tracker table and its state machine, host operation
                    register, held-line checks, release and error log
``au_dm_intake``    M2S buffers, credit return, drop of malformed messages,
                    held counts per class, free tracker search, window test
``au_dm_lookup``    Bias lookup (with the hold for the flip engine) and flip
                    request registers
``au_dm_issue``     Issue arbiter, line RAM, both issue stages, memory request
                    queues
``au_dm_send``      DRS and NDR queues and S2M credits
=================== ==========================================================

Intake
------

The write channel has a buffer of exactly its credits (``M2sRwdCredits``
messages). The request channel has two, one for MemRd and one for MemInv,
each of ``M2sReqCredits`` messages, because the two share the channel's
credits and either can hold all of them. The credits are returned once the
reset sequencer has finished, and afterwards one for every message moved
from a buffer into a tracker. In every cycle the request channel takes the
lowest free tracker for the head of one of its buffers, and the write buffer
takes the highest, so both channels can move one message a cycle. When the
heads of both request buffers can go, MemRd and MemInv take turns. A head
may take a tracker only while its class holds fewer than its share (see
Tracker classes). Write data goes into the line RAM (``au_ram_1r1w``, one
line per tracker) and the byte mask stays in flops.

A message whose opcode its channel does not carry (request opcode 3, and
request with data opcodes 2 and 3) is malformed. The request channel pushes
it into the MemInv buffer with every other opcode that is not MemRd. At a
buffer head it takes no tracker and needs no room in its class. It is
popped, its credit is returned, and its tag and line go to the home's error
register. A malformed head waits while the error register logs an access
outside the window in that cycle, and when both buffers hold one, the two
take turns. Because a MemInv drop and a MemRd move can happen in one cycle,
the request channel's ``au_credit_rx`` counts up to two freed messages a
cycle (``Releases`` 2) and returns them one a cycle. The port cancel of a
flip (``m2s_cancel_o``) ignores a request with opcode 3.

The window test and the granule number are taken at intake from
``csr_cfg_t``, with the functions of ``au_mem_pkg``. A request outside the
window goes straight to the issue stages.

Each buffer has a counter of the cycles its head has waited for a tracker,
cleared when the head moves or the buffer is empty and held at
``StallCycles`` (256). ``intake_stalled_o`` is registered and high while a
counter is at 256. The flip engine preempts a flip to device bias for the
home's flip request only while it is high (bias table and flip engine,
Hazard: a flip to device bias behind host reads).

Trackers
--------

The number of trackers is ``HomeTrackers`` of the build configuration, 64
on the large build and 32 on the small one. The tag pipeline marks the
home's own reads in the snoop slot with the top bit of the tracker number
(``SlotHomeBit``), so a home tracker number must stay below that bit. With
the 7-bit ``tracker_id_t`` (``MaxTrackers`` 128) the home can have up to 64
trackers, and it checks its count at elaboration. Every tracker holds the
request's kind, snoop type, tag, line address, granule, mask, poison and
state.

================ ============================================================
State            Waits for
================ ============================================================
``Lookup``       Its turn at the bias lookup (one per cycle, round robin, none
                 in a cycle after ``home_lookup_hold_i``)
``LookupWait``   The lookup answer, two cycles later
``Flip``         Its turn at the flip request register
``FlipSent``     ``home_flip_ready_i``
``FlipWait``     A flip end of its granule, then ``Lookup`` again
``Pipe``         Its turn at the host operation register
``PipeWait``     The S3 outcome of its host operation
``LineBusy``     The release of a line held by a host write (after a retry
                 with ``WaitLine``)
``LineWait``     The line after ``OutcomeDone``
``Issue``        Its turn at the issue stages
``Issued``       The issue stages
``MemWait``      The memory answer
``Release``      Its turn to show its line on ``release_valid_o``
================ ============================================================

The lookup answer decides the next step:

================================= =================================== =====================================
Answer                            Request                             Next
================================= =================================== =====================================
Flip to host bias running         Any                                 ``FlipWait``
Device bias                       MemRd or MemInv, SnpData or SnpInv  ``Flip`` (flip to host bias), then
                                                                      ``FlipWait``
Device bias                       MemRd with SnpCur or no snoop,      ``Pipe``
                                  MemWr, MemWrPtl
Device bias                       MemInv, SnpCur or no snoop          NDR Cmp at once
Host bias, flip to device running MemRd or MemInv, SnpData or SnpInv  Memory (MemRd) or NDR Cmp (MemInv)
                                                                      at once: the lookup has cancelled
                                                                      the flip
Host bias                         Any other                           Memory (MemRd, MemWr, MemWrPtl) or
                                                                      NDR Cmp (MemInv)
================================= =================================== =====================================

A flip end of the tracker's granule that arrives while its lookup is in
flight makes the answer stale, and the tracker looks up again.

The lookup register carries the tracker's caching flag
(``home_lookup_caching_o``, SnpData or SnpInv). A caching lookup that finds
a flip to device bias running in a host-bias granule cancels that flip in
the bias block, in the cycle whose state the answer shows, so the tracker
goes to the issue stages with the answer like any other host-bias access and
never sends a flip request for the cancel. The flip request register holds
only flips to host bias, asked for by caching reads of device-bias lines. A
lookup in the cycle the flip writes device bias, or later, finds device bias
and asks for a flip to host bias like any caching read of a device-bias
line.

A read reaches its lookup four cycles after it crosses the port at the
earliest, so the home also raises ``m2s_cancel_o`` in the cycle a MemRd or
MemInv with SnpData or SnpInv to a line of the flip's range
(``(addr & block_mask_i) == block_base_i``) crosses the M2S request port,
and the flip engine cancels a flip to device bias on it from the flip's
setup on. A read that crosses the port from then until the flip's last GO
has reached the engine therefore always cancels the flip, whatever holds it
up on its way to the lookup.

The bias block raises ``home_lookup_hold_i`` for one cycle when a flip
starts, and the home sends no lookup in the next cycle, in which the
flip engine reads the granule's bias on the home's copy of the table (see
the bias table's document).

Hazard: the cancel behind another flip
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A cancel must not wait for anything that a flip holds. Before the lookup
cancelled the flip, a caching read that found a flip to device bias running
sent its cancel through the single flip request register, and the flip
engine took a request only when it was idle or for the granule of its
running flip. While a flip to host bias of another granule, asked for by a
caching read of a device-bias line, waited in the register, no cancel could
be loaded, so the reads of the flipping granule waited for the flip, and
when the host kept the flip's recalls (or the RdOwn of a host-bias miss that
the flip waited for) behind those reads, nothing moved again.
``dm_random_mixed`` seed 7 reached this with the MSHR send stage, before the flip fix: the
flip of granule 2 kept three recalls unanswered for good while the register
held granule 0's request. A cancel loaded after the flip's last cycle was
also taken by the idle engine as the start of a flip to host bias, and the
read was then served from memory in a granule that had just been set to
device bias. The cancel is now made at the port and at the lookup, with no
request.

Reads that wait for the engine can still hold every read tracker and every
M2S request credit, so that the reads of the flipping granule reach neither
the port nor a lookup. The home's flip request then cancels the flip in the
flip engine while it waits, and a cancelled flip no longer waits for its
GOs (bias table and flip engine, Hazard: a flip to device bias behind host
reads). The home tells the engine when its intake is stalled, so that the
cancel comes only when reads can be shut out (see Intake).

Tracker classes
---------------

Trackers are classed by the S2M channel that answers them. A MemRd of every
snoop type belongs to the DRS class, and a MemWr, MemWrPtl or MemInv to the
NDR class. A MemInv that waits for an NDR-class tracker stays in its own
buffer, so the reads behind it on the request channel go on.

================ ===================== ======= ======= ===============================
Parameter        Value                 Large   Small   Meaning
================ ===================== ======= ======= ===============================
``ReadReserve``  ``Trackers`` / 4      16      8       Trackers the NDR class may not
                                                       take
``WriteReserve`` ``Trackers`` / 4      16      8       Trackers the DRS class may not
                                                       take
================ ===================== ======= ======= ===============================

The intake keeps one held count per class. A count rises when a buffer moves
a message of its class into a tracker (two in one cycle for the NDR class),
and falls by the number of trackers of its class freed in the cycle (by the
second issue stage, a read or write answer queued at once, and a line
release from ``Release``, at most four). Each tracker is counted once, in
the cycle it is freed, so a memory answer kept for the issue stages and a
release from ``Issue`` free nothing. The DRS class may take a tracker while it holds fewer than
``Trackers - WriteReserve`` plus its extra, and the NDR class while it holds
fewer than ``Trackers - ReadReserve`` plus its extra. A class's extra is its
spare S2M credits (``drs_spare_o``, ``ndr_spare_o`` of ``au_dm_send``, the
credits the home holds beyond the messages in its S2M queue), at most the
other class's reserve minus one, and zero while the memory request queue of
its kind is full. When a MemInv and a write both move in one cycle, the
write needs room for two.

A tracker taken past the share is freed without new credits, so a stream of
one class can use all but one tracker while its S2M channel and its memory
requests flow, and once the channel is starved the class shrinks back to its
share as the spare credits are used. The extra is dropped while the
class's memory request queue in the home is full, because those trackers
are then not freed. A memory that stops answering after it has taken every
request of the class leaves that queue empty, so the class keeps its extra
for as long as the stop lasts. Requests taken in the cycles before the
queue fills can still hold trackers past the share, and in every case the
limit on the extra keeps at least one tracker for the other class. The counts, the credit counters and the queue counts are
flops, so the allocation adds and compares registers and sums no bits of
the table. A class that is at its share stops its buffers, and a stopped
buffer stops returning M2S credits. Each reserve must be at least one, and
the two together at most ``Trackers``, which the intake checks at
elaboration.

While one class is starved and holds its whole share, the other class moves
on its reserve alone. At the mean memory latency given under Throughput, 16
trackers carry about 0.36 lines per cycle and 8 about 0.18.

Host operations
---------------

A tracker in ``Pipe`` sends ``OpHostRead`` (MemRd) or ``OpHostWrite`` (MemWr,
MemWrPtl) to the arbiter's host source, with ``SrcHost``, the line address,
``full`` for a whole-line write and its number in ``tracker``. The operation
is held in a register until ``host_op_ready_i``. The tracker then watches the
S3 result broadcast for its own ``SrcHost`` result. ``OutcomeRetry`` sends it
back to ``Pipe``, or to ``LineBusy`` for ``WaitLine`` (see Held lines below).
``OutcomeDone`` means that S3 has taken the line: for a
read the cached copy stays as it is, for a write it is invalidated. Exactly
one ``host_line_t`` follows, no earlier than the next cycle, with ``dirty``
set and the line when the cached copy was dirty.

=========== ============= ==============================================================
Request     Line returned  Action
=========== ============= ==============================================================
Read        Dirty         DRS with the cached line and its poison
Read        Not dirty     Memory read through the host-path master
Write       Dirty         The cached line is written into the line RAM under the inverted
                          host mask, and the whole merged line goes to memory. It is
                          poisoned when the host's write is partial and either part was
                          poisoned, or when a whole-line host write was.
Write       Not dirty     The host's bytes go to memory under the host's mask
=========== ============= ==============================================================

The S3 decision the home expects for its operations is the following. It
mirrors the snoop decision, with SnpCur for a read and SnpInv for a write,
except that the line goes to the home instead of the host.

============================================= ==================================================
S3 finds                                      Outcome
============================================= ==================================================
A nonzero syndrome in the set                 ``OutcomeRetry``
An MSHR or an eviction entry of the line      ``OutcomeRetry``, until the fill or the write-back
                                              has finished
The line held by a host write of another      ``OutcomeRetry`` with ``WaitLine``
tracker
A hit in M                                    ``OutcomeDone``. The line is read through the bank's
                                              snoop slot (``OutcomeRetry`` when the slot is busy)
                                              and returned with ``dirty`` set. A write also sets
                                              the way invalid.
A hit in E or S                               ``OutcomeDone`` and the line returned clean. A write
                                              sets the way invalid.
A miss                                        ``OutcomeDone`` and the line returned clean
============================================= ==================================================

Held lines
~~~~~~~~~~

From ``OutcomeDone`` until its data is safe, the tracker holds its line. A
write's data is safe once memory has answered it, and a read's once the line
is in the line RAM (a dirty line return, or a memory answer that the DRS
queue could not take) or its DRS has been queued. ``lookup_hit_o`` answers an
S1 lookup for such a line, so accelerator operations to it replay.
``in_granule_o`` tells the flip engine whether a held line lies in the
granule it has blocked (``block_valid_i``, with the granule's lines given as
``(addr & block_mask_i) == block_base_i``), and the engine waits for it to
fall before its walk and before it sets host bias.

The tracker then shows the line on ``release_valid_o`` for one cycle (one
line per cycle). A tracker whose S2M message has been queued does this from
``Release`` and is freed. A tracker whose message still waits for the issue
stages does it from ``Issue`` with a DRS or NDR action and stays there, and
the issue arbiter may pick it in the same cycle. A starved S2M channel
therefore holds no line, so neither the flip engine nor a host access of
the line waits for S2M credits.

A host write that took a dirty copy holds the only up-to-date line, the
merge in its line RAM, until memory has answered the write. A later host
operation of the line would find a miss and read memory's older copy, or
write its own bytes to memory where the merged line can overwrite them.
``lookup_write_hit_o`` therefore answers the S1 lookup of a host operation
(``lookup_tracker_i`` names its tracker) for lines held by host writes of
other trackers, dirty or not, and S3 retries the operation with
``WaitLine``. Lines held by host reads do not count, because a read leaves
the cached copy as it was. A host write therefore never waits for a read of
its line. A read or a write of a line whose host write waits for memory's
answer waits with it, and it no longer waits once memory has answered, even
when the write's Cmp still waits for NDR.

The tracker waits in ``LineBusy`` until a tracker of a host write releases
its line. The release is registered (one cycle later) and wakes every
tracker in ``LineBusy``, whatever its line, so the wake needs no address
compare. A tracker sent back for a line that is still held then waits
again. A release can come after the operation's S1 lookup and before its S3
outcome, so a tracker in ``PipeWait`` notes every release, and an outcome
with ``WaitLine`` after such a release sends it back to ``Pipe``.

The hold starts in the cycle after the write's ``OutcomeDone``, with the
write in S4. The set interlock keeps every other operation of the line out
of S1 until the write has left S4, so the next lookup of the line already
sees the hold.

.. list-table:: Held line invariants (concurrent assertions)
   :header-rows: 1

   * - Assertion
     - Property
   * - ``done_clear_of_writes``
     - No ``OutcomeDone`` arrives for a line that a host write holds.
   * - ``line_busy_behind_write``
     - A tracker waits in ``LineBusy`` only while some host write holds a
       line, apart from the cycle in which a release wakes it.
   * - ``write_held_to_answer``
     - A host write holds its line only until memory's answer: in
       ``LineWait``, ``Issued``, ``MemWait`` or ``Release``, or in ``Issue``
       with its memory write or its owed Cmp.
   * - ``read_held_to_data``
     - A host read holds its line only until its data is in hand: in
       ``LineWait``, ``Issued``, ``MemWait`` or ``Release``, or in ``Issue``
       with its memory read or its DRS from the line RAM.

Host-bias accesses of the blocked granule
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A tracker whose lookup answer decides a MemRd, MemWr or MemWrPtl as a
host-bias access sets its pending bit, and the bit is cleared when the
host-path master takes the tracker's memory request, whose tag names the
tracker. ``pending_in_granule_o`` is a register, high in the cycle after a
tracker with its bit set lay in the range of ``block_valid_i``,
``block_base_i`` and ``block_mask_i`` (the compare of ``in_granule_o``). A
flip to device bias keeps its granule blocked after its bias write until the
signal is low, so an accelerator fill of a line cannot reach the memory ports
before a host write of the line that was decided while the granule still
had host bias (bias table and flip engine, Fence after a flip to device
bias). A MemInv decided as host bias is answered without memory, and
device-bias accesses pass the tag pipeline and hold their line, so neither
sets the bit.

.. list-table:: Pending bit invariants (concurrent assertions)
   :header-rows: 1

   * - Assertion
     - Property
   * - ``pending_set_once``
     - A lookup answer never finds its tracker's bit already set.
   * - ``pending_in_flight``
     - A set bit belongs to a tracker in ``Issue``, ``Issued`` or
       ``MemWait``, so it is cleared before its tracker is freed.
   * - ``read_take_waiting``, ``write_take_waiting``
     - The master takes a request only from a tracker in ``MemWait`` with a
       memory action of the request's kind.
   * - ``read_answer_after_take``, ``write_answer_after_take``
     - No memory answer comes for a tracker whose bit is set.

Issue stages and responses
--------------------------

The first issue stage reads the tracker's line from the RAM, and the second
hands the result to its destination queue: the memory read queue or the
memory write queue (four entries each), or the DRS queue or the NDR queue
(two entries each). A pick reaches its queue three cycles later, and the
arbiter holds a kind while its queue is full, so the memory queues have four
entries to keep the master supplied when it takes one in every cycle. The read and
write queues feed the host-path master's read client (``MemClientHostRead``)
and write client (``MemClientHostWrite``), so a request that the memory
cannot take holds up no request of the other kind. The second stage sees
only the fill level of each queue, so the master's ready ends at the queues.
Memory read data goes to the DRS queue directly when the queue has room,
with poison set for RUSER, SLVERR or DECERR, and a memory write answer queues
an NDR Cmp in the same way. The second stage goes ahead of memory answers
when both want a queue. Each S2M queue sends while the controller has granted
S2M credits. A memory answer that its queue cannot take, because the queue
is full or the second stage pushes in that cycle, stays with its tracker
instead of waiting in the host-path master:

============= ========================== ==========================================
Answer        S2M queue takes it         S2M queue cannot take it
============= ========================== ==========================================
Write (B)     Cmp queued, the tracker    The tracker keeps the Cmp and goes back to
              goes to ``Release`` or is  ``Issue`` with an NDR action
              freed
Read (R)      DRS queued, the tracker    The line is written into the tracker's row
              goes to ``Release`` or is  of the line RAM and its poison into the
              freed                      tracker, which goes back to ``Issue`` with
                                         a DRS action
============= ========================== ==========================================

The home takes every write answer in the cycle it arrives
(``mem_wr_rsp_ready_o`` is always high), so the host-path master's write
table slots are freed at B whatever the NDR channel does. The line RAM has
one write port, which a dirty line return takes first. A read answer that
cannot go to the DRS queue therefore waits in a cycle with a dirty line
return, and the intake moves no write into a tracker in a cycle in which a
read answer takes the port. The ready terms use the DRS queue's fill level,
the second stage's registers and the line return only.

A starved S2M channel, or a memory that takes no more of one kind of
request, stops only the requests that need it:

* A tracker whose queue is full when it reaches the second stage goes back
  to ``Issue`` and leaves the stage to the next tracker. The second stage
  never waits.
* The issue arbiter passes over trackers whose destination is stopped: a
  full DRS, NDR, memory read or memory write queue in the previous cycle, or
  a memory read answer that the home could not take. The flags are
  registers or queue counts, so the arbiter's inputs stay at flops.
* The tracker classes keep a reserve for the other kind of request.

The host-path master takes one request per cycle. When the read and write
queues offer one line in the same cycle, the write goes first and the read
waits for its B (see Memory ports, Same-line order). Otherwise the order of a home read and a
home write of one line is free, because the home has already answered
neither, and the interface specification serves M2S requests outstanding at
the same time in any order.

A request outside the window is answered from the second stage: a DRS with
poison and zero data for MemRd, an NDR Cmp for the others. It is logged as a
``PROTOCOL`` event (source 6) with the line address and the M2S tag in INFO.
The same register logs the malformed messages dropped at intake (see
Intake), and an access outside the window goes first when both come in one
cycle.

Throughput
----------

The home moves one message per M2S channel into a tracker in every cycle,
looks up one bias and issues one tracker per cycle, so its own stages keep
up with the host link's one line per cycle. The sustained rate is set by how
long each access holds the resources below. A resource with N entries, each
held for T cycles, carries at most N / T lines per cycle (Little's law).

======================= ===================== ======== ======== ==========================================
Resource                Parameter             Large    Small    Held from, to
======================= ===================== ======== ======== ==========================================
Home trackers           ``HomeTrackers``      64       32       Intake to the S2M queue, which a memory
                                                                answer reaches at once while the queue
                                                                has room
M2S request buffer      ``M2sReqCredits``     16       16       Arrival to the move into a tracker
M2S write buffer        ``M2sRwdCredits``     8        8        Arrival to the move into a tracker
Host-path read slots    ``MemHostReadSlots``  64       32       The master taking the read to its last
                                                                R beat
Write table slots       ``MemWriteSlots``     64       16       The master taking the write to its B,
                                                                shared with the cache-path master
Host-path data width    ``MemDataWidth``      512      256      One beat per line on the large build,
                                                                two on the small one
======================= ===================== ======== ======== ==========================================

The cycles a host-bias MemRd spends in the home, counted from the RTL with
the M2S message at the block in cycle 0 and memory that takes the request
at once, are these:

========== ===========================================================
Cycle      Step
========== ===========================================================
1          Head of the M2S buffer, moved into a tracker
2 to 5     Bias lookup: pick, output register, answer two cycles later
6 to 8     Issue: pick and line RAM read, first stage, second stage
9          Memory read queue of the home, taken by the host-path master
10         AR queue of the host-path master
10 + L     First R beat, L being the memory latency
12 + L     Line in the master's response queue, taken into the DRS queue
13 + L     S2M DRS
========== ===========================================================

A tracker is therefore held for about 12 + L cycles. A device-bias access
adds its host operation through the tag pipeline (pick, output register,
four pipeline stages and the line), about 7 cycles. A write holds its
tracker until its B. A read slot of the host-path master is held for about
L + 3 cycles, and a write table slot about as long. A stream of one
class reaches every tracker only while the host returns S2M credits fast
enough that its spare credits cover the other class's reserve.

The large build is sized from the memory latency of the testbench memory,
L from 4 to 60 cycles with a mean of 32. At one line per cycle a host access
then spends 53 to 60 cycles in the block (table below), so 64 trackers are
enough with a margin of about 10%. By the same count they become the limit
once the mean memory latency passes about 40 cycles, and a larger count
then needs a wider tracker number again. The 64 read slots and 64 write table slots carry
one line per cycle up to a mean latency of about 60 cycles. The write table
is shared with the cache-path master, so device-bias write-backs that run
at the same time take slots from host writes.

The M2S credits do not limit the rate. While a tracker is free, a credit
returns about four cycles after its message arrives, so 16 and 8 credits
carry more than one message per cycle. A buffer fills only when every
tracker is busy.

The small build keeps 32 trackers, 32 read slots and 16 write table slots.
Its 256-bit host-path master needs two beats per line, which bounds it at
0.5 lines per cycle. Its 32 trackers and 32 read slots reach that bound,
and its 16 write table slots bound writes at about 0.41 lines per cycle.

``perf_m2s_rate`` (``make measure``) measures the rate against the
testbench's memory slave, which by default keeps at most 16 reads and takes
AR, AW and W in 70% of cycles. That bounds reads at about 16 / (L + 2),
about 0.47 lines per cycle, and writes at 0.7 lines per cycle on the large
build and 0.35 on the small one (two W beats per line). The large build's
writes reach 0.60 of that 0.7, and the shortfall has not been analysed. The
plusargs ``+mem_host_ready_pct=100`` and ``+mem_host_max_reads=64`` open the
host-path slave, so that the test measures the block. You pass them to
``make measure`` in ``PLUSARGS``. The figures below are from seed 1.

====== ============ ====================== ======== ============ =========================================
Build  Memory slave Stream                 Lines    M2S to S2M   Bound
                                           per      (cycles)
                                           cycle
====== ============ ====================== ======== ============ =========================================
Large  Default      MemRd, host bias       0.459    168          The slave's 16 reads
Large  Default      MemWr, host bias       0.602    112          The slave's 70% ready on AW and W
Large  Default      MemRd, device bias     0.447    171          The slave's 16 reads
Large  Default      MemWr, device bias     0.593    113          The slave's 70% ready on AW and W
Large  Opened       MemRd, host bias       0.999    54           The link, one M2S message per cycle
Large  Opened       MemWr, host bias       0.999    54           The link, one M2S message per cycle
Large  Opened       MemRd, device bias     0.999    60           The link, one M2S message per cycle
Large  Opened       MemWr, device bias     0.999    59           The link, one M2S message per cycle
Small  Default      MemRd, host bias       0.422    107          The slave's 16 reads
Small  Default      MemWr, host bias       0.342    109          The slave's 70% ready on W, two beats
                                                                 per line
Small  Default      MemRd, device bias     0.416    108          The slave's 16 reads
Small  Default      MemWr, device bias     0.335    110          The slave's 70% ready on W, two beats
                                                                 per line
Small  Opened       MemRd, host bias       0.500    91           The 256-bit host-path master, R busy
                                                                 in every cycle
Small  Opened       MemWr, host bias       0.409    91           The 16 write table slots
Small  Opened       MemRd, device bias     0.497    90           The 256-bit host-path master
Small  Opened       MemWr, device bias     0.416    88           The 16 write table slots
====== ============ ====================== ======== ============ =========================================

With the slave opened, the large build returned 1.000 M2S credits per cycle
in every stream, so the link delivered a message in every cycle and the
block took each at once. With the default slave the trackers fill up and
the rest of the time from M2S to S2M is queueing in the block.

Verification
------------

``dv/unit/dmhome/run.sh`` runs ``tb_au_dm_home`` on the large build, the small
build and a grid point with four trackers. The bench is the host (credits,
M2S requests, S2M checks), the bias table (lookups two cycles later, flips to
host bias that take a random time and flush the granule's dirty lines,
flip ends timed to meet lookups of their granule in flight,
cancels of flips to device bias by caching lookups, random lookup holds, and
software flips of idle granules back to device bias), the tag pipeline (random retries, dirty and clean lines) and
the memory behind the host-path client. Each request is compared with the
outcome that the interface specification gives for its window position and
bias: the data of each DRS, the bytes, mask and poison of each memory write,
one S2M message per request, both conflict answers for held lines, the error
events, the port cancel of every caching read of the flip's range, no
lookup in the cycle after a hold, no flip request for a granule
whose flip to device bias runs, that a caching read waiting for a slow flip
lets 150 other requests finish, and that caching reads of a granule whose
flip to device bias runs are answered while the flip request register holds
another granule's request that the engine does not take. It sends
malformed messages (request opcode 3, request with data opcodes 2 and 3,
every snoop type) to a host-bias line and to a dirty device-bias line inside
the flip's range, beside accesses outside the window whose error events meet
the drops. It checks that each is logged once with its tag and line, that
every credit returns, and that none is answered, looked up, sent to the
pipeline or to memory, flips a granule or raises the port cancel. A burst of
malformed writes must be dropped at one a cycle, and the random phase with
backpressure sends a malformed message on a free channel in 5% of cycles. It checks that
``intake_stalled_o`` rises only after the host has had a message in one of
the home's buffers for 256 cycles, and that it rises in each of the phases
below, in which a channel or a memory path is withheld.

The tag pipeline stand-in retries a host operation with ``WaitLine`` when a
host write of another tracker held its line at the operation's accept, and
in the device-bias and random phases also at random while any host write
holds a line. A tracker sent back this way must not send its operation again
before a host write's line has been released. A directed phase holds a host
write at memory for 300 cycles, sends two reads and a write of the next
granules behind it, checks that all three wait and that nothing is answered
for 150 cycles, and then that all complete. Because a flip's walk takes far
longer than a retry, the bench ends no flip of a granule while a host
operation of the granule is in the stand-in or waits to be sent again.

The bench also checks ``pending_in_granule_o`` against the cycle before: it
must be high after a request that went to memory without a host operation
was at the head of a memory request queue inside the block range, and it may
be high only while some request of the range, inside the window and no
MemInv, has sent no host operation and has not been taken by the memory.
Two phases hold the memory's write path and then its read path with six
host-bias requests of one granule waiting: with the block range on another
granule the signal stays low for 50 cycles, with it on theirs it stays high
for 100 cycles, and it is low two cycles after the memory has taken the
last of them. With NDR withheld the bench sends writes until the home
takes no more and then three reads per tracker, and every read must be
answered before NDR returns. The same runs with DRS withheld and writes after
reads, and twice more with the memory holding the write path (every read
answered) and the read path (every write answered). With NDR withheld the
bench also sends MemInv requests, four more than the NDR class's share and
the home's NDR credits cover, and then three reads per tracker, which must
all be answered while the MemInv requests wait.

In every cycle the bench checks that a memory write answer is taken, and
that a read answer is refused only in a cycle with a dirty line return. Two
directed phases meet a full S2M queue at a memory answer, each with the
home's credits of that channel used up and two messages in its queue. With
NDR withheld, a host write of a dirty device-bias line must reach memory,
have its answer taken and its line released, and a read of the same line
sent after the release must be answered with the merged line before NDR
returns. The write's Cmp follows once NDR returns. With DRS withheld, a
device-bias read of a line with a memory error and a host-bias read wait at
memory while the dirty line of a third read waits in the tag pipeline
stand-in. All are let go in one cycle while host writes stream, so that a
read answer meets the dirty line return and the intake's writes. Every
answer must be taken, the lines of both device-bias reads must be released
while DRS is withheld, and each DRS must carry its data and poison once DRS
returns. Then, with the memory taking no requests of one kind, each class
must take at least its share and at most its share plus its extra, so that
no tracker was lost or counted twice when it was freed.

Four more phases stop one memory path in mid-stream while both kinds of
request flow. The stopped kind's memory answers 150 cycles late, so that its
class fills its share and its extra, and the other kind is sent in 3% of
the cycles. The memory then stops taking requests of the stopped kind, and
in two of the phases it also holds its answers. From then on the other kind
is sent in every cycle with 40 cycles more memory latency. The bench counts
the trackers of each class at the ports, one taken for every M2S credit
returned and one freed for every memory answer taken, and the requests that
the memory has not taken. Once the memory has answered what it will (400
cycles after the stop), it checks over 2,000 cycles that the stopped class
frees no tracker, that it takes one past its share only while fewer of its
requests wait in the home than the memory queue holds (four), and then no
more than its spare S2M credits allow, and that it never holds more than its
share plus the other class's reserve minus one. The other kind must reach
every tracker left to it, every one of its requests must be answered while
the memory stays stopped, and every request must complete once the memory
goes on. The bench prints how many trackers of the other class's reserve the
stopped class held at most in the 400 cycles after the stop and how many
once settled. On seed 1:

.. list-table:: Memory path stopped in mid-stream, unit bench, seed 1
   :header-rows: 1

   * - Build
     - Stopped path
     - Answers held
     - Held after the stop, at most (share)
     - Not in memory once settled
     - Reserve taken, at most and once settled
     - Trackers left to the other kind
     - Other kind answered while stopped
   * - large
     - Write
     - Yes
     - 56 (48)
     - 8
     - 8 and 8 of 16
     - 8
     - 245 reads
   * - large
     - Read
     - Yes
     - 56 (48)
     - 8
     - 8 and 8 of 16
     - 8
     - 234 writes
   * - large
     - Write
     - No
     - 52 (48)
     - 23
     - 4 and 0 of 16
     - 41
     - 1,114 reads
   * - large
     - Read
     - No
     - 53 (48)
     - 48
     - 5 and 0 of 16
     - 16
     - 462 writes
   * - small
     - Write
     - Yes
     - 29 (24)
     - 2
     - 5 and 5 of 8
     - 3
     - 110 reads
   * - small
     - Read
     - Yes
     - 31 (24)
     - 1
     - 7 and 7 of 8
     - 1
     - 39 writes
   * - small
     - Write
     - No
     - 31 (24)
     - 4
     - 7 and 0 of 8
     - 28
     - 776 reads
   * - small
     - Read
     - No
     - 31 (24)
     - 24
     - 7 and 0 of 8
     - 8
     - 242 writes
   * - four trackers
     - Write
     - Yes
     - 3 (3)
     - 0
     - 0 and 0 of 1
     - 1
     - 47 reads
   * - four trackers
     - Read
     - Yes
     - 3 (3)
     - 0
     - 0 and 0 of 1
     - 1
     - 39 writes
   * - four trackers
     - Write
     - No
     - 3 (3)
     - 1
     - 0 and 0 of 1
     - 3
     - 107 reads
   * - four trackers
     - Read
     - No
     - 3 (3)
     - 3
     - 0 and 0 of 1
     - 1
     - 41 writes

With the answers held, the trackers past the share stay taken until the
memory goes on, and most of them were taken before the stop, on spare S2M
credits. On the large build enough requests wait in the home to fill the
memory queue, so the extra is dropped and only the trackers taken before
that stay past the share. On the small build fewer requests of the stopped
class wait in the home than its memory queue holds, so that queue never
fills, the class keeps the extra it had (5 and 7 trackers of the reserve of
8) and the other kind runs on three trackers and on one for as long as the
memory stays stopped. When the memory still answers what it took, those answers free the
trackers past the share within the latency of the memory, and the other
kind then has its reserve at least.
