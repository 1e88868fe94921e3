Host side of the testbench
==========================

The host side of the testbench stands in for the CXL controller and for the
host behind it. It has two parts. ``au_tb_cxl`` (``dv/tb/au_tb_cxl.sv``)
models the controller's credited channels, and the host home agent
(``dv/model/au_host.c``) is a C model, reached over DPI, that owns the host
memory image, a directory and a second caching agent. Every DPI function of
both sides is declared and described in ``dv/model/au_dpi.h``.

Channel model
-------------

``au_tb_cxl`` connects to the protocol channel ports of ``au_dcoh`` by name,
with the direction of each port reversed. It takes the lane counts and the
block's credit counts from ``Cfg``.

================== ======= ================================================
Parameter          Default Meaning
================== ======= ================================================
``Cfg``            build   Build configuration (``au_pkg::au_cfg_t``)
``RttDefault``     180     Mean round trip when ``+rtt`` is not given
``D2hReqCredits``  32      Credits granted to the block on D2H request
``D2hRspCredits``  16      Credits granted on D2H response
``D2hDataCredits`` 16      Credits granted on D2H data
``S2mNdrCredits``  16      Credits granted on S2M NDR
``S2mDrsCredits``  16      Credits granted on S2M DRS
================== ======= ================================================

As a receiver, the model takes every message into a buffer, hands the buffer
to the host model in arrival order (lane 0 before lane 1) and returns one
credit for every message it hands on. Its initial credits are returned four
cycles after ``rst_ni`` is released. As a sender, it counts the credits the
block returns and sends a GO-type response, H2D data or a snoop only while it
holds a credit for that channel. In each cycle it sends GO-type responses
first, then data, then snoops, so a GO is never later than a snoop that the
host ordered after it.

The model reports, through ``au_host_error``, a message sent without a
credit, a D2H request on lane 1 without one on lane 0, any S2M message, and
more credits returned by the block than the interface specification gives
for the channel. Concurrent assertions check that valid and credit signals
are known and that the lane rule holds.

While ``rst_ni`` is low, every output is cleared, all credits are dropped and
``au_host_reset`` is called. You do not need to call it yourself. The M2S
outputs are tied off, and ``+m2s=1`` is reported as an error until the
device-memory side is built.

Host home agent
---------------

The home processes the requests to one line in the order they arrive, and
starts a request only when every earlier transaction on the line has
finished: a GO and its data sent, a write-pull answered, or a snoop answered
with its data. This serialization gives the host guarantees of the interface
specification. The home answers each request as follows.

=================== ====================================================
Request             Answer
=================== ====================================================
RdCurr              GO-I and data
RdShared            GO-E and data, or GO-S when the second agent shares
                    the line (or at ``grant_s_pct``)
RdOwn               GO-E or GO-M (``go_m_pct``) and data
RdOwnNoData         GO-E
ItoMWr              GO-WritePull, and the pulled line is written
CleanEvictNoData    GO-I
CleanEvict          GO-WritePull, and the pulled line must equal memory
DirtyEvict          GO-WritePull, and the pulled line is written
=================== ====================================================

GO and data latencies are drawn independently, uniform within ``jitter`` of
a centre chosen so that the mean round trip, from the cycle the request is
valid to the cycle the later of GO and data is valid, equals ``rtt`` while
the H2D data channel is not saturated. ``go_order`` forces GO before data or
data before GO.

The directory keeps, for each line, whether the device holds it (invalid,
shared, or owned in E or M) and whether the second agent shares it. The home
reports as a protocol error:

* a malformed opcode, or a CQID reused before its GO or while its data is
  still due,
* an eviction of a line the device does not hold (unless a snoop took the
  line after the eviction was sent), a DirtyEvict or CleanEvict of a line
  held in S, and CleanEvict data that differs from memory,
* a snoop response or D2H data for a UQID that nothing waits for, a second
  response or second data, a response that the snoop type does not allow, a
  hit or forward from a line the device does not hold, or dirty data from a
  line held in S,
* pull data that is real after a snoop took the line with data, or bogus
  when the device still held the line,
* at ``au_host_final_check``, every transaction not finished.

A poisoned write-back keeps the line poisoned in the host image, and every
later fill of the line carries poison until the line is overwritten.

Second caching agent
--------------------

With ``+peer=1`` the second agent starts, on average, ``peer_rate``
transactions per 1,000 cycles on lines the device used recently (or on the
range given by ``+peer_base`` and ``+peer_lines``). A write snoops the device
with SnpInv when it may hold the line, and then writes a new random line to
memory. A read uses SnpData, or SnpCur at ``peer_cur_pct``. Each write is
placed in a log that the reference model reads with
``au_host_peer_log_pop``. The agent is off by default, and then no snoop is
ever sent.

Knobs and injection
-------------------

Every host knob can be given as a plusarg of the same name or set with
``au_host_knob`` after the first clock edge, except ``seed``, which is a
plusarg only.

================== ======= ================================================
Knob               Default Meaning
================== ======= ================================================
``seed``           1       Seed of every random choice on the host side
``rtt``            180     Mean round trip in cycles
``jitter``         24      Latency spread around the centre
``go_order``       0       0 random, 1 GO before data, 2 data before GO
``grant_s_pct``    0       Percent of RdShared answered GO-S
``go_m_pct``       50      Percent of RdOwn answered GO-M
``peer``           0       Second agent on
``peer_rate``      20      Second-agent transactions per 1,000 cycles
``peer_write_pct`` 50      Percent of them that write
``peer_cur_pct``   25      Percent of reads that use SnpCur
``snoop_delay``    8       Largest extra delay before a snoop is sent
``host_verbose``   0       Print every message (knob ``verbose``)
================== ======= ================================================

The channel knobs are plusargs or functions of ``au_tb_cxl``. The channel
names are ``d2h_req``, ``d2h_rsp``, ``d2h_data``, ``h2d_req``, ``h2d_rsp``,
``h2d_data``, ``s2m_ndr`` and ``s2m_drs``.

* ``+starve_<channel>=<start>:<cycles>`` or ``set_starve(channel, start,
  cycles)`` stops the channel for a window of cycles counted from time zero.
  A starved receive channel neither takes messages from its buffer nor
  returns credits, and a starved send channel sends nothing.
* ``+delay_<channel>=<percent>`` or ``set_delay(channel, percent)`` stalls
  the channel in that percentage of cycles.

A test can inject, for the next request to a given line, a GO-Err
(``au_host_inject_go_err``), a poisoned fill (``au_host_inject_poison``), a
GO-WritePullDrop for an eviction (``au_host_inject_pull_drop``), extra
latency (``au_host_inject_delay``), or a snoop of the second agent ordered
ahead of the request (``au_host_inject_snoop``). The last one reaches two
corner cases directly: a SnpInv while a RdOwn waits for its GO, and a snoop
that hits a DirtyEvict awaiting its WritePull.

Self-tests
----------

``dv/model/run_selftest.sh`` builds the host model with a C driver and runs
it. Directed tests cover every answer, the lane and line order, the latency
distribution for each ``go_order``, each injection, snoops, reset, and each
error above. Three random tests run a device model that follows the
interface specification against the home on 12 lines, with and without the
second agent, and check that no peer write lands while the device holds the
line, that every fill returns the current memory value, and that the host
image equals the expected image at the end.

``dv/tb/host_selftest/run.sh`` builds ``au_tb_cxl`` with a scripted device in
Verilator (random initial state, assertions on, a cycle watchdog) and runs
the fill data check, the round trip measurement, a write-back, a snoop, a
poisoned fill, a starved H2D data channel while GOs flow, a starved D2H
request channel, and a reset in mid-traffic followed by a new request. Both
runners end with one line ``N passed, N failed`` and exit non-zero on any
failure.

=============================== ============================================
Run                             Result
=============================== ============================================
``dv/model/run_selftest.sh``    13 passed, 0 failed
``dv/tb/host_selftest/run.sh``  9 passed, 0 failed (seeds 1, 2, 3 and 77;
                                mean round trip 181.4 cycles against 180,
                                113.2 against 112)
=============================== ============================================

The device-memory side (M2S requests, S2M responses and a device-memory
image) is not modelled yet, and neither the host model nor the channel model
has run against ``au_dcoh``.
