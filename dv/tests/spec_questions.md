# Questions to the specification from verification

Every question below has been answered in the interface specification. Failures of tests against the design are listed in the known-issues list of the documents, not here.

## Question: CQID reuse while H2D data is still due

Stimulus: a RdShared receives its GO before its H2D data, and the block sends a new request with the same CQID before that data arrives.
Expected: the interface specification, section Tags, makes a CQID unique only among requests that have not yet received their GO-type response, so the reuse would be legal, yet the late H2D data then carries a CQID that names two requests.
Seen: the host model reports this reuse as a protocol error. Proposed reading: a CQID stays in use until its GO-type response and, where one is expected, its H2D data have both arrived.

## Question: snoop that meets a CleanEvict awaiting its GO

Stimulus: SnpData, SnpInv or SnpCur reaches a line whose CleanEvict has been sent and has no GO yet.
Expected: the interface specification, section Snoops, says the snoop is answered from the eviction entry but gives the response only for DirtyEvict (RspIFwdM with data), and does not say whether the later GO-WritePull is answered with bogus data.
Seen: the host model accepts any invalid-state response (RspIHitI, RspIHitSE or RspIFwdM). After a forwarding response it requires bogus pull data; after any other it accepts either and never writes the pulled data to memory.

## Question: GO-Err answering an eviction

Stimulus: the host answers a DirtyEvict, CleanEvict or CleanEvictNoData with GO-Err.
Expected: the interface specification, section Messages, allows GO-Err for any request, but section Errors from the host only describes misses and upgrades.
Seen: the host model never sends GO-Err to an eviction; the GO-Err injection waits for the next request to the line that is not an eviction.

Answered in the interface specification: section Tags (a CQID stays in use until its GO-type response and any expected data have arrived), section Snoops (responses of DirtyEvict and CleanEvict entries, bogus pull data after SnpData or SnpInv), section Errors from the host (GO-Err answering an eviction).

## Question: set index of a line

Stimulus: the evictions test fills one set by reading and writing `NumWays + 4` lines whose line addresses differ by a multiple of `NumSets`.
Expected: the interface specification does not say which address bits select the set, so a test cannot aim victims at one set.
Seen: not run yet. The test assumes the low line-address bits select the set, which is the reading a user would expect. If the design hashes the index, the test needs the function.

## Question: reads merged behind an upgrade that gets GO-Err

Stimulus: a line is held in S. A partial write upgrades it with RdOwn, which the host answers with GO-Err, and two reads of the line arrive while the upgrade waits.
Expected: the interface specification, section Errors from the host, fails the write with SLVERR and keeps the line in S, but does not say whether reads merged after the write are answered from S (OKAY with the old data) or fail with it (SLVERR).
Seen: not run yet. The test accepts either for those reads and requires SLVERR on the write and no host message for a later read of the line.

## Question: write to a poisoned line

Stimulus: a line installed poisoned is written by a partial or a full-line write.
Expected: the interface specification, section Responses and ordering, gives SLVERR for reads of a poisoned line only. It does not say whether a write gets SLVERR, and whether a full-line write clears the poison.
Seen: not run yet. The reference model accepts OKAY or SLVERR for any access to a line after poison was injected on it.

## Question: selecting CleanEvict for E victims

Stimulus: an E victim with CleanEvict selected.
Expected: the register that selects CleanEvict is not in the interface specification yet, so the evictions test covers CleanEvictNoData and DirtyEvict (with GO-WritePull and GO-WritePullDrop) only.
Seen: not run.

Answered in the interface specification: section Builds and parameters (the set is the low bits of the line address), section Errors from the host (reads merged after a failed upgrade write get SLVERR; writes to a poisoned line get OKAY, a full-line write clears the poison). The CleanEvict selection register waits for the register block.

## Question: snoop meeting an eviction whose request has not been sent

Stimulus: a dirty or clean victim is placed in the eviction buffer while the D2H request channel has no credit, and a snoop of the line arrives before the eviction request is sent.
Expected: the interface specification, section Snoops, gives the answer of a DirtyEvict or CleanEvict "awaiting its GO" and of a CleanEvictNoData "already sent", but not of an entry whose request is still waiting for a credit (in particular a CleanEvictNoData, whose entry is freed only when it is sent).
Seen: the host model accepts RspIHitI from a line the directory counts as held only while an eviction of it has been sent and has not reached the home. An unsent eviction is expected to answer like the line it holds (or like a sent DirtyEvict or CleanEvict entry). Proposed reading: an entry whose request is not sent answers from the state it holds, and its request is still sent afterwards.

## Question: snoop response waiting for a D2H data credit

Stimulus: SnpInv of a modified line while the D2H data channel has no credit.
Expected: the interface specification does not say whether RspIFwdM may be sent before its data has a credit, or must wait for it.
Seen: `starve_d2h_data` accepts either; it requires only that responses without data keep flowing.

## Question: which snoops meet no conflict

Stimulus: `perf_snoop_latency` times snoops while the ports run at full load.
Expected: the interface specification, section Snoops, bounds the answer of "a snoop that meets no conflict" at 24 cycles but does not define a conflict.
Seen: the test counts a snoop as free of conflict when nothing is in flight on its own line as seen at the ports (no accelerator burst touching the line, no request of the block for the line at the host or sent while the snoop is open). Work on other lines of the same set or bank counts as load, not as a conflict.

Answered in the interface specification, section Snoops: an eviction entry whose request is not yet sent answers like an entry awaiting its GO, and its request is still sent; snoop data may be sent before or after its response. The definition of a conflict for the snoop latency target is still open.
