Interface specification
=======================

aurochs-dcoh is the device coherency engine and device cache of a CXL Type-2
accelerator. It sits between the accelerator's AXI4 masters, the card's two
DRAM controllers and the credited protocol channels of the CXL controller. The
cache is a write-back, set-associative cache of 64-byte lines that holds host
memory and device-attached memory coherently, with one MESI state per line.

This document specifies what is seen at the block's ports. It is written so
that a testbench and a reference model can be built from it alone. Where two
requests can meet on one line or one resource, it states the outcome, or
states that the order is free.

Builds and parameters
---------------------

Every size is a field of the configuration parameter ``Cfg`` of ``au_dcoh``
(type ``au_pkg::au_cfg_t``). Two builds are shipped. The file list
``rtl/au_large.f`` gives the large build, and ``rtl/au_small.f`` defines
``AU_BUILD_SMALL`` and gives the small build.

=========================== ============ ============
Field                       Large        Small
=========================== ============ ============
Capacity                    2 MiB        256 KiB
``NumWays``                 16           8
``NumSets``                 2048         512
``NumPorts``                4            1
``PortDataWidth``           512          256
``NumMshrs``                192          64
``MshrMerges``              8            8
``NumEvicts``               32           8
``NumBanks``                8            4
``RobSlots`` (per port)     192          64
``WbufSlots`` (per port)    64           32
``ReplaySlots``             16           16
``D2hReqLanes``             2            1
``H2dRspLanes``             2            1
``MemDataWidth``            512          256
``BiTrackers``              64           32
=========================== ============ ============

The regression also runs a grid of small capacities: 4 to 16 ways, 8 to 192
MSHRs, one to four ports, and 256- or 512-bit port data. ``NumWays``,
``NumSets`` and ``NumBanks`` must be powers of two, and ``NumSets`` must be a
multiple of ``NumBanks``. ``BiTrackers``, the number of back-invalidate
trackers, may be set from 2 to 64.

Two of the ``NumEvicts`` eviction entries are kept for write-backs of
device-memory lines (``EvictDmReserve``), so that a flip never waits behind
host evictions. At most ``NumEvicts - 2`` entries therefore hold host-memory
lines at once: victims, write-backs of a clean and scrubs of clean lines
all wait, or a scrub is dropped (see Errors), while that many host-memory
evictions are outstanding. Entries claimed by waiting maintenance steps are
kept from them as well (see Cache maintenance).

The set of a line is given by the low ``log2(NumSets)`` bits of its line
address (address bits 6 and up), so lines ``NumSets`` lines apart share a
set. The data bank is given by the low ``log2(NumBanks)`` bits of the set.

Fixed values: lines are 64 bytes, the physical address is 52 bits, AXI
addresses are 64 bits, AXI IDs are 8 bits, and memory master IDs are 8 bits.

Clocks and resets
-----------------

============== ============ =============================================
Signal         Direction    Description
============== ============ =============================================
``clk_i``      input        Core clock. Every port except APB is timed by it.
``rst_ni``     input        Core reset, active low, asynchronous assertion.
``pclk_i``     input        APB clock, up to 100 MHz, with no phase relation to
                            ``clk_i``.
``presetn_i``  input        APB reset, active low, asynchronous assertion.
============== ============ =============================================

The target clock is 450 MHz on ASAP7. The CXL controller does its own clock
crossing, so the protocol channels are in the core domain.

Core reset
~~~~~~~~~~

A core reset clears every line, MSHR, eviction entry, reorder slot and credit.
Dirty data in the cache is lost, so software must flush the cache before it
resets the core alone. The accelerator masters, the memory controllers' AXI
slaves and the CXL controller are in the core reset domain: they must be reset
together with the core, because a burst or a credit that was half done cannot
be resumed. The testbench resets its peer models with the core.

After ``rst_ni`` is released, a sequencer writes every tag set invalid and
every bias granule to host bias. This takes ``NumSets`` cycles plus a few
(2,052 cycles or fewer on the large build, 516 on the small one). Until it
finishes:

* no AXI slave raises AWREADY, WREADY or ARREADY,
* no credit is returned on any channel the block receives,
* APB accesses wait with PREADY low.

The first access after the sequencer ends is accepted normally. No port
accepts a transfer while the logic behind it is in reset.

APB reset
~~~~~~~~~

An APB reset alone aborts only the APB front end. The register values held
in the core are kept. An access that was crossing into the core completes
there, and its answer is dropped.
The section Resets and the configuration port gives the outcome of each
reset for an APB access in progress.

Accelerator ports
-----------------

There are ``NumPorts`` AXI4 slave ports. Every signal is an array indexed by
port, for example ``s_axi_araddr_i[p]``. AXI4 signals that are not listed
(AxQOS, AxREGION, AxUSER, WUSER, RUSER, BUSER) are not present.

===================== ===== ============================ ==============================
Signal                Dir   Width                        Notes
===================== ===== ============================ ==============================
``s_axi_awvalid_i``   in    1                            
``s_axi_awready_o``   out   1                            
``s_axi_awid_i``      in    8                            
``s_axi_awaddr_i``    in    64                           
``s_axi_awlen_i``     in    8                            
``s_axi_awsize_i``    in    3                            
``s_axi_awburst_i``   in    2                            FIXED, INCR, WRAP
``s_axi_awlock_i``    in    1                            Exclusive, see below
``s_axi_awcache_i``   in    4                            Policy, see below
``s_axi_awprot_i``    in    3                            Ignored
``s_axi_wvalid_i``    in    1
``s_axi_wready_o``    out   1
``s_axi_wdata_i``     in    ``PortDataWidth``
``s_axi_wstrb_i``     in    ``PortDataWidth/8``
``s_axi_wlast_i``     in    1
``s_axi_bvalid_o``    out   1
``s_axi_bready_i``    in    1
``s_axi_bid_o``       out   8
``s_axi_bresp_o``     out   2
``s_axi_ar*``         in    as AW                        Same set as AW
``s_axi_arready_o``   out   1
``s_axi_rvalid_o``    out   1
``s_axi_rready_i``    in    1
``s_axi_rid_o``       out   8
``s_axi_rdata_o``     out   ``PortDataWidth``
``s_axi_rresp_o``     out   2
``s_axi_rlast_o``     out   1
===================== ===== ============================ ==============================

Transfers
~~~~~~~~~

The ports accept every legal AXI4 burst: FIXED, INCR and WRAP, lengths 1 to
256 (WRAP 2, 4, 8 or 16), every size up to the data width, and unaligned start
addresses. A burst must not cross a 4 KiB boundary, and the reserved burst
type must not be used. A master that breaks these AXI rules gets undefined
results, and the simulation assertions flag it.

The block splits each burst into operations of one 64-byte line each, in
beat order, one per line it touches. A WRAP burst that spans lines and starts
inside a line is the exception: its beats return to the starting line after
the wrap, so that line gets a second operation for the beats before the
start address. A FIXED burst touches one line. Its write beats merge into the line in beat
order, so a byte written by two beats holds the later beat's value, and its
read beats all return the same copy of the line.

Allocation policy
~~~~~~~~~~~~~~~~~

AxCACHE selects the policy of each burst.

====================================== ====================== ============================================
AxCACHE                                Policy                 Behaviour
====================================== ====================== ============================================
bit 1 set, bit 2 or bit 3 set          write-back allocate    Allocates on read and write misses.
bit 1 set, bits 3 and 2 clear          streaming              Served from the cache on a hit, no allocation on a miss.
bit 1 clear                            device-memory-direct   Never served from the cache. A cached copy is
                                                              written back and invalidated first, and the access
                                                              is then performed at memory. B is sent only when
                                                              memory has answered.
====================================== ====================== ============================================

The policy changes where data lives and which messages are sent, never the
data a read returns.

Addresses
~~~~~~~~~

An address with any bit set at or above bit 52 gets DECERR. A read gets
DECERR with zero data on every beat. A write has all its W beats taken and
gets a DECERR B. Such a burst sends no message and keeps its place in the
per-ID order.

Addresses inside the device-memory window (base and size registers, empty at
reset) are device memory. Every other address is host memory. While the
window is empty, every access is to host memory.

Exclusive accesses
~~~~~~~~~~~~~~~~~~

The block does not support exclusive accesses. A burst with AxLOCK set is
performed as a normal access and answered OKAY, which tells the master that
the exclusive access failed.

Responses and ordering
~~~~~~~~~~~~~~~~~~~~~~

=========================================================== ==========
Condition                                                   Response
=========================================================== ==========
Normal completion                                           OKAY
Address at or above 2\ :sup:`52`                            DECERR
Uncorrectable data error in the line read                   SLVERR on the beats of that line
Read of a line that is marked poisoned                      SLVERR on the beats of that line
Host answered the line's request with GO-Err                SLVERR
Poisoned fill data                                          SLVERR on the beats of that line
=========================================================== ==========

A write burst gets one B after every line of the burst has completed. BRESP
is the worst response of its lines (DECERR, then SLVERR, then OKAY).

R bursts of one ID are returned in AR order, and B responses of one ID in AW
order. Bursts of different IDs complete in any order, and their R beats may
interleave. A read and a write on the same port, or on different ports, that
are both outstanding at the same time are unordered with each other.

Once a write's B has been sent, every read whose AR is accepted afterwards, on
any port, returns that write's data or the data of a later write to the same
bytes. Writes to one line take effect in one order that every port observes,
and a read returns for each byte the value of one write in that order that
was not yet overwritten when the read took effect. Two writes to the same
bytes that are outstanding at the same time may take effect in either order,
unless they come from one port with the same AXI ID, in which case they take
effect in AW order.

Protocol channels
-----------------

The block ends at the credited protocol channels of the CXL controller. The
link layer, flit packing, CRC, replay and the PHY are outside it. The channels
carry the CXL.cache and CXL.mem message classes with field encodings of this
block's own, defined in ``au_cxl_pkg``. The message set is a subset of the CXL
message set, and there is no bit compatibility with the standard's flits.

Channel signals
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Channel
     - Dir
     - Lanes
     - Message type
     - Signals
   * - D2H request
     - out
     - ``D2hReqLanes``
     - ``d2h_req_t``
     - ``d2h_req_valid_o``, ``d2h_req_o``, ``d2h_req_credit_i``
   * - D2H response
     - out
     - 1
     - ``d2h_rsp_t``
     - ``d2h_rsp_valid_o``, ``d2h_rsp_o``, ``d2h_rsp_credit_i``
   * - D2H data
     - out
     - 1
     - ``d2h_data_t``
     - ``d2h_data_valid_o``, ``d2h_data_o``, ``d2h_data_credit_i``
   * - H2D request
     - in
     - 1
     - ``h2d_req_t``
     - ``h2d_req_valid_i``, ``h2d_req_i``, ``h2d_req_credit_o``
   * - H2D response
     - in
     - ``H2dRspLanes``
     - ``h2d_rsp_t``
     - ``h2d_rsp_valid_i``, ``h2d_rsp_i``, ``h2d_rsp_credit_o``
   * - H2D data
     - in
     - 1
     - ``h2d_data_t``
     - ``h2d_data_valid_i``, ``h2d_data_i``, ``h2d_data_credit_o``
   * - M2S request
     - in
     - 1
     - ``m2s_req_t``
     - ``m2s_req_valid_i``, ``m2s_req_i``, ``m2s_req_credit_o``
   * - M2S request with data
     - in
     - 1
     - ``m2s_rwd_t``
     - ``m2s_rwd_valid_i``, ``m2s_rwd_i``, ``m2s_rwd_credit_o``
   * - S2M no-data response
     - out
     - 1
     - ``s2m_ndr_t``
     - ``s2m_ndr_valid_o``, ``s2m_ndr_o``, ``s2m_ndr_credit_i``
   * - S2M data response
     - out
     - 1
     - ``s2m_drs_t``
     - ``s2m_drs_valid_o``, ``s2m_drs_o``, ``s2m_drs_credit_i``
   * - S2M back-invalidate snoop
     - out
     - 1
     - ``s2m_bisnp_t``
     - ``s2m_bisnp_valid_o``, ``s2m_bisnp_o``, ``s2m_bisnp_credit_i``
   * - M2S back-invalidate response
     - in
     - 1
     - ``m2s_birsp_t``
     - ``m2s_birsp_valid_i``, ``m2s_birsp_i``, ``m2s_birsp_credit_o``

Credits
~~~~~~~

Each lane carries at most one message per cycle. A message is transferred in
every cycle its valid is high; there is no ready. Credits count messages, and
each channel has one credit pool shared by its lanes.

* A sender may assert valid on a lane only while it holds a credit for that
  channel, and it uses one credit per message.
* A receiver returns a credit by pulsing its credit signal for one cycle. A
  multi-lane channel has one credit wire per lane, and each wire returns at
  most one credit per cycle.
* After reset every sender holds zero credits. Each receiver returns its
  initial credits (its buffer depth) once it is ready, and afterwards returns
  one credit for every message it has taken out of its buffer. The block
  returns an H2D request credit only once the snoop has been answered (see
  Snoops).
* On a two-lane channel, lane 1 is used only in a cycle in which lane 0 is
  used, and the lane 0 message is the older of the two.
* The block counts credits returned to it from the first cycle after
  ``rst_ni`` is released.

The block, as a receiver, returns these initial credits after its reset
sequencer has finished:

===================== ==================== ======= =======
Channel               Parameter            Large   Small
===================== ==================== ======= =======
H2D request           ``H2dReqCredits``    8       8
H2D response          ``H2dRspCredits``    16      16
H2D data              ``H2dDataCredits``   16      16
M2S request           ``M2sReqCredits``    16      16
M2S request with data ``M2sRwdCredits``    8       8
M2S BIRsp             ``M2sBirspCredits``  8       8
===================== ==================== ======= =======

The block, as a sender, can hold at most ``TxMaxCredits`` (64) credits per
channel. The controller must not grant more.

Channels are independent. A starved channel stops the flows that need it,
and snoop responses, snoop data and eviction data never wait behind requests.
Accelerator operations that need a starved channel hold their MSHRs, and those
that cannot get an MSHR wait in the replay queue (``ReplaySlots`` entries).
While MSHRs or replay slots are left, the accelerator ports go on accepting
requests and hits complete. A read also needs a free reorder slot of its port
(``RobSlots``), and reads that wait hold theirs. A full replay queue stops
the ports from issuing to the tag pipeline, so once the misses behind a
starved channel hold every MSHR and every replay slot, the accelerator ports
apply backpressure (AWREADY, WREADY and ARREADY low once their own buffers
are full) until credits return. No accepted request is lost or answered
twice, and every request completes after the credits return. Snoops and M2S
requests are not held by the replay queue.

M2S requests fall into two classes by the S2M channel that answers them.
MemRd of every snoop type forms the DRS class, and MemWr, MemWrPtl and
MemInv form the NDR class. A BIConflict takes no tracker (see
Back-invalidate). Behind the M2S request channel the block keeps MemRd and
MemInv in separate buffers, each as deep as the channel's credits, and both
share those credits. A MemInv that waits for a tracker therefore
never holds up a MemRd that arrived after it. A malformed request waits in
the MemInv buffer and is dropped from its head, so it keeps its credit while
MemInv requests ahead of it wait. A request holds a home tracker
from the cycle it leaves its buffer until its S2M message is queued. A class
may take a tracker while it holds fewer than ``HomeTrackers`` minus the other
class's reserve. It may go past that share by the credits the block holds
for the class's S2M channel beyond the messages already queued there, at
most by the other class's reserve minus one, and only in a cycle in which
the home's queue of host-path memory requests of the class's kind (reads for
the DRS class, writes for the NDR class, four requests each) is not full. A
class therefore never holds every tracker. Trackers taken past the share are
covered by credits in hand, so once a channel is starved its class is back
within ``HomeTrackers`` minus the other reserve when those credits are used,
and never holds the trackers that the other class needs:

============ ============================ ======= =======
Class        Reserve                      Large   Small
============ ============================ ======= =======
DRS          ``HomeTrackers`` / 4          16      8
NDR          ``HomeTrackers`` / 4          16      8
============ ============================ ======= =======

While S2M NDR is starved, host reads are taken and answered for as long as
the host sends them, and while S2M DRS is starved, host writes and MemInv
requests are. MemInv requests that arrive while the NDR class holds its share
wait in their buffer and keep their M2S request credits, so reads are taken
until the host has used every M2S request credit on waiting MemInv requests.
The block stops returning the M2S credits of a starved class once that class
holds its share of trackers and its buffer is full, and nothing is lost. The
requests of the starved class complete after the credits return.

The home takes every answer of the host-path master whatever its S2M queues
hold. A write's answer frees its write table slot at once, and a tracker
whose S2M message cannot be queued keeps the message (the read's data in
the tracker's line buffer) and sends it when the channel has room. A starved
S2M channel therefore never holds a memory slot, a line held by the home or
a flip, and the flows that do not use it go on.

The same holds for the memory behind the host-path master. While it takes no
writes (AW or W held low), host reads are taken and answered, and while it
takes no reads (AR held low), host writes and MemInv requests are. Requests
taken in the few cycles before the home sees the memory stop can hold
trackers of the other class's reserve until the memory goes on, so the
other kind of request then runs on fewer trackers, but on one at least. The home has separate read and write request paths to the
host-path master, so a request that the memory cannot take holds up no
request of the other kind. A host read or write of a line whose host write
still waits for the memory's B waits with that write, but not for the
write's NDR (see M2S requests and S2M responses). A host write never waits
for a host read of its line.

Tags
~~~~

The block gives every D2H request a CQID that is unique among its requests
that are not finished. A request is finished when its GO-type response and,
for a request that expects data, its H2D data have both arrived. The top two bits of the
CQID name its class, for the benefit of waveform readers only; the host must
treat CQIDs as opaque.

The host gives every snoop and every GO-WritePull a UQID. The block returns
the snoop's UQID on its D2H response and on its snoop data, and the
GO-WritePull's UQID on the D2H data it pulls.

M2S requests carry a tag that the block returns unchanged on the S2M
response.

Messages
~~~~~~~~

D2H requests (``d2h_req_t``: opcode, CQID, line address):

===================== =========================================== ======================================
Opcode                Used for                                    Expected response
===================== =========================================== ======================================
RdCurr                Non-allocating read miss                    GO-I, and H2D data
RdShared              Allocating read miss                        GO-S or GO-E, and H2D data
RdOwn                 Partial write miss, upgrade of a partial    GO-E or GO-M, and H2D data
                      write, non-allocating partial write
RdOwnNoData           Full-line write miss or upgrade, and the    GO-E, no data
                      recall of a flip to device bias
ItoMWr                Non-allocating full-line write              GO-WritePull
CleanEvict            Eviction of an E line when selected         GO-WritePull or GO-WritePullDrop
CleanEvictNoData      Eviction of an S or E line (default), and   GO-I
                      a clean line dropped after a data error
DirtyEvict            Eviction of an M line                       GO-WritePull or GO-WritePullDrop
===================== =========================================== ======================================

A GO-Err may answer any request instead, and the host then sends no H2D
data for that request. Because of this, the block may use read data as soon
as it arrives, before the GO. The H2D response (``h2d_rsp_t``)
carries the opcode (GO, GO-WritePull, GO-WritePullDrop, GO-Err), the granted
state (I, S, E, M; meaningful with GO), the request's CQID and, for
GO-WritePull, a UQID. H2D data (``h2d_data_t``) carries the CQID, a poison
bit and the whole line.

Snoops (``h2d_req_t``: SnpData, SnpInv or SnpCur, UQID, line address) and
their responses (``d2h_rsp_t``):

============== ===================== ===================== ======================= ================
Snoop          Device in M           Device in E           Device in S             Device in I
============== ===================== ===================== ======================= ================
SnpData        RspSFwdM and data,    RspSHitSE, keeps S    RspSHitSE, keeps S      RspIHitI
               keeps S
SnpInv         RspIFwdM and data,    RspIHitSE, goes to I  RspIHitSE, goes to I    RspIHitI
               goes to I
SnpCur         RspVFwdV and data,    RspVHitV, keeps E     RspVHitV, keeps S       RspIHitI
               keeps M
============== ===================== ===================== ======================= ================

D2H data (``d2h_data_t``) carries the UQID, a bogus bit, a poison bit and the
whole line. Bogus data must be ignored by the host.

Host guarantees
~~~~~~~~~~~~~~~

The block relies on these properties of the host and the controller. The
testbench host model obeys them.

1. A GO for a line is delivered no later than any snoop the host sends after
   it to that line.
2. At most one snoop per line is outstanding to the device.
3. Every D2H request gets exactly one GO-type response. Read data may arrive
   before or after its GO, but only after every earlier transaction on the
   line has finished at the host.
4. D2H requests to one line are processed in the order the block sent them,
   lane 0 before lane 1 within a cycle.
5. The host never snoops device-memory lines on H2D. It reaches them only
   through M2S.
6. The host's answer to a D2H request to host memory never waits for an S2M
   response.
7. The host sends the GO for a D2H request to a device-memory line only after
   the S2M responses to all its earlier M2S requests to that line have
   arrived, and it has at most one M2S write to a line unanswered.
8. After granting ownership of a device-memory line to a D2H request of the
   block, the host sends no M2S request to that line until the block's
   eviction of it has completed. The block evicts such a line right after
   its write has merged, so the wait is short. Without this rule the host
   could read the old line from memory while the block holds a newer,
   modified copy that it has not yet written back. The rule applies to
   lines that the block evicts. It does not apply to a recall (the
   RdOwnNoData of a flip to device bias): once the recall has its GO the
   host holds no copy of the line, and its later M2S requests to the line
   are ordinary accesses to a device-bias line.

Message flows
-------------

Host-memory lines
~~~~~~~~~~~~~~~~~

============================================ ============================================================
Accelerator operation                        Messages
============================================ ============================================================
Read hit (S, E or M)                         None
Read miss, write-back allocate               RdShared. The line is installed in the granted state.
Read miss, streaming or direct               RdCurr. Nothing is installed.
Full-line write hit in E or M                None. The line becomes M.
Partial write hit in E or M                  None. The line becomes M.
Write hit in S                               RdOwn, or RdOwnNoData for a full-line write.
                                             The line becomes M after the GO.
Write miss, write-back allocate              RdOwn, or RdOwnNoData for a full-line write.
Full-line write miss, streaming or direct    ItoMWr, then the line's data on GO-WritePull.
Partial write miss, streaming or direct      RdOwn, merge, then DirtyEvict at once.
Any access with the direct policy that hits  The line is evicted first (DirtyEvict for M,
                                             CleanEvictNoData otherwise), then the access is
                                             performed as a miss.
Eviction of a victim in S or E               CleanEvictNoData (CleanEvict for E when selected)
Eviction of a victim in M                    DirtyEvict
Read hit on a clean line with an             CleanEvictNoData after the SLVERR (see Errors)
uncorrectable data error
============================================ ============================================================

A CleanEvictNoData is complete for the block when it is sent. Its GO-I is
still expected and counted. A DirtyEvict or CleanEvict keeps the line's data
until its GO. GO-WritePull makes the block send the line on D2H data with the
GO-WritePull's UQID. GO-WritePullDrop ends the eviction without data.

A write miss or upgrade that receives GO-E installs the line in M, because
the write then modifies it.

Merged operations
~~~~~~~~~~~~~~~~~

While a line has a miss in flight, later accelerator operations to the line
wait for it. Up to ``MshrMerges`` of them are merged into the miss and
performed in their arrival order once its data and GO have arrived. A read
miss that has merged a write first performs every merged read, installs the
line in S if it was granted S, and then sends RdOwn (or RdOwnNoData) to
upgrade it.

Snoops
~~~~~~

Every snoop gets exactly one D2H response. A snoop that the line's state
answers with data gets exactly one D2H data message with the snoop's UQID,
sent before or after the response. The block returns the H2D request credit
of a snoop once its response and data have been sent, so it holds at most
``H2dReqCredits`` snoops, and a snoop never waits for room. Snoops to
different lines are answered in any order.

A snoop that meets work in flight on its line is answered as follows.

============================================== ============================================================
What the snoop meets                           Outcome
============================================== ============================================================
A miss waiting for its GO                      Answered from the state before the request: I for a miss,
                                               S for an upgrade of an S line. An invalidating snoop on an
                                               upgrade sets the line to I.
A miss that has received its GO                Waits until the miss has installed its line and performed
                                               every merged operation its granted state allows, then is
                                               answered from the new state. No operation merges meanwhile.
A miss granted S with a merged write           Waits until S has been written for the upgrade, then is
                                               answered from S while the upgrade waits for its GO.
A DirtyEvict not yet answered by the host      SnpData or SnpInv: RspIFwdM with the entry's data. The line
                                               counts as invalid from then on, and a later GO-WritePull is
                                               answered with bogus data. SnpCur: RspVFwdV with the data,
                                               and the entry is unchanged.
A CleanEvict not yet answered by the host      SnpData or SnpInv: RspIHitSE. The line counts as invalid
                                               from then on, and a later GO-WritePull is answered with
                                               bogus data. SnpCur: RspVHitV, and the entry is unchanged.
A CleanEvictNoData not yet sent                SnpData or SnpInv: RspIHitSE. SnpCur: RspVHitV.
An ItoMWr awaiting its GO                      RspIHitI. The entry keeps its data for the GO-WritePull.
A CleanEvictNoData already sent, or an         RspIHitI.
eviction that has received its GO
A streaming partial write (RdOwn, then         As a miss until the RdOwn has its GO and data, then as a
DirtyEvict)                                    DirtyEvict with the written bytes merged.
============================================== ============================================================

"Not yet answered" includes an eviction whose request has not yet been sent.
Its request is sent afterwards all the same, and the host must accept an
eviction of a line that a snoop took after the eviction was queued, and
answer it as for a line the device no longer holds. The host therefore
receives the dirty line exactly once, either from the snoop or from the
write pull.

Snoop data carries poison when the line is poisoned, when its eviction entry
holds poisoned data, or when the snoop read finds an uncorrectable word. The
last case is also logged as an error.

A snoop that meets no conflict is answered within 24 cycles of its H2D
request, even when every accelerator port runs at full load. A snoop meets a
conflict when its own line has an operation of the block in flight at the
time the snoop arrives or while it waits: an MSHR, an eviction entry, a step
of a maintenance or flip walk, a host access of the device-memory home, an
earlier snoop, or a pipeline operation ahead of it on the line. Work on other
lines of its set or of its data bank is load, not a conflict, and the 24-cycle
bound holds under it.

Snoops that meet eviction entries are answered from the entries one at a
time, in the order in which they found the eviction buffer busy with another
snoop. A snoop that waits holds no set, so read hits to other lines of its
set go on while it waits.

The bounds below hold while every accelerator port runs reads and writes at
full load, while every H2D request credit is in use by snoops, and while the
host keeps D2H response and data credits available. They assume that the
host sends the GO of a request only after the response to its own snoop of
the line, as a host that serializes the line does. With
N = ``H2dReqCredits``, B = ``NumBanks`` and Y = 16, a snoop's D2H response
is valid within these numbers of cycles of its H2D request:

================================== ================================ ======= =======
What the snoop meets               Bound                            Large   Small
================================== ================================ ======= =======
Nothing (no conflict)              24 (target)                      24      24
A miss or upgrade waiting for its  2N + 10                          26      26
GO
An eviction entry                  4N + 37 + 2Y + 2(N - 1)(2N + 2)  465     417
                                   + 4(B + 2) + N(B + 1)
================================== ================================ ======= =======

The eviction entry bound covers a snoop that waits for the entry's victim
data, waits twice behind every other snoop that meets an eviction entry, and
runs a third time after the entry has left. Snoop engine, Wait bounds, derives
each term.

A snoop that meets a miss waiting for its GO passes through the pipeline
once, and a snoop that meets an eviction entry at most three times.
Each pass blocks its set for at most five cycles (the arbiter's pick and S1
to S4). A read hit to another line of a set is therefore answered at most
5 cycles later for each snoop of that set that meets a miss waiting for its
GO, and at most 15 cycles later for each snoop of that set that meets an
eviction entry, than a read hit under the same port load to a set that no
snoop touches. The read hit is measured from AR to its first R beat, on an
AXI ID that has no other read outstanding.

Errors from the host
~~~~~~~~~~~~~~~~~~~~

A GO-Err fails only the accelerator operations of that miss that have not
yet been answered. Each gets SLVERR once. For an upgrade, this includes the
reads that arrived after the failed write, because they wait for it. A failed miss leaves the line
invalid. A failed upgrade leaves the line in S, unless an invalidating snoop
was answered while it waited, in which case the line is invalid.

A GO-Err that answers an eviction ends it without data. For ItoMWr the
write gets SLVERR. For DirtyEvict the modified data is lost, and the event is
logged as an error. For CleanEvict and CleanEvictNoData nothing is lost.

Poisoned H2D data installs the line poisoned. A read of it returns SLVERR,
and snoop or eviction data of the line carries poison. A write to a poisoned
line is answered OKAY. A write that covers the whole line clears the poison,
and a partial write leaves the line poisoned.

A message the block does not expect (a GO or data for a tag that has no
request waiting for it, or a malformed opcode) is dropped, its credit is
returned, and it is logged as a protocol error.

Device memory
-------------

Addresses inside the device-memory window are device memory, decoded into a
device physical address with two-way channel interleave at a programmable
granularity. The bias table holds one bit per granule (64 KiB to 2 MiB,
programmable) of the window. Every granule is in host bias after reset.

============================================ ======================================= =================
Line kind                                    Where a miss goes                       May be cached
============================================ ======================================= =================
Host memory                                  D2H request to the host                 Yes, per GO state
Device memory, device bias                   Cache-path memory master                Yes
Device memory, host bias                     D2H request to the host, never          No
                                             allocated
============================================ ======================================= =================

An accelerator access to a host-bias line uses RdCurr, ItoMWr, or RdOwn with
an immediate DirtyEvict. While back-invalidate is in effect it uses a BISnp
and the cache-path master instead (see Back-invalidate). An access to a
device-bias line is served from the cache and filled or written back through
the cache-path master.

Window and address layout
~~~~~~~~~~~~~~~~~~~~~~~~~

The window is given by ``DM_BASE`` (aligned to 2 MiB) and ``DM_SIZE`` (in
units of 2 MiB, zero for an empty window), and the granule size by
``BIAS_GRANULE.SHIFT`` (64 KiB shifted left by ``SHIFT``). A line address A
(the physical address shifted right by 6) is in the window when all of
these hold:

* A is at or above the base line B,
* the offset O = A - B is below ``DM_SIZE`` x 32,768 lines,
* the granule number O >> (10 + ``SHIFT``) is below ``BiasGranules``
  (65,536 on the large build, 16,384 on the small one).

The granule number is the index of the line's bias bit. Both memory masters
address the card's memory with the window offset, split over two channels.
With K = 2 + ``DM_INTERLEAVE.SHIFT``, line offset bit K selects the channel
C, so the channels alternate in blocks of 256 bytes shifted left by
``SHIFT``. The memory address of the line is

* bit 51: C,
* bits 50:6: the line offset with bit K removed, that is
  ((O >> (K + 1)) << K) + (O mod 2\ :sup:`K`),
* bits 63:52 and 5:0: zero.

For example, with ``SHIFT`` 0 the lines at offsets 0 to 3 are at memory
addresses 0x0 to 0xC0 of channel 0, and the lines at offsets 4 to 7 at the
same addresses with bit 51 set.

M2S requests and S2M responses
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every M2S request gets exactly one S2M response with the request's tag, except
where Back-invalidate gives a caching MemRd an NDR completion as well and a
BIConflict its BIConflictAck, and except for a malformed message, which gets
none (see Malformed M2S messages below). A MemRd gets an S2M DRS with the line
(poisoned when memory or the cache has an uncorrectable error in it), and a
MemWr, MemWrPtl or MemInv gets an S2M NDR Cmp. A MemRd with no snoop
(``MemSnpNone``) is treated as SnpCur, and a MemInv changes no data. A MemWr
writes the whole line and carries an all-ones mask. A MemWrPtl writes the
bytes that its mask selects, and it is partial when its mask does not cover
the whole line.

=========================================== ==============================================================
Host access                                 Outcome
=========================================== ==============================================================
Any access to a host-bias granule           Performed at memory through the host-path master.
MemRd with SnpCur to a device-bias line     Looked up in the cache. A dirty copy supplies the data. The
                                            granule keeps device bias.
MemRd with SnpData or SnpInv to a           The granule flips to host bias (the block writes back and
device-bias line                            invalidates its copies of the granule), then the read is
                                            performed at memory.
MemWr or MemWrPtl to a device-bias line     Looked up in the cache. A cached copy is invalidated, and
                                            dirty bytes the write does not cover are merged with the
                                            host's bytes before the whole line is written to memory.
                                            The merged line is poisoned when the write is partial and
                                            either part was poisoned.
MemInv with SnpData or SnpInv to a          The granule flips to host bias as for a caching MemRd, then
device-bias line                            NDR Cmp.
MemInv with SnpCur or no snoop to a         NDR Cmp at once.
device-bias line
Any request during a flip to host bias of   Waits until the flip ends, then is decided again.
its granule
Any request outside the window              MemRd: DRS with poison set and zero data. Others: NDR Cmp,
                                            and memory is not written. Logged as class ``PROTOCOL``
                                            with the line address and the M2S tag as INFO.
=========================================== ==============================================================

M2S requests that are outstanding at the same time are served in any order,
also when they are to the same line. A request waiting for a flip does not
hold up requests to other granules.

Requests to one device-bias line are served one at a time, and each sees every
write served before it, the accelerator's writes that have completed included.
A MemRd served before a MemWr or MemWrPtl of its line returns the data that
the write finds, and one served after it returns the host's bytes merged over
that data. A MemWrPtl served after another write of its line is merged over
the line that write left. Neither the data of a MemRd nor the line that a
write leaves in memory comes from a copy in memory older than an accelerator
write that completed before the host request was sent. A host write of a
device-bias line holds up later host reads and writes of the line from the
point it is served until memory's B for it. Its NDR may be queued later,
when S2M NDR is starved, and the line is free meanwhile. A MemRd of a
device-bias line holds its line for accelerator operations from the point it
is served until its data is in hand (the device's dirty copy, or memory's
answer), and its DRS may be queued later. A MemRd never holds up a write of
its line.

A device write-back stays ordered before a later host read of the same line,
even across the two memory masters.

Malformed M2S messages
~~~~~~~~~~~~~~~~~~~~~~

Each M2S channel carries its own opcodes: MemRd, MemInv and MemBiConflict on
the M2S request channel, and MemWr and MemWrPtl on the request with data
channel. Every snoop type is accepted with each of them. A message with
another opcode is malformed. It is dropped and its credit is returned, and
it is logged as class ``PROTOCOL`` with its line address and its M2S tag as
INFO. It gets no S2M response, reaches neither memory master nor the cache,
and does not start or cancel a flip. The block drops at most one malformed
message per cycle across both channels.

Bias flips
~~~~~~~~~~

A flip to host bias is started by software or by a host access. It blocks the
granule for accelerator operations, waits until no miss, eviction or
pipeline operation holds a line of the granule, writes back the granule's
dirty lines through the cache-path master, invalidates the granule's lines,
and sets host bias. It sends no host message, so a host access to a
device-bias granule always completes.

A flip to device bias is started by software only. It blocks the granule for
accelerator operations, waits for the block's own host-bias operations on the
granule to finish, sends RdOwnNoData (BISnpInv while back-invalidate is in
effect) for every line of the granule so that the host drops its copies
(dirty ones are written back by M2S, which the granule still accepts), and
sets device bias after the last GO. The granule then stays blocked until the
host accesses of the granule that were decided as host bias have reached the
memory masters (step 6 below).

A caching M2S read (SnpData or SnpInv) to a granule whose flip to device bias
is running cancels the flip. No further recall is sent, the flip ends without
waiting for the GOs of the recalls already sent, the granule stays in host
bias, the cancel is reported to software, and the read is performed at once.
A host read therefore never waits for a flip to device bias of its own granule, whatever
the flip is doing (waiting for the block's own operations, sending recalls,
waiting for GOs) and whatever else the block is doing, and no host copy can
survive a completed flip. Software retries a cancelled flip. A read that
crosses the M2S port from the third cycle after ``FLIP_STATUS.PENDING``
falls up to the cycle in which the flip's last GO arrives always cancels the
flip. A read that crosses the port after the flip is reported
(``FLIP_STATUS``, ``FLIP_DONE``) finds a device-bias granule and is served as
the table above gives, and one that crosses in between may do either. A read
that crosses earlier cancels the flip too, unless no tracker takes it before
the flip has ended.

A caching read of a device-bias granule waits for the flip to host bias that
it starts. Such reads can take every tracker of the device-memory home, and
the host can keep a recall's GO behind a read that then finds no tracker. A
read that waits for the engine therefore cancels a running flip to device
bias of another granule in the same way, from the flip's setup to the cycle
before its end, but only while the home's intake is stalled, that is, while
an M2S request or write has waited at least 256 cycles in the block for a
tracker. The host then has had fewer than all the credits of that channel
for at least 256 cycles. The engine starts the flip to host bias once the
cancelled flip has ended. While every M2S message moves into a tracker
within 256 cycles, reads of other granules that wait for the engine do not
cancel the flip, and they wait until it has ended. A host read therefore
waits for a flip to device bias of another granule only while the block
takes the host's messages, and a read that finds no tracker, or waits in an
M2S buffer, behind reads that wait for flips to host bias is served once
those flips have ended.

Accelerator operations to a blocked granule wait until it is unblocked
(step 5 below).

A cancelled or failed flip to device bias leaves the recalls it has sent
outstanding, and they drain after the flip has ended. A GO frees its recall
as during the flip. Until the last of these GOs has arrived, the granule
stays blocked for accelerator operations, so that the block sends no request
to a line whose recall is outstanding, and no flip to device bias of any
granule sends its first recall. Host accesses to the granule are served as
accesses to a host-bias granule meanwhile, and flips to host bias run as
usual. ``FLIP_STATUS.BUSY`` is not set by the drain. A cancelled or failed
software flip is reported (``FLIP_STATUS.LAST_GRANULE``,
``LAST_CANCELLED`` and ``FLIP_CANCELLED``) no earlier than the cycle after
its last recall GO, and no later than 4 cycles after it, so
``FLIP_STATUS.BUSY`` may fall before the report. A software flip to device
bias of the draining granule is taken, blocks the granule, and sends its
recalls (to every line of the granule, including those already recalled)
once the drain has ended.

Granule g covers the ``1024 << BIAS_GRANULE.SHIFT`` lines that start
``g << BIAS_GRANULE.SHIFT`` times 64 KiB above the window base. The window
base is a multiple of 2 MiB, so every granule is an aligned block of lines.

The flip engine runs one flip at a time. A flip requested by a host access
goes ahead of a software request that waits, and a software request waits
(``FLIP_STATUS.PENDING``) while any flip runs. A software flip to device bias
that a host access cancels is reported cancelled, and software retries it.
Host accesses of other granules cancel it only through a stalled intake, so
a flip that is reported cancelled, with no GO-Err and no caching read of its
own granule, had an M2S message of the host wait in the block for 256 cycles
or more between its request and its report.

A software flip to the bias the granule already has ends at once. The engine
takes it like any other request (``FLIP_STATUS.PENDING`` falls and ``BUSY``
rises), reads the granule's bias, and ends the flip without the steps below:
the granule is not blocked, and no walk, write-back, recall or other message
is sent, and the bias is not written. The flip is reported as done, no later
than 8 cycles after ``PENDING`` falls: ``FLIP_STATUS.BUSY`` falls,
``LAST_GRANULE`` shows the granule, ``LAST_CANCELLED`` is 0, and the interrupt
status bit ``FLIP_DONE`` is set (``FLIP_CANCELLED`` is not). Host accesses to
the granule meanwhile are served as for the bias it has, and none of them
waits for such a flip or cancels it. The device's cached lines of a
device-bias granule, and the host's copies of a host-bias granule, stay as
they are. A flip requested by a host access is not reported. It always asks
for host bias, and when the granule has host bias by the time the engine
takes it (because a software flip to host bias ended in between), it ends in
the same way, without a report.

The steps of a flip, as seen at the ports, are these:

#. The granule is blocked. Accelerator operations to it that have not yet
   been looked up wait from now on.
#. The flip waits until no miss, eviction, host access of the
   device-memory home or pipeline operation holds a line of the granule.
   A host access holds its line only until its data is safe (memory's B for
   a write, the data in hand for a read), and never while it waits for S2M
   credits, so this wait needs no host message.
#. A flip to host bias walks the granule. Each dirty line is written to
   device memory through the cache-path master, and every line of the
   granule is invalidated. Clean lines are dropped without a message. The
   flip then waits again until no eviction holds a line of the granule,
   because a miss to another granule can choose a victim in this one while
   the walk runs. Neither the walk nor this wait needs a host message (see
   Cache maintenance).
#. A flip to device bias sends one RdOwnNoData for each line of the granule,
   in ascending address order, with a CQID of class recall. At most 64
   recalls are outstanding. The GO of a recall carries no data and its
   granted state is ignored.
#. The bias is written. A flip to host bias unblocks the granule in the
   same cycle.
#. A flip to device bias keeps the granule blocked after the bias write
   (its fence) until the host-path master has taken every host access of
   the granule that the device-memory home decided as host bias: every
   MemRd, MemWr and MemWrPtl that found the granule in host bias, the last
   of them possibly decided in the cycle of the bias write. A write is taken
   when it enters the memory masters' write table, and a read when its AR is
   queued. The granule is unblocked in the second cycle after the master
   takes the last of them, or in the second cycle after the bias write when
   none is left. ``FLIP_STATUS.BUSY`` falls in the cycle after the unblock,
   and the report (``LAST_GRANULE``, ``FLIP_DONE``) is set a cycle later.
   Accesses that arrive during the fence find device bias and do not extend
   it, so the fence lasts as long as the memory takes to accept what the
   home had decided before the write. While the memory accepts at once and
   the S2M channels have credits, that is within one round of the home's
   issue arbiter (``HomeTrackers`` cycles) and a few cycles of queueing. A
   memory that holds AW or AR holds the fence for as long. Withheld S2M
   credits do not, because the home takes memory's answers whatever its S2M
   queues hold.

A flip to host bias is reported (``FLIP_STATUS`` and ``FLIP_DONE``) once
every write-back of the granule has its B from the cache-path master. An
eviction entry holds its line until that B, and step 3 waits for every entry
of the granule, so the report comes after the last B. A host read (M2S)
issued in the first cycle after the report therefore returns the
written-back data. The memory masters' write table, which holds a later
read or write of a line behind an earlier write until its B, is not needed
for this order.

A recall answered with its GO leaves the host with no copy of the line.
After a flip to device bias the host's M2S requests to the granule are
accesses to device-bias lines, as described in M2S requests and S2M
responses.

Host guarantee 7 orders the host's M2S requests sent before a recall's GO
ahead of the flip's end. A MemWr that the host sends after the GO, while the
granule still has host bias, is decided as a host-bias write and waits for
the host-path master, and the memory may hold its AW for any time. The fence
of step 6 keeps accelerator operations out of the granule until that write
has entered the write table, so an accelerator fill of the line, which is
looked up after the unblock, waits in the write table for the write's B and
reads the host's data. Without the fence the fill could read the old line
and install it clean, and a later partial write and eviction of the line
would write over the host's bytes.

During the fence ``FLIP_STATUS.BUSY`` stays set, and the flip engine takes
no other flip. A caching M2S read of the granule finds device bias, and the
flip to host bias that it asks for starts once the fence has ended. A
software request waits with ``FLIP_STATUS.PENDING`` set.

A caching M2S read that cancels a flip to device bias is answered from
memory at once. Recalls already queued for the D2H request channel when the
cancel is taken may still be sent, and they drain like the others.

A recall answered with GO-Err fails the flip. No further recall is sent, the
recalls already sent drain, the granule stays in host bias,
the flip is reported to software as cancelled, and a GO-Err event is logged
with the first line of the granule as its address and the CQID as its info.
A GO with a recall CQID that names no outstanding recall is dropped and
logged as a protocol error.

Only flips requested by software are reported in ``FLIP_STATUS`` and the
interrupt status. ``FLIP_STATUS.BUSY`` is set while any flip runs.

Back-invalidate
---------------

With back-invalidate in effect, the block recalls the host's copies of device
memory itself, one line at a time, by sending a BISnp on the S2M
back-invalidate snoop channel. The host answers each BISnp with a BIRsp on
the M2S back-invalidate response channel. A flip to device bias then sends a
BISnpInv for every line of its granule instead of a RdOwnNoData. An
accelerator access to a host-bias line sends a BISnpCur (read) or a BISnpInv
(write) and then reads or writes the line at memory through the cache-path
master, without allocating it. No D2H request is sent for a device-memory
line. Each BISnp holds one of ``BiTrackers`` trackers from its request until
its release (see Ordering).

Back-invalidate is in effect while ``BI_STATUS.ACTIVE`` is set, and you
request it with ``BI_CTRL.ENABLE``. Set the bit only when the CXL controller
and the host support back-invalidate. While ``ACTIVE`` is clear, the block
sends no BISnp and behaves as the sections above describe. The outcome of a
BIRsp or a BIConflict that arrives then is given under Errors and resets
below.

Channels and tags
~~~~~~~~~~~~~~~~~

The two channels are listed in Channel signals and their credits in Credits.
They follow the same rules as the other channels: one lane, at most one
message per cycle, and credits that count messages. Messages of one channel
arrive in the order they were sent, and messages of different channels are
not ordered with each other.

The controller grants BISnp credits as it grants those of the other S2M
channels, at least one and at most ``TxMaxCredits``. The block returns its
initial BIRsp credits (``M2sBirspCredits``) after reset whether or not
back-invalidate is requested. It takes one BIRsp out of its buffer in every
cycle in which the buffer holds one and returns its credit, so a BIRsp never
waits for another channel, a memory master or a tracker. While the host
withholds BISnp credits, only accelerator accesses to host-bias lines and
flips to device bias wait, and the cancel rules of Bias flips still apply to
such a flip.

The block sends a BISnp only for a line of the window whose granule has
host bias. A flip to device bias sends its BISnps before it writes the bias.
Apart from the ascending order of a flip's BISnps, BISnps of different lines
leave in any order, and the host may answer them in any order.

Every BISnp carries a BI tag that is unique among the block's BISnps whose
BIRsp has not arrived. The host returns it unchanged on the BIRsp and must
treat it as opaque. A BIConflict carries a tag of the host's choosing in the
M2S tag field, and its BIConflictAck returns that tag.

Message subset
~~~~~~~~~~~~~~

The encodings are defined in ``au_cxl_pkg``. The block sends BISnpCur and
BISnpInv. It never sends BISnpData, which the testbench host model decodes
all the same.

.. list-table::
   :header-rows: 1
   :widths: 16 12 8 26 38

   * - Message
     - Channel
     - Opcode
     - Fields
     - Meaning
   * - BISnpCur
     - S2M BISnp
     - 0
     - BI tag, line address
     - The device reads the line. The host may keep its copy, clean, after
       writing back a dirty one.
   * - BISnpData
     - S2M BISnp
     - 1
     - BI tag, line address
     - Not sent by the block. The host keeps at most a shared copy.
   * - BISnpInv
     - S2M BISnp
     - 2
     - BI tag, line address
     - The device takes the line. The host gives up its copy.
   * - BIRspI
     - M2S BIRsp
     - 0
     - BI tag
     - The host keeps no copy.
   * - BIRspS
     - M2S BIRsp
     - 1
     - BI tag
     - The host keeps a shared copy.
   * - BIRspE
     - M2S BIRsp
     - 2
     - BI tag
     - The host keeps an exclusive copy.
   * - BIConflict (``MemBiConflict``)
     - M2S request
     - 2
     - M2S tag, line address, snoop type ``MemSnpNone``
     - The host had an M2S request to the line outstanding when a BISnp of
       the line arrived.
   * - BIConflictAck
     - S2M NDR
     - 3
     - M2S tag of the BIConflict
     - Answer to a BIConflict.
   * - Cmp-S, Cmp-E
     - S2M NDR
     - 1, 2
     - M2S tag
     - Completion of a caching MemRd.

The answers allowed for each BISnp are these. Any other answer, and every
BIRsp with opcode 3, is of the wrong kind (see Errors and resets).

=========== ===========================
BISnp       Allowed BIRsp
=========== ===========================
BISnpCur    BIRspI, BIRspS or BIRspE
BISnpData   BIRspI or BIRspS
BISnpInv    BIRspI
=========== ===========================

The snoop type of a BIConflict is ignored.

Accelerator accesses
~~~~~~~~~~~~~~~~~~~~

An accelerator access to a host-bias line of device memory takes a tracker,
sends its BISnp, waits for the BIRsp as it would for a GO, and is then
performed at memory through the cache-path master. The policy does not
change this, and the line is never allocated.

================================ ==========================================================
Access to a host-bias line       Messages and memory access
================================ ==========================================================
Read                             BISnpCur. After the BIRsp, one line read on the cache-path
                                 master, whose data goes only to this read.
Write, full or partial           BISnpInv. After a BIRspI, one line write on the cache-path
                                 master with the write's byte mask in WSTRB. B is sent
                                 after memory's B, with SLVERR when memory answered SLVERR
                                 or DECERR.
================================ ==========================================================

A read is ordered at its BIRsp. It returns the line as it was when the host
sent the BIRsp, with every write-back for the BISnp and every host write whose
Cmp the host had received, and without the stores that the host makes
afterwards to an exclusive copy it kept. A read whose memory data comes back
with SLVERR, DECERR or poison gets SLVERR on the beats of that line, as a
streaming read of a device-bias line does. Accesses to one line are not
merged. Each takes its own tracker, one after the other, and they take effect
in arbiter order.

Flips to device bias
~~~~~~~~~~~~~~~~~~~~

A flip to device bias sends one BISnpInv for each line of the granule, in
ascending address order, and writes the bias after the last BIRsp. Every rule
of Bias flips holds with these substitutions:

* BISnpInv for the recall, and the BIRsp for the recall's GO,
* a tracker for a recall slot, so at most ``BiTrackers`` BISnps are
  outstanding, shared with accelerator accesses,
* a BIRsp of the wrong kind for a GO-Err.

The cancel by a caching host read, the cancel by a stalled intake, the drain
of the BISnps of a cancelled or failed flip with the granule blocked, the
timing of the report and the fence after the bias write (step 6) therefore
stay as they are, counted from the BIRsps. The host's write-backs arrive as
MemWr before each BIRsp (host guarantee 10), and the granule, still in host
bias, accepts them.

A cancelled or failed flip ends at once and leaves its BISnps to drain, as
with recalls, even though the host answers a BISnp without waiting for the
block. A BIRsp can still wait for a BIConflictAck, which waits for the answer
of a caching read of the line. That read can wait in the M2S buffer for a home
tracker while reads of another granule hold every tracker until the flip
engine flips their granule to host bias, so a flip that ended only at its last
BIRsp could keep the engine from ever doing so.

A BIRsp of the wrong kind fails the flip as a GO-Err fails a recall: no
further BISnp is sent, the BISnps already sent drain, the granule stays in
host bias, and a software flip is reported as cancelled. The event is logged
as class ``BI_FAILED`` with the BISnp's line, not as ``GO_ERROR``.

Host reads and BIConflict
~~~~~~~~~~~~~~~~~~~~~~~~~

A MemRd with SnpData or SnpInv (a caching read) that crosses the M2S port in
a cycle in which ``BI_STATUS.ACTIVE`` is set gets its data on DRS and a
completion on NDR: Cmp-S for SnpData and Cmp-E for SnpInv. The grant depends
on the snoop type alone, because the home keeps no record of host copies.
This holds outside the window too, where the DRS carries poison and zero
data. The two messages carry the read's tag and may be sent in either order.
A caching read that crosses while ``ACTIVE`` is clear gets DRS alone, as in
the sections above, even when ``ACTIVE`` is set before it is answered. Host
guarantee 14 lets the host know which answer each read gets. Every other M2S
request keeps its answer. A MemRd with SnpCur or no snoop gets DRS alone, and
MemInv, MemWr and MemWrPtl get Cmp.

A caching read answered with both messages holds its tracker until both are
queued. While S2M NDR is starved, such reads therefore wait in the trackers
of the DRS class, and once they hold every tracker that class may take, the
reads with SnpCur or no snoop wait as well. Every read completes once NDR
credits return.

Every BIConflict gets exactly one BIConflictAck. The ack is sent on NDR after
the NDR answer (Cmp, Cmp-S or Cmp-E) of every caching request to the same line
that crossed the M2S request port before the BIConflict, including one that
still waits in its buffer for a home tracker and one that still waits for
memory. A caching request is a MemRd or MemInv with SnpData or SnpInv. The
order of the ack against every other S2M message is free. A BIConflict takes
no home tracker, does not wait behind requests that wait for one, and never
waits for a BISnp. Its ack is sent no later than 16 cycles after the
BIConflict crossed the port or after the last NDR answer it follows was sent,
whichever is later, counting only cycles in which the block holds an NDR
credit. A BIConflict uses an M2S request credit, which the block returns no
later than the cycle after its ack has been sent. The block acknowledges a
BIConflict in the same way when no BISnp of its line is outstanding.

Ordering
~~~~~~~~

A tracker holds its line from the request for its BISnp until its release.
At most one BISnp per line is outstanding. The release depends on the
client:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Tracker of
     - Released
   * - A flip
     - When its BIRsp arrives
   * - An accelerator read
     - When the memory read's data has returned
   * - An accelerator write
     - When the cache-path master has taken the write, which from then on
       holds every later access to the line on either master until its B
   * - Any client, after a BIRsp of the wrong kind
     - When the BIRsp arrives, with no memory access

The outcome wherever a BISnp meets other work is as follows.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - What meets the BISnp of line L
     - Outcome
   * - An M2S request to L that crosses the port before the BIRsp
     - Served as usual. It never waits for a BISnp whose BIRsp has not
       arrived. A caching request that crossed before a BIConflict of L is
       answered before the ack, so it is ordered before the BISnp. A MemWr or
       MemWrPtl is performed at memory before the device's access, because
       the host answers only after its Cmp (host guarantee 11). A MemRd with
       SnpCur or no snoop may or may not return the data of the device's
       write.
   * - An M2S request to L that crosses the port in or after the cycle of
       the BIRsp
     - Waits in its home tracker until the release, then is served. A read
       returns the data of the device's write, and a write lands after the
       device's write or after the device's read has taken its data. A
       request that crossed earlier can wait the same way when the BIRsp
       arrives before its bias lookup.
   * - The host's write-back for the BISnp (MemWr)
     - Served at once, before the BIRsp, so the device's access sees it.
   * - A BIConflict of L
     - Acknowledged as given under Host reads and BIConflict.
   * - An M2S request to L after the release
     - Served as usual.
   * - A second BISnp requester of L (a flip or an accelerator access)
     - Waits until the tracker of L is released, then takes its own.
   * - Another accelerator access to L
     - Waits in the replay queue while the first access holds L, then takes
       its own tracker.
   * - A flip to device bias of the granule of L
     - The flip blocks the granule and waits until the accelerator access
       and its memory access have finished. Accelerator accesses to the
       granule wait until the flip has ended.
   * - A flip to host bias
     - None. A flip to host bias sends no host message, and a granule with a
       tracker is in host bias already.
   * - Every tracker taken
     - New BISnps wait for a tracker. The flip engine and the accelerator
       accesses get trackers in turn, and accesses in the order they asked.
       M2S requests, snoops and other accelerator traffic go on. Accesses
       that wait hold their MSHRs, and the ports apply backpressure as
       described in Credits.
   * - A core reset
     - Every tracker and BIConflict is cleared (see Errors and resets).

A tracker is held for about one host round trip, plus the memory latency of
a read. The rate of accelerator accesses to host-bias lines is therefore
bounded by ``BiTrackers`` over that time, about 0.35 lines per cycle on the
large build at a 180-cycle round trip. It has no target and is measured.

Host guarantees with back-invalidate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

While back-invalidate is requested or in effect, the block also relies on
these properties of the host, which the testbench host model obeys.

9. Every BISnp gets exactly one BIRsp, which reports the state of the line
   that the host keeps.
10. Before answering a BISnp that finds a dirty copy, the host writes the
    line back with MemWr and waits for its Cmp.
11. If the host has a caching MemRd (SnpData or SnpInv) of the line
    outstanding when the BISnp arrives, it sends BIConflict and answers only
    after the BIConflictAck. The ack follows the read's Cmp, so the BISnp
    applies to the copy that the read brings, even when its data arrives
    after the ack. After a BISnpInv the host may use that data once but does
    not keep it. If the host has a MemWr or MemWrPtl of the line
    outstanding, it answers only after that write's Cmp, from the state that
    the write leaves. An outstanding MemRd with SnpCur or no snoop, or
    MemInv, needs neither. The host may send a BIConflict for any M2S
    request of the line that it has outstanding, and the block acknowledges
    it in the same way. From the arrival of the BISnp until its BIRsp, the
    host sends no caching MemRd, MemWr or MemWrPtl of the line other than
    the write-back of guarantee 10, and it does not write its copy.
12. Apart from the waits of guarantees 10 and 11, a BIRsp waits for nothing:
    no GO, no S2M message of another line and no other M2S request. The host
    returns S2M credits without waiting for anything.
13. An M2S request of a line that the host sends after a BIRsp of that line
    crosses the M2S request or request-with-data port no earlier than the
    BIRsp crosses its own port. The host and the controller keep this order
    between the two channels. Without it, a caching read sent after a BIRspI
    could be served ahead of the device's write and leave the host with a
    stale copy.
14. Software writes ``BI_CTRL.ENABLE`` only when no caching MemRd of the
    host to the window waits to cross the M2S request port, and the host
    sends none from then until software has read the new value in
    ``BI_STATUS.ACTIVE``. Every caching read then crosses the port either
    before the write or after ``ACTIVE`` has changed, so the host knows
    whether it gets a Cmp, and the change is not held up by reads that keep
    arriving without one.

Enabling and disabling
~~~~~~~~~~~~~~~~~~~~~~

A write that changes ``BI_CTRL.ENABLE`` is answered at once, and
``BI_STATUS.ACTIVE`` takes the new value later. You poll ``ACTIVE`` to see
when the change has taken effect. ``ACTIVE`` takes the value of ``ENABLE`` in
the first cycle, no earlier than 8 cycles after the core has performed the
write, in which all of these hold:

* no flip to device bias runs, and no recall or BISnp of a cancelled or
  failed flip is outstanding,
* no tracker is taken and no accelerator access or flip waits for one,
* no D2H request of the block to a device-memory line waits for its GO, and
  no eviction of such a line (ItoMWr, or the DirtyEvict of a partial write)
  waits for its GO or for its data to be pulled,
* when ``ACTIVE`` is to be set, every caching MemRd that crossed the M2S
  request port while ``ACTIVE`` was clear has been answered on DRS, and the
  host has returned a DRS credit for every DRS message sent up to that
  answer.

The last condition is needed because no Cmp orders such a read against a
BISnp. The host must have taken its data before any BISnp arrives, or a
BIConflictAck could overtake it and the host would keep a stale copy.

While ``ENABLE`` and ``ACTIVE`` differ, the block holds new work that would
send a message of either kind:

* an accelerator access to a host-bias device-memory line that has sent
  nothing yet waits, as for a blocked granule, and runs in the new mode
  once ``ACTIVE`` has changed,
* a software flip to device bias is not taken (``FLIP_STATUS.PENDING``
  stays set).

A flip to device bias that is already running goes on in its own mode.
Flips to host bias, host accesses and all other accelerator traffic go on.
Host guarantee 14 keeps new caching reads away while the change waits. The
change therefore takes effect after the rest of a running flip to device
bias, at most two host round trips (the RdOwn and the DirtyEvict of a partial
write) and one memory access, and when ``ACTIVE`` is set, after the caching
reads already sent have been answered and their DRS credits returned.
Writing ``ENABLE`` back to the value of ``ACTIVE`` before the change ends
the hold, and nothing changes.

Errors and resets
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Event
     - Action
     - Logged as
   * - BIRsp whose tag names no tracker waiting for a BIRsp, which includes
       every BIRsp while back-invalidate is not in effect
     - Dropped, and its credit returned
     - ``PROTOCOL``, source 10, the BI tag as INFO, zero address
   * - BIRsp of the wrong kind
     - The tracker is freed at once. A flip fails (see Flips to device bias).
       An accelerator access ends with SLVERR and no memory access: a read
       gets SLVERR on the beats of the line, and a write gets an SLVERR B and
       leaves memory unchanged.
     - ``BI_FAILED``, source 10
   * - BIConflict while ``ACTIVE`` is clear
     - Acknowledged as usual
     - ``PROTOCOL``, source 6, the line and the M2S tag as INFO
   * - BIConflict of a line with no BISnp outstanding, while ``ACTIVE`` is
       set
     - Acknowledged as usual
     - Not logged

A core reset clears every tracker and every BIConflict that waits for its
ack, and returns ``BI_CTRL`` and ``BI_STATUS`` to zero, so back-invalidate is
not in effect after the reset. The CXL controller and the host are reset
with the core, so no BIRsp or BIConflict of an earlier BISnp is owed. A
BIRsp that arrives afterwards names no tracker and is handled as the table
gives. An APB reset alone changes neither register, and a change of
``ENABLE`` that waits goes on.

Cache maintenance
-----------------

Software cleans or invalidates a range of lines, or the whole cache, through
the maintenance registers. The command is applied while accelerator and host
traffic go on.

======================= ============================================================
Command                 Effect on a line of the range that is in the cache
======================= ============================================================
Clean                   A dirty host-memory line is written back with DirtyEvict,
                        which gives up the line, so it ends invalid. A dirty
                        device-memory line is written to memory through the
                        cache-path master and stays in the cache, clean (E).
                        Clean lines are left as they are.
Invalidate              Every line leaves the cache. A dirty line is first written
                        back as by Clean, so no data is lost. A clean host-memory
                        line is given up as a clean victim would be
                        (CleanEvictNoData, or CleanEvict for E when
                        ``CACHE_CTRL.CLEAN_EVICT`` is set). A clean device-memory
                        line is dropped without a message.
Clean and invalidate    The same as Invalidate.
======================= ============================================================

Invalidate never discards modified data. It differs from clean and
invalidate only in its encoding.

A range runs from ``MAINT_BASE`` for ``MAINT_LINES`` lines. With ``WHOLE``
set, every line of the cache is in the range. The command is finished, and
``MAINT_DONE`` is set, when every line of the range that was in the cache
when the command was taken has been handled and every write-back the
command started has left the eviction buffer. A DirtyEvict has then been
answered by its GO and its data sent, and a device-memory write has been
handed to the cache-path master, which keeps it ordered before any later
access to the line.

Accesses that meet a running command have these outcomes:

* A write whose B was sent before the command was taken is covered. Its
  line is written back, and dropped by Invalidate.
* A write that is outstanding while the command runs may or may not be
  covered. Its line ends either written back or dirty in the cache with the
  write's data. No write is lost either way.
* A line read while an Invalidate runs may be fetched again and stay in the
  cache after the command.
* A line with a miss in flight is handled once the miss has installed it.

A command handles the cache in steps of one line, or of one set for a range
of at least as many lines as there are sets. A step waits while a miss is
in flight on its line, or on any way of its set for a set step, and is
tried again after 16 cycles. After a step has been turned back four times
for a miss, new misses that need an MSHR in its set are held back until
the step has been handled, so the step then waits only for the misses
already in flight there. Hits, merges into misses in flight and accesses to
other sets go on.

A step that finds no free eviction entry for its line claims one and is
tried again after 16 cycles. It keeps the claim while it waits for a miss or
a data bank, until it has handed a line to the buffer or is done. While
steps hold claims, the buffer keeps as many free entries as there are claims
from every allocation without one (accelerator misses, streaming and
device-memory-direct writes, scrubs and steps that have not claimed), so
entries freed after a claim go to the steps that claimed them, the oldest
claim first. While a command's steps claim, an allocation of a device-memory
line without a claim also leaves free the two entries kept for device-memory
lines, because a claimed host-memory line cannot take those and would
otherwise wait behind it. A claimed step therefore takes an entry once the
entries that were in use when it claimed have been freed, one write-back (a
host round trip and the line's data for a host-memory line, the memory's
write answer for a device-memory line), at its next retry. Steps are retried
one at a time, each 16 cycles after the last retry's result, so with four
steps in flight a step is tried again at most 104 cycles after an event it
waits for.

A step of a command therefore waits at most 416 cycles, plus one host round
trip for the fills and one write-back for a free eviction entry, each
followed by at most 104 cycles to its next retry, not counting the time the
command is parked for a flip (below). A step that meets no miss waits only
for the write-back and its retry. A set step waits as long again for each
further line of its set that it hands to the buffer. The bound needs at
least four eviction entries beyond the two kept for device-memory lines, as
both builds have. The longest wait since software last cleared it is shown
in ``WALK_STATS``, where a step of a parked command is timed again from its
next issue.

The maintenance engine and the flip engine share one walker, and a flip to
host bias never waits for a command. When a flip asks for the walker while a
command walks, the command stops issuing steps. Once the pipeline has taken
its last step and decided every step of the command that it holds, the
command is parked and the flip's walk starts. The command resumes where it
stopped in the cycle the flip's walk ends. Its steps that were not yet
handled are tried again, and the flip's walk does not wait for the command's
write-backs. A command is therefore delayed by every flip walk that starts
while it runs, and ``MAINT_STATUS.BUSY`` stays set meanwhile. A walk issues
at most one pipeline operation every second cycle, so the accelerator ports
keep at least half of the pipeline.

A flip's walk waits for no host message. Its set steps pass ways reserved by
misses to lines outside the granule. Such a way is filled with a line
outside the granule, and the line it held has already been dropped or handed
to the eviction buffer, which the flip waits for after its walk (Bias flips,
step 3). A step waits only for a miss to a line of the granule, and none is
in flight during the walk, because the flip first waits until no miss holds
a line of the granule and the granule is blocked for new ones. The walk
makes one step per set, or one per line for a granule with fewer lines than
``NumSets``, and a set step runs once more for each further line of the
granule that it finds in its set. It issues a step at most every second
cycle, with at most four steps in the pipeline, whenever the arbiter has no
snoop or host access to take first, and the pipeline decides a step three
cycles after taking it. A step that writes a dirty line back needs an
eviction entry. Two entries are kept for device-memory lines, and an entry
holding one is freed by the cache-path master's B for its write. A step that
finds no free entry, or no free data bank, is tried again 16 cycles later,
and a step that found no entry claims one as a command's step does.
These are the only waits of a flip's walk, so its length is set by the
number of steps and lines, the snoops and host accesses ahead of it and the
memory's write latency, whatever the D2H and H2D channels and the host's
answers do.

Memory masters
--------------

The cache-path master (``m_cache_*``) carries device-bias fills, write-backs
and direct accesses. The host-path master (``m_host_*``) carries M2S traffic.
Both are AXI4 masters with ``MemDataWidth`` data, 64-bit addresses and 8-bit
IDs. AWUSER and WUSER carry a poison bit on writes, and RUSER carries one on
read data. Addresses follow the layout of Window and address layout, the
same on both masters.

Every transfer is one INCR burst of one whole line, 64-byte aligned, at the
full data width (one beat at 512 bits, two at 256 bits). WSTRB carries the
byte mask of a partial write. The IDs of outstanding transfers of one master
are all different, so the memory may answer them in any order and
interleave read beats. The cache-path master keeps up to
``MemCacheReadSlots`` reads outstanding (64 on both builds), the host-path
master up to ``MemHostReadSlots`` (64 on the large build, 32 on the small
one), and the two together up to ``MemWriteSlots`` writes (64 on the large
build, 16 on the small one).

An accelerator access to a device-bias line that misses reaches memory on
the cache-path master as one line read (a fill, or for a streaming or direct
read a read whose data goes only to that read), and a write that leaves the
cache (a dirty victim, a walk, or a streaming or direct write with its byte
mask in WSTRB) as one line write. The B of a streaming or direct write is
sent to the accelerator only after memory's B for it. A fill answered with
SLVERR, DECERR or RUSER installs the line poisoned, and a read that takes
its data gets SLVERR.

A write stays outstanding until its B arrives. A read or a write of the same
line on either master is not issued before that B. When the two masters
receive requests to one line in the same cycle and one of them is a write,
the cache path goes first. The host-path master has a read request path and
a write request path from the home, and when both offer one line in the same
cycle the write goes first, so the read is issued after the write's B. A
write does not wait for an earlier read of its line. The wait for a B holds
for requests that the master takes after the write. A read that it took
before the write may reach the memory after the write's AW. A device
write-back therefore stays ordered before a later host read of the same line.

The cache-path master issues the memory reads of device-bias misses in the
order the misses were allocated. A read held back behind an outstanding
write of its line holds back the reads of later device-bias misses as well,
so those reads are issued at most one memory write latency (the time from
that write's AW to its B) after they would have been otherwise. The wait
ends with that B and never depends on other requests.

An SLVERR or DECERR on any beat of a read installs a fill poisoned and makes
S2M data poisoned, as RUSER does. An SLVERR or DECERR on a write is logged as
class ``MEMORY`` from the master's source, with the line's physical address
and INFO bit 2 set and BRESP in bits 1:0.

Errors
------

=============================================== =====================================================
Event                                           Action
=============================================== =====================================================
Correctable tag or data error                   Corrected data is used, counted and logged.
Uncorrectable data error on a read hit          SLVERR. A clean line is invalidated so that the
                                                next access refetches it, and a dirty line is
                                                marked poisoned. Logged. See below.
Uncorrectable data error in a partial write     The merged word keeps an uncorrectable check code,
                                                so later reads and evictions still see the error.
                                                Logged.
Uncorrectable data error in a dirty victim      The eviction data goes to the host, or to device
                                                memory, marked poisoned. Logged.
Uncorrectable tag error                         The way is treated as invalid and logged as fatal
                                                with its set and way. Its data is lost.
Poisoned fill                                   The line is installed poisoned.
GO-Err                                          See Errors from the host.
Unexpected or malformed message                 Dropped, its credit returned, logged.
Memory master SLVERR or DECERR                  See Memory masters.
BIRsp or BIConflict in error                    See Back-invalidate, Errors and resets.
=============================================== =====================================================

The error log keeps the first error's class, address and syndrome, a counter
per class and an overflow flag, and drives ``irq_o``.

After a read hit has answered SLVERR for an uncorrectable word, the line is
handled by a separate pipeline operation. A clean host-memory line (S or E)
is given up with a CleanEvictNoData, as a clean victim would be, so that the
host no longer counts it as held. CleanEvictNoData is used even when
``CACHE_CTRL.CLEAN_EVICT`` is set, because the data is known to be bad. A
clean device-bias line is dropped without a message. A modified line stays
in M and is marked poisoned. Until that operation has run, other accesses can
still hit the line, and a read of it answers SLVERR again.

The operation does nothing when the way no longer holds the line, when the
line has an MSHR or an eviction entry, or when a clean host-memory line finds
no free eviction entry. The line then stays as it was, and its next read
that finds the error asks again. A clean host-memory line is never
invalidated without its CleanEvictNoData, so the host's view of the lines
the block holds stays exact. A snoop to the line while its CleanEvictNoData waits is answered as
for any eviction of that kind (see Snoops).

Configuration port
------------------

The configuration port is an APB4 slave in the ``pclk_i`` domain with a
12-bit address and 32-bit data.

============== ===== ======
Signal         Dir   Width
============== ===== ======
``psel_i``     in    1
``penable_i``  in    1
``pwrite_i``   in    1
``paddr_i``    in    12
``pwdata_i``   in    32
``pstrb_i``    in    4
``pprot_i``    in    3
``pready_o``   out   1
``prdata_o``   out   32
``pslverr_o``  out   1
``irq_o``      out   1
============== ===== ======

``irq_o`` is timed by ``clk_i`` and is low while the core is in reset.

Every access crosses into the core domain through a request/acknowledge
handshake and is performed there, so PREADY stays low for a few cycles of
both clocks on every access. No access is answered before the reset
sequencer of the core has finished. PPROT is ignored, and so are PADDR bits
1 and 0, so every access addresses a whole 32-bit register.

A write updates only the bytes whose PSTRB bit is set. A read ignores PSTRB.
An access is answered with PSLVERR, and changes nothing, when:

* its offset is not in the register map below, or
* it is a write that is refused, for one of the reasons given with its
  register.

A write to a read-only register or field is ignored and answered OKAY.
Reserved bits read as zero, and writes to them are ignored.

Registers
---------

Every register is 32 bits wide. The reset values are those after a core
reset. An APB reset alone changes no register. The C header
``sw/au_dcoh_regs.h`` gives every offset, field shift, field mask and reset
value of this section.

In the access column, RO is read-only, RW is read and write, W1C is
write-one-to-clear, and WO reads as zero. When an event sets a W1C bit in
the cycle a write clears it, the bit stays set.

Identification
~~~~~~~~~~~~~~

These registers describe the build. Their values come from the
configuration parameter ``Cfg``. The reset values given are those of the
large build, with the small build in parentheses.

====== ============= ========== ===== ====== ============= ===============================================
Offset Register      Field      Bits  Access Reset         Meaning
====== ============= ========== ===== ====== ============= ===============================================
0x000  ID            VERSION    15:0  RO     0x0100        Register map version 1.0
                     BLOCK      31:16 RO     0xA0DC        Block identifier
0x004  GEOMETRY      WAYS       4:0   RO     16 (8)        ``NumWays``
                     SET_BITS   11:8  RO     11 (9)        log2 of ``NumSets``
                     BANKS      19:16 RO     8 (4)         ``NumBanks``
                     PORTS      26:24 RO     4 (1)         ``NumPorts``
0x008  RESOURCES     MSHRS      8:0   RO     192 (64)      ``NumMshrs``
                     EVICTS     22:16 RO     32 (8)        ``NumEvicts``
                     MERGES     27:24 RO     8 (8)         ``MshrMerges``
0x00C  WIDTHS        PORT_BYTES 7:0   RO     64 (32)       ``PortDataWidth`` in bytes
                     MEM_BYTES  15:8  RO     64 (32)       ``MemDataWidth`` in bytes
                     REQ_LANES  18:16 RO     2 (1)         ``D2hReqLanes``
                     RSP_LANES  22:20 RO     2 (1)         ``H2dRspLanes``
0x010  BIAS_GRANULES COUNT      16:0  RO     65536 (16384) ``BiasGranules``, the entries of the bias table
====== ============= ========== ===== ====== ============= ===============================================

Configuration
~~~~~~~~~~~~~

The core units read these fields in every cycle. Change the device-memory
window, the interleave and the granule size only while the cache holds no
device-memory line and no flip, host access or maintenance command is
running. The block does not check this, and a change at another time leaves
the bias and the cached device-memory lines undefined.

====== ============= =========== ===== ====== ===== ====================================================
Offset Register      Field       Bits  Access Reset Meaning
====== ============= =========== ===== ====== ===== ====================================================
0x100  CACHE_CTRL    CLEAN_EVICT 0     RW     0     1 selects CleanEvict for clean victims in E. 0 sends
                                                    CleanEvictNoData for every clean victim.
0x104  DM_BASE_LO    BASE        31:21 RW     0     Address bits 31:21 of the device-memory window base,
                                                    which is aligned to 2 MiB
0x108  DM_BASE_HI    BASE        19:0  RW     0     Address bits 51:32 of the window base
0x10C  DM_SIZE       SIZE        19:0  RW     0     Window size in units of 2 MiB. Zero leaves the
                                                    window empty.
0x110  DM_INTERLEAVE SHIFT       3:0   RW     0     The two memory channels interleave in blocks of 256
                                                    bytes shifted left by SHIFT.
0x114  BIAS_GRANULE  SHIFT       2:0   RW     0     A bias granule is 64 KiB shifted left by SHIFT, 0 to
                                                    5 (64 KiB to 2 MiB).
====== ============= =========== ===== ====== ===== ====================================================

A window that extends past 2\ :sup:`52` ends there. The base is aligned to
2 MiB and a granule is at most 2 MiB, so every granule lies wholly below
2\ :sup:`52` or wholly at or above it, and a granule that begins at or above
2\ :sup:`52` is not part of the window. The window holds the smaller of
``DM_SIZE.SIZE << (5 - BIAS_GRANULE.SHIFT)`` and
(2\ :sup:`52` - base) >> (16 + ``SHIFT``) granules. For example, a base
4 MiB below 2\ :sup:`52` with ``DM_SIZE`` 4 and 64 KiB granules gives a
window of 64 granules. ``FLIP_REQ`` and ``BIAS_QUERY`` refuse the
granules from that number on (see Bias flips), so no flip blocks, walks or
recalls a line at or above 2\ :sup:`52`.

A write to ``DM_SIZE`` or ``BIAS_GRANULE`` is refused when it would set
``BIAS_GRANULE.SHIFT`` above 5 or make
``DM_SIZE.SIZE << (5 - BIAS_GRANULE.SHIFT)`` larger than
``BIAS_GRANULES.COUNT``. This check counts the granules at or above
2\ :sup:`52` as well, and a write to ``DM_BASE`` is never refused. To grow
the window past that count at a small granule size, write the larger granule
size first.

Bias flips
~~~~~~~~~~

====== =========== ============== ===== ====== ===== =================================================
Offset Register    Field          Bits  Access Reset Meaning
====== =========== ============== ===== ====== ===== =================================================
0x200  FLIP_REQ    GRANULE        15:0  RW     0     Granule index within the window
                   TO_DEVICE      16    RW     0     1 flips to device bias, 0 to host bias
                   START          31    WO     0     1 requests the flip given by the two fields
0x204  FLIP_STATUS PENDING        0     RO     0     A request waits to be taken by the flip engine
                   BUSY           1     RO     0     The flip engine is running a flip
                   LAST_CANCELLED 2     RO     0     The last flip reported was cancelled
                   LAST_GRANULE   31:16 RO     0     Granule of the last flip reported
0x208  BIAS_QUERY  GRANULE        15:0  RW     0     Granule whose bias is asked. A write that reaches
                                                     these bits starts a query.
                   PENDING        29    RO     0     The query waits for its answer
                   VALID          30    RO     0     DEVICE holds the answer for GRANULE
                   DEVICE         31    RO     0     1 when the granule is in device bias
====== =========== ============== ===== ====== ===== =================================================

A write with ``START`` set is refused while ``PENDING`` is set, while the
window is empty, or when ``GRANULE`` (as the write leaves it) is not below
the number of granules in the window. A refused write changes neither
field. A request is held until the flip engine takes it. The engine then
reports the end of the flip as done or cancelled, which sets
``LAST_GRANULE``, ``LAST_CANCELLED`` and the interrupt status bit
``FLIP_DONE`` or ``FLIP_CANCELLED``. Only flips started by software are
reported. Software requests a cancelled flip again.

A query is refused while another one is pending or when the granule is not
below the number of granules in the window. Starting a query clears
``VALID``, and the answer sets it.

Maintenance
~~~~~~~~~~~

====== ============== ======= ==== ====== ===== ====================================================
Offset Register       Field   Bits Access Reset Meaning
====== ============== ======= ==== ====== ===== ====================================================
0x300  MAINT_BASE_LO  BASE    31:6 RW     0     Address bits 31:6 of the first line of the range
0x304  MAINT_BASE_HI  BASE    19:0 RW     0     Address bits 51:32 of the first line
0x308  MAINT_LINES_LO LINES   31:0 RW     0     Bits 31:0 of the number of lines in the range
0x30C  MAINT_LINES_HI LINES   13:0 RW     0     Bits 45:32 of the number of lines
0x310  MAINT_CMD      OP      1:0  RW     0     1 clean, 2 invalidate, 3 clean and invalidate
                      WHOLE   4    RW     0     1 applies the command to the whole cache and ignores
                                                the range
                      START   31   WO     0     1 issues the command given by the fields
0x314  MAINT_STATUS   PENDING 0    RO     0     A command waits to be taken by the maintenance
                                                engine
                      BUSY    1    RO     0     The maintenance engine is running a command
====== ============== ======= ==== ====== ===== ====================================================

A write with ``START`` set is refused while ``PENDING`` is set, when ``OP``
(as the write leaves it) is 0, or, with ``WHOLE`` clear, when the range is
empty or runs past 2\ :sup:`52`. A refused write changes no field. The end
of a command sets the interrupt status bit ``MAINT_DONE``. Invalidate writes
dirty lines back before it drops them, as clean-and-invalidate does, so no
data is lost (see Cache maintenance).

``WALK_STATS`` shows how long the steps of the walks waited since it was last
cleared. It counts the walks of maintenance commands and of bias flips alike.

====== ========== ============ ===== ====== ===== ====================================================
Offset Register   Field        Bits  Access Reset Meaning
====== ========== ============ ===== ====== ===== ====================================================
0x318  WALK_STATS LONGEST_WAIT 15:0  RO     0     Longest time in cycles from the start of a step to
                                                  its end, over every step since the last clear,
                                                  saturating at 0xFFFF
                  BUSY_RETRIES 30:16 RO     0     Steps turned back because a miss was in flight on
                                                  their line or set, saturating at 0x7FFF
                  CLEAR        31    WO     0     1 clears both fields
====== ========== ============ ===== ====== ===== ====================================================

A step starts when the walker takes it up and ends when it has been handled,
after any retries (see Cache maintenance for the bound on its wait). A step
that ends, or a retry that is counted, in the cycle of a clear is kept.

Error log
~~~~~~~~~

The log takes the error events of every unit. It records the first event
after the record was last cleared, counts every event by class, and sets
the overflow flag when an event is counted but not recorded because the
record is already full. When several events arrive in one cycle while the
record is empty, the event of the lowest source code is recorded and the
overflow flag is set.

============== ========================= ======== ==== ====== ===== ===================================================
Offset         Register                  Field    Bits Access Reset Meaning
============== ========================= ======== ==== ====== ===== ===================================================
0x400          ERR_STATUS                VALID    0    W1C    0     The record holds an event. Clearing the bit empties
                                                                    the record.
                                         OVERFLOW 1    W1C    0     An event was counted but not recorded
                                         CLASS    7:4  RO     0     Class of the recorded event
                                         SOURCE   11:8 RO     0     Source of the recorded event
0x404          ERR_ADDR_LO               ADDR     31:6 RO     0     Address bits 31:6 of the recorded line
0x408          ERR_ADDR_HI               ADDR     19:0 RO     0     Address bits 51:32 of the recorded line
0x40C          ERR_INFO                  INFO     15:0 RO     0     Detail of the recorded event, by class
0x444 to 0x47C ERR_COUNT1 to ERR_COUNT15 COUNT    15:0 W1C    0     Events of class c at offset 0x440 + 4c, saturating
                                                                    at 0xFFFF
============== ========================= ======== ==== ====== ===== ===================================================

The record fields keep their values when ``VALID`` is cleared and are
replaced by the next event. A counter is write-one-to-clear bit by bit, so
writing 0xFFFF clears it. Events counted in the cycle of the write are
added to what the write leaves. An event is counted a few cycles after the
message or memory answer that causes it, with no fixed bound, so an event
that arrives just before a counter is cleared may be counted after the clear.

=============== ==== ===================================================== ===================================================
Class           Code Event                                                 INFO
=============== ==== ===================================================== ===================================================
TAG_CORRECTED   1    Correctable tag error                                 Way (15:12), more than one way (11), syndrome (7:0)
TAG_FATAL       2    Uncorrectable tag error, the way is lost              As for class 1
DATA_CORRECTED  3    Correctable data error                                Way (15:12), more than one word (11), word (10:8),
                                                                           syndrome (7:0)
DATA_UNCORRECT  4    Uncorrectable data error on a read or a partial write As for class 3
VICTIM_POISONED 5    Uncorrectable data in a victim, or a poisoned victim, Eviction entry
                     sent poisoned
POISONED_FILL   6    Fill data arrived poisoned                            MSHR
GO_ERROR        7    GO-Err answered a miss, an upgrade, a DirtyEvict or a MSHR, or CQID of an eviction
                     recall. A GO-Err on an ItoMWr, a CleanEvict or a
                     CleanEvictNoData is not logged.
PROTOCOL        8    Unexpected or malformed host message                  CQID or UQID, the BI tag of a BIRsp, or the M2S tag
                                                                           of an M2S message. The address is the entry's line
                                                                           for a GO-WritePullDrop to an ItoMWr entry, the
                                                                           snoop's line for a malformed snoop, the M2S
                                                                           message's line, and zero otherwise.
MEMORY          9    SLVERR or DECERR on a memory master                   Set by the memory ports
BI_FAILED       10   A BIRsp of the wrong kind answered a BISnp            BI tag (11:0), BIRsp opcode (13:12), 1 for a flip's
                                                                           BISnp (15). The address is the BISnp's line.
=============== ==== ===================================================== ===================================================

Classes 11 to 15 are not used yet, and their counters stay at zero. The
source codes are:

==== ==========================
Code Source
==== ==========================
0    Tag pipeline
1    Data array
2    MSHR file
3    Eviction buffer
4    Host request agent
5    Snoop engine
6    Device-memory home
7    Cache-path memory master
8    Host-path memory master
9    Bias table and flip engine
10   Back-invalidate engine
==== ==========================

Interrupt
~~~~~~~~~

====== ========== ============== ==== ====== ===== ================================================
Offset Register   Field          Bits Access Reset Meaning
====== ========== ============== ==== ====== ===== ================================================
0x500  IRQ_STATUS ERR            15:1 W1C    0     Bit c is set when an event of class c is counted
                  MAINT_DONE     16   W1C    0     A maintenance command ended
                  FLIP_DONE      17   W1C    0     A software flip completed
                  FLIP_CANCELLED 18   W1C    0     A software flip was cancelled
0x504  IRQ_ENABLE ENABLE         18:1 RW     0     Enable of each status bit, at the same position
====== ========== ============== ==== ====== ===== ================================================

Status bits are set whether or not they are enabled. ``irq_o`` is high from
the cycle after a status bit and its enable bit are both set until software
clears one of them.

Back-invalidate control
~~~~~~~~~~~~~~~~~~~~~~~

====== ========= ====== ==== ====== ===== ================================================
Offset Register  Field  Bits Access Reset Meaning
====== ========= ====== ==== ====== ===== ================================================
0x600  BI_CTRL   ENABLE 0    RW     0     1 requests back-invalidate
0x604  BI_STATUS ACTIVE 0    RO     0     1 while back-invalidate is in effect
====== ========= ====== ==== ====== ===== ================================================

A write of ``BI_CTRL`` is never refused and is answered without waiting for
the change, which takes effect as Back-invalidate, Enabling and disabling
describes.

Resets and the configuration port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An access first waits in the APB front end, then crosses into the core and
is performed there, and its answer crosses back.

=================== ====================================================
Reset               What happens to the APB access in progress
=================== ====================================================
``presetn_i`` alone The front end returns to idle and drops the access.
                    An access that had started to cross is still
                    performed in the core, once, and its answer is
                    dropped. The next access waits with PREADY low until
                    that crossing has finished. Register values are
                    kept.
``rst_ni`` alone    Every register returns to its reset value. The front
                    end sees the reset two or three ``pclk_i`` cycles
                    after ``rst_ni`` falls. An access that was waiting,
                    or whose answer had not reached the front end by
                    then, is held with PREADY low and is performed once
                    after the reset sequencer has finished, on the reset
                    values. An access whose answer reached the front end
                    first is answered with it, and its effect is lost
                    with the other register values. An access that an
                    earlier APB reset dropped is not performed after
                    the core reset.
=================== ====================================================

An access in the first ``pclk_i`` cycle after ``presetn_i`` is released is
taken and answered normally.
