Formal proofs
=============

The formal target proves, at small parameter sizes, the properties that
simulation misses most easily: that queues lose, duplicate and reorder
nothing, that a line or a credit has exactly one owner, and that a request
waits no longer than a stated bound. Each proof is a SymbiYosys job with one
harness. The harness instantiates the unit, drives every input freely except
where an assumption in the table below restricts it, adds its own tracking
logic, and asserts the property with immediate assertions, which are the
form the Yosys flow accepts. The same properties are written as concurrent
assertions in the units (with the macros of ``au_assert.svh``), so that
Verilator checks them in every unit and top-level test.

Running the proofs
------------------

.. code-block:: sh

   make formal                           # every proof, in make's job slots
   bash dv/formal/run.sh snoop_response  # one proof
   FORMAL_TIMEOUT=600 make formal        # a longer limit per proof

``make formal`` is part of ``make ci``. ``dv/formal/run.sh`` runs one job per
``.sby`` file in ``dv/formal/``, each in its own job slot, and writes the
SymbiYosys work folder and log of each proof to ``build/formal/``. A proof
passes only when every task of its ``.sby`` file ends in PASS. A failed
assertion, an induction step that does not close, an error or a proof still
running after ``FORMAL_TIMEOUT`` seconds (480 by default) fails it. The
runner prints one line per proof with its verdict and wall time, and closes
with ``formal: N passed, M failed``. A proof whose ``.sby`` file begins with
``# known failure:`` and a reason still runs, but its failure is counted
apart and does not fail the target, as with the known failures of the
top-level tests. If such a proof passes, the runner says that the mark can
go. It fails at once, with every proof
counted as failed, when ``sby``, ``yosys-abc``, ``yices-smt2`` or
``bitwuzla`` is missing, and ``.ci/run`` checks for the same tools before it
starts.

How a harness is built
----------------------

Every harness holds reset low in the first cycle and high afterwards, so a
proof covers every run from reset. Reset under traffic is left to simulation,
except in ``apb_crossing``, where either reset can be asserted alone at any
time.

A queue is checked with a tracked entry. The harness picks one arbitrary
push (a free input chooses the cycle), records its data and the number of
entries ahead of it, counts that number down on each pop, and asserts that
the pop which brings it to zero returns the recorded data. Because the push
and the data are arbitrary, a proof that passes covers every entry. The
harness also keeps its own count of entries and checks the unit's count and
flags against it, so an entry cannot be lost or duplicated. The tracked
entry, the count and the checks of the head are in one module,
``au_fv_queue_tracker``, which the harnesses of the FIFO and the bank queue
both instantiate.

A table of lines (the MSHR file and the eviction buffer) is checked by
``au_fv_line_table``. It takes the valid bits and lines of the entries,
the allocation and the S1 lookup, assumes that an allocation brings a line
that no entry holds, and asserts that the allocation takes a free entry, that
no two valid entries hold one line, and that the lookup hits exactly when an
entry holds the line and names that entry. Each harness keeps the
assumptions and properties of its own unit.

A property that must hold between clock edges, and bookkeeping that sees
events of two clocks and an asynchronous reset, need the value of a signal
at the previous solver step. The slang front end does not take the
``gclk`` attribute that clocks a flop on every solver step, so the one-bit
module ``au_fv_step_delay`` is read with ``read_verilog -formal`` and
delays its input by one step. ``apb_crossing`` uses it to check that the
front end's decisions hold between ``pclk_i`` edges, and to note for every
transfer whether it has been performed since its setup and the last core
reset.

A harness may read state inside the unit by hierarchical name. This is done
for two reasons: to name an interface rule that the unit states in terms of
its own state (for example that S3 returns a snoop decision only for a
tracker in the issued phase), and, for the proofs by k-induction, to tie the
harness's tracking state to the unit's state so that the induction step
closes. These extra assertions are properties too, and they are proved.

The MSHR harness counts, for every entry id, the places that hold it: the
free list, the allocation register, the send, memory, run and finish
queues, runner stages B and C, the tag stage and the data FIFO. It asserts
that an id is either free (in the free list once, or not yet handed out)
or valid, that a valid entry is in at most one queue or stage, that the
entry's flags fit that place, and that an entry in none of them waits for
its GO, its memory read or its data. The order tracker's harness asserts
that the tracker's live entries are the harness's live entries plus the one
whose registered release is pending, that every live entry is a head
exactly when no live entry links to it, that two live entries of one ID are
linked one way, that the harness's order of two entries of one ID is the
tracker's link, and that the tail table is valid exactly for the IDs of
live entries and names a live entry of that ID without a successor.

The proofs use two engines. ``abc pdr`` finds its own inductive invariant
and proves the property for every depth. ``smtbmc`` in prove mode runs
k-induction with the depth given in the table, and the proof again holds
for every depth. It uses the Yices solver, except for ``axi_order``, where
Yices took about seven minutes on the induction step over the
256-entry tail table and Bitwuzla takes seconds. Where neither engine
closes in the time available, a proof is a bounded model check (``smtbmc``
in bmc mode), which shows that no run from reset of at most the stated
number of cycles breaks the property.

Proofs
------

.. list-table:: Proofs of ``make formal``
   :header-rows: 1
   :widths: 13 14 30 13 13 17

   * - Proof
     - Unit
     - Property
     - Method
     - Sizes
     - Assumptions
   * - ``fifo_order``
     - ``au_fifo``
     - A tracked entry pops in its place with its data. The count, the
       valid and the ready flags match the number of entries pushed and not
       yet popped or flushed.
     - Unbounded (abc pdr)
     - Depth 3 (not a power of two), 8-bit data
     - None
   * - ``data_queue_order``
     - ``au_data_queue``
     - The same for the bank queue's two push ports, with the tracked entry
       taken from either port and checked at every position of the ordered
       view and at the pop.
     - Unbounded (abc pdr)
     - Depth 4, 8-bit data
     - A1, A2
   * - ``replay_order``
     - ``au_req_replay``
     - A tracked port operation stays in its entry unchanged until S3
       frees it, the queue never picks an entry whose operation is in the
       pipeline, a picked entry carries the recorded operation, and an entry
       is never picked while an older entry of its line is in the queue. The
       free count matches the valid entries.
     - Unbounded (abc pdr)
     - 3 slots, 4 sets
     - A3, A4, A5
   * - ``axi_order``
     - ``au_axi_order``
     - An entry of the order tracker is a head exactly when no older live
       entry has its AXI ID, for every ID.
     - k-induction, depth 2 (Bitwuzla)
     - 2 entries, full 8-bit ID
     - A6, A7
   * - ``credit_loop``
     - ``au_credit_tx``, ``au_credit_rx``
     - A sender and a receiver joined by a credit channel. The credits at
       the sender, on the wire and held by the receiver never exceed the
       receiver's credits, and 4 cycles after the receiver's last release
       every credit is back at the sender, so every credit returns exactly
       once and within a bound.
     - Unbounded (abc pdr)
     - 5 credits, 2 lanes
     - A8, A9, A10
   * - ``rr_arb_progress``
     - ``au_rr_arb``
     - While a request stays up, the arbiter takes at most two grants of
       other inputs before it grants the request (one fewer than the
       inputs).
     - Unbounded (abc pdr)
     - 3 inputs
     - A11, A12
   * - ``snoop_response``
     - ``au_snoop``
     - Every tracker sends exactly one response, with the snoop's UQID,
       and data exactly when the response forwards the line, before it is
       freed. A tracker is allocated only when free, and no two trackers with
       unanswered snoops hold one line.
     - k-induction, depth 2
     - 3 trackers
     - A13 to A17
   * - ``mem_write_table``
     - ``au_mem_write_table``
     - For an arbitrary watched line at most one write is outstanding
       between its allocation and its B, and every check of the line hits
       while it is outstanding, so no later access of the line passes the
       write. No two busy slots hold one line, and the two masters never get
       one slot.
     - k-induction, depth 3
     - 4 slots, 2 checks
     - A18, A19, A20
   * - ``mshr_line``
     - ``au_mshr``
     - An allocation takes an entry that is not valid, no two valid entries
       hold one line, and the S1 lookup hits exactly when an entry holds the
       line and names that entry. Data leaves the data FIFO only for the
       valid entry that took it. No data of an entry failed by its GO is
       taken by the fill path, also in the GO's own cycle, and a data
       delivery held on the fill path belongs to an entry that has its GO.
       The one-hot selects of the data FIFO's head and of runner stages B
       and C name exactly the ids those stages hold, and a GO never queues
       the entry whose data leaves the FIFO in its cycle.
     - k-induction, depth 2
     - 2 entries, 2 merges, 1 lane, 1 port
     - A21, A22, A27
   * - ``mshr_go_mismatch``
     - ``au_mshr``
     - As ``mshr_line``, with GOs whose kind or state does not fit the
       request allowed, also in the cycle the request's data is taken.
     - k-induction, depth 2
     - As ``mshr_line``
     - A21, A22, A27 without its second half
   * - ``evict_line``
     - ``au_evict``
     - An allocation takes an entry that is not valid, no two valid entries
       hold one line, the S1 lookup hits exactly when an entry holds the line
       and names that entry, and the free count matches the valid entries.
       An allocation that the buffer's answer allows finds a free entry,
       leaves the device-memory reserve to device lines, and never meets a
       merge at the write-data RAM. A claimed allocation of rank k leaves k
       entries to the older claims, and an allocation without a claim
       leaves one to every claim, each on top of the reserve for a
       host-memory line. A device-memory line leaves the reserve as well
       when it is a claimed step of a command's walk, or has no claim while
       a command's walk holds one.
     - k-induction, depth 1
     - 3 entries, 1 reserved for device memory, 1 lane, 4 walk step claims
       of ranks 0 to 3, claims of a command's or a flip's walk
     - A28, A29, A34
   * - ``evict_memory_order``
     - ``au_evict_memory``
     - An entry's device-memory write is read from the RAM once, only while
       the entry is due, at most one is between the RAM and the port, and
       the request the port takes is the entry read, with its line and its
       entry as tag. A response comes back only for a taken write.
     - Unbounded (abc pdr)
     - 3 entries
     - A30, A31, A32
   * - ``bias_block``
     - ``au_bias``
     - An accelerator operation of the flipping granule, or of a granule
       whose cancelled flip still has recalls outstanding, is answered
       blocked in S1, and when the flip enters its walk or recall phase no
       operation of its granule that passed S1 unblocked is still before its
       S3 decision.
     - k-induction, depth 2
     - 64 granules, 2 recall slots, drain of 8 cycles
     - A23, A24
   * - ``apb_crossing``
     - ``au_regs_apb``, ``au_sync``
     - With the APB and core clocks free-running at any ratio and either
       reset asserted alone at any time, every answered transfer carries
       the answer of the last core access, and that access saw the
       transfer's write, address, data and strobes. No transfer is
       performed twice between two core resets, none after it was
       answered, and one that an APB reset dropped is not performed after
       the next core reset. Without a core reset a transfer is therefore
       performed exactly once. The crossing request is low between
       transfers. ``answer``, ``issue`` and the front end's next request
       change only at ``pclk_i`` edges.
     - Unbounded (abc pdr, multiclock)
     - As built
     - A25, A26, A33

The snoop proof shows that the tracker bookkeeping keeps the host's rule of
one snoop per line in flight. It does not prove that rule for the host,
which is an assumption (A13). ``mshr_line`` and ``mshr_go_mismatch`` share
one harness, which a parameter switches between the two.

Assumptions
-----------

Every assumption restricts an input to what the unit's neighbour or the
host guarantees, and the unit asserts the same rule in simulation, except
where the reason says otherwise. None fixes a data value, an address or an
ID.

.. list-table:: Assumptions of the harnesses
   :header-rows: 1
   :widths: 8 42 50

   * - Name
     - Assumption
     - Reason
   * - A1
     - The banks push no more entries than the queue has free.
     - The data array reserves queue space before it pushes
       (``no_overflow`` in the unit).
   * - A2
     - The bank pops only a valid head.
     - The bank pops only what it reads (``no_pop_when_empty``).
   * - A3
     - S3 returns a replayed operation only for an entry taken into the
       pipeline and not yet returned, unchanged, and never with a retry
       outcome.
     - The pipeline carries each operation once from S0 to S3
       (``return_to_busy_entry`` and ``free_busy_entry``).
   * - A4
     - A port operation goes to the queue only while a slot is free.
     - The arbiter admits a port operation only while every operation in
       flight could still replay (``push_finds_slot``).
   * - A5
     - The arbiter takes only an offered pick.
     - ``take_needs_pick`` in the unit.
   * - A6
     - An entry is allocated only when it is not live.
     - The slot owner hands out free slots (``alloc_free_entry``).
   * - A7
     - Only a head is released.
     - The reorder buffer releases an entry when its line leaves in order
       (``release_head_only``).
   * - A8
     - The sender consumes no more credits than it holds, at most one per
       lane.
     - The channel rule of the sender (``consume_within_available``).
   * - A9
     - The receiver releases no more entries than it holds, at most one
       per lane.
     - A receiver frees only what it received.
   * - A10
     - ``enable_i`` stays high once raised, and nothing is sent before it.
     - The link comes up once (``enable_held`` and
       ``no_release_before_enable``).
   * - A11
     - A request stays up until it is granted and taken.
     - A valid request is held until accepted, as on every handshake of the
       block.
   * - A12
     - The user advances only when there is a grant.
     - ``advance_needs_grant`` in the unit.
   * - A13
     - The host sends a snoop only with a credit, and never to a line whose
       earlier snoop it has not seen answered in full.
     - The host never sends two snoops to one line (CXL specification,
       snoop rules), and holds one credit per tracker
       (``never_full`` and ``one_snoop_per_line``).
   * - A14
     - S3 decides each issued snoop once, and only an issued one.
     - ``result_to_issued`` and ``not_issued_twice`` in the unit.
   * - A15
     - S3 answers from the state only a line not in M, and reads a line in
       M out of the data array.
     - The snoop decision (``au_snoop_decide``) sends a modified line with
       its data.
   * - A16
     - The eviction buffer answers only a tracker waiting on it.
     - ``answer_to_evict_wait`` in the unit.
   * - A17
     - The data array returns a line only for a tracker waiting for one.
     - ``line_to_waiting`` in the unit.
   * - A18
     - A master allocates a write only after its own check of the line
       missed.
     - The master holds a blocked request (``req_blocked_i``) until its
       check misses.
   * - A19
     - The two masters never allocate one line in the same cycle.
     - The memory port holds the host master back a cycle when the two
       meet on a line with a write.
   * - A20
     - Each master frees only a busy slot of its own.
     - ``free_busy_slot_*`` and ``free_own_master_*`` in the unit.
   * - A21
     - S3 allocates only a line that no entry holds.
     - Its S1 lookup missed, and the arbiter keeps every other operation of
       the set out of S1 to S3 (``alloc_new_line``).
   * - A22
     - GO, data and memory responses reach only an entry that waits for
       them, a merge only a live entry not held by a snoop and never with a
       snoop, and a device-bias miss is a plain allocation.
     - The host agent routes by CQID, and the unit asserts each rule
       (``go_expected``, ``data_expected``, ``memory_read_answered_once``,
       ``merge_to_live_entry``, ``no_merge_while_snooped``,
       ``snoop_not_with_merge``, ``device_alloc_plain``).
   * - A23
     - The pipeline and the home read the table only after it is cleared.
     - ``read_after_init`` and ``lookup_after_init`` in the unit.
   * - A24
     - The walker reports done only for a walk it was sent.
     - ``walk_done_expected`` in the unit.
   * - A25
     - The APB master follows the protocol: setup, then access held until
       ``pready``.
     - AMBA APB protocol.
   * - A26
     - The core side answers as the register block does: it starts one
       access on the synchronized request, raises the acknowledge with the
       answer held stable, and drops it after the request falls.
     - The core half of the handshake is in ``au_regs``, which the proof
       does not include (``ack_holds_answer`` there).
   * - A33
     - The two resets are never asserted at the same time, and word
       address bits 1:0 number the transfers, skipping the number of the
       access that the front end holds.
     - The specification gives the outcome of each reset alone. The
       number ties every core access to its transfer, and the skip keeps
       a transfer that an APB reset dropped apart from a later one.
   * - A27
     - A GO-Err never meets data for its request, before it or in its
       cycle. Every other GO grants a state that fits the request.
     - The host sends no H2D data for a request it answers with GO-Err
       (interface specification, Messages), and grants the state a
       request asks for. ``mshr_go_mismatch`` drops the second half.
   * - A28
     - S3 allocates only a line that no entry holds, and a device-memory
       entry has its data from the array or with the allocation.
     - As A21 (``alloc_new_line`` and ``device_data_source``).
   * - A29
     - Victim data, MSHR fill data, GOs and memory responses reach only an
       entry that waits for them, and S3 hands over a snoop only when the
       buffer is ready and only of a snoop kind.
     - The unit asserts each rule (``victim_to_waiting_entry``,
       ``merge_to_write_out``, ``go_to_waiting_entry``,
       ``snoop_only_when_ready``, ``snoop_kind_legal``,
       ``memory_write_to_busy_entry``).
   * - A34
     - S3 sends an allocation only in a cycle whose answer allows its kind:
       bit k of ``claimed_device`` for a step of a flip's walk
       (``claims_device_i`` high) that holds a claim of rank k for a
       device-memory line, bit k of ``claimed_host`` for any other walk step
       that holds a claim of rank k, neither of which carries write data,
       and ``evict_open`` for every other allocation. The claims, the rank
       and ``claims_device_i`` are free.
     - The decide stages pick the answer bit (``au_walk_decide`` for walk
       steps, with the rank of the step's claim, ``au_tag_decide`` for
       every other allocation).
   * - A30
     - An entry stays due until its write is taken, and is not due again
       before its response.
     - The eviction buffer clears the entry's memory flag when the write is
       taken and frees the entry after the response.
   * - A31
     - An entry's line does not change while it is due.
     - The line is written only at allocation.
   * - A32
     - Memory answers only a taken write, with its tag.
     - AXI B responses answer issued writes, and the memory master returns
       the client's tag.

Concurrent assertions in the units
----------------------------------

Each proved property also has a concurrent assertion in its unit, placed in
the assertion block at the end of the module. Some of them were there
before the proofs (the snoop engine's, the MSHR file's and the eviction
buffer's), and the others were added with them. The tracking assertions of
the FIFO and the bank queue follow one entry at a time, the next push after
the previous one has popped. Both queues take them from one simulation-only
checker, ``au_queue_order_check``, which sees the pushes, pops and fill
level of its queue. A property that spans two units, such as the
credit loop, is split into the part each unit holds.

.. list-table:: Concurrent assertions of the proved properties
   :header-rows: 1
   :widths: 30 70

   * - Unit
     - Assertions
   * - ``au_fifo``
     - ``tracked_entry_held``, ``tracked_entry_in_order`` (in its
       ``au_queue_order_check``), ``count_in_range``
   * - ``au_data_queue``
     - ``tracked_entry_held``, ``tracked_entry_in_order`` (in its
       ``au_queue_order_check``)
   * - ``au_req_replay``
     - ``pick_not_in_flight``, ``pick_oldest_of_line``,
       ``free_count_matches``
   * - ``au_axi_order``
     - ``one_head_per_id``, ``tail_is_live``, ``release_head_only``
   * - ``au_credit_tx``, ``au_credit_rx``
     - ``credits_bounded``, ``consume_within_available``,
       ``owed_bounded``, ``owed_returned``
   * - ``au_rr_arb``
     - ``granted_within_bound``
   * - ``au_snoop``
     - ``one_response``, ``response_sent_once``, ``data_sent_once``,
       ``data_only_when_forwarded``, ``one_snoop_per_line``
   * - ``au_mem_write_table``
     - ``alloc_line_free_0``, ``alloc_line_free_1``,
       ``alloc_lines_differ``, and the check of one outstanding write per
       line
   * - ``au_mshr``, ``au_mshr_lookup``
     - ``alloc_new_line``, ``alloc_to_free_entry``, ``one_entry_per_line``
   * - ``au_evict``, ``au_evict_memory``
     - ``lookup_one_entry``, ``alloc_new_line``, ``alloc_has_free``,
       ``alloc_keeps_reserve``, ``merge_not_before_alloc``,
       ``free_count_matches``, ``read_due_entry``, ``capture_has_room``,
       ``mem_req_stable``
   * - ``au_bias``
     - ``blocked_answer``, ``flip_runs_before_walk``
   * - ``au_regs_apb``
     - ``ready_after_answer``, ``crossing_payload_stable``,
       ``request_falls_after_ack``, ``request_follows_front``

The property of ``evict_line`` that an allocation leaves entries to the
claims ahead of it is written in the RTL as two halves, because
``au_evict`` sees neither the rank nor whether an allocation holds a claim.
``au_evict`` checks that each bit of its answer leaves what it promises
(``open_host_leaves_claims``, ``open_device_leaves_claims``,
``claimed_host_leaves_older``, ``claimed_device_leaves_older``), where
``open_device_leaves_claims`` includes the reserve kept for a command's
claims, and the S3 decisions check that an allocation goes only on the bit
of its claim and rank (``claimed_step_in_rank`` and ``unclaimed_step_open``
in ``au_walk_decide``, ``decide_evict_open`` in ``au_tag_pipe``).

Checking the harnesses
----------------------

A harness that cannot fail proves nothing, so each harness was checked
against a broken copy of the RTL. ``dv/formal/mutate.sh`` copies ``rtl/``
and ``dv/`` to ``build/formal_mutants/<proof>``, changes one line in the
copy and runs the proof there, which must fail. The table gives the checks
that were run and their results. For a proof by k-induction the check
runs as a bounded check (the last argument of ``mutate.sh``), so that the
failure is a counterexample from reset rather than an induction step that
does not close.

.. list-table:: Harness checks with ``dv/formal/mutate.sh``
   :header-rows: 1
   :widths: 18 42 40

   * - Proof
     - Change in the copy
     - Result
   * - ``fifo_order``
     - ``au_fifo``: the read pointer never advances
     - Fails (tracked entry popped with the wrong data)
   * - ``replay_order``
     - ``au_req_replay``: a new entry records no blockers of its line
     - Fails (an entry picked ahead of an older one of its line)
   * - ``credit_loop``
     - ``au_credit_rx``: returned credits are not taken off the owed count
     - Fails (more credits outside the receiver than it has)
   * - ``snoop_response``
     - ``au_snoop``: the tracker in the response register may be picked
       again
     - Fails at a bounded depth of 10 (a response sent twice)
   * - ``bias_block``
     - ``au_bias_flip``: setup goes straight to the walk, skipping the drain
     - Fails at a bounded depth of 20 (the walk starts with an unblocked
       operation of the granule before S3)
   * - ``mem_write_table``
     - ``au_mem_write_table``: the host master may take the cache master's
       slot
     - Fails at a bounded depth of 8 (two writes in one slot)
   * - ``axi_order``
     - ``au_axi_order``: every new entry becomes a head
     - Fails at a bounded depth of 6 (an entry that follows a live entry of
       its ID is a head)
   * - ``axi_order``
     - ``au_axi_order``: a new entry links behind the tail of its ID also
       when that tail's release is pending
     - Fails at a bounded depth of 6 (an entry is not a head after the
       older entry of its ID has left)
   * - ``evict_memory_order``
     - ``au_evict_memory``: the entry on its way to the port may be picked
       again
     - Fails (an entry read twice for one write)
   * - ``mshr_line``
     - ``au_mshr_alloc``: an allocation is taken while no entry is free
     - Fails at a bounded depth of 11 (an allocation takes a valid entry)
   * - ``mshr_go_mismatch``
     - ``au_mshr_data``: a failing GO queues its entry while the entry's
       data still waits in the data FIFO
     - Fails at a bounded depth of 11 (a GO queues the entry whose data
       leaves the FIFO in its cycle)
   * - ``mshr_go_mismatch``
     - ``au_mshr_data``: ``data_before_go`` tied low
     - Fails at a bounded depth of 11 (a data delivery is held for an entry
       without its GO)
   * - ``evict_line``
     - ``au_evict``: ``claimed_device[k]`` is given with k entries free
     - Fails at a bounded depth of 11 (a claimed allocation takes the entry
       left to an older claim). Without the property of the claims, it fails on
       an allocation that finds no free entry.
   * - ``evict_line``
     - ``au_evict``: a released entry is not added back to the free count
     - Fails at a bounded depth of 11 (the free count no longer matches the
       valid entries)
   * - ``evict_line``
     - ``au_evict``: ``claimed_host[k]`` is given with the reserve and k
       entries free
     - Fails at a bounded depth of 11 (a claimed allocation takes the entry
       left to an older claim). Without the property of the claims, it fails on
       a host-memory allocation that takes a reserved entry.
   * - ``evict_line``
     - ``au_evict``: the host data answer ignores the merge stage
     - Fails at a bounded depth of 11 (an allocation with write data meets
       a merge)
   * - ``evict_line``
     - ``au_evict``: ``claimed_host[k]`` ignores the rank
     - Fails at a bounded depth of 11 (a claimed allocation takes the entry
       left to an older claim)
   * - ``evict_line``
     - ``au_evict``: ``claimed_device[k]`` ignores the rank
     - Fails at a bounded depth of 11 (a claimed allocation takes the entry
       left to an older claim)
   * - ``evict_line``
     - ``au_evict``: the host answer ignores the claims
     - Fails at a bounded depth of 11 (an allocation without a claim takes
       an entry left to a claim)
   * - ``evict_line``
     - ``au_evict``: the device answer ignores the reserve kept for a
       command's claims
     - Fails at a bounded depth of 11 (a device-memory allocation without
       a claim takes the reserve beside a command's claim). The harness
       without the reserve for a command's claims passes on this copy.
   * - ``evict_line``
     - ``au_evict``: the device answer keeps the reserve for a flip's
       claims instead of a command's
     - Fails at a bounded depth of 11 (a device-memory allocation without
       a claim takes the reserve beside a command's claim)
   * - ``apb_crossing``
     - ``au_regs_apb``: the crossing flops are cleared at once by the core
       reset alone
     - Fails (``issue`` and the front end's next request change between
       ``pclk_i`` edges)
   * - ``apb_crossing``
     - ``au_regs_apb``: the front end keeps its request when it sees a core
       reset
     - Fails (a transfer that an APB reset dropped is performed after the
       next core reset)
   * - ``apb_crossing``
     - ``au_regs_apb``: the front end samples ``rst_ni`` instead of the
       caught core reset
     - Fails (a transfer that an APB reset dropped is performed after the
       next core reset)

GO that does not fit its request
--------------------------------

A GO whose kind or state does not fit its request is a host protocol error,
which the MSHR file reports as ``ErrProtocol``. ``mshr_go_mismatch`` once
failed in 11 cycles on such a GO in the cycle that the request's data was
taken: the entry was queued to run twice, once for the GO and once when the
data left the data FIFO, so it was freed twice and a later allocation took a
live entry. A failed entry whose data is in the FIFO, or enters it with the
GO, is now queued only when the data leaves the FIFO, and the data is then
dropped. The two data properties of the harness were added with the fix.
On the earlier design ``mshr_go_mismatch`` failed the second of them at step
4, where the data of a failed entry fills its way.

Data that left the FIFO in the GO's own cycle was still used as data from
before the GO. It is now dropped as well. A delivery that the fill path held
when a failing GO arrived was still taken into its way, because a held
request cannot be withdrawn. Data whose entry has no GO is now offered only
in a cycle in which the fill path takes it, so no delivery of a failed entry
is ever held, and the harness checks every delivery the fill path takes.
With such data offered and held as before (``data_before_go`` tied low in a
copy, ``bash dv/formal/mutate.sh``), ``mshr_go_mismatch`` fails at step 5,
where a data delivery is held for an entry without its GO.

Not proved
----------

Every proof of the table holds for every depth. The reorder buffer
``au_axi_rob`` is not proved end to end, because the proof covers its order
tracker only. The arbiter's set interlock, on which A21 and A28 rest, is
checked in simulation only (``issue_clear_of_stage``), and ``bias_block``
follows operations through a model of S1 to S3, not through the tag
pipeline. Progress is proved only for the credit return and the
round-robin arbiter.

``apb_crossing`` treats every synchronizer flop as ideal, so a stage that
resolves a cycle late is not modelled. The third stage of the core reset
catcher in ``au_regs_apb`` exists for that case, and the proof also passes
with two. The check that the front end's decisions hold between ``pclk_i``
edges has no concurrent assertion, because a simulation without delays
cannot show a change between edges.

``abc pdr`` did not close ``evict_line``, ``mshr_line``,
``mshr_go_mismatch`` or ``axi_order`` within ten minutes each, with the
harnesses as they were before the invariants of the MSHR file and the order
tracker were added. The eviction buffer's properties closed by k-induction
at depth 1 without extra assertions.

Run time
--------

The proofs were timed on a shared eight-core machine whose load average,
from other work, was between 4 and 10. ``make -j2 formal`` passed all 14
proofs in 32 s of wall time and 63 s of user CPU time. Each proof also ran
alone, one at a time, with the wall times below, which include the Yosys
front end.

.. list-table:: Wall time of each proof run alone (``bash dv/formal/run.sh NAME``)
   :header-rows: 1
   :widths: 60 40

   * - Proof
     - Wall time
   * - ``bias_block``, ``fifo_order``, ``credit_loop``, ``evict_line``,
       ``evict_memory_order``, ``mshr_line``, ``rr_arb_progress``
     - 1 s or less each
   * - ``data_queue_order``, ``mshr_go_mismatch``
     - 2 s each
   * - ``replay_order``, ``snoop_response``
     - 4 s each
   * - ``mem_write_table``
     - 8 s
   * - ``axi_order``
     - 9 s
   * - ``apb_crossing``
     - 21 s
