Tag pipeline model
==================

The tag pipeline, its conflict tables and the queues around it are modelled
cycle by cycle in Murphi (``dv/murphi/au_pipeline.m``) and checked with rumur.
One rule is one clock edge of the core domain. Every register of the model is
updated from the values it had before the edge, so a decision taken in one
stage sees exactly what the RTL stage would see. The host, the snoops it sends
and the arrival of GO and data are separate rules that fire between edges,
which makes their timing free.

You run it with ``make model``, which runs every model in ``dv/murphi``. The
model is not part of CI.

What is modelled
----------------

The pipeline follows the architecture section "Tag pipeline".

.. list-table::
   :header-rows: 1

   * - Part
     - Contents of the model
   * - S0
     - One pick per cycle: the snoop tracker, then the replay queue, then the
       accelerator port. The same-set interlock and the replay admission rule
       are applied here.
   * - S1
     - Compare against every MSHR, eviction entry, the active snoop and the
       replay queue. The results are registered into S2.
   * - S2
     - Tag compare with MSHR-reserved ways masked out.
   * - S3
     - Decide: hit (queue the data access), merge into the line's MSHR, miss
       (MSHR, victim way, eviction entry, bank slot) or replay. Snoops decide
       against the eviction entry, the MSHR and the tag.
   * - S4
     - Tag state write (E to M on a write hit, invalidation by a snoop).
   * - MSHR
     - Request send, GO and data in either order, fill write, primary read
       forwarded, merged operations issued in order through the bank queue,
       fill tag write through the MSHR file's one-entry tag write register,
       free.
   * - Eviction entry
     - CleanEvictNoData freed on send. DirtyEvict reads its data through the
       bank queue and holds it until GO-WritePull.
   * - Bank queue
     - One bank, FIFO of two, one pipeline and one fill-path insert per cycle,
       one access per cycle. A snoop read slot is served ahead of the queue
       and waits for queued writes and fills to its line.
   * - Replay queue
     - Accelerator operations only, arrival order per line, admission rule.
   * - Snoop tracker
     - One entry, SnpInv only, retried from the entry.
   * - Host
     - Requests per line in order, GO and data delivered in either order, data
       read from host memory when the request is answered, WritePull data and
       snoop data written to host memory.

Data is a value per line. A write stores the number of the operation that wrote
it, and the value lives in the data array, the MSHR fill, the bank queue, the
eviction entry and host memory.

Size and run time
-----------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Value
   * - Sets, ways, lines
     - 1, 2, 3
   * - Accelerator operations outstanding, per run
     - 2, 2
   * - MSHRs, operations per MSHR
     - 2, 3 (primary and two merges)
   * - Eviction entries, replay slots, bank queue depth
     - 1, 2, 2
   * - Snoop trackers, snoops per run
     - 1, 1

A run starts with lines 0 and 1 in the two ways, each clean or dirty (four
start states), so that two operations already meet victims and write-backs.
When a run has finished and every table is empty, the model returns to a start
state, so a state from which nothing can move is reported as a deadlock.

.. list-table::
   :header-rows: 1

   * - Result
     - Value
   * - States
     - 319,506
   * - Rules fired
     - 4,860,714
   * - Run time
     - 275 s on 8 threads of a machine at a load of about 40 (``make model``)

Checks
------

The model asserts, on every state or at the moment of the event:

* every accelerator operation issued is held in exactly one place (a stage up
  to S3, the replay queue, an MSHR list or the bank queue) until it completes,
  and completes exactly once;
* operations to one line take effect in arbiter order when either is a write;
* a read returns the value of the latest write to its line in arbiter order;
* a write takes effect only while the device owns the line, so no merged write
  lands after a snoop has taken the line (design review finding 3);
* a snoop and a write-back forward the current value of the line;
* the GO for a line never arrives while the device still owns it;
* no line is valid in two unreserved ways, a reserved way belongs to one
  MSHR, and a line has at most one holder among the tag array, the MSHRs and
  the eviction entries;
* the replay queue, the bank queue and the host request queue never overflow
  (design review finding 1);
* one operation per set is in S1 to S4;
* host memory is current for every line the device does not hold;
* no deadlock (rumur's stuttering check).

What is left out
----------------

* Host accesses from the device-memory home, maintenance and flip walk steps,
  and MSHR-driven upgrades. They share the interlock and the tracker-retry
  rule of snoops.
* The S state, so RdShared is always granted E. There are no upgrades, and
  design review finding 4 is left to the protocol model.
* SnpData and SnpCur, CleanEvict with data, ItoMWr, streaming and
  device-memory-direct policies, errors, poison and the syndrome re-run.
* The per-ID reorder buffer. Ports are one source with two operations
  outstanding, and the round-robin pick between ports is left free.
* Pseudo-LRU. The victim among valid unreserved ways is chosen freely, which
  covers any replacement policy.
* The merge limit is not reached, because a run has two operations.

The run length is cut to two operations and one snoop because three
operations (with one or two snoops) ran past five minutes. At this size two
rules are never exercised: the replay admission rule never binds (two
operations cannot fill two slots), and the snoop read slot never finds a
queued write to its line. Removing either rule leaves the state count
unchanged, so design review finding 1 and the snoop slot rule are covered by
the top-level tests, not by this model.

Decisions
---------

These rules are not fixed by the architecture. The model depends on them, and
the RTL must implement them.

.. list-table::
   :header-rows: 1

   * - Subject
     - Rule
   * - Interlock
     - S0 compares with the operations in S1 to S4 and with the MSHR held in
       the fill tag write register. The arbiter's copy of that register is
       loaded from the same next value, so it sees the write in its first
       cycle. A closed MSHR that still waits for the register does not block.
       A blocked source does not block a lower one.
   * - Admission
     - A port operation is picked only while the free replay slots outnumber
       the accelerator operations in S1 to S3.
   * - Replay slot
     - A replayed operation keeps its slot while it runs again. The slot is
       freed at S3 when the operation completes, merges or allocates, and it
       keeps its age when it replays again.
   * - Replay pick
     - The oldest entry whose line has no older entry and whose set passes the
       interlock. Entries retry whenever they can be picked, with no wake-up
       filter.
   * - S1 to S3
     - Conflict results are registered at S1. S3 reads the MSHR's current
       state (GO, snoop wait, list length) and the current free resources.
   * - Merge
     - Accepted while the MSHR has not reached its fill tag write, has no
       waiting snoop and has room.
   * - MSHR close
     - The MSHR moves to its fill tag write only in a cycle where S3 is not
       merging into it.
   * - Fill path
     - The fill write is queued when data arrives, even before GO. Merged
       operations are queued after GO and the fill, one per cycle. The
       lowest-numbered MSHR wins the fill path.
   * - Bank queue
     - Space is judged on the registered count. The pipeline insert goes
       first and the fill path takes what is left.
   * - Fill tag write
     - The register is loaded with the lowest-numbered closed MSHR in the
       cycle after its close, or after the write it held was performed. The
       write is performed when no operation of its set is in S1 to S3 and S4
       does not write the tag array in that cycle. It writes only its own
       way.
   * - D2H request
     - One per cycle, eviction entries ahead of MSHRs.
   * - D2H data
     - One per cycle, snoop data ahead of WritePull data.
   * - Snoop on DirtyEvict
     - If the victim read is still queued, the snoop retries from its
       tracker entry.
   * - Snoop wake-up
     - A snoop waiting for an MSHR is made ready by that MSHR's fill tag write.
   * - Host
     - The host answers a request to a line only when no snoop of its own to
       that line is unanswered, and produces GO and data together.
   * - Read order
     - Two reads of one line may complete out of arbiter order. Only orders
       that involve a write are checked.

Counterexamples
---------------

Each scenario is a directed test. The first was found in the model as first
written. The others were found by removing a rule of the architecture to
confirm that the model needs it.

.. list-table::
   :header-rows: 1

   * - Scenario
     - Expected outcome
     - Rule that fixed it
   * - A write misses and allocates an MSHR. GO and data arrive, and the MSHR
       queues the fill and the write. In the cycle in which the MSHR sees its
       last operation queued, a read of the same line merges at S3.
     - The read is issued from the MSHR and returns the written value. The
       MSHR writes its tag only afterwards.
     - MSHR close
   * - A write misses and allocates an MSHR, and GO arrives. A SnpInv to the
       line then reaches S3, and the data arrives afterwards.
     - The snoop waits in its tracker until the MSHR has written the line and
       its tag, and then forwards the written data. Answering it as invalid
       lets the write land on a line the device no longer owns.
     - Snoop waits for an MSHR holding its GO (architecture section "Host
       channels")
   * - A write misses and its MSHR completes while a read of the same line,
       picked just before the fill tag write became pending, is in S1 to S3.
     - The fill tag write waits until the read has left S3, and the read then
       merges or replays. Writing the tag earlier frees the MSHR the read
       matched at S1.
     - Fill tag write waits for S1 to S3 (architecture section "Tag pipeline")
