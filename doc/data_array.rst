Data array
==========

The data array holds the cache lines. It is split into ``NumBanks`` banks, and
a line lives in the bank selected by the low bits of its set index (the set
index is the low ``log2(NumSets)`` bits of the line address). Each bank is one
single-port RAM with one row per set and way of the bank, so a bank has
``NumSets / NumBanks * NumWays`` rows. The row number is the rest of the set
index followed by the way.

A row holds one 64-byte line as eight 64-bit words. Every word carries its own
eight SECDED check bits (a Hsiao code), so a row is 576 bits wide, and word
``w`` occupies row bits ``72w`` to ``72w + 71`` with the data in the low 64
bits. The RAM takes a bit write mask, so a write stores only the words it
touches.

Requests and queue order
------------------------

Each bank has a queue of four entries. In one cycle it accepts one request
from the tag pipeline and one from the fill path, and the pipeline request is
placed first. The bank performs its accesses strictly in queue order, so
accesses to one line take effect in the order they were queued.

The pipeline never waits. You may send a pipeline request only to a bank whose
``bank_ready_o`` bit is high in that cycle, and the array accepts it. A bank is
ready while its queue has a free entry. The fill path uses valid and ready, and
``fill_ready_o`` is high only when the target bank has two free entries, so
the last entry is always left for the pipeline however heavily fills use the
bank. A fill that also returns data (``FillForward``, or ``FillLine`` with
``forward`` set) additionally needs the forward register, which holds one
line until it wins the read return. ``fill_ready_o`` therefore depends on the
kind and address of the offered fill.

While reset is asserted, ``bank_ready_o`` and ``fill_ready_o`` are low, and
they can rise from the first clock edge after reset is released. Reset empties
the queues and drops any result not yet presented. The RAM contents are not
reset, so a write still queued at reset is lost while earlier writes remain.

.. list-table:: Request kinds
   :header-rows: 1

   * - Kind
     - Bank access
     - Result
   * - ``ArrayRead``
     - Read
     - Corrected line on the read return. A scrub request if a word is uncorrectable.
   * - ``ArrayWrite``
     - Write of the masked bytes
     - None
   * - ``ArrayVictim``
     - Read
     - Corrected line on the victim output
   * - ``FillLine``
     - Write of the whole line
     - The fill data on the read return when ``forward`` is set
   * - ``FillRead``
     - Read
     - Corrected line on the read return
   * - ``FillWrite``
     - Write of the masked bytes
     - None
   * - ``FillForward``
     - None
     - The fill data on the read return

The error flag of a read return is set when a word was uncorrectable, when the
pipeline request was marked ``poisoned``, or when the fill request had
``poison`` or ``error`` set. Forwarded fill data carries ``error`` or
``poison`` of the fill. The ``uncorrectable`` flag of victim data is set when
a word was uncorrectable or the request was marked ``poisoned``.

Timing and throughput
---------------------

A read to an idle bank spends one cycle in the queue, one in the RAM, one in
correction and one in the output register, and its line is presented on
``read_return_o`` four cycles after the request cycle. Every bank performs one
RAM access per cycle.

A write whose mask covers every touched word completely is a plain write. A
write that covers only part of a word is a read-modify-write: the bank reads
the row, corrects it, merges the new bytes, encodes the touched words again
and writes them back in the next cycle. It takes two RAM cycles, and the queue
entry stays at the head until the write-back. Words that the mask covers
completely are encoded from the new data alone.

The read return and the victim output each carry at most one line per cycle
and have no ready. Each bank has one result register, and the banks and the
forward register are served round-robin. A bank whose result register is still
waiting does not start another read, but it can still perform queued plain
writes, because the RAM holds its read data until the next read.

Each bank also has a snoop slot in front of its queue (``snoop_i``,
``snoop_ready_o``). A snoop read waits only for the writes to its set and way
that were queued before it, then takes the RAM ahead of the queue head, and
no access queued after it can overtake it. Its corrected line leaves on
``snoop_return_o`` with valid and ready, round robin among the banks. The
slot is described with the snoop engine (Snoop engine, Snoop slot in the data
array).

Output registers
----------------

Every output that carries a line or an event leaves the array from a
register placed after its round-robin select. Without it, the path from a
bank's result register through the arbiter's grant and the line-wide select
crosses the whole width of the array and ends at a port, and in layout it
did not fit in the part of the clock period that is left for a path from an
input straight to an output. The registers add one cycle to every read
return, victim line, snoop line and data error event. They do not change
throughput, because each one can load in every cycle.

.. list-table:: Output registers
   :header-rows: 1

   * - Output
     - Ready
     - Loading
   * - ``read_return_valid_o``, ``read_return_o``
     - None
     - Every cycle, from the granted bank or the forward register. The bank's
       result is taken in its grant cycle.
   * - ``victim_valid_o``, ``victim_o``
     - None
     - Every cycle, from the granted bank. The bank's result is taken in its
       grant cycle.
   * - ``snoop_return_valid_o``, ``snoop_return_o``
     - ``snoop_return_ready_i``
     - Only while the register is empty or is being emptied. The valid bit and
       the line stay unchanged while valid is high and ready is low, and a
       bank's snoop line is taken, and the arbiter moves on, only in a cycle
       in which the register loads.
   * - ``err_valid_o``, ``err_o``
     - None
     - Every cycle, from the granted bank event.

Only the valid bits are reset. The line and event fields are not reset and
keep their last value while their valid bit is low, so you must not use them
then.

Error handling
--------------

Every read, victim read and read-modify-write decodes the words it uses. A
correctable error returns corrected data and reports ``ErrDataCorrected``. An
uncorrectable word reports ``ErrDataUncorrectable``. A read-modify-write checks
only the words that it merges, because those are the only words whose old
contents it uses. One event is reported per access, naming the first
uncorrectable word, or the first corrected word when none is uncorrectable.
The event carries the line address, and its ``info`` field is laid out as
follows.

.. list-table:: Data error info field
   :header-rows: 1

   * - Bits
     - Content
   * - 15:12
     - Way
   * - 11
     - More than one word of the access had an error
   * - 10:8
     - Index of the reported word
   * - 7:0
     - Syndrome of the reported word

Events leave on ``err_o`` one per cycle, served round-robin among the banks. A
bank with an event still waiting does not complete another access.

An uncorrectable word found by an ``ArrayRead`` also raises a scrub request
with the line address and way. The request is queued from the selected event,
one cycle before that event leaves on ``err_o``. Scrub requests wait in a
two-entry queue toward the arbiter. When that queue is full the request is dropped. The read still
answers with an error, and the next read of the line asks again.

A read-modify-write that finds an uncorrectable word which it does not cover
completely stores the merged word with its fresh check bits inverted by the
poison pattern of the SECDED code. The word then keeps decoding as
uncorrectable, so later reads and evictions still see the error instead of
bad data with good check bits. Only a write that covers the whole word clears
it. Correctable words merged by a read-modify-write are stored corrected.

Reads do not write corrected data back. A correctable error stays in the RAM
and is reported again on every access until the word is written.

A ``FillLine`` stores the data with fresh check bits even when the fill is
poisoned. The line's poison is kept with its tag and reaches the array as the
``poisoned`` flag of later requests.
