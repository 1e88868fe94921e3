Protocol model
==============

The device-host protocol of the block is checked with three message-level
Murphi models, run by the rumur model checker. The host-memory model
(``dv/murphi/au_protocol.m``) covers lines whose home is the host. The
device-memory model (``dv/murphi/au_protocol_dm.m``) covers lines of the
device-memory window, the bias table and both kinds of flip. These two hold
the device, a host home agent with its own directory and memory, and a
second caching agent (the peer, standing for a CPU cache). The
back-invalidate model (``dv/murphi/au_protocol_bi.m``) covers device-memory
lines with back-invalidate enabled, and it is described in its own section
below. In every model a message that a state does not expect stops the run
with an error. It is never dropped.

Running the models
------------------

You run the protocol models, together with the tag pipeline model, with
``make model``, which calls ``dv/murphi/run_models.sh``. The script turns
every ``.m`` file in ``dv/murphi`` into C with rumur, compiles it with
``cc -O2 -mcx16``, and runs it for at most 300 seconds. Build products and
logs go to ``build/murphi``. The script fails when a model reports an error,
an invariant or liveness violation, a deadlock, or runs out of time.
``make model`` is not part of CI. After the models with their own constants,
the script runs the back-invalidate model twice more, with software writes
of the enable bit and with one back-invalidate tracker, and the
device-memory model six times with its host operations in the tag
pipeline, three of them with a flip to host bias (the list ``extra_runs`` in
the script). It then runs the
configurations of the list ``fault_runs``, each of which takes out a fix or
a rule. Such a run passes only when the model stops with the error that the
list gives for it.

You run one model alone, with some of its constants changed, as
``bash dv/murphi/run_models.sh au_protocol_bi FIX_CMP_BEFORE_ACK=false``. The
script copies the model into ``build/murphi`` with those constants replaced,
names the run after them, and prints the rules of a counterexample. The
variable ``MODEL_THREADS`` sets the number of rumur threads (every core when
it is unset), and ``MODEL_LIMIT`` the time limit in seconds.

.. list-table:: Results
   :header-rows: 1

   * - Model
     - Lines
     - States
     - Rules fired
     - Run time
   * - Host memory
     - 2
     - 1,515,488
     - 7,631,536
     - 56 s
   * - Device memory
     - 2, and 2 of a second granule
     - 6,029,142
     - 29,039,646
     - 199 s

The figures are those of ``make model`` with ``MODEL_THREADS=2`` on an
8-core machine that was shared with other jobs. Both models end with "No
error found", including the liveness check. The device-memory figures are of
the model with one read tracker, one M2S request credit, the second
granule's two lines, the narrow preempt and the queue of host-bias writes
(below).

Host-memory model
-----------------

Device
~~~~~~

The device has a tag state (I, S, E or M) and a value per line, one MSHR per
line, one eviction entry per line, and a count of CleanEvictNoData requests
whose GO-I is still outstanding. Only one MSHR and one eviction entry can be
in use at a time, and the cache has one way, so a miss to one line needs the
other line to be evicted first.

An accelerator operation either hits, merges into the line's MSHR, opens a
new MSHR or eviction entry, or waits (the replay queue). The flows are:

.. list-table::
   :header-rows: 1

   * - Operation
     - Line state
     - Request
   * - Allocating read
     - I
     - RdShared (GO-S or GO-E with data)
   * - Streaming read
     - I
     - RdCurr (GO-I with data), nothing is allocated
   * - Allocating write
     - I
     - RdOwnNoData for a full line, RdOwn for a partial one
   * - Any write
     - S
     - Upgrade in place, RdOwnNoData or RdOwn
   * - Streaming full write
     - I
     - ItoMWr from an eviction entry
   * - Streaming partial write
     - I
     - RdOwn, merge, then DirtyEvict at once
   * - Victim in S or E
     - S, E
     - CleanEvictNoData, entry freed on send
   * - Victim in E
     - E
     - CleanEvict
   * - Victim in M
     - M
     - DirtyEvict

An MSHR holds the primary operation and one merged read or write. After its
GO and data it performs its operations one per step, in order. A write under
GO-S turns the MSHR into an in-place upgrade, and the tag and final state are
written when the last operation is done.

Host
~~~~

The home serves the requests of one line in the order the device sent them
and works on one transaction per line at a time. The peer reads (RdShared),
reads for ownership and then writes, reads without caching, and evicts. The
home snoops the device for a peer request with SnpData, SnpInv or SnpCur
whenever its directory says that the device may hold the line. When the
directory says the device holds nothing, the home may still snoop, as an
imprecise snoop filter would, so a snoop can meet an MSHR that still waits
for its GO. The home answers any miss or upgrade with GO-Err at random, and
it may answer CleanEvict, or a DirtyEvict from a device that no longer owns
the line, with GO-WritePullDrop. The peer's own actions are atomic at the
home, since the peer is not under test.

Channels
~~~~~~~~

D2H requests form one ordered queue per line (host guarantee 4). GO, H2D
data, snoops, snoop replies and write-pull data are unordered, except that a
snoop cannot overtake a GO that the home sent before it (host guarantee 1).
Every tracker has at most one GO in flight, so a slot per tracker is the
whole channel.

Device-memory model
-------------------

Both lines belong to one bias granule. The device keeps a tag state (I, E or
M) per line for device-bias lines, a device memory image, the bias bit, the
flip state, and the same MSHR and eviction entry as above for its host-bias
accesses (RdCurr, ItoMWr, and RdOwn followed by DirtyEvict). The host
reaches the lines through M2S MemRd (with snoop type SnpData, SnpInv or
SnpCur) and MemWr, and the device answers each with exactly one S2M NDR or
DRS. The host never snoops these lines on H2D.

The host's peer makes caching reads, reads for ownership, non-caching reads
and writes, and write-backs. The home answers a device RdCurr from a dirty
peer copy or with a MemRd, and a device RdOwn the same way, after which it
issues no M2S access to the line until the device's DirtyEvict has finished
(host guarantee 8). The ItoMWr and DirtyEvict data go back to device memory
as MemWr, and the home sends no GO before the S2M answers of its earlier
M2S requests to the line (host guarantee 7).

A flip to device bias blocks the granule, waits for the device's own
host-bias operations, sends RdOwnNoData for each line and sets device bias
after the last GO. The granule then stays blocked until no write that the
home decided as host bias waits for the memory ports (the fence), and only
then can the accelerator fill a line of it. A caching MemRd that arrives during the flip cancels it
and is served at once: the read's bias lookup is the cancel, in one step
with the read. A caching MemRd to a device-bias granule starts a
flip to host bias, which writes back dirty lines, drops every copy and then
serves the read. A SnpCur MemRd or a MemWr to a device-bias line is served
from the device cache.

The flip engine runs one flip at a time. A second granule, in device bias,
stands for the rest of the window. Its two lines have no data or tags, only
a caching host read each. The home has one read tracker and one M2S request
credit, shared by every MemRd of both granules. A read takes the credit when
it crosses the port and gives it back when it moves into the tracker, which
it holds until it is answered. A caching read of the first granule that
crosses the port while its flip to device bias runs cancels the flip there,
as the RTL's port cancel does. A read of the second granule in device bias
asks for a flip to host bias through the home's flip request register (one
request, as in the RTL) and waits in its tracker for the flip's end. The
engine flips the second granule in one step when it is idle, and software's
flip back to device bias is part of the step that serves the granule's last
read.

The home decides a MemWr to a host-bias line in one step with its bias
lookup and queues it for the host-path master. The master takes it into the
write table in a later step, which performs the write in memory and answers
it with NDR, so the memory may hold the write for as long as it likes. The
host can send such a write at any time, also after it has answered the
recall of the line, because it then holds no copy. A MemWr to a device-bias
line is performed in its decision step, because it goes through the tag
pipeline and reaches the write table before the line can be filled again.

A flip request of the home preempts a flip to device bias of the first
granule: it cancels the flip as a caching read of that granule would
(``FIX_PREEMPT``). With ``PREEMPT_NARROW`` it does so only while the intake
is blocked, that is, while a read waits in the M2S request buffer and every
tracker is taken. The RTL waits 256 cycles of such a block before it
cancels, and the model may cancel at any point of the block, which covers
that wait. With one tracker, a read of the second granule that waits for
the engine holds the tracker, and the flip runs on until a read waits in
the buffer behind it. With ``TRACKERS`` set to 2, a read of the first
granule finds a free tracker beside a waiting read and is served while the
flip runs on. A cancelled flip ends without waiting for the GOs of its
recalls (``FIX_DRAIN``). Those recalls drain after it, a GO still frees its
recall, and the granule stays blocked for the accelerator until the last GO
has arrived. A later flip of the granule to device bias sends no recall
before the drain has ended, and then recalls every line again.

Host operations in the tag pipeline
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the configuration above a host access to a device-bias line is one step.
With ``HOME_PIPELINE`` set, the model splits it into the steps of the home
tracker, S3 of the tag pipeline and the host-path master, so that a host read
and a host write of one line can be outstanding together and be served in
either order. The granule is in device bias from reset. For each line the
host keeps at most one MemRd with SnpCur and one MemWr or MemWrPtl
outstanding (host guarantee 7 allows one write), and it sends either at any
time. The accelerator reads, fills, writes, writes to memory directly and
evicts as in device bias above.

A request takes a home tracker as it arrives, and its host operation is then
decided at S3:

.. list-table::
   :header-rows: 1

   * - Request
     - At S3
     - Afterwards
   * - MemRd, line in M
     - The dirty copy supplies the data.
     - DRS
   * - MemRd, line in E or I
     - The read is queued for the host-path master.
     - The master reads memory, then DRS.
   * - MemWr or MemWrPtl
     - The write takes the dirty copy, if there is one, merges the host's
       bytes into it and invalidates the way. The merged line is queued for
       the host-path master.
     - The master writes memory and answers with B, then Cmp.

From its S3 decision a write holds its line until memory's B, and a read
holds its line until it has its data, from the dirty copy at S3 or from the
master. With ``HOLD_UNTIL_CMP`` a write keeps its hold until its Cmp is
sent, and with ``READ_HOLD_UNTIL_DRS`` a read keeps it until its DRS is
sent. Accelerator operations on a held line retry, as they do in the RTL. A
host operation retries at S3 while a write holds its line
(``FIX_HELD_LINE_RETRY``). The master takes queued reads and writes in any
order. A write that it has taken is seen by every read that it takes later,
as the write table makes it, but a read that the master takes ahead of a
queued write of the same line reads the old line. You withhold every S2M DRS
or NDR credit with ``DRS_STARVED`` or ``NDR_STARVED``.

The line value has two bits. Bit 0 stands for byte 0 and bit 1 for the
other bytes. An accelerator write and a full host write complement both
bits, and a MemWrPtl, whose mask leaves byte 0 clear, complements bit 1.
A host write takes effect at its S3 decision, or when the master takes it
once the granule has host bias. A host read may return every
value that the line takes from the read's arrival until it takes its data.
When it arrives while a write of its line is held, it may also return the
value from before that write, because the two may be served in either
order. The specification allows that value until the write's Cmp, but once
the master has taken the write the home can return only the merged line or
a later one, so the check is stricter there. Any other value stops the run
("host read returned a stale value").
Memory's line from before a completed accelerator write differs in byte 0
from the accelerator's line and from every merge of a MemWrPtl into it, so
the stale read shows. The other checks of this configuration are:

* the held merged line is the latest value, and the way is invalid;
* memory holds the latest value of a line that no write holds and the cache
  does not hold dirty, so no write is lost;
* every host read and write completes (liveness), every write even with DRS
  starved, and every read even with NDR starved.

The home follows these rules in this configuration. They keep the outcomes
that the interface specification gives under M2S requests and S2M responses,
and the promises of its section Credits:

#. A host operation retries at S3 while another home tracker holds the
   merged write data of its line. Without the retry, a read that passes S3
   after the write has invalidated the way misses and can reach memory
   before the merged write.
#. A host write does not wait for a host read of its line
   (``WRITE_WAITS_FOR_READ``). Only a write takes the dirty copy away, so
   the read needs no such wait. Had the read kept its hold until its DRS
   was sent, a write that waited for it would wait for DRS credits, and
   host writes would stop while DRS is starved.
#. The hold of a write ends at memory's B, when the write table orders
   every later read of the line, and not when the Cmp is sent. Otherwise a
   read of the line would wait for NDR credits, and host reads would stop
   while NDR is starved (``HOLD_UNTIL_CMP``).
#. The hold of a read ends once its data is in hand, and not when its DRS
   is sent. Otherwise a flip to host bias of the granule would wait for DRS
   credits (``READ_HOLD_UNTIL_DRS``, below).

With ``HOME_FLIP`` also set, one flip of the granule to host bias can be
requested at any point of the run. The request stands for a write of
``FLIP_REQ`` by software, or for a caching MemRd or a MemInv with SnpInv of
the granule. The flip takes the steps that the interface specification gives
in its section Bias flips:

#. The request blocks the granule. Accelerator operations wait, and host
   reads and writes that have not yet been decided wait in their trackers.
#. The flip waits until no host read or write holds a line of the granule.
   Victims can still be chosen.
#. The walk writes every dirty line to memory and invalidates every line.
#. Host bias is written and the granule is unblocked.

After the flip, a waiting or new host access is decided by its bias lookup
and goes to the host-path master without a line hold, as in the RTL. A
MemWrPtl merges its bytes at memory when the master takes it. The
accelerator makes no further access, so nothing is cached again. The walk
must not start while a host access holds a line (``FLIP_WAITS_FOR_HOLDS``),
because a host-bias read meets no held line and could reach memory ahead of
the merged write that the hold protects.

The liveness property "a flip to host bias completes" asks that from every
state a state can be reached in which the flip has ended and host bias is
written. It holds before the request, which can still be made, and it fails
as soon as a requested flip can no longer end. The flip uses neither S2M
channel, so it is checked with both flowing and with each starved. Reads
decided after the flip go through the stale-read check. A dirty line that
the walk failed to write back would stop the run with the invariant on
memory's value or with "host write merged into a stale line".

Each command below is ``bash dv/murphi/run_models.sh`` followed by the
arguments given, and every one is part of ``make model``. The passing runs
were made with ``MODEL_THREADS=2`` (``rumur --threads 2``) and the fault
runs with ``MODEL_THREADS=1``, which makes their traces repeatable. A run of
``make model`` with ``MODEL_THREADS=2`` gave the same state counts for the
passing runs, within a few seconds of these times.

.. list-table::
   :header-rows: 1

   * - Run
     - Arguments
     - States
     - Rules fired
     - Time
     - Result
   * - Every rule
     - ``au_protocol_dm HOME_PIPELINE=true``
     - 370,230
     - 2,910,180
     - 21 s
     - No error found
   * - DRS starved
     - ``au_protocol_dm HOME_PIPELINE=true DRS_STARVED=true``
     - 370,230
     - 2,841,300
     - 19 s
     - No error found
   * - NDR starved
     - ``au_protocol_dm HOME_PIPELINE=true NDR_STARVED=true``
     - 41,041
     - 299,628
     - 3 s
     - No error found
   * - Flip
     - ``au_protocol_dm HOME_PIPELINE=true HOME_FLIP=true``
     - 945,708
     - 5,450,998
     - 51 s
     - No error found
   * - Flip, DRS starved
     - ``au_protocol_dm HOME_PIPELINE=true HOME_FLIP=true DRS_STARVED=true``
     - 945,708
     - 5,271,166
     - 46 s
     - No error found
   * - Flip, NDR starved
     - ``au_protocol_dm HOME_PIPELINE=true HOME_FLIP=true NDR_STARVED=true``
     - 106,070
     - 554,116
     - 5 s
     - No error found
   * - No retry for a held line
     - ``au_protocol_dm HOME_PIPELINE=true FIX_HELD_LINE_RETRY=false``
     - 2,999
     - 12,759
     - 0 s
     - Host read returned a stale value
   * - Write waits for a read held until its DRS, DRS starved
     - ``au_protocol_dm HOME_PIPELINE=true DRS_STARVED=true WRITE_WAITS_FOR_READ=true READ_HOLD_UNTIL_DRS=true``
     - 15,078
     - 74,388
     - 1 s
     - Deadlock
   * - Hold until the Cmp, NDR starved
     - ``au_protocol_dm HOME_PIPELINE=true NDR_STARVED=true HOLD_UNTIL_CMP=true``
     - 12,923
     - 79,883
     - 1 s
     - Deadlock
   * - Flip walks past held lines
     - ``au_protocol_dm HOME_PIPELINE=true HOME_FLIP=true FLIP_WAITS_FOR_HOLDS=false``
     - 38,445
     - 163,328
     - 1 s
     - Host read returned a stale value
   * - Flip, read hold until the DRS, DRS starved
     - ``au_protocol_dm HOME_PIPELINE=true HOME_FLIP=true DRS_STARVED=true READ_HOLD_UNTIL_DRS=true``
     - 18,335
     - 74,224
     - 0 s
     - Deadlock
   * - Flip, hold until the Cmp, NDR starved
     - ``au_protocol_dm HOME_PIPELINE=true HOME_FLIP=true NDR_STARVED=true HOLD_UNTIL_CMP=true``
     - 19,073
     - 85,611
     - 1 s
     - Deadlock

The counterexample without the retry is the top-level failure of a host read
of a dirty device-bias line. The accelerator writes line A, which is then in
M. The host sends a MemRd with SnpCur of A and a MemWrPtl of A. The write
passes S3 first, takes the dirty copy, invalidates the way and waits for the
host-path master. The read passes S3, misses and is queued, and the master
takes it ahead of the write, so the DRS carries memory's line from before
the accelerator's write. With the retry the read passes S3 only after the
master has taken the write, and it returns the merged line. In both deadlock
runs the host keeps a read and a write of each line outstanding. With the
write waiting for a read, each read has taken the dirty copy's data and
waits for a DRS credit, and each write waits at S3 for the read. With the
hold until the Cmp, each write has its B and waits for an NDR credit, and
each read waits at S3 for the write.

The three fault runs of the flip end with a stale read after a flip that
did not wait, or with a requested flip that cannot start its walk. The two
deadlock runs also violate "a flip to host bias completes" when the
verifier is generated with ``rumur --deadlock-detection off``, but with the
check on the search reports the deadlock first.

* Without the wait for held lines, the accelerator writes line A, and the
  host then sends a MemRd with SnpCur and a MemWrPtl of A. The write passes
  S3, takes the dirty copy and waits for the master. The flip is requested
  and finds nothing to walk, so it writes host bias at once. The read is
  decided as host bias, and the master takes it ahead of the write, so it
  returns memory's line from before the accelerator's write.
* With the read's hold kept until its DRS and DRS starved, the accelerator
  writes line B, the host sends a read and a write of both lines, and the
  read of B takes the dirty copy's data at S3. The flip is then requested
  and waits for B, whose read never gets a DRS credit. The other read and
  both writes wait for the blocked granule.
* With the write's hold kept until its Cmp and NDR starved, the write of B
  passes S3, the flip is requested, and the master takes the write. The
  write never gets an NDR credit, so the flip waits for B, and the other
  requests wait for the blocked granule.

The switch ``HOME_FLIP`` is kept apart from ``HOME_PIPELINE`` because a flip
that may be requested in every state turns each deadlock of the runs
without it into a stuck flip. The runs without the flip still show that
reads wait for writes, and writes for reads, on their own.

This configuration leaves out the following:

* Flips to device bias, a second flip, the second granule, D2H traffic and
  the peer's caching reads and write-backs. The accelerator makes no access
  after a flip to host bias, because its host-bias accesses use D2H.
* The caching MemRd or MemInv that requests the flip. The request is a step
  of its own, and the requester's wait for the flip and its answer are not
  modelled.
* The write table. The walk writes each dirty line to memory in one step,
  so a write-back that waits for a slot held by a host write whose B the
  host-path master has not taken is not checked. With ``HOLD_UNTIL_CMP``
  such a write also holds its line, so the flip already waits for it.
* Tracker classes, their reserves and the M2S credits. Each request takes
  its tracker as it arrives, so the model shows that no write waits for a
  read and no read for an NDR credit, but not that a class gets a tracker.
* The S2M queues. A read leaves its tracker when its DRS is sent and a write
  when its Cmp is sent. The data that a read keeps after its hold has ended
  is checked when the read takes it, not when the DRS is sent.
* More than one read of a line outstanding, MemInv, MemRd with no snoop
  (which the home treats as SnpCur), MemWrPtl masks that cover byte 0, and
  poison.
* The cache-path master. Victims and direct accelerator writes reach memory
  in one step, and the order of the two masters is the memory ports' concern.

Invariants
----------

.. list-table::
   :header-rows: 1

   * - Property
     - How it is checked
   * - One writer or many readers
     - Invariant over the tag, the MSHR holding its GO, a victim the host
       still counts, and the peer
   * - Data value
     - Every write stores the complement of the line's latest value (a
       MemWrPtl complements only the bytes it covers), so a lost, doubled
       or misplaced write always shows. Every read, fill, forwarded snoop,
       write-back and S2M DRS is compared with the latest value, and a host
       read in the tag pipeline with every value it may return. In the
       device-memory model a host write becomes the latest value when it is
       performed in memory (at S3 in the tag pipeline for a device-bias
       line, and when the host-path master takes it for a host-bias line),
       memory must hold the
       latest value of a line that no agent holds dirty and no message
       carries, and a host-bias write must find no device copy when the
       master takes it
   * - One GO per request, one reply per snoop, one S2M per M2S
     - A GO, data, reply or S2M that no tracker waits for is an error, and
       every tracker holds at most one
   * - Progress
     - Liveness: from every state, a state with no request, snoop, M2S,
       eviction or flip outstanding can be reached, and in the tag pipeline
       runs a state in which every host read and write has completed (except
       those whose S2M channel is starved) and the flip to host bias has
       ended. Rumur's deadlock check is also on
   * - Bias
     - The device caches no host-bias line, and no host copy survives a
       completed flip to device bias

Decisions
---------

These rules were decided while the models were written. The RTL and the
specification follow them.

#. A snoop that finds an MSHR waiting for its GO is answered from the array
   state before the request (S for an upgrade, otherwise I). An invalidating
   snoop answered from S writes I to the array.
#. A snoop that finds an MSHR holding its GO waits until the MSHR has filled,
   performed every operation its granted state allows and written its tag.
   While the snoop waits, the MSHR accepts no merges.
#. An MSHR that holds GO-S and has a merged write writes S with its data to
   the array, then sends RdOwn (partial write) or RdOwnNoData (full write) as
   a new request and waits for its GO like an upgrade.
#. GO-Err writes no state. A failed miss leaves the line invalid, and a failed
   upgrade leaves the array as it is, which is I when a snoop invalidated the
   line meanwhile. Only operations not yet answered fail.
#. A GO must match its request: GO-S or GO-E for RdShared, GO-E or GO-M for
   RdOwn and RdOwnNoData, GO-I for RdCurr and CleanEvictNoData, GO-WritePull
   for ItoMWr, and GO-WritePull or GO-WritePullDrop for CleanEvict and
   DirtyEvict. Anything else is a protocol error.
#. A DirtyEvict or CleanEvict entry that a snoop hits before its GO answers
   RspIFwdM with data (dirty) or RspIHitSE (clean), and then RspIHitI to any
   later snoop. A later GO-WritePull is answered with data marked bogus.
#. An ItoMWr entry answers every snoop with RspIHitI and keeps its data for
   the WritePull.
#. Snoop answers from a stable state: SnpInv gives RspIFwdM (M) or RspIHitSE
   (E, S) and invalidates. SnpData gives RspSFwdM (M) or RspSHitSE (E, S) and
   leaves S. SnpCur gives RspVFwdV (M) or RspVHitV (E, S) and changes nothing.
   An invalid line answers RspIHitI.
#. The number of CleanEvictNoData requests whose GO-I is outstanding is
   counted per line and bounded (one in the model). A clean victim whose
   line is at the bound waits, so GO-I messages cannot pile up.
#. The streaming partial write needs a free eviction entry to finish. Its
   MSHR waits for one and then turns into a DirtyEvict.
#. The flip to device bias sends its recalls only after the device's own
   host-bias operations on the granule have finished, and it may recall the
   lines in any order.
#. A cancelled flip still waits for the GO of every recall it has sent and
   then leaves the granule in host bias. Software sees the cancel.
#. A SnpCur MemRd never cancels a flip to device bias, and a caching MemRd to
   a device-bias granule waits for the flip to host bias that it starts.
#. A caching MemRd cancels a flip to device bias with its bias lookup, not
   with a request that waits for the flip engine or for the home's flip
   request register, so nothing that another granule's flip holds can delay
   the cancel (``FIX_LOOKUP_CANCEL``).
#. A MemWr to a device-bias line invalidates the device copy and writes the
   merged line to memory. A host write-back to a device-bias line is a
   protocol error.
#. A flip request of the home, which stands for a host read holding a
   tracker, cancels a running flip to device bias of another granule
   (``FIX_PREEMPT``). Otherwise reads of device-bias granules can hold every
   read tracker and every M2S request credit while they wait for the engine,
   and the host's reads of the flipping granule, behind which it keeps the
   flip's GOs, neither cross the port nor reach a lookup. The request
   cancels only while a read waits for a tracker (``PREEMPT_NARROW``),
   because until then every host read reaches the port cancel or a lookup.
   A flip that meets the home's waiting request with the intake moving runs
   on, and the waiting reads follow its end.
#. A cancelled flip to device bias frees the engine at once and leaves its
   outstanding recalls to drain, with the granule blocked for the
   accelerator until the last GO (``FIX_DRAIN``). Otherwise the engine waits
   for GOs that the host keeps behind reads that have no tracker.
#. A completed flip to device bias writes the bias and then keeps the
   granule blocked for the accelerator until every write of the granule
   that the home decided as host bias has been taken by the memory ports
   (``FIX_HOST_WRITE_FENCE``). Host guarantee 7 does not order such a write,
   because the host sends it after the recall's GO. Writes that arrive
   during the fence find device bias and go through the pipeline, so the
   fence waits only for the memory to take what is already queued.

Counterexamples
---------------

Each fix the design review introduced was disabled once (the ``FIX_``
constants at the top of each model) to confirm that the model needs it.
Every scenario below is also a directed test.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Expected outcome
   * - Design review, finding 2 (without host guarantee 7)
     - The peer holds line B modified. Software starts a flip to device
       bias. The host answers the recall of B with GO-E while its MemWr of B
       is still on M2S. The flip completes and the accelerator reads B.
     - The fill reads stale device memory. With the queue of host-bias
       writes in the model, the search now first finds the write-back
       arriving after the flip, when the line has device bias (assertion
       "host write-back to a device-bias line", 296,892 states). With the
       fix, the GO follows the NDR, and the read returns the peer's data.
   * - Host write behind a fill after a flip to device bias
       (``FIX_HOST_WRITE_FENCE`` false)
     - Software flips the granule to device bias. Both recalls are sent and
       answered GO-E, the peer holding no copy. The CPU then writes line A
       with a non-caching MemWr, which the home decides as host bias and
       queues while the memory holds the host-path master's AW. The flip
       writes device bias and unblocks the granule, and the accelerator
       reads A, which misses and fills the old line in E.
     - The master then takes the host's write, and memory holds the CPU's
       data while the device keeps the old line clean (assertion "host-bias
       write reached memory under a device copy", 321,052 states in 3 s;
       with that assertion removed, invariant "copies hold the latest
       value", 93,679 states). A later partial write and eviction of A
       would write over the CPU's bytes. With the fix, the accelerator's
       read waits until the master has taken the write, and the fill then
       waits for its B in the write table.
   * - Design review, finding 3 (snoop does not wait)
     - A write misses with RdOwn. GO-M arrives, the data has not. The peer
       reads and the home sends SnpData.
     - The snoop is answered RspIHitI and the peer gets S while the device
       goes to M. With the fix, the snoop waits for the fill and the write
       and is answered RspSFwdM.
   * - Design review, finding 4 (upgrade sent while holding the line)
     - A read misses with RdShared and a write merges. GO-S and data arrive,
       the read is answered, and the MSHR sends RdOwn. The peer makes a
       non-caching read and the home sends SnpCur.
     - The snoop waits for the MSHR, the home waits for the snoop reply and
       never serves the RdOwn (liveness violated). With the fix, S is
       written first and the snoop is answered RspVHitV.
   * - Design review, finding 4, GO-Err variant
     - As above, without the fix, but the host answers the upgrade with
       GO-Err. The accelerator then writes the line with a streaming full
       write.
     - The array holds nothing while the directory still counts the device
       as a sharer, so an ItoMWr arrives from a sharer. With the fix, the
       line stays S and the write upgrades it.
   * - Design review, finding 7 (ItoMWr forwards its data)
     - A streaming full write opens an ItoMWr entry. Before its GO, the peer
       reads and the home sends SnpData.
     - The entry forwards its data with RspIFwdM, so the peer sees a write
       that the host has not ordered. With the fix, the entry answers
       RspIHitI and the peer reads the old value.
   * - SnpCur against a dirty line
     - The device holds line A in M. The peer makes a non-caching read, the
       device answers RspVFwdV and then writes A again.
     - The forwarded data is the value at the time of the reply. The device
       keeps M, and its later write-back carries the newer value.
   * - Upgrade fails after an invalidating snoop
     - Line A is S. A partial write sends RdOwn. The peer takes A for
       ownership (SnpInv, answered RspIHitSE from S) and writes it. The host
       answers the RdOwn with GO-Err.
     - The write gets SLVERR and A ends invalid, not S.
   * - Flip hang of ``dm_random_mixed`` seed 7 (``FIX_LOOKUP_CANCEL`` false:
       the cancel is a request through the flip register, taken by the engine
       only while the flip to device bias runs, or as the start of a flip to
       host bias when the engine is idle, as in the RTL before the fix;
       ``LATE_CANCEL_STARTS_FLIP`` false leaves out the idle case)
     - The accelerator makes partial writes to lines A and B of a host-bias
       granule, which send RdOwn. Software starts a flip of the granule to
       device bias, which waits for those two MSHRs. The CPU makes a caching
       read of a device-bias line of another granule, and the home's request
       for that granule's flip to host bias takes the flip register, which
       the busy engine does not take. The CPU then reads A for ownership and
       makes a caching read of B (MemRd SnpInv and SnpData).
     - Deadlock: both reads wait to send their cancels through the occupied
       register, the host keeps the RdOwn requests of A and B behind its own
       unanswered reads, and the flip never leaves its drain. With recalls
       instead of MSHRs (the seed 7 run) the host keeps the recalls. With
       the fix, both reads cancel the flip with their lookups and are served
       at once, the MSHRs complete, the flip ends cancelled, and the other
       granule's flip runs.
   * - Cancel that reaches an idle engine (``FIX_LOOKUP_CANCEL`` false, the
       second granule's read disabled)
     - Software flips the granule to device bias. Both recalls are sent and
       answered. Before the flip ends, the CPU makes a caching read of A,
       whose lookup sees the flip running. The flip ends with device bias,
       and the read's cancel then reaches the idle engine.
     - The cancel starts a flip to host bias and the read is served from
       memory at once, so the CPU holds A in a device-bias granule
       (invariant "no host copy survives a flip to device bias"). With the
       fix, the lookup cancels the flip in a cycle in which it has not
       written its bias, so the granule stays in host bias.
   * - Reads of another granule hold the tracker and the credit
       (``FIX_PREEMPT`` false)
     - The accelerator makes host-bias reads of A and B, which send RdCurr.
       Software starts a flip to device bias, which waits for the two MSHRs.
       The CPU makes a caching read of a line of the second granule, which
       takes the tracker and puts its flip request in the register. The host
       serves the RdCurr requests with MemRd SnpCur reads of A and B.
     - Deadlock: the SnpCur reads find no tracker and cannot cancel the flip
       anyway, so the MSHRs never get their GOs, the flip never leaves its
       drain, and the engine never takes the second granule's request. With
       the fix, the request cancels the flip once a SnpCur read waits in the
       buffer, the second granule flips, its read frees the tracker, and the
       SnpCur reads are served. The search finds it with one RdCurr and its
       SnpCur read (23,050 states, 37,297 with the queue of host-bias
       writes), and with two trackers once both reads of the second granule
       hold them (74,240 states).
   * - Cancelled flip waiting for a held GO (``FIX_DRAIN`` false)
     - Software flips the granule to device bias, and the recall of A is
       sent. The CPU makes a caching read of a line of the second granule,
       which takes the tracker and asks for its flip. The CPU then makes
       caching reads of B, which takes the credit, cancels the flip at the
       port and waits for the tracker, and of A, which waits at the host for
       a credit.
     - Deadlock: the host keeps the recall of A behind its read of A, the
       cancelled flip waits for that GO, and the engine never takes the
       second granule's request. With the fix, the flip ends at once, the
       second granule flips, and the reads of B and A are served in turn,
       after which the host answers the recall and the drain ends. The
       search finds it at 32,395 states (42,972 with the queue of host-bias
       writes), and with two trackers at 97,169.
   * - CleanEvict answered with a drop
     - The device evicts line A from E with CleanEvict. The host answers
       GO-WritePullDrop and grants A to the peer before the GO arrives.
     - The entry is freed on the GO and sends nothing. Its stale data is
       never used, and no snoop reaches the device before the GO.

What is left out
----------------

The models leave out the following, each for the reason given:

* Poison and the bogus bit are carried only where they change a decision.
  Poisoned data never occurs, because poison only travels with the data and
  is checked by the testbench.
* The host-memory model merges at most one secondary operation into an MSHR.
  With two merges, the search reached about 4.4 million states and had not
  finished its liveness check after five minutes.
* In the host-memory model, the peer touches only the first line. The second
  line is used by the device alone and competes for the way, the MSHR and
  the eviction entry. With the peer on both lines, the search passed 3.3
  million states in its first 100 seconds and was stopped.
* Credits, lanes and the pipeline are not modelled. The tag pipeline model
  covers the pipeline, replay queue and bank queues.
* In the device-memory model, device-bias fills, write-backs and flushes are
  single steps, because they never leave the device. The memory ports'
  same-line ordering is the pipeline model's and the testbench's concern.
* GO-Err is not modelled for device-memory lines. The host-memory model
  covers GO-Err on a miss and on an upgrade.
* Maintenance operations are represented only by victims, which can be
  chosen at any time.
* In the device-memory model, only writes wait in a queue between the
  home's bias decision and memory. A MemRd decided as host bias reads
  memory in its decision step. A later accelerator write of the line can
  only reach memory through an eviction, and a host read that returns the
  newer data has not been answered yet, so it may be ordered after that
  write. The RTL holds the fence for such reads too.
* The queue holds one write per line (host guarantee 7 allows one
  unanswered M2S write to a line), and the master takes the writes of the
  two lines in any order. The write table's ordering of two writes to one
  line, and the order of memory accesses on the two masters, are left to
  the memory ports' bench and proof.
* In the device-memory model, only MemRd messages take the M2S request
  credit and the read tracker. MemWr messages, which use the other M2S
  channel and the other tracker class with its own reserve, are served as
  they arrive. The order of reads in the request buffer is free, which
  includes the buffer's first-in first-out order.
* Software sees a cancelled flip as soon as it ends. The RTL reports it
  after the last GO of its drain, which changes no protocol state.
* The model runs with one read tracker. With ``TRACKERS`` set to 2 the
  search ends with "No error found", liveness included, after 19,699,089
  states and 103,639,555 rules in 699 s (``rumur --threads 2``), far past
  the five minutes of ``make model``. Answering the second granule's reads
  in the step of its flip, alone and with the CPU sending one M2S read or
  one M2S request at a time, was tried to bring that search within five
  minutes, and each try was stopped past 6 million states.
* The second granule's reads are sent only while a flip to device bias of
  the first granule runs and has not been cancelled, and the granule's flip
  to host bias is one step. With the reads also sent while a cancelled
  flip's recalls drained, and that flip as two steps, the search reached
  6.3 million states, and its liveness check was stopped about two minutes
  later, far from done. One tracker and one credit are the smallest counts
  at which the two hangs above appear.

Back-invalidate model
---------------------

The back-invalidate model checks the plan in the section "Back-invalidate"
of the aurochs-dcoh architecture, with the fixes of design review findings
12 to 16, before its RTL is written. It holds two device-memory lines of one bias granule, the
device with its home, back-invalidate engine, flip engine and memory, and a
host with two caching agents that can each hold a copy of either line. The
enable bit is set from reset unless you set ``ENABLE_WRITES``.

Device and home
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Part
     - What the model holds
   * - Device cache
     - A tag state (I, E or M) and a value per line, used in device bias.
       Accelerator reads, fills, writes and victims are single steps.
   * - Memory
     - A value per line. The memory ports take a write in one step and
       later reads on either port see it, as the outstanding-write table
       makes them.
   * - Home
     - One read tracker, one write tracker, an M2S request buffer of two
       credits that MemRd and BIConflict share, an M2S request-with-data
       buffer of one credit, and two S2M NDR credits
   * - Back-invalidate engine
     - Two trackers, at most one per line, each with its client (flip,
       accelerator read or accelerator write)
   * - Flip engine
     - One flip at a time. A flip to device bias sends BISnpInv for each
       line, a caching MemRd that crosses the M2S port cancels it, and the
       granule stays blocked after the bias is written until every host-bias
       access of the home has been taken by memory. A cancelled or failed
       flip ends at once, and its BISnps drain with the granule blocked,
       while no flip sends a BISnp. A flip to host bias is one step.
   * - Accelerator
     - Device-bias reads, writes and victims. Host-bias reads (BISnpCur, then
       a memory read) and writes (BISnpInv, then a memory write). With the
       enable bit clear, D2H requests to host-bias lines.

A MemRd moves from the buffer into a tracker. There it waits while its line
is held, from the BIRsp of the line's tracker until its release. Otherwise
the tracker looks up the bias. A host-bias request goes to the home's memory
queue, where it stays until the memory ports take it, so a write can be held
on its way to memory. A caching MemRd gets its DRS and, when it crossed the
M2S port with the bit set, a Cmp-S or Cmp-E on NDR in the step in which
memory takes it. A SnpCur MemRd
of a device-bias line is served from the dirty device copy or from memory,
and a MemWr of a device-bias line invalidates the device copy and writes
memory in one step. A caching MemRd of a device-bias line waits for a flip
to host bias. MemWr requests take the write tracker and are held and looked
up in the same way. A BIConflict is handled as it crosses the M2S port. It
takes no tracker and keeps its buffer slot, that is its request credit,
until its ack has been sent.

A tracker of the back-invalidate engine is taken when its BISnp is sent. A
flip tracker is released at its BIRsp. An accelerator tracker performs its
memory access after the BIRsp and is released in that step, which needs
nothing from the host. A BIRspS or BIRspE to a BISnpInv frees the tracker
and fails the flip or the write.

Host
~~~~

Each agent keeps at most one MemRd outstanding, and the host at most one
MemWr per line. Together the agents keep at most two M2S requests
outstanding (``HOST_REQUESTS``). A write-back that the host makes for a BISnp
is not counted, so that its BIRsp waits for nothing else. An agent reads to
share (SnpData), reads to own (SnpInv, after the host has dropped the other
agent's shared copy), reads without caching (SnpCur), writes its E or M
copy, drops a clean copy and writes back a dirty one. The host also writes
lines that no agent holds. It makes a caching MemRd only while no agent
holds the line in E or M, no other caching MemRd or MemWr of the line is
outstanding, and no BISnp of the line is being answered.

When a BISnp arrives, the host acts as follows.

.. list-table::
   :header-rows: 1

   * - The host finds
     - Action
   * - Its own MemWr to the line outstanding
     - It waits for the Cmp and then answers.
   * - A caching MemRd of the line outstanding
     - It sends BIConflict and answers after the BIConflictAck.
   * - A dirty copy
     - It writes the line back with MemWr, waits for the Cmp, and then
       answers.
   * - None of these
     - It answers at once.

A BISnpInv drops every copy and is answered with BIRspI. A BISnpCur leaves
the copies, a dirty one clean (E) after its write-back, and is answered with
BIRspE, BIRspS or BIRspI after the state kept. From the arrival of a BISnp
to its BIRsp, the host makes no caching MemRd or MemWr of the line other
than the write-back, and its agents do not write the line. The host may also
answer a BISnpInv with BIRspS while an agent holds the line shared, and keep
the shared copies (``HOST_WRONG_KIND``), so that the model covers the
device's handling of a wrong answer.

Channels
~~~~~~~~

Every message has a slot of its own and may be delivered after any other,
except in these cases:

* A BIConflictAck is delivered after the Cmp messages it follows, because
  NDR is in order.
* A BIConflict crosses the M2S port after every MemRd that waits at the host
  for a credit, and the host makes no new MemRd while a BIConflict waits.
* An M2S request that the host sends after a BIRsp of its line crosses the
  port only after that BIRsp has been delivered (``BIRSP_AHEAD_OF_REQUESTS``,
  decision 8 below).

An M2S message crosses only into a free buffer slot, and it waits at the
host while there is none. The home sends an NDR message (Cmp, Cmp-S, Cmp-E
or BIConflictAck) only while fewer than ``NDR_CREDITS`` are in flight. The
host returns S2M credits as messages arrive, so DRS and BISnp credits are not
modelled.

With ``ENABLE_WRITES`` set, the bit is clear after reset and software writes
it at any time. The write takes effect once no flip to device bias runs or
drains and no back-invalidate tracker or D2H request is active, and a write
that sets the bit also waits until every caching MemRd that crossed with the
bit clear has its DRS at the host. With the bit clear, a caching MemRd is
answered without a Cmp, flips to device bias are not started, and host-bias
accelerator accesses are D2H requests, which the host answers at any time.
The accelerator port keeps one outstanding, and the next leaves with the
answer to the last unless new requests are held. The host goes on sending
caching reads while a write of the bit waits, which host guarantee 14 of the
interface specification rules out, so the model shows the enable rule safe
without that guarantee.

Checks
~~~~~~

Every write stores the complement of the line's latest value, so a lost or
doubled write shows. The model keeps every value relative to the latest one,
which halves the states of each line.

.. list-table::
   :header-rows: 1

   * - Property
     - How it is checked
   * - One writer or many readers
     - Invariant over both agents' copies and the device copy
   * - Data
     - Every copy holds the latest value (invariant). A device fill or hit,
       and a host write-back when memory takes it, carry the latest value.
       A host SnpCur read returns a value the line held while the read was
       outstanding. A device read after BISnpCur returns the value that the
       line had when the host sent its BIRsp. Memory holds the latest value
       of every line without a dirty copy when nothing is outstanding
       (invariant), and when the host sends a BIRsp (assertion).
   * - One BIRsp per BISnp, one BIConflictAck per BIConflict
     - A second BISnp to a line, a BIRsp with no BISnp outstanding, a
       BIConflict with no BISnp outstanding and an ack that the host did not
       ask for are errors. The liveness check makes sure that each one comes.
   * - Progress
     - Liveness: from every state a state can be reached in which no
       request, BISnp, BIConflict, flip or write of the enable bit is
       outstanding. Rumur's deadlock check is also on.
   * - Bias
     - The device caches no host-bias line, and no agent holds a line of a
       device-bias granule.

Results
~~~~~~~

Each command is ``bash dv/murphi/run_models.sh`` followed by the arguments
given. The first three runs are those of ``make model``. They were made with
``MODEL_THREADS=2`` and the fault runs with ``MODEL_THREADS=1``, which makes
their traces and counts repeatable, on an 8-core machine shared with a
layout job. A run that fails stops at its first error, so its counts are
those searched until then.

.. list-table::
   :header-rows: 1

   * - Run
     - Arguments
     - States
     - Rules fired
     - Time
     - Result
   * - Every fix, bit set from reset
     - ``au_protocol_bi``
     - 3,647,830
     - 19,301,417
     - 196 s
     - No error found
   * - Every fix, writes of the bit, one host request
     - ``au_protocol_bi ENABLE_WRITES=true HOST_REQUESTS=1``
     - 684,466
     - 3,564,201
     - 45 s
     - No error found
   * - Every fix, one back-invalidate tracker
     - ``au_protocol_bi BI_TRACKERS=1``
     - 726,427
     - 3,460,681
     - 45 s
     - No error found
   * - Finding 12
     - ``au_protocol_bi FIX_CMP_BEFORE_ACK=false``
     - 89,766
     - 263,808
     - 2 s
     - Stale host copy
   * - Finding 13, through a MemWr
     - ``au_protocol_bi FIX_SERVE_UNTIL_BIRSP=false``
     - 11,618
     - 27,883
     - 0 s
     - Deadlock
   * - Finding 13, through a BIConflict
     - ``au_protocol_bi FIX_SERVE_UNTIL_BIRSP=false HOST_OWN_WRITES=false``
     - 8,247
     - 18,751
     - 0 s
     - Deadlock
   * - Finding 14
     - ``au_protocol_bi FIX_BLOCK_UNTIL_TAKEN=false``
     - 200,054
     - 647,570
     - 5 s
     - Stale device copy
   * - Finding 15
     - ``au_protocol_bi ENABLE_WRITES=true HOST_REQUESTS=1 FIX_HOLD_FOR_ENABLE=false``
     - 684,466
     - 3,714,003
     - 66 s
     - Liveness violated
   * - Finding 16
     - ``au_protocol_bi FIX_FREE_WRONG_KIND=false HOST_REQUESTS=1``
     - 391,194
     - 1,889,154
     - 39 s
     - Liveness violated
   * - Decision 2
     - ``au_protocol_bi ACK_AFTER_BUFFERED=false``
     - 146,242
     - 451,312
     - 3 s
     - Stale host copy
   * - Decision 8, read
     - ``au_protocol_bi BIRSP_AHEAD_OF_REQUESTS=false``
     - 10,126
     - 25,558
     - 0 s
     - Device read of a later value
   * - Decision 8, copy
     - ``au_protocol_bi BIRSP_AHEAD_OF_REQUESTS=false HOST_OWN_WRITES=false``
     - 31,047
     - 85,125
     - 1 s
     - Stale host copy
   * - Decision 17
     - ``au_protocol_bi ENABLE_WRITES=true HOST_REQUESTS=1 ENABLE_WAITS_FOR_READS=false``
     - 26,716
     - 75,870
     - 1 s
     - Stale host copy

Each fault run sets the constant of its fix or decision to false, and some
also cut the host down as shown. The finding 15 run uses the configuration
with writes of the enable bit. The
finding 16 run uses one host request, because with two its liveness check
took 297 s on two threads with one request credit.

Decisions
~~~~~~~~~

The architecture leaves these rules open. The model follows them, and the
interface specification (section Back-invalidate) states each of them.
Decisions 4, 16 and 17 were changed after the first runs to follow the
specification, and the runs above are of the changed model.

#. The home grants Cmp-S for a caching MemRd with SnpData and Cmp-E for one
   with SnpInv. The grant depends on the snoop type alone, because the home
   keeps no record of host copies.
#. The BIConflictAck follows the Cmp of every caching MemRd of the line that
   reached the M2S port before the BIConflict, including a read that still
   waits in the request buffer for a tracker. Counting only the reads that
   hold a tracker lets such a read be served before the BIRsp with its Cmp
   behind the ack (``ACK_AFTER_BUFFERED``).
#. A caching MemRd that is still waiting for memory when the BIConflict of
   its line arrives is served as usual, and the ack waits for its Cmp.
#. A BIConflict is taken from the M2S request buffer as it arrives. It takes
   no tracker and never waits behind a MemRd that waits for a tracker. It
   keeps its request credit until its ack has been sent, which bounds the
   conflicts that the home must hold by the credits.
#. An outstanding MemRd with SnpCur does not make the host send BIConflict,
   and the BIRsp does not wait for it.
#. A BISnp that finds the host's own MemWr to the line outstanding (a
   write-back or a write) is answered after that MemWr's Cmp, from the state
   after it, and without BIConflict. The ack covers caching reads only, so a
   BIConflict could not order the BISnp against the MemWr. The specification
   lets the host send one all the same, and the block acknowledges it.
#. From the arrival of a BISnp to its BIRsp, the host sends no caching MemRd
   and no MemWr of the line other than the write-back for the BISnp, and
   does not change its copies of the line.
#. An M2S request that the host sends after a BIRsp of its line reaches the
   home no earlier than that BIRsp. This is host guarantee 13. Without it
   a caching MemRd sent after a BIRspI is served before the device's write
   and leaves the host with a stale copy (``BIRSP_AHEAD_OF_REQUESTS``). A
   request that reaches its tracker after the BIRsp waits for the release,
   even when it arrived before the BIRsp.
#. A BISnpCur leaves the host's copies. A dirty copy is written back first
   and kept clean, and the BIRsp (BIRspS or BIRspE) reports what is kept. The
   device's read returns the value of the line when the BIRsp was sent, even
   if the host writes its kept E copy afterwards.
#. When a caching MemRd's Cmp arrived before the ack but its DRS has not, a
   BISnpInv applies to the copy on its way. The host uses the data once and
   does not keep it. A BISnpCur lets the host keep it.
#. A request that must wait for a held line keeps its tracker while it waits.
   The wait needs nothing from the host, because the release follows the
   device's own memory access.
#. An accelerator read's tracker is released when its memory read has
   returned, an accelerator write's tracker when its write has been taken by
   the outstanding-write table, and a flip's tracker at its BIRsp.
#. A BIRspS or BIRspE to a BISnpInv fails the flip that asked for it, which
   ends at once, leaves its other BISnps to drain (decision 16) and leaves
   the granule in host bias, or ends the accelerator write with SLVERR,
   without a write. Every kind is a right answer to a BISnpCur.
#. The block after a flip to device bias covers every home access of the
   granule decided as host bias, reads as well as writes, until the memory
   ports have taken it.
#. A flip to device bias sends its first BISnp only after every accelerator
   back-invalidate access of the granule has been released, and new
   accelerator accesses to the granule wait for the flip.
#. A cancelled or failed flip to device bias ends at once, and its BISnps
   drain afterwards with the granule blocked for accelerator operations and
   no BISnp of a flip sent, as release 1.0 does with recalls. The first
   version ended the flip once its BIRsps had arrived, without a drain. That
   is not safe with a second granule, which this model leaves out: a BIRsp
   can wait for a BIConflictAck, the ack for a caching read of the line
   that waits in the M2S buffer, and the read for a home tracker held by
   reads of another granule that wait for the flip engine.
#. A caching MemRd gets a Cmp when the bit is set in the cycle it crosses
   the M2S port, and a write that sets the bit takes effect only when every
   caching MemRd that crossed with the bit clear has had its DRS delivered
   (its DRS credit returned). Without the wait, a BISnp sent after the bit
   is set finds a read that no Cmp can order, and the ack overtakes its DRS
   (``ENABLE_WAITS_FOR_READS``). The first version gave a Cmp to every read
   answered while the write waited, which the host could not foresee.

Counterexamples
~~~~~~~~~~~~~~~

Each counterexample below is planned as the top-level test named with it,
whose sequence and expected outcome are in the verification guide, Planned
back-invalidate tests. The table gives the model's trace. X and Y are two
lines of one host-bias granule.

.. list-table::
   :header-rows: 1

   * - Planned test
     - Trace
     - Failure without the rule
   * - ``bi_conflict_read_cmp_after`` (finding 12)
     - An accelerator write of X sends BISnpInv. The host makes a caching
       read of X, and the BISnp reaches the host while the read is
       outstanding, so the host sends BIConflict. Memory takes the read only
       after the ack and the BIRspI, and the device then writes X.
     - Without the Cmp the ack goes at once, the host answers BIRspI as if
       it had no copy, and the read's old data arrives after the device's
       write and is kept in S. With the fix the ack follows the read's
       Cmp-S, and the host drops the copy before its BIRspI.
   * - ``bi_hold_write_before_birsp`` (finding 13)
     - An accelerator read of Y sends BISnpCur. The host writes Y, and the
       write takes the only write tracker. The BISnp reaches the host, which
       waits for the write's Cmp. The host then writes X.
     - If requests wait from the BISnp on, the write waits for the BIRsp
       and the BIRsp for the write, and nothing moves (deadlock). With the
       fix the write is served before the BIRsp.
   * - ``bi_hold_read_before_birsp`` (finding 13)
     - An accelerator read of Y sends BISnpCur. The host makes caching
       reads of X and Y, and the read of Y takes the only read tracker. The
       BISnp reaches the host, which sends BIConflict. The read of X waits
       in the buffer for the tracker.
     - If requests wait from the BISnp on, the ack waits for the held read
       and the read for the BIRsp, and nothing moves (deadlock). With the
       fix the read is served and the ack follows its Cmp.
   * - ``bi_flip_write_behind_fill`` (finding 14)
     - A flip to device bias sends BISnpInv for X and Y, and both BIRspI
       arrive. The host then writes Y, and the write is decided as host bias
       and held on its way to memory (AW held). The flip writes device bias,
       the accelerator reads Y and fills, and the write then reaches memory.
     - Without the block the fill reads the old line and keeps it while
       memory holds the host's newer write. With the fix the accelerator
       waits until the write has been taken.
   * - ``bi_enable_under_stream`` (finding 15)
     - With the bit clear, the accelerator keeps a D2H request to X
       outstanding in every cycle. Software writes the bit.
     - Without the hold the write never takes effect. With the fix new D2H
       requests are held and the write ends.
   * - ``bi_wrong_rsp_write`` (finding 16)
     - An agent holds X shared. An accelerator write of X sends BISnpInv,
       and the host answers BIRspS and keeps the copy. The accelerator then
       accesses X again, and software starts a flip of the granule.
     - Without the fix the tracker of X is never freed, and no later access
       to X or flip of the granule ends. With the fix the write ends with
       SLVERR, X stays shared and the next accesses complete.
   * - ``bi_conflict_buffered_read`` (decision 2, two request credits)
     - An accelerator write of Y sends BISnpInv. The host makes a caching
       read of Y, which waits in the request buffer. The BISnp reaches the
       host, which sends BIConflict. The read takes its tracker before the
       BIRsp arrives.
     - If the ack counts only reads that hold a tracker, it goes at once,
       the host answers BIRspI, and the read brings the old data after the
       device's write. With the rule the ack follows the read's Cmp.
   * - ``bi_read_behind_birsp`` (decision 8)
     - An accelerator write of Y sends BISnpInv, and the host answers BIRspI
       at once. The host then makes a caching read of Y, which arrives
       before the BIRsp.
     - Without the guarantee the read is served before the device's write
       and leaves a stale copy. With it the read arrives after the BIRsp and
       waits for the release. In the same way a host write sent after the
       BIRspI of a BISnpCur reaches memory before the device's read.
   * - ``bi_enable_read_in_flight`` (decision 17)
     - With the bit clear, the host makes a caching read of Y, which is
       answered on DRS alone. Software sets the bit while the DRS is in
       flight. An accelerator write of Y sends BISnpInv, and the host sends
       BIConflict.
     - Without the wait the ack goes at once, the host answers BIRspI, and
       the old data is kept in S after the device's write. With the rule
       the bit is set only after the DRS has arrived.

What the back-invalidate model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The tag pipeline, MSHRs, eviction buffer and replay queue. A host-bias
  accelerator access is its back-invalidate tracker alone, and device-bias
  operations are single steps, as in the device-memory model.
* One granule of two lines. The second granule, the home's flip request
  register and the preempt of the device-memory model are left out, and a
  flip to host bias is one step. The model therefore cannot show why a
  cancelled flip must end before its drain (decision 16), and the drain is
  checked only for the block it keeps on the granule.
* Transfers between the two agents inside the host, and more than two M2S
  requests outstanding at once. The enable-bit configuration runs with one
  request, because with two the search explored 6.4 million states in 126
  seconds on two threads and its liveness check had not ended at 300
  seconds. That run was of the model before decisions 4, 16 and 17 were
  changed and was not repeated.
* More than two request credits, more than one read or write tracker, and
  more than two NDR credits. The decision 2 fault needs two request
  credits, because with one a read waiting in the buffer keeps the
  BIConflict out until the read has a tracker. The other faults appear with
  one credit as well.
* With the bit clear, D2H requests carry no data and the host answers them
  at any time. The release-1.0 flows they stand for are the device-memory
  model's. Flips to device bias are not started while the bit is clear.
* MemInv, MemWrPtl, BISnpData, poison, errors other than a wrong BIRsp, and
  reset. A BIRsp that matches no tracker and a BIConflict with no BISnp
  outstanding are not injected, because this host never sends them.
* The two back-invalidate trackers cover both lines, so a BISnp waits for a
  tracker only in the run with one tracker.
