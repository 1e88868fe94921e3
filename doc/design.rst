Design overview
===============

The cache is built as a single tag pipeline that every operation passes
through, surrounded by the tables that hold lines in flight. The accelerator
ports cut AXI bursts into line operations. The request arbiter picks one
operation per cycle and sends it down the four stages of the tag pipeline,
which decide whether the line hits, merges into a miss already in flight,
allocates a new miss, or must wait in the replay queue. Hits go to the data
array. Misses are held in the MSHR file until the host has answered, and
victims are held in the eviction buffer until the host has pulled them. The
host request agent owns the protocol channels and their credits.

Units
-----

=================== ====================== ===================================================
Unit                Module                 Role
=================== ====================== ===================================================
Accelerator port    ``au_axi_port``        AXI4 slave, policy decode, burst split, write
                                           buffer, per-ID reorder buffer and B order
Request arbiter     ``au_req_arb``         Priority pick, replay queue, same-set interlock
Tag pipeline        ``au_tag_pipe``        Tag, state and PLRU arrays with SECDED, hit and
                                           victim decision, reset sequencer
Data array          ``au_data_array``      Banked lines with SECDED per word, bank queues,
                                           read-modify-write
MSHR file           ``au_mshr``            Misses and upgrades, merged operations, fills,
                                           final tag write
Eviction buffer     ``au_evict``           CleanEvictNoData, CleanEvict, DirtyEvict, ItoMWr
                                           and the streaming write-out
Host request agent  ``au_host_agent``      D2H and H2D channels, credits, GO and data routing
Snoop engine        ``au_snoop``           Snoop trackers, S3 snoop decision
                                           (``au_snoop_decide``), D2H responses and snoop
                                           data
Register block      ``au_regs``            APB4 slave in its own clock domain, configuration,
                                           command hand-off, error log, interrupt
Walker and          ``au_walk``,           Walk steps by line or by set through the pipeline,
maintenance         ``au_maint``           clean and invalidate by range and whole cache
Bias table          ``au_bias``            Bias bit per granule in two table copies, blocked
                                           granule, flip sequences in both directions
Device-memory home  ``au_dm_home``         M2S intake and credits, trackers, bias lookups and
                                           flip requests, S2M responses
Memory ports        ``au_mem_port``        Cache-path and host-path AXI4 masters, same-line
                                           order across both
=================== ====================== ===================================================

The snoop engine, the register block, the bias table and flip engine, the
walker and maintenance engine, the device-memory home and the memory ports
are described in their own chapters. The tag pipeline reads the bias of
every operation and decides the home's host accesses and the device-bias
flows in S3 (see Request arbiter and tag pipeline).

Shared definitions live in two packages. ``au_pkg`` holds the build
configuration (``au_cfg_t`` with the ``AuCfgLarge`` and ``AuCfgSmall``
values), the line, operation and state types, and every struct that passes
between units. ``au_cxl_pkg`` holds the channel messages. Fields that cross
a unit boundary are sized for the largest build that the grid allows (for
example an MSHR index of eight bits), and each unit uses the part its
configuration needs.

Pipeline
--------

========= ==================================================================
Stage     Work
========= ==================================================================
S0        The arbiter picks one source: snoop, host access, walk step,
          scrub, replay queue, then the ports in round robin. It issues
          nothing to a set that has an operation in S1 to S4 or a fill tag
          write pending, and admits a port operation only while the free
          replay slots outnumber the port operations in S1 to S3.
S1        The tag set, the PLRU bits and the bias bit are read. The line
          address is compared with every MSHR, eviction entry, replay entry
          and line held by the device-memory home, and the port's write
          buffer is read for a write.
S2        Raw tags are compared with reserved ways masked, while the SECDED
          syndromes are computed.
S3        Decision: hit, merge, allocate, evict or replay. A snoop is
          decided in its own branch (see Snoop engine). A nonzero
          syndrome cancels the decision and the operation replays.
S4        The tag set and PLRU bits are written when they change.
========= ==================================================================

A miss does not write the tag array. Its victim way is reserved by the MSHR
and masked out of every later compare, and the new tag is written once,
when the MSHR completes, through the write port that S4 also uses. The
arbiter's interlock replaces bypass paths. The architecture lists
MSHR-driven upgrades as a pipeline source. They are carried instead by the
MSHR's tag write, which writes S before an in-place upgrade is sent, so no
pipeline slot is needed for them.

A read hit reaches the data array three cycles after S0. The data array
returns the corrected line from its output register within four more
cycles, and the port forwards the oldest line of an ID straight to its R
register, so the first R beat follows AR after nine cycles (measured by
``make measure``).

Decisions from the models
-------------------------

The protocol and pipeline models settled these points, which the RTL
follows:

* A snoop that meets a miss holding its GO waits until the miss has applied
  every merged operation its state allows and written its tag, and the miss
  accepts no merges meanwhile.
* An in-place upgrade writes S first and then sends its request. It sends
  RdOwnNoData when the first merged write covers the whole line, and RdOwn
  otherwise.
* An MSHR moves to its final tag write only in a cycle in which S3 is not
  merging into it.
* A fill tag write waits until its set is clear of S1 to S3 and S4 is not
  writing the tag array.
* A replayed operation keeps its replay slot, and so its age, until it
  finishes.
