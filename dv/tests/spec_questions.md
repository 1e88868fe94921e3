# Questions to the specification from verification

Every question below has been answered in the interface specification. The last one, on the time a host read waits for the flip to host bias that it starts, is answered in part. Failures of tests against the design are listed in the known-issues list of the documents, not here.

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

Answered in the interface specification, section Snoops: an eviction entry whose request is not yet sent answers like an entry awaiting its GO, and its request is still sent; snoop data may be sent before or after its response; a snoop meets a conflict when its own line has an MSHR, an eviction entry, a walk step, a host access of the device-memory home, an earlier snoop or a pipeline operation ahead of it in flight, and work on other lines of its set or bank is load. `perf_snoop_latency` classifies snoops by that definition, as far as the ports and the testbench models show it (see the verification guide, Snoop latency).

## Question: device physical address on the memory masters

Stimulus: any device-memory access that reaches a memory master.
Expected: the interface specification, section Device memory, says a window address is decoded into a device physical address with two-way channel interleave at a programmable granularity, and section Memory masters says the channel is the top address bit on both masters. It does not say which bit is the top bit, nor whether the interleave bit is removed from the address within a channel.
Seen: the testbench reads the offset in the window as the device physical address, takes the channel from the bit selected by `DM_INTERLEAVE`, removes that bit, and puts the channel in bit 51, the top bit of the 52-bit physical address. Its memory image and the end-of-test image check use this mapping, so another mapping shows as image and ordering errors.

## Question: MemInv

Stimulus: the host sends MemInv (with MemSnpInv) to a window line that it does not cache.
Expected: `au_cxl_pkg` defines MemInv, but the interface specification, section M2S requests and S2M responses, gives outcomes only for MemRd, MemWr and MemWrPtl.
Seen: the testbench expects exactly one S2M NDR of any opcode and no change of data.

## Question: snoop type of the host's own M2S requests

Stimulus: the host serves a RdCurr, a RdOwn, an ItoMWr or a DirtyEvict of the block to a host-bias window line through M2S.
Expected: the interface specification does not say which snoop type the host uses for these MemRd and MemWr requests.
Seen: the testbench host uses MemSnpNone for them, and for every non-caching write of its CPU.

## Question: M2S request outside the window

Stimulus: MemRd or MemWr to a line below or above the device-memory window, or sent in the first cycle after a core reset, when the window registers are back at their reset values.
Expected: the interface specification, section M2S requests and S2M responses, says every M2S request gets exactly one S2M response, but not what a request outside the window does.
Seen: the testbench requires exactly one S2M response of the matching kind (DRS for MemRd, NDR for a write) and no memory-master access. It accepts any DRS data, poisoned or not.

## Question: host guarantee 8 and the recall of a flip to device bias

Stimulus: during a flip to device bias the block sends RdOwnNoData for a line and the host answers GO-E, which grants ownership.
Expected: host guarantee 8 forbids M2S requests to a line whose ownership the host has granted until the block's eviction of it has completed, but a recalled line is never evicted by a host message.
Seen: the testbench host applies guarantee 8 only to RdOwn, which the block always follows with DirtyEvict. After a recall it sends M2S requests to the line freely.

## Question: cache-path write-backs after a flip to host bias is reported

Stimulus: software flips a granule with dirty lines to host bias and polls `IRQ_STATUS.FLIP_DONE`.
Expected: the interface specification, section Bias flips, says the flip writes back the dirty lines and then sets host bias, but not whether the write-backs have had their B when the flip is reported.
Seen: the testbench fails a cache-path read of a host-bias granule at any time, but accepts cache-path writes to it after the flip was reported, because a posted write-back stays ordered by the memory masters' write table.

## Question: read hits while a starved channel holds every MSHR

Stimulus: on a grid point with 8 or 16 MSHRs, D2H request credits (or H2D response or data) are withheld while 16 read misses and 16 full-line write misses are queued on the ports, followed by 16 read hits on other IDs.
Expected: the interface specification, section Credits, says a starved channel stops only the flows that need it, which would let the hits complete. The architecture lets the arbiter stop taking port requests while the replay queue is full.
Seen: the misses fill the MSHRs and the 16 replay slots, and the hits wait until the starvation ends. The tests `starve_d2h_req`, `starve_h2d_rsp` and `starve_h2d_data` failed on such points.

Answered in the interface specification, section Credits: a full replay queue stops the ports from issuing to the tag pipeline, so once the misses behind a starved channel hold every MSHR and every replay slot the ports apply backpressure until credits return; hits complete while MSHRs or replay slots are left, and nothing is lost. The starvation tests now size their misses from `Cfg`, require the hits while resources are left, and require backpressure without loss once they are not.

## Question: end of a clean for a streaming write's eviction

Stimulus: a streaming partial write completes (RdOwn, merge, B) just before software issues a clean of its line, and the clean ends before the write's DirtyEvict has been answered.
Expected: the interface specification, section Cache maintenance, says a write whose B was sent before the command was taken is covered and its line written back, and that the command ends when every write-back it started has left the eviction buffer. It does not say whether a write-back started by the write itself, not by the command, must have left too.
Seen: `maint_random_peer` does not check such a line at the end of the command while its write-back is at the host, and would report it as stale if the block had not sent the DirtyEvict yet. This has not been seen.

Answered in the interface specification: section Window and address layout (the channel is address bit 51 and the interleave bit is removed), section M2S requests and S2M responses (MemInv gets NDR Cmp and changes no data, MemInv with SnpData or SnpInv flips a device-bias granule, MemSnpNone is treated as SnpCur, a request outside the window gets a poisoned DRS of zeros or NDR Cmp and is logged), section Host guarantees (guarantee 8 applies to lines the block evicts, not to recalled lines, whose later M2S requests are ordinary device-bias accesses), section Bias flips (a flip to host bias is reported once every write-back of the granule has its B from the cache-path master, so a host read issued right after the report returns the written-back data). The testbench host applies guarantee 8 to RdOwn only and lets M2S requests to recalled lines go at once; `corner_recall_m2s` sends them in the first cycles after the flip is reported, and `corner_flip_host_read` reads every written-back line right after a flip to host bias is reported. On the small build (seed 1, B latencies from 4 to 300 cycles) every flip was reported only after all 16 write-backs had their B, so the read behind a trailing write-back has not been exercised. The test passes on both builds. `dm_flip_trailing_writeback` holds every B of the cache-path memory through the flip and finds on both builds that the report waits for all of them (see the known-issues list).

Answered again in the interface specification, section Bias flips: `dm_flip_trailing_writeback` showed that the report waits for the B of every write-back, because an eviction entry holds its line until its B and step 3 of the flip waits for every entry of the granule. The section said both, and now says that the report comes after the last B. The test requires exactly that and reads every written-back line in the cycle of the report.

## Question: host message for a clean line dropped after an uncorrectable error

Stimulus: a clean host-memory line in E or S has an uncorrectable word, and a read hit finds it (`corner_err_read_full_set`, `corner_err_fill_race`).
Expected: the interface specification, section Errors, says the read gets SLVERR and the clean line is invalidated so that the next access fetches it again. It does not say whether the block tells the host with a CleanEvictNoData.
Seen: no message is sent. The host model keeps counting the line as held by the device, and the drain's check that the host counts no line as held fails unless the line is requested again. `corner_err_fill_race` reads every dropped line again before the drain. Proposed reading: the invalidation is an eviction of the line and sends CleanEvictNoData, or the specification states that the host's directory may keep a stale entry, which only costs a snoop answered RspIHitI.

## Question: host requests behind home trackers held for a starved S2M channel

Stimulus: the host withholds S2M NDR credits and sends more writes than the NDR credits, the home trackers and the M2S request-with-data buffer hold together, then reads (`dm_starve_s2m_ndr_trackers`), or the same with DRS and reads first (`dm_starve_s2m_drs_trackers`).
Expected: the device-memory home document, section Issue stages and responses, says a starved S2M channel stops only the requests that need it. The interface specification, section Credits, gives the backpressure rule for a starved channel only for accelerator operations (MSHRs and replay slots), and says nothing of the home trackers.
Seen: the writes take every tracker and no read is answered until the credits return. The tests require the reads to go on, as the device-memory home document reads. If the specification instead lets the starved channel stop the other requests once every tracker is held, the tests would require that the other requests go on while trackers are left, that the block then holds back M2S credits without losing a request, and that everything completes after the release.

Answered in the interface specification, section Credits: M2S requests form a read class (MemRd of every snoop type, and MemInv, the M2S request channel) and a write class (MemWr and MemWrPtl, the M2S request-with-data channel), and each class keeps a reserve of home trackers (a quarter on both builds) that the other class cannot take. While NDR is starved reads are taken and answered for as long as the host sends them, and while DRS is starved writes are. The starved class stops getting M2S credits back once it holds its share and its buffer is full, nothing is lost, and its requests complete after the release. The tests' expectation stands as written.

## Question: eviction entries that evictions can hold

Stimulus: the host holds every DirtyEvict before its GO-WritePull, while read misses to full sets of dirty lines and a clean of a run of dirty lines need eviction entries, and a read then finds an uncorrectable word in a clean line (`corner_scrub_no_evict_entry`).
Expected: the interface specification, section Builds and parameters, gives the eviction buffer `NumEvicts` entries (32 on the large build, 8 on the small one), and section Errors drops the scrub of a clean line only when it finds no free eviction entry. It does not say that some entries are kept from victims, from the write-backs of a walk or from scrubs.
Seen: at most `NumEvicts - 2` DirtyEvicts were outstanding (30 on the large build, 6 on the small one, seeds 1 to 3). The last two misses sent no RdShared, the clean sent none of its write-backs, and the scrub sent no CleanEvictNoData until the host answered the held evictions. The test takes the point at which the block sends no further eviction as the state with no free entry, and checks only that at most `NumEvicts` DirtyEvicts are outstanding. Proposed reading: the specification gives the number of entries that host evictions can hold at once, or names the requests that the other entries are kept for, so that a test can tell when a scrub must find a free entry.

Answered in the interface specification, section Builds and parameters: two entries are kept for write-backs of device-memory lines (`EvictDmReserve`), so at most `NumEvicts - 2` entries hold host-memory lines at once, and victims, write-backs of a clean and scrubs wait, or a scrub is dropped, while that many are outstanding. The test now requires exactly `NumEvicts - 2` held DirtyEvicts at the point where the block sends no further eviction.

## Question: time a host read waits for its flip to host bias

Stimulus: a host MemRd with SnpData reaches a device-bias granule with dirty lines while the block waits for the host on other work: host-memory misses in every set of the granule behind a D2H request channel that the host no longer drains (`walk_sets_host_read`), or a clean of host-memory lines whose DirtyEvicts the host does not take or does not answer (`walk_shared_host_read_starved`, `walk_shared_host_read_go_held`).
Expected: the interface specification, section Bias flips, says the flip sends no host message, so a host access to a device-bias granule always completes. It gives no bound on the time from the read to its DRS, while section Cache maintenance lets a walk step wait for the misses of its set and lets a maintenance command keep the shared walker while it waits.
Seen: the tests allow 20 cycles for each step of the flip's walk and 2,000 cycles more (see Flips with the host side stalled in the verification guide). Proposed reading: the specification gives a bound for a flip to host bias in walk steps and write-backs, and states that neither a set step of a flip nor the walker's owner waits for a host message.

Partly answered in the interface specification, section Cache maintenance: a set step of a flip's walk passes ways reserved by misses outside its granule, a flip takes the walker from a maintenance command, which resumes after the flip's walk, and the section lists every wait of a flip's walk, none of which is a host message. It gives no total figure in cycles, so the tests keep their own bound, and the known-issues list says so.
