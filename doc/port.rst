Accelerator ports
=================

Each accelerator port is an AXI4 slave with 64-bit addresses and 8-bit IDs.
The data width is 512 bits in the large build and 256 bits in the small
build. The port cuts every burst into line operations of 64 bytes, keeps the
write data of each line in a write buffer until the cache has taken it, and
reorders read lines so that the responses of one ID come back in the order
in which their bursts were accepted.

The port raises no AWREADY, WREADY or ARREADY while the core is in reset or
while the cache is being initialized after reset. The readies rise in the
cycle after initialization ends.

Allocation policy
-----------------

The allocation policy of a burst is decoded from AxCACHE. AxCACHE[0]
(bufferable) and AxPROT have no effect.

.. list-table::
   :header-rows: 1

   * - AxCACHE[1]
     - AxCACHE[3:2]
     - Policy
   * - 0
     - any
     - Device-memory-direct
   * - 1
     - not 00
     - Write-back allocate
   * - 1
     - 00
     - Streaming

Bursts
------

You can use INCR, WRAP and FIXED bursts of 1 to 256 beats (WRAP 2, 4, 8 or 16
beats), with any size up to the data width and, for INCR and FIXED, any start
address. The first beat of an unaligned INCR burst carries only the bytes
from its address up to the next size boundary. A burst must not cross a
4 KiB boundary, WRAP bursts must start at an address aligned to their size,
and the reserved burst type must not be used. The testbench checks these
rules with assertions and the port does not detect them otherwise.

A burst becomes one line operation for every run of consecutive beats that
fall into one line, issued in beat order. For INCR bursts that is one
operation per line touched. A WRAP burst that fits in one line is one
operation. A WRAP burst that spans several lines and starts inside a line
visits that line twice (its first beats and, after the wrap, its last
beats), so that line gets two operations, the first one issued first. A FIXED
burst is one operation. The beats of a FIXED write are merged into one line in
beat order, so a later beat overwrites the bytes of an earlier one. Every
beat of a FIXED read returns the same line.

Read data is placed on the byte lanes that AXI assigns to the beat address.
Lanes outside the beat carry data of the same line and must be ignored.
Write data is taken only from lanes that lie inside the beat and have their
strobe set.

Responses
---------

.. list-table::
   :header-rows: 1

   * - Case
     - Read response
     - Write response
   * - Normal completion
     - OKAY on every beat
     - OKAY
   * - A line completed with an error
     - SLVERR on the beats of that line
     - SLVERR
   * - Address bit set at or above bit 52
     - DECERR on every beat, zero data
     - DECERR after all W beats
   * - Exclusive access (AxLOCK set)
     - OKAY
     - OKAY

An exclusive access is performed as a normal access. It is answered OKAY,
never EXOKAY, which tells the master that the exclusive access failed.

A burst that gets DECERR sends no line operation, but it keeps its place in
the order of its ID. A write that gets DECERR is answered only after all of
its W beats have been accepted.

Ordering
--------

R bursts of one ID are returned in AR order, and B responses of one ID in AW
order. B is sent once every line operation of the burst has completed.
Responses of different IDs are independent. R bursts of different IDs can
interleave at line boundaries, so a master sees at most the beats of one
line from one ID before another ID can take the channel.

Write operations of the port are issued in the order of their AW, and the
line operations of one burst in beat order. A read and a write of the same
port to the same line are unordered unless the master orders them through
B or R. When you need a read to see a write, wait for the B of the write
before you issue the read.

The port accepts W data only for a burst whose AW it has already accepted.
A master that sends W before AW is stalled until the AW arrives.

Latency and throughput
----------------------

.. list-table::
   :header-rows: 1

   * - Path
     - Cycles
   * - AR accepted to line operation presented
     - 1
   * - Line data returned to RVALID, R channel idle, oldest line of its ID
     - 1
   * - Line data returned to RVALID through the reorder buffer
     - 3
   * - Last line of a burst completed to BVALID, B channel idle, oldest
       burst of its ID
     - 3

A line completion is registered as it enters the port, and the write
response table counts it and frees its write buffer slot in the next cycle.
The completion comes straight from the tag pipeline's decision in S3, and
the register keeps that decision and the compare with every pending burst
in separate cycles at 450 MHz.

With a 512-bit port the port takes one W beat and sends one R beat per
cycle, and presents one line operation per cycle when the cache takes it.
Reads and writes share the operation path and alternate when both are
waiting.

The port holds ARREADY low while it has no free reorder slot. A long burst
issues its lines as slots become free. AWREADY is held low while every write
response entry is in use, and WREADY while the next line has no free write
buffer slot.
