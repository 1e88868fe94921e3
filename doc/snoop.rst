Snoop engine
============

The snoop engine (``au_snoop``) answers the host's snoops. It keeps one
tracker per H2D request credit, runs each snoop through the tag pipeline at
the arbiter's top priority, and sends exactly one D2H response per snoop,
with the line on D2H data when the device forwards it. The decision itself
is taken in S3 by ``au_snoop_decide``, a branch of the tag pipeline that is
kept apart from the accelerator flows. The data array, the eviction buffer
and the MSHR file each have a small snoop port of their own.

Trackers
--------

The host agent buffers incoming snoops and drops malformed ones. It returns
an H2D request credit only when the snoop engine frees a tracker (``done``),
or when it drops a malformed snoop, so buffered and tracked snoops together
never outnumber ``H2dReqCredits`` and a snoop never waits for a free tracker.

A tracker moves through these phases:

.. list-table::
   :header-rows: 1

   * - Phase
     - Meaning
     - Left when
   * - ``TrackReady``
     - Waiting for the arbiter
     - The arbiter takes it (round robin among ready trackers)
   * - ``TrackIssued``
     - In S1 to S3
     - The S3 decision arrives
   * - ``TrackWait``
     - The line belongs to an MSHR that holds its GO
     - That MSHR's tag write or release of the line
   * - ``TrackStage``
     - In line for the eviction buffer's snoop stage
     - The stage is free and the snoop is first in line
   * - ``TrackEvict``
     - An eviction entry decides the answer
     - The entry's answer arrives
   * - ``TrackData``
     - The eviction entry sent the snoop back because its victim data has
       not arrived
     - The eviction buffer reports the entry's data written
   * - ``TrackSlot``
     - The line is in M and the snoop slot of its bank is busy
     - The bank's snoop slot is free
   * - ``TrackReply``
     - The response is decided
     - The response, and the line when one is sent, have left

A snoop that cannot finish waits in its own tracker, outside the pipeline, so
that it does not hold its set while it waits, and it never uses the replay
queue. Every wait ends on the event that frees the snoop:

* A snoop that finds the eviction buffer's snoop stage busy, or other snoops
  already in line for it, joins the stage line (``au_fifo``, one place per
  tracker). The engine hands the first snoop in line to the stage directly,
  in the first cycle in which the stage is free, without another pass
  through the pipeline. While the line is not empty the S3 decision sees the
  stage as busy, so a new snoop cannot pass the snoops in line and the two
  never offer a snoop to the stage in the same cycle. The tracker keeps the
  entry number from its S3 decision, and the stage decides against the entry
  as it is when the snoop enters.
* A snoop that an eviction entry sends back because the victim data has not
  arrived waits in ``TrackData`` for that entry. The eviction buffer reports
  every entry whose data was written in a registered vector
  (``snoop_wake_o``), and the snoop runs again the cycle after. A data write
  in the cycle of the stage's decision reaches the engine together with the
  answer, and the snoop runs again at once.
* A snoop that an eviction entry sends back because the entry is gone, or
  holds another line, runs again at once. Its next lookup finds where the
  line is now.
* A snoop that finds its line in M while the snoop slot of its bank is busy
  waits in ``TrackSlot`` until the data array shows the slot free
  (``array_snoop_ready_i``, the slot flags of the banks). A snoop that meets
  a tag error runs again at once, because S4 writes the corrected set.

A wake-up from an MSHR that arrives while the snoop is between S0 and S3 is
remembered, so a snoop decided ``SnoopWait`` after its MSHR was already
released runs again at once.

Ready trackers are issued round robin, but a snoop that has met a conflict
gives way to snoops without one until it has been ready for ``YieldBound``
(16) cycles. A snoop woken from a wait therefore does not add to the latency
of a snoop without a conflict. Once it has been ready for 16 cycles, a woken
snoop takes its turn in the round robin with the others.

The response and the line leave through two output registers toward the
host agent, one per D2H channel, each loaded round robin. Lines wait in a
one-line-per-tracker ``au_ram_1r1w``. The host agent gives snoop data the D2H
data channel ahead of eviction data, and every D2H channel keeps its own
credits, so a starved request channel never holds up a snoop response.

Wait bounds
~~~~~~~~~~~

Each wait ends one cycle after its event, and an assertion in ``au_snoop``
holds every wait to that bound. The time from the start of a wait to its
event is bounded as follows, with N = ``H2dReqCredits``, B = ``NumBanks`` and
Y = ``YieldBound``, while the host keeps D2H credits available:

.. list-table::
   :header-rows: 1

   * - Wait
     - Event
     - Bound in cycles
   * - Stage line
     - The answer for the snoop ahead
     - (N - 1)(2N + 2)
   * - Victim data
     - The entry's data written
     - 4(B + 2) + N(B + 1) + 4
   * - Snoop slot
     - The slot's read issued
     - 4(B + 2) + 1
   * - MSHR with its GO
     - The MSHR's tag write or release
     - Set by the fill data that the host has promised

A snoop holds the stage for at most 2N + 2 cycles: one cycle to enter, one
to decide, and when it takes a dirty line, a wait for the eviction buffer's
data register, which holds at most one line of eviction data. That line
waits only behind snoop data, and at most 2N snoop lines can go ahead of it
while the host keeps D2H data credits available. At most N - 1 snoops are
ahead of a snoop in the stage line.

A victim read is queued at the S3 decision of the miss that made the
eviction entry. At most three accesses are ahead of it in its bank's queue,
and each of those and the victim read itself takes at most two RAM cycles and
waits at most B cycles for its output register. At most N snoop reads go
ahead of them, each taking one RAM cycle and waiting at most B cycles for the
snoop return. Four more cycles cover the queue, the correction, the victim
select and the array's victim output register. A slot read waits in the same way for at most four queued
accesses of its bank.

The bounds of the interface specification (Snoops) follow from these. A
snoop's first S3 decision comes at most N + 9 cycles after its H2D request:
seven cycles for the intake and S1 to S3, at most five for the set interlock
and a pending fill tag write, and at most N - 1 other snoops picked ahead of
it. A woken snoop reaches S3 at most Y + N + 8 cycles after its wake-up,
because it gives way to snoops without a conflict for at most Y cycles. A
snoop that meets an eviction entry waits at most once for the entry's victim
data, at most twice in the stage line, and runs a third time when the entry
has left, and its response register is loaded behind at most N - 1 others.
Together these give 4N + 37 + 2Y + 2(N - 1)(2N + 2) + 4(B + 2) + N(B + 1)
cycles. A snoop that meets a miss waiting for its GO is answered at its first
S3 decision, so its response is valid at most 2N + 10 cycles after its H2D
request.

S3 decision
-----------

``au_snoop_decide`` takes the snoop in S3 with the lookups registered at S1
and the tags of S2, and applies the first rule that matches:

#. A tag error in the set: ``SnoopRetry``. S4 writes the corrected set.
#. The line has an MSHR that holds its GO: ``SnoopWait``. The MSHR is marked
   so that it accepts no merge until it writes its tag.
#. The line has an MSHR without its GO: the snoop is answered from the array
   as it was before the request. An in-place upgrade still holds the line in
   S in its reserved way. A miss holds nothing, so the answer is RspIHitI.
#. The line has an eviction entry: ``SnoopToEvict`` when the buffer's snoop
   stage is free and no snoop is in line for it, else ``SnoopStageWait``.
#. The line hits in M: ``SnoopArrayData`` when the bank's snoop slot is free,
   else ``SnoopRetry``.
#. Otherwise the snoop is answered from the hit state, or from I on a miss.

The GO flag that rule 2 uses is the one seen at S1. A GO that arrives
after S1 was sent by the host after the snoop (host guarantee 1), so the
snoop is answered from the state before the request, which is what the host
expects.

.. list-table:: Responses and array updates
   :header-rows: 1

   * - Snoop
     - M
     - E
     - S
     - I
   * - SnpData
     - RspSFwdM with the line, S
     - RspSHitSE, S
     - RspSHitSE, S
     - RspIHitI
   * - SnpInv
     - RspIFwdM with the line, I
     - RspIHitSE, I
     - RspIHitSE, I
     - RspIHitI
   * - SnpCur
     - RspVFwdV with the line, M
     - RspVHitV, E
     - RspVHitV, S
     - RspIHitI

The state change is written in S4 with the line's poison bit. SnpInv on an
upgrade that waits for its GO writes I into the upgrade's way, so a GO-Err
on the upgrade leaves the line invalid, while a granted upgrade writes M
with its new data as usual.

Snoops and MSHRs
~~~~~~~~~~~~~~~~

A snoop that waits for an MSHR wakes on the MSHR's tag write or on the
release of the line. A normal MSHR writes its tag only after its fill and
every merged operation its grant allows, so the snoop then finds the final
state and data. An MSHR granted S with a merged write first writes S for its
upgrade step, which wakes the snoop. The snoop then finds the upgrade
without its GO and is answered from S, and the MSHR may take merges again.
The upgrade's request reaches the host after the snoop answer, because the
host serializes the line.

Snoops and eviction entries
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The eviction buffer takes one snoop at a time into its snoop stage and decides
it against the entry as it is in that cycle.

.. list-table::
   :header-rows: 1

   * - Entry
     - Outcome
     - Response
   * - Gone, or holding another line
     - Retry
     -
   * - ItoMWr, an entry that has its GO, an entry already snooped, a sent
       CleanEvictNoData
     - Miss
     - RspIHitI
   * - CleanEvictNoData not yet sent, CleanEvict awaiting its GO
     - Clean
     - RspIHitSE, or RspVHitV for SnpCur
   * - DirtyEvict or write-out awaiting its GO, data present
     - Dirty, with the line
     - RspIFwdM, or RspVFwdV for SnpCur
   * - DirtyEvict or write-out whose data has not arrived
     - Retry, waiting for data
     -

A Clean or Dirty outcome of SnpData or SnpInv marks the entry snooped. Its
request is still sent if it was not, and a GO-WritePull that follows is
answered with the ``bogus`` bit set, so exactly one of the snoop and the
eviction carries the dirty line to the host. SnpCur leaves the entry as it
is. An ItoMWr never offers its data to a snoop. The snoop stage reads the
entry's line through the data RAMs' read port, and only in a cycle in which
the data port holds no line, because the data port shows the RAM output
directly.

The answer carries ``snoop_answer_data_wait_o`` with a retry that waits for
the entry's data. ``snoop_data_wake_o`` has one bit per entry and is set in
the cycle after the entry's victim data or write-out merge was written.

Snoop slot in the data array
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each bank has one snoop slot beside its queue. When a snoop read enters the
slot, the bank counts the queue entries up to the last queued write of the
same line and way, and the read waits until those have been performed. It
then takes the RAM ahead of the queue head. While the read is due, the head
does not start, so no write queued after the snoop can overtake it. Reads
and writes of other lines in the queue never delay the snoop beyond the one
access already under way. The corrected line, its poison and an
uncorrectable flag leave on ``snoop_return_o``, round robin among the banks,
and an uncorrectable word is also reported as an ordinary data error event.

Error events
------------

.. list-table::
   :header-rows: 1

   * - Class
     - Cause
     - ``addr``, ``info``
   * - ``ErrVictimPoisoned``
     - A snoop read found an uncorrectable word, and the line goes to the host
       poisoned
     - Line, UQID

The events leave on ``err_valid_o`` and ``err_o``, one per cycle, and reach
the error log at index ``ErrSrcSnoop``.

Latency
-------

A snoop that meets no conflict leaves the host agent's buffer one cycle
after it arrives, enters a tracker, and is picked by the arbiter in the next
cycle unless its set is busy. S1 to S3 take three cycles and the response
register one more, so the response is valid seven cycles after the H2D
request when the set is free, and at most five cycles later when the set
interlock holds it. The line follows once the bank's snoop slot has read
it, which does not delay the response.

Assertions
----------

``au_snoop`` checks that every tracker sends exactly one response and sends a
line exactly when its response forwards one, that no two trackers hold the
same line (host guarantee 2), and that a tracker that has met neither an
MSHR nor an eviction entry spends at most ``AgeBound`` (64) cycles on each
pass from its tracker to the S3 decision. It also checks that each wait ends
in the cycle after its event (Wait bounds), that every snoop in
``TrackStage`` is in the stage line, and that the first snoop in line enters
the stage whenever the stage is free. The top level checks that the stage
line and S3 never offer a snoop to the stage in the same cycle. The tag pipeline checks, in clocked
assertions that are off in reset, that an upgrade without its GO holds its
line in S, that a snoop read goes only to a free snoop slot and that the snoop
in S3 is a snoop kind. The bank checks that the snoop slot is never pushed
while busy and that a snoop read never shares the RAM with another access.

Unit test
---------

You run the unit test with ``bash dv/unit/snoop/run.sh``. It builds the
engine and the S3 decision for the large and small builds and a tiny one (two
trackers, four ways, two banks), and prints ``N passed, N failed`` for each.
The testbench stands in for the arbiter, the tag pipeline's lookups, the data
array, the eviction buffer and the wake-ups. For each snoop it sets up what
the snoop meets on its line (a state in the array, an upgrade or a miss
without its GO, an MSHR holding its GO, an eviction entry with each outcome,
a busy snoop slot, a tag error), samples that at S1 as the pipeline does, and
checks the decision, the tag update and every response against its own table
of the interface specification. The eviction buffer's snoop stage is busy
from a snoop's entry until its answer, and one entry in four holds it for 20
to 80 cycles. An entry sends a snoop back either because its victim data has
not arrived, with the data written 1 to 30 cycles later or in the cycle of
the answer, or because it has gone. A busy snoop slot stays busy for 1 to 6
cycles. The test checks that a snoop in line for the stage never passes
through the pipeline again and enters the stage in line order with its
entry's number, that the free stage never stays idle while snoops are in
line, that a snoop sent back for its victim data runs again only after the
data is written, and that a snoop that met a busy slot runs again only after
the slot was free. It fails when a run has no wait of each kind, or no data
written in the cycle of the answer. It checks the line and its poison, one credit
per snoop, the error events, and the response latency of snoops without a
conflict. It runs at full rate, with random backpressure on the arbiter and
both output ports, with the output ports stalled, and across a reset in
mid-traffic.

The snoop ports of the other units are tested in those units' own tests:

.. list-table::
   :header-rows: 1

   * - Unit test
     - Snoop cases
   * - ``dv/unit/evict/run.sh``
     - SnpInv and SnpCur against a DirtyEvict awaiting its GO (bogus and real
       pulls), a retry before the victim data, an ItoMWr, an unsent
       CleanEvictNoData, a write-out before and after its merge, an entry
       with its GO and an entry holding another line
   * - ``dv/unit/data/run.sh``
     - Random snoop reads against the image in queue order, a snoop read
       behind a partial write to its row, a write queued after the snoop, a
       snoop beside three read-modify-writes of its bank (six cycles at
       most), poison and an uncorrectable word
   * - ``dv/unit/mshr/run.sh``
     - Random snoop marks on entries that hold their GO, after which no merge
       may be accepted until the upgrade step or the release
