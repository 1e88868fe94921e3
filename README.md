# aurochs-dcoh

aurochs-dcoh is the device coherency engine and device cache of a CXL Type-2
inference accelerator, written in SystemVerilog. It lets the accelerator cache
host memory and lets the host reach the card's own memory, with the hardware
keeping both coherent. The block ends at the credited protocol channels of a
licensed CXL controller; the link layer, flit packing, CRC, replay and the PHY
are outside it.

```
                 accelerator AXI4 masters (1 to 4 ports)
                      |            |            |
              +-------v------------v------------v-------+
              |  au_axi_port: policy, burst split,      |
              |  write buffer, per-ID reorder buffer    |
              +-------------------+---------------------+
                                  | line operations
  +-----------+   +---------------v---------------------+   +------------+
  | au_snoop  |-->|  au_req_arb: snoops, host accesses, |<--| au_dm_home |<-- M2S
  | trackers  |   |  walk steps, replay queue, ports    |   | trackers   |--> S2M
  +-----^-----+   +---------------+---------------------+   +--+------^--+
        |         +-----------+   |   +------------------+     |      |
        |         | au_walk   |---+   | au_bias: table,  |<----+      |
        |         | au_maint  |<------| flip engine      |            |
        |         +-----------+       +------------------+            |
        |                         |                                   |
   +----+-------+   +-------------v--------------+   +-------------+  |
   | au_mshr    |<->| au_tag_pipe S1..S4: tags,  |<->| au_evict    |  |
   | 192 misses |   | MESI, PLRU, SECDED, decide |   | 32 victims  |  |
   +--+------+--+   +-------------+--------------+   +--+-------+--+  |
      |      |                    |                     |       |     |
      |   +--v--------------------v---------------------v--+    |     |
      |   |  au_data_array: 8 banks, SECDED per word,      |    |     |
      |   |  snoop slot, read-modify-write, bank queues    |    |     |
      |   +------------------------------------------------+    |     |
   +--v---------------------------------------------------------v--+  |
   |  au_host_agent: D2H request lanes, H2D response lanes,        |  |
   |  credits, GO and data routing, snoops to and from au_snoop    |  |
   +---------------------------+-----------------------------------+  |
                               | D2H / H2D channels                   |
                        CXL controller (not part of the block)        |
                                                                      |
   au_regs: APB4, registers, error log, irq    au_mem_port: cache-path and
                                               host-path AXI4 masters <-+
```

## Status

The main path for host-memory lines runs end to end on both builds: an
accelerator read or write enters an AXI port, passes the arbiter and the tag
pipeline, hits in the data array or misses through an MSHR and the host
agent to the protocol channels, and comes back. The snoop engine answers the
host's snoops against the array, the MSHRs and the eviction buffer, and the
top-level snoop tests run with the testbench's second caching agent on. The APB register block with its error log and interrupt is built and
connected. The walker and the maintenance engine clean and invalidate by
range and for the whole cache at the top level. The device-memory home and
the memory ports answer M2S requests at the top level. Bias flips run both
ways, and device-bias lines are cached, filled and written back through the
cache-path memory master without host messages. The known-issues list in the
documents gives everything that is missing or open.

| Part | State |
|---|---|
| Accelerator port, arbiter, tag pipeline, data array, MSHR file, eviction buffer, host agent | Built; unit tests and top-level tests pass |
| Snoop engine | Built; unit test, top-level snoop tests and the snoop conflict measurement pass on both builds |
| Register block: APB4 slave, register map, error log, interrupt | Built; unit test and top-level tests pass on both builds |
| Walker and maintenance engine | Built; unit test and top-level maintenance tests pass; dirty device-memory lines are written back to memory, and a clean keeps them in E; a flip takes the walker from a command, and the stalled-host flip tests pass on both builds |
| Bias table and flip engine | Built; unit test passes; connected at the top level, flips run both ways, and the flip phase and read tracker exhaustion tests pass on both builds |
| Device-memory home, memory ports | Built; unit tests pass; at the top level both masters carry their clients' traffic, and the host access tests (host reads beside host writes of a dirty device-bias line, the window's top at 2^52, unused M2S opcodes) pass on both builds |
| Protocol models (host memory, device memory, back-invalidate) and tag pipeline model | Built; the host-memory and tag pipeline models end with no error found. The device-memory model, with the host-bias write queue and the fence after a flip to device bias, ends with no error found (6,029,142 states, with `rumur --threads 2`) and shows the write behind the fill without the fence. Its configuration with the home's host operations in the tag pipeline ends with no error found, also with DRS or NDR starved, and shows the stale host read of a dirty device-bias line without the retry for a held line. With a flip to host bias added (`HOME_FLIP`), the flip completes while either S2M channel is starved, and never completes when a held line is kept until its S2M message is sent. The back-invalidate model ends with no error found in its three configurations and shows each fault of its design review cases with the fix taken out. `make model` passes as a whole (see Protocol model in the documents) |
| Back-invalidate (later work) | Specified (interface specification, Back-invalidate) with its protocol model, the testbench host's side and the reference model's rules, which pass their self-tests. Not built: no RTL, ports or top-level tests exist yet (see the known issues) |
| Top-level testbench: C host home agent with a second caching agent, reference model over DPI, channel models, AXI masters, memory slaves and the host's M2S side | Built; every test of the large and small lists and the CI grid points passes |
| Coverage and formal proofs | Built and run in CI (`make coverage`, `make formal`) |
| Layout flow and gate-level checks | Built (`make pnr`, `make pnr-tree-<unit>`, `make gate-sim`, `make gate-reset`). Against the layout port clock sixteen units meet the layout requirement, four of them (the eviction buffer, MSHR file, tag pipeline and walker) laid out again on the design as shipped. The data array's own logic misses it in three runs (see the known issues). The netlist of the layout configuration of the design as shipped (265,775 cells) passes `directed_read_write`, `core_reset` and the reset check |

## Release

Release 1.0 is not named. Every unit and feature is built, and no test
of the CI lists is a known failure. What a release still needs:

- The data array's own logic to meet the layout requirement. It misses in
  three runs: on setup at its combinational returns in two, and, once the
  design registered them, on hold at the new registers, whose data comes
  straight from the banks' ports while the wide die's own clock tree is
  three to six times the port clock's latency.
- The large block to meet 450 MHz in `make synth`. It misses by 5.7 ps at
  six endpoints, on the path from the snoop engine's pick of a ready
  tracker through the arbiter's grant into an accelerator port's order
  table. The small block meets it.
- `make grid` and the soak of both builds on the design as shipped. They
  last ran before the mends of the home's held line, the flip's walk, the
  window's top, the M2S opcode check, the APB crossing, the home's memory
  answers under a starved S2M channel and the eviction claims of walk
  steps.

The known-issues list in the documents gives every open point.

## Features

- 2 MiB, 16-way write-back cache of 64-byte lines (large build), MESI state
  per line, tree pseudo-LRU, SECDED on tags and on every 64-bit data word.
- Four 512-bit AXI4 accelerator ports with per-ID reorder buffers; AxCACHE
  selects write-back allocate, streaming or device-memory-direct per burst.
- 192 MSHRs, each merging up to eight later operations, with S-to-M upgrade
  in place; 32 eviction entries choosing CleanEvictNoData, CleanEvict or
  DirtyEvict.
- Credited D2H and H2D request, response and data channels with two lanes
  where the large build needs them, and M2S and S2M channels for the
  host-managed device-memory path.
- A snoop engine with one tracker per H2D request credit that answers
  SnpData, SnpInv and SnpCur against the array, the MSHRs and the eviction
  buffer, forwards dirty lines, and reads through a snoop slot in each data
  bank ahead of its queue. A snoop that meets a conflict waits in its
  tracker for the event that frees it, with a stated bound for each wait.
- APB4 register block in its own clock domain, with an error log that keeps
  the first error and a saturating counter per class, and one interrupt.
  The register header for software is `sw/au_dcoh_regs.h`.
- Clean, invalidate and clean-and-invalidate by range or for the whole
  cache, walked through the pipeline while traffic goes on.
- A device-memory home with 64 request trackers on the large build (32 on
  the small one), classed by the S2M channel that answers them with a
  reserve for each, so that a starved S2M channel stops only its own class,
  separate memory read and write paths, window decode with two-way channel
  interleave, and two AXI4 memory masters that keep a write ahead of a
  later access to the same line across both. A host access of a
  device-bias line waits while another host write holds the line's merged
  data, and an M2S message with an opcode that its channel does not carry
  is dropped and logged.
- Bias flips in both directions. A caching host read cancels a flip to
  device bias of its granule from its bias lookup, a host read waiting for
  the flip engine cancels a flip to device bias of another granule once an
  M2S message has waited 256 cycles for a home tracker, and a cancelled flip
  frees the engine while its recalls drain behind a granule
  block. A flip to device bias keeps its granule blocked after the bias
  write until the home's host-bias accesses of the granule have been taken
  by the host-path master. A flip to the bias its granule already has ends
  at once. A flip's walk waits for no host message. It passes ways that
  host-memory misses reserve, and it takes the walker from a maintenance
  command, which resumes after it.
- A small build for edge cards: 256 KiB, 8 ways, one 256-bit port, 64 MSHRs,
  8 eviction entries, four data banks.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one module per file, with the file lists `au_large.f` and `au_small.f` |
| `dv/` | Testbench, C reference and host models, unit tests, Murphi models, mutants, test cases |
| `doc/` | Interface specification, design documents, verification guide, review, known issues |
| `syn/` | Elaboration checks, flow configuration, constraints, timing and summary scripts |
| `sw/` | Register header for software |

## Running

The test command is `make ci`, which `.ci/run` calls after checking the
tools. It runs six targets:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each shipped build |
| `make test` | Unit tests, and top-level tests on both builds and two grid points, directed and random on fixed seeds, assertions on |
| `make elab` | Yosys reads each build and fails on latches, loops, undriven or multiply driven nets |
| `make coverage` | Merges the line, branch and cover-point coverage that `make test` leaves and fails below 90% of lines or branches of the RTL or on a cover point of the test plan with no hit, except those listed as known misses (see Coverage in the verification guide) |
| `make mutants` | The drawn one-line RTL faults of every unit whose own tests pass, each run against its test after `make unit` has passed (see Mutants in the documents) |
| `make formal` | SymbiYosys proofs of ordering, exclusive ownership and bounded progress at small sizes, one job slot per proof (see Formal proofs in the documents) |

`make` runs every target above as its own job and gives each runner its
job slots, so `make ci` keeps every core busy and `make -j 2 ci` caps the
whole run at two jobs. Each unit bench (one folder under `dv/unit/`) builds
its configurations in parallel, and each top-level build is compiled once
and runs its tests in parallel. Objects are compiled through `ccache` when
it is installed (`.ci/run` installs it), so the Verilator runtime is
compiled once and an unchanged build relinks in seconds. Run alone, a
runner uses `JOBS` jobs, by default every core, and `JOBS` also sets the
job slots of `.ci/run`.

Outside CI: `make model` runs the Murphi models (it needs the Debian package
`rumur`), `make measure` runs the target measurements of both builds,
`make grid` runs the grid test list on every point of the parameter grid,
`make soak` runs the random tests on 50 seeds per build at ten times their
length,
and `make synth` synthesizes both builds with the OpenROAD flow on ASAP7
and times them (it needs `FLOW_HOME`; `make synth-large UNIT=<module>` runs
one unit at full size, see Synthesis and timing in the documents).

`make pnr` lays out the layout configuration (`AuCfgPnr` in `au_pkg`,
every unit and feature at the smallest sizes its parameters allow) with the
stock OpenROAD flow on ASAP7, reusing the synthesis flow configuration and
constraints. It keeps arrays of more than 1,024 bits in macros, so that its
line-wide arrays sit in macros as in the shipped builds. The configuration
(265,775 cells) is far past the roughly 30,000 cells that route here in an
hour, so `make pnr` lays out its units one by one, each as the top with
the same configuration and constraints. In the layout flow a unit's core
ports are constrained against a virtual clock whose 100 ps latency stands
for the clock tree that drives them in the block, because the block's
flops that launch and capture them sit on the same tree as the unit's own
(`make synth` keeps the ideal port clock; see Layout in the synthesis
document, and `make pnr-tree-<unit>` for a unit's tree alone). The data array (58,351 cells) and
the memory ports (45,350 cells) are past 40,000 cells on their own, so the
data array is laid out as one bank and the array's own logic, and the memory
ports as their two masters and their write table. `make pnr-synth` synthesizes the whole layout configuration, and
`make gate-sim` and `make gate-reset` run a top-level test and a reset
check on its netlist (see Layout in the synthesis document).

## Measured results

Measured by the top-level tests named below, against the testbench host
with the round trip the requirement gives. The figures of `make measure`
were taken before the mends of the home's held line, the flip's walk, the
window's top, the M2S opcode check and the APB crossing, and `make measure`
has not run since. On the design as shipped, the read-miss rates measured in
the CI lists are 0.982 and 0.980 lines per cycle for the large build's four
ports and one port and 0.498 for the small build, because the MSHR file's
run queue now takes a requeue a cycle later. The read-miss window starts
after the cache is full, so every fill evicts a victim.

| Figure | Target | Measured | Test and make target |
|---|---|---|---|
| Large build, random read misses, four ports, 180-cycle round trip | 0.90 lines per cycle | 0.982 | `perf_read_miss_all_ports`, `make test` |
| Large build, random read misses, one port | 0.90 lines per cycle | 0.980 | `perf_read_miss_one_port`, `make test` |
| Small build, random read misses, 112-cycle round trip | 0.45 lines per cycle | 0.498 | `perf_read_miss_one_port` (small), `make test` |
| Unloaded read hit, AR to first R beat | 12 cycles | 9 | `perf_read_hit_latency`, `make measure` |
| Longest maintenance step wait, clean under a stream of write-back misses that evict dirty victims, or beside misses to four hot sets, 60-cycle host round trip | 636 cycles (416 plus twice the round trip and 50 cycles for each fill and write-back) | small: 70, 71 and 61 cycles (stream, seeds 1 to 3), 91, 85 and 85 (hot sets, seeds 1 to 3), against 729, 792 and 1,248 and 854, 1,127 and 1,106 on the design before the eviction claims; large: 8 and 4 (stream, seeds 1 and 2), 36 (hot sets) | `maint_evict_wait`, `maint_evict_wait_hot`, `make test` |
| Snoop without conflict under full port load, H2D request to D2H response | 24 cycles | large: worst 12, mean 7.01 (1,965 snoops); small: worst 12, mean 7.04 (2,027 snoops) | `perf_snoop_latency`, `make test` |
| Snoop meeting a miss waiting for its GO, or an eviction entry, under full port load with every H2D request credit in use, H2D request to D2H response | 26 and 465 cycles (large), 26 and 417 (small) | large: worst 22, mean 8.24 (5,620 snoops) and worst 24, mean 10.43 (1,611 snoops); small: worst 20, mean 7.82 (5,641 snoops) and worst 27, mean 10.14 (1,800 snoops); every credit in use in 12,000 and 11,912 of 12,000 cycles | `perf_snoop_conflict`, `make measure` |
| Read hit to another line of a snooped set, against the same read of an unsnooped set, less 5 cycles per snoop of the set meeting a miss and 15 per snoop meeting an eviction entry | not later (checked on the mean of timed pairs, see the verification guide) | large: 33.48 against 50.03 cycles (729 pairs); small: 11.81 against 20.46 cycles (846 pairs) | `perf_snoop_conflict`, `make measure` |
| Small build, M2S MemRd with SnpCur and full-line MemWr to clean lines of a host-bias and a device-bias granule, memory latency 4 to 60 cycles | No target (link: 1 line per cycle) | reads 0.422 (host bias), 0.416 (device bias); writes 0.342 (host bias), 0.335 (device bias), set by the testbench memory slave's 16 reads and 70% ready (see Throughput in the device-memory home document) | `perf_m2s_rate`, `make measure` |
| Large build, the same M2S streams | No target (link: 1 line per cycle) | reads 0.459 (host bias), 0.447 (device bias); writes 0.602 (host bias), 0.593 (device bias), set by the testbench memory slave's 16 reads and 70% ready; with the slave opened (`PLUSARGS="+mem_host_ready_pct=100 +mem_host_max_reads=64"`) reads 0.999 and 0.999, writes 0.999 and 0.998, set by the link's one M2S message per cycle (see Throughput in the device-memory home document) | `perf_m2s_rate`, `make measure` |
| Clock on ASAP7, slow corner, before placement, whole block | 450 MHz | large block missed, -5.7 ps, 6 of 265,419 endpoints failing (the snoop engine's tracker table through the arbiter's grant into an accelerator port's order table), 1,600,323 cells, 1,163,350 µm²; small block met, +133.8 ps, 0 of 146,562 endpoints failing, 914,344 cells, 234,183 µm² | `make synth` |
| Layout at both corners, every net routed, no DRC, no negative slack, against the layout port clock | pass | met (slow corner setup and hold, fast corner setup and hold, ps): eviction buffer +258.7 +81.8, +604.9 +6.6; MSHR file +64.4 +112.4, +492.3 +12.2; accelerator port +186.1 +81.8, +790.0 +36.9; write table +385.4 +86.0, +659.3 +41.4; host agent +80.2 +114.9, +525.1 +10.2; snoop engine +449.5 +95.7, +659.1 +34.4; data bank +221.3 +79.0, +1,073.8 +34.0; maintenance engine +910.0 +97.3, +1,305.2 +52.0; bias block +259.5 +85.4, +601.6 +12.6; walker +578.1 +100.7, +762.5 +34.7; register block +867.8 +92.3, +1,295.9 +38.6; arbiter +60.6 +82.6, +502.5 +26.8; tag pipeline +60.3 +76.4, +502.4 +21.3; host-path memory master +161.1 +91.6, +526.5 +29.2; cache-path memory master +67.2 +103.9, +510.0 +25.0; home +78.1 +69.8, +499.8 +31.4, each with every net routed and 0 DRC, the eviction buffer, MSHR file, tag pipeline and walker laid out again on the design as shipped; data array logic missed (setup -183.2 ps after global routing in two runs, hold -428.0 ps after clock tree synthesis in a third run with its outputs registered) | `make pnr-<unit>` |
| Line and branch coverage of the RTL, merged over the top-level tests of both builds and the CI grid points and the unit benches | 90% each | lines 100.0% (2,116 of 2,116), branches 99.7% (1,254 of 1,258), 8 exclusions with reasons; 23 of 23 design cover points hit | `make coverage` |
| Parameter grid: 4 to 16 ways, 8 to 192 MSHRs, one to four ports, 256- and 512-bit data | the regression passes at every point | on the design before the fence, 28 of 28 grid tests passed on each of the 7 points of `make grid`; on this design the two CI points pass in `make test` and the other five have not been run, for lack of time beside the layouts | `make grid`, `make test` |
| Soak: random tests with the second caching agent, the random device-memory test and `maint_random_peer`, 50 seeds per build at ten times the CI length | every run passes | not run on this design, for lack of time beside the layouts; on the design before the mends of the home's held line, the flip's walk, the window's top, the M2S opcode check and the APB crossing, small: 300 of 300 passed; large: stopped early, 168 runs passed (every test on seeds 1 and 3 to 28), three runs of seed 2 ended by a signal from outside the test and not rerun | `make soak` |
| Directed and random tests of the CI lists with the second caching agent on, seed 1 | no target | not run as a whole on this design; before the latest mends, large: 121 of 124 passed, small: 119 of 122 passed, three tests on each marked known (see the known issues); `dm_read_behind_write_held` and `dm_read_write_cross` on seeds 1 and 2 pass with `+peer=1` on both builds | `make peer` |
| Formal proofs at small sizes | every proof decided | 14 of 14 passed, every one unbounded (induction or PDR), in 32 s with two job slots | `make formal` |
| Mutants | 30, at most two waived | 28 killed (M11, waived in the table, is now killed by a count of cases in the MSHR bench rather than by a functional check), M27 waived with its reason, M24 proved equivalent | `make mutants` |
| Cover points of the test plan | every point hit | 107 of 107 | `make coverage` |
| CI time on eight cores | 10 minutes (lint, test, elab), 30 minutes (all) | whole run 1,371 s on a fresh clone with an empty `HOME` and eight job slots, every check passing (442 passed, 0 failed), with a layout's global routing and a gate-level build running beside it; lint, test and elab printed their last closing lines after 1,358 s of the shared run, which is past the ten minutes and an upper bound, not measured alone | `.ci/run` |
