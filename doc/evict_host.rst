Eviction buffer and host agent
==============================

The eviction buffer (``au_evict``) holds every line that leaves the cache:
victims of allocating misses, lines written back before a
device-memory-direct access, the non-allocating writes ItoMWr and the
partial write-out, and every write of a device-bias line, which goes to
device memory through the cache-path memory master instead of the host. The host request agent (``au_host_agent``) owns the
protocol channels on the host side. It sends the D2H requests of the MSHR file
and the eviction buffer, keeps the credits of every channel, and routes the
H2D responses and data back to their owners by CQID.

Eviction buffer
---------------

The buffer has ``Cfg.NumEvicts`` entries (32 on the large build, 8 on the
small one). The control state of each entry is kept in flops, together with its
line address, which forms the lookup CAM, and the byte mask of a partial write.
The line data is kept in two ``au_ram_1r1w`` arrays of ``NumEvicts`` lines. The
victim RAM is written only by the data array's victim output. The write RAM is
written by allocations that carry data (ItoMWr and the partial write-out) and
by the fill data of a write-out merge. Because each RAM has one writer at a
time, victim data and merge data never have to wait, and neither port needs a
ready. A merge is registered for one cycle and then written with the inverted
byte mask as bit enables, so the written bytes are kept and the fill supplies
the rest. In the cycle in which a merge is written, the buffer's answer lets
no allocation that carries data in.

A free entry is found with a priority encoder over the free flags, and its
number is offered on ``alloc_id_o`` in the same cycle. The buffer takes
every allocation that S3 sends. Instead of a ready, it answers on
``alloc_ready_o`` (``evict_ready_t``) which allocations may go in, and S3
sends only one that its answer allows. Every field comes from registers
only: the free count, the merge stage, the walker's claim flops on
``claims_i`` and the ``blocked`` flag of its range on ``claims_device_i``.
S3 therefore picks its answer without a path through the buffer, and the
answer does not depend on ``alloc_i``.

The last ``Cfg.EvictDmReserve`` entries are kept for device-memory lines,
so a flip never waits behind host evictions. A walk step that was turned
back for an eviction entry holds a claim (Walker and maintenance engine,
Busy sets), and entries are kept from every allocation without a claim
until each claim is served. Claims are served oldest first. The walker
gives each claim a rank k, the number of older claims, and a claim of rank
k may take an entry only while more than k are open to it, so each older
claim still finds one. The buffer does not see the ranks. It answers every
rank at once, and only the count of claims (the bits set in ``claims_i``)
enters the other fields.

The claims of a maintenance command's walk may be for host-memory lines,
which need more than ``EvictDmReserve`` entries free. While such a walk
holds a claim, a device-memory allocation without a claim must therefore
leave the reserve to the claims too, or a stream of device-memory writes
could hold a host-memory claim off for as long as it lasts. The walk of a flip flushes
device-memory lines only, and its claims leave the reserve open.
``claims_device_i`` is high while the walker runs a flip's walk. A park for
a flip clears every claim as the flag rises, and a flip's walk ends with no
claim held, so no claim is held across a change of the flag.

With F entries free, C claims, R = ``Cfg.EvictDmReserve``, O = F - C
entries open (0 when C is larger than F) and K = R while C > 0 and
``claims_device_i`` is low (0 otherwise), the fields are high as follows.

.. list-table::
   :header-rows: 1
   :widths: 22 33 45

   * - Field
     - High when
     - Answers
   * - ``claimed_host[k]``
     - F > R + k
     - A walk step of rank k that holds a claim, except a step of a flip's
       walk
   * - ``claimed_device[k]``
     - F > k
     - A step of rank k of a flip's walk that holds a claim
   * - ``host``
     - O > R
     - Any other allocation of a host-memory line without write data
   * - ``host_data``
     - ``host``, and no merge in the merge stage
     - An ItoMWr or a partial write-out
   * - ``device``
     - O > K
     - Any other ``EvictDevice`` allocation whose data comes from the array
   * - ``device_data``
     - ``device``, and no merge in the merge stage
     - A device-memory-direct or streaming write, which carries its data

An allocation carries write data when ``data_from_array`` is low and its
kind is not ``EvictCleanNoData``. A walk step never does. ``evict_open`` in
``au_pkg`` picks the field for an allocation without a claim. The buffer
asserts that an allocation finds a free entry (``alloc_has_free``), that a
host-memory line leaves the reserve (``alloc_keeps_reserve``) and that no
allocation with write data meets a merge (``merge_not_before_alloc``).

The buffer answers the S1 lookup combinationally with ``hit`` and the entry
number. A line is found from the cycle after its allocation until the cycle
in which its release is shown on ``release_valid_o``.

Entry life
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Kind
     - Request
     - Data
     - End
   * - ``EvictCleanNoData``
     - CleanEvictNoData
     - None
     - Freed once the request is on the channel.
   * - ``EvictClean``
     - CleanEvict, or CleanEvictNoData when ``cfg_clean_evict_i`` is low
     - ``victim_i``
     - GO-WritePull sends the data, GO-WritePullDrop and GO-Err end it.
   * - ``EvictDirty``
     - DirtyEvict
     - ``victim_i``, poisoned when ``uncorrectable`` is set
     - As CleanEvict. GO-Err is logged as ``ErrGoError``.
   * - ``EvictItoMWr``
     - ItoMWr
     - Allocation data
     - GO-WritePull sends the data, then ``write_done`` is sent. GO-Err
       sends ``write_done`` with ``error``.
   * - ``EvictWriteOut``
     - DirtyEvict, after ``merge_i``
     - Allocation bytes merged over the fill data
     - As DirtyEvict. The poison bit of the fill is kept. A merge with
       ``cancel`` set (the read for ownership got GO-Err) ends the entry
       without a request, and the MSHR file answers the write.
   * - ``EvictDevice``
     - None. A line write on the cache-path memory master
     - ``victim_i`` for a dirty device-bias victim, or the allocation's data
       and byte mask for a device-memory-direct or streaming write
     - Ended by the write response. A write from a port is then answered on
       ``write_done``, with ``error`` when memory answered SLVERR or DECERR.

The request is sent as soon as the entry is allocated (for a write-out, as
soon as its merge is written), with CQID ``{CqidEvict, entry}``. The request
does not wait for the victim data. A GO-WritePull that arrives before the
data is kept, and the data is sent once it has been written. An entry that
waits for victim data is never freed before the data has arrived, even after
GO-WritePullDrop or GO-Err, so a late victim write can never land in a
reused entry. This also applies to an ``EvictClean`` allocation that is sent
as CleanEvictNoData because CleanEvict is not selected: the tag pipeline may
already have queued its victim read.

An entry that has ended waits for the release stage, which frees one entry
per cycle, shows its line on ``release_addr_o`` one cycle later and, for an
ItoMWr, sends ``write_done`` in the same cycle.

The request port and the data port each hold one message in an output
register and load the next one in the cycle the current one is taken, so
both sustain one message per cycle. Entries are picked round-robin on both
ports.

GO checks
~~~~~~~~~

The host agent delivers a GO only to an entry that expects it
(``expect_go_o``, high from the send of the request until the GO). The
buffer drops a GO whose kind the entry cannot take (plain GO for any
eviction, GO-WritePullDrop for ItoMWr) and logs ``ErrProtocol``. The entry
keeps waiting for a valid GO.

Error events
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Class
     - Cause
     - ``addr``, ``info``
   * - ``ErrVictimPoisoned``
     - Uncorrectable victim data for an entry that sends its data
     - Line, entry number
   * - ``ErrGoError``
     - GO-Err on DirtyEvict or on a write-out, whose modified data is lost
     - Line, CQID
   * - ``ErrProtocol``
     - GO kind the entry cannot take
     - Line, CQID

Events are collected in a queue of four and leave one per cycle. Events that
find the queue full are dropped. This happens only when GO-Errs or bad GOs
arrive on every lane for several cycles in a row.

Device-memory writes
~~~~~~~~~~~~~~~~~~~~

An ``EvictDevice`` entry sends no host message. Once its data is in, its
line is read from the victim or write RAM and sent on ``mem_req_o`` as a
write with WSTRB from the entry's byte mask (all ones for a victim), the
entry's poison bit, and the entry number as tag. The read shares the RAM read
port behind the snoop stage, and it takes turns with pulled D2H data when
both wait, so neither stalls the other for long. The line is held in an
output register until the memory port takes it, and one write can leave
every second cycle.

The entry stays valid, and its line keeps answering the lookup, until the
write response (B) arrives. The memory port's outstanding-write table holds
the write from the cycle it is taken until the same B, so there is no cycle
in which neither holds the line, and a host read of the line through the
device-memory home finds either the entry or the table and is ordered after
the write. The entry is then released like any other, and a walk that waits
for it sees ``release_valid_o`` only after the B.

A write error is logged by the memory port as a ``MEMORY`` event, not by the
buffer. A poisoned victim is logged as ``ErrVictimPoisoned`` and written
with AWUSER and WUSER set.

While ``block_valid_i`` is high, ``in_granule_o`` is high when a valid entry
of any kind holds a line with ``(addr & block_mask_i) == block_base_i``. The
compare runs on the entry flops and is registered, one cycle behind the
entries.

Snoop hits
~~~~~~~~~~

A snoop that hits an entry at S1 is handed to the buffer's snoop stage in S3
(``snoop_i``, one at a time, ``snoop_ready_o``), which decides it against the
entry as it is then and answers on ``snoop_answer_o`` with the line when the
entry gives it. A snoop that takes the line of a DirtyEvict, write-out or
CleanEvict sets the entry's ``snooped`` flag, and a later GO-WritePull is then
answered with the ``bogus`` bit set. A snoop that finds a DirtyEvict whose
victim data has not arrived retries from its tracker entry, as the pipeline
model requires. The outcomes are listed with the snoop engine (Snoop engine,
Snoops and eviction entries). The host never snoops a device-memory line, so
no snoop meets an ``EvictDevice`` entry. An assertion checks this, and the
entry would answer as a miss, never with its data.

Host agent
----------

D2H requests
~~~~~~~~~~~~

The agent sends the requests of three clients: the eviction buffer, the MSHR
file and the flip engine's recalls (RdOwnNoData with CQID class
``CqidRecall``). ``evict_req_ready_o``, ``mshr_req_ready_o`` and
``recall_ready_o`` are high only in a cycle in which the request is placed on
the channel. The eviction request goes first and takes lane 0. The MSHR
request and the recall follow in turn: the one that was not sent last goes
first when both wait. Each takes the next lane while a credit and a lane are
left, so on the large build two of the three can go in one cycle, and on the
small build one. The recalls only ever go to lines of a granule that no MSHR
or eviction entry holds, so their order against the other requests does not
matter to the host.

The agent numbers CleanEvictNoData requests itself. It replaces their CQID
with ``{CqidCleanNoData, n}``, where ``n`` counts these requests modulo 1,024,
and it keeps one busy flag per tag until the tag's GO-I (or GO-Err) arrives.
A new CleanEvictNoData waits while its tag is still busy, so CQIDs stay unique
even when GO-Is return out of order, and at most 1,024 are outstanding. The
flag of the next tag is looked up one cycle ahead, so the 1,024-way select
stays off the send path.

D2H responses come only from the snoop engine. On D2H data, snoop data goes
before eviction data. The H2D request credit of a snoop is returned when the
snoop engine frees its tracker (``snoop_done_i``), or when a malformed snoop is
dropped, so the buffer and the trackers together never hold more snoops than
``H2dReqCredits``. Each D2H channel has its own ``au_credit_tx`` counter,
which starts at zero after reset and can hold ``Cfg.TxMaxCredits`` credits.

H2D responses
~~~~~~~~~~~~~

Each response lane is registered and routed in the next cycle. Its credit is
returned in that cycle, because the MSHR file and the eviction buffer take
every GO without a ready.

.. list-table::
   :header-rows: 1

   * - CQID class
     - Accepted when
     - Goes to
   * - ``CqidMshr``
     - The MSHR exists and expects a GO (``mshr_expect_go_i``), and the
       opcode is GO or GO-Err
     - ``mshr_go_*`` on the same lane
   * - ``CqidEvict``
     - The entry exists and expects a GO (``evict_expect_go_i``), and the
       opcode is not GO
     - ``evict_go_*`` on the same lane
   * - ``CqidCleanNoData``
     - The tag is busy, and the opcode is GO with state I or GO-Err
     - The tag's busy flag
   * - ``CqidRecall``
     - Always, with any opcode
     - ``recall_go_*`` on the same lane, unchanged. The flip engine checks
       the slot and logs a GO for no recall (Bias table and flip engine,
       Recalls).

Two responses with the same CQID in one cycle are treated as a duplicate:
lane 0 is routed and lane 1 is dropped. Every response that is not accepted
is dropped and logged as ``ErrProtocol`` with the CQID in ``info``.

H2D data and snoops
~~~~~~~~~~~~~~~~~~~

H2D data is buffered in an ``au_fifo`` of ``Cfg.H2dDataCredits`` entries. The
head goes to ``mshr_data_*`` when its MSHR expects data
(``mshr_expect_data_i``), and is dropped and logged otherwise. Snoops are
buffered in an ``au_fifo`` of ``Cfg.H2dReqCredits`` entries and offered on
``snoop_req_*``. A snoop with an undefined opcode is dropped and logged with
its line. A credit is returned for every message that leaves a buffer, by
delivery or drop.

After reset, every H2D channel returns its initial credits (``H2dReqCredits``,
``H2dRspCredits``, ``H2dDataCredits``) once ``init_done_i`` is high, and none
before.

Unit test
---------

``dv/unit/evict/run.sh`` builds the two units together and runs them against a scripted host on the channels, a
pipeline driver for allocations, victim and merge drivers, a model of the MSHR
file's expectations, a snoop engine driver, a memory master that takes and
answers device-memory writes, and a flip engine stand-in that sends recalls. It runs the large and the small build and
two grid points: 4 entries with two request lanes and one response lane, and
12 entries with one request lane and two response lanes. You can name the
builds to run as arguments (``large``, ``small``, ``evicts4``,
``evicts12``). ``SEED`` selects the seed and ``RTL_ROOT`` the RTL tree. The
script exits with 2 when a build fails and 1 when a test fails.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - Initial credits
     - No credit before ``init_done_i``, then exactly the initial credits. A
       request waits until the first D2H credit is granted.
   * - Eviction kinds
     - CleanEvictNoData numbering, release on send and GO-I checks, and a
       busy tag skipped after 1,024 sends;
       CleanEvict when selected and not selected; DirtyEvict with the pull
       before the data, a poisoned victim, GO-WritePullDrop and GO-Err;
       ItoMWr with its completion; the write-out merge with and without
       poison, and cancelled
   * - Bad GO kinds
     - Dropped, logged, and the entry still finishes on a valid GO
   * - MSHR path
     - Request CQID, H2D data under backpressure, GO and GO-Err
   * - Two lanes
     - Eviction and MSHR request in one cycle (eviction on lane 0), GOs on
       both lanes, two pulls finished in one cycle
   * - Unexpected messages
     - GO to a free owner, out of range, a wrong kind and a
       duplicate in one cycle; data for no MSHR; a malformed snoop. Each is
       dropped, logged and credited
   * - Starved channels
     - D2H requests starved while pull data, GOs, H2D data and snoops flow;
       D2H data starved while requests and releases flow; snoop responses
       starved while eviction data flows; snoop data ahead of eviction data
   * - Reserve
     - Host-memory allocations, claimed or not, stop at
       ``NumEvicts - EvictDmReserve`` entries, while device-memory ones go on
   * - Random
     - 400 evictions of every kind with random GO kinds, order and delay,
       random victim and merge delay, cancelled write-outs, MSHR requests beside them, and D2H
       request and data credits withheld at random. Claims are raised and
       dropped at random, and evictions without write data serve them as
       claimed allocations of a rank drawn below the count of claims.
       ``claims_device_i`` rises at random with every claim cleared, as at
       a park, and falls at random while no claim is held. The device
       answer must be seen held off by a command's claims, and claims must
       be seen beside ``claims_device_i``
   * - Reset
     - Core reset in mid-traffic, an allocation in the first cycle after it,
       credits and CleanEvictNoData numbering restarted
   * - Device victims
     - No D2H request, no write before the victim data, the memory write's
       line, mask, tag and poison (with ``ErrVictimPoisoned``), the entry
       held until the write response, also after a write error, and a write
       held off by the memory port
   * - Device-memory-direct writes
     - The write with its byte mask, ``write_done`` only after the write
       response and with its error, and two writes answered out of order
   * - Device reserve
     - ``EvictDevice`` allocations take the reserved entries, and none is
       allowed, claimed or not, when every entry is busy
   * - Granule check
     - ``in_granule_o`` for the blocked granule, another granule, no block,
       an entry whose write is outstanding and a released entry
   * - Recalls
     - A recall waits for a credit and goes out unchanged, recall GOs and
       GO-Errs reach the flip engine on their lane without a log, a duplicate
       on lane 1 is dropped and logged, every response is credited, and MSHR
       requests and recalls alternate (on both lanes of the large build)
   * - Claims
     - With two claims and two entries above the reserve, ``host`` is low,
       bits 0 and 1 of ``claimed_host`` are set and bits 2 and 3 clear.
       Claimed allocations of rank 1 and then rank 0 take the two entries,
       and the bits fall from the top. ``device`` stays low until the last
       of the two claims is served. As many claims of a flip's walk as
       reserved entries hold off device writes without a claim, and claimed
       device writes take the reserve from the highest rank down while
       ``claimed_device`` falls bit by bit. The answer with the reserve free
       and with every entry free, each beside one claim of a flip's walk
   * - Device claims
     - With one claim of a command and two entries above the reserve, a
       device write without a claim may go in, and then, with one entry
       above the reserve, ``device`` and ``device_data`` are low while
       ``claimed_host[0]`` is high. With the claim of a flip instead,
       ``device`` is high with the same entries free, and device writes
       without a claim take every entry but the one the claim keeps

The bench also checks on every cycle that no D2H message is sent without a
credit, that lane 1 is used only beside lane 0, and that the lookup matches a
shadow copy of the lines held. It checks every bit of the allocation answer
on every cycle against its own count of free entries, the claims and
``claims_device_i`` it drives and the merge it sent a cycle earlier, and
that it sends each allocation only on the answer for its kind, claim and
rank. At the end, every answer bit must have been seen both high and low,
except a ``claimed_host`` bit of a rank that the size cannot reach (ranks 2
and 3 with 4 entries), which must never have been high.
