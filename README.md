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
| Snoop engine | Built; unit test and top-level snoop tests pass on both builds |
| Register block: APB4 slave, register map, error log, interrupt | Built; unit test and top-level tests pass on both builds |
| Walker and maintenance engine | Built; unit test and top-level maintenance tests pass; dirty device-memory lines are written back to memory, and a clean keeps them in E |
| Bias table and flip engine | Built; unit test passes; connected at the top level, flips run both ways |
| Device-memory home, memory ports | Built; unit tests pass; at the top level both masters carry their clients' traffic |
| Protocol models (host memory, device memory) and tag pipeline model | Run with no error (`make model`) |
| Top-level testbench: C host home agent with a second caching agent, reference model over DPI, channel models, AXI masters, memory slaves and the host's M2S side | Built; every test of the large and small lists and the CI grid points passes except the known failure named in the known issues |
| Coverage and formal proofs | Built and run in CI (`make coverage`, `make formal`) |
| Layout flow and gate-level checks | Built (`make pnr`, `make gate-sim`, `make gate-reset`); the arbiter and the tag pipeline are laid out, the other units are not (see the known issues); the netlist of the layout configuration passes `directed_read_write`, `core_reset` and the reset check (see the known issues) |

## Release

Release 1.0 is not named yet. The requirements make a release pass
`make pnr`, and two of the units that `make pnr` lays out one by one, the
host agent and the MSHR file, have not finished detailed routing on this
machine. The small block misses 450 MHz with the shipped MSHR file, and the
large block has no whole-block timing figure. Every unit and feature is
built. One test of the lists, `go_mismatch_data`, is a known failure, and a
flip to device bias that caching M2S reads did not cancel hung the large
build with an MSHR change that has been taken back, which is not explained
yet. The known-issues list in the documents gives every open point.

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
  bank ahead of its queue.
- APB4 register block in its own clock domain, with an error log that keeps
  the first error and a saturating counter per class, and one interrupt.
  The register header for software is `sw/au_dcoh_regs.h`.
- Clean, invalidate and clean-and-invalidate by range or for the whole
  cache, walked through the pipeline while traffic goes on.
- A device-memory home with 64 request trackers on the large build (32 on
  the small one), shared by reads and writes with a reserve for each so that
  a starved S2M channel stops only its own class, window decode with
  two-way channel interleave, and two AXI4 memory masters that keep a write
  ahead of a later access to the same line across both.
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
constraints. That configuration is far past the 40,000 cells that route
here in about two hours, and so are its accelerator port, data array and
eviction buffer on their own. `make pnr` therefore lays out the other large
units one by one, each as the top with the same configuration and
constraints. `make pnr-synth` synthesizes the whole layout configuration,
and `make gate-sim` and `make gate-reset` run a top-level test and a reset
check on its netlist (see Layout in the synthesis document).

## Measured results

Measured by the top-level tests named below, against the testbench host
with the round trip the requirement gives. The read-miss window starts
after the cache is full, so every fill evicts a victim.

| Figure | Target | Measured | Test and make target |
|---|---|---|---|
| Large build, random read misses, four ports, 180-cycle round trip | 0.90 lines per cycle | 0.985 | `perf_read_miss_all_ports`, `make measure` |
| Large build, random read misses, one port | 0.90 lines per cycle | 0.980 | `perf_read_miss_one_port`, `make measure` |
| Small build, random read misses, 112-cycle round trip | 0.45 lines per cycle | 0.499 | `perf_read_miss_one_port` (small), `make test` |
| Unloaded read hit, AR to first R beat | 12 cycles | 8 | `perf_read_hit_latency`, `make measure` |
| Snoop without conflict under full port load, H2D request to D2H response | 24 cycles | large: worst 11, mean 7.00 (1,984 snoops); small: worst 12, mean 7.02 (1,922 snoops) | `perf_snoop_latency`, `make measure` |
| Small build, M2S MemRd with SnpCur and full-line MemWr to clean lines of a host-bias and a device-bias granule, memory latency 4 to 60 cycles | No target (link: 1 line per cycle) | reads 0.418 (host bias), 0.417 (device bias); writes 0.342 (host bias), 0.335 (device bias), set by the testbench memory slave's 16 reads and 70% ready (see Throughput in the device-memory home document) | `perf_m2s_rate`, `make measure` |
| Large build, the same M2S streams | No target (link: 1 line per cycle) | reads 0.459 (host bias), 0.447 (device bias); writes 0.602 (host bias), 0.593 (device bias), set by the testbench memory slave's 16 reads and 70% ready; with the slave opened (`PLUSARGS="+mem_host_ready_pct=100 +mem_host_max_reads=64"`) reads 0.999 and 0.999, writes 0.999 and 0.998, set by the link's one M2S message per cycle (see Throughput in the device-memory home document) | `perf_m2s_rate`, `make measure` |
| Clock on ASAP7, slow corner, before placement, whole block | 450 MHz | small block: missed by -132.0 ps, 168 of 124,470 endpoints failing, all in the MSHR file; a send stage in the MSHR file met it (+214.7 ps, 0 failing) and was taken back because the large build hangs with it (see the known issues); large block: every unit synthesized, no slack figure | `make synth-small`, `make synth-large` |
| Layout at both corners, every net routed, no DRC, no negative slack | pass | arbiter of the layout configuration: 7,016 of 7,016 nets routed, 0 DRC, setup and hold +32.7 and +38.5 ps (slow corner), +505.3 and +34.0 ps (fast corner); tag pipeline: 18,130 of 18,130 nets routed, 0 DRC, +73.4 and +27.5 ps (slow corner), +517.4 and +8.5 ps (fast corner); the whole configuration and the other units not laid out (see the known issues) | `make pnr-au_req_arb`, `make pnr-au_tag_pipe HOLD_BUFFER_PERCENT=40` |
| Line and branch coverage of the RTL, merged over the top-level tests of both builds and the CI grid points and the unit benches | 90% each | lines 100.0% (1,893 of 1,893), branches 99.6% (1,111 of 1,116), 8 exclusions with reasons | `make coverage` |
| Parameter grid: 4 to 16 ways, 8 to 192 MSHRs, one to four ports, 256- and 512-bit data | the regression passes at every point | 28 of 28 grid tests passed on each of the 7 points (5 of them on the design before the latest MSHR, home, snoop and tag pipeline changes) | `make grid` |
| Soak: random tests with the second caching agent, the random device-memory test and `maint_random_peer`, 50 seeds per build at ten times the CI length | every run passes | small: 300 of 300 passed; large: 87 of 300 run, all passed (on the design before the same changes) | `make soak` |
| Formal proofs at small sizes | every proof decided | 14 of 14 passed in 99 s, 10 unbounded (induction or PDR) and 4 bounded | `make formal` |
| Mutants | 30, at most two waived | 27 killed, M11 and M27 waived with reasons, M24 proved equivalent | `make mutants` |
| Cover points of the test plan | every point hit | 107 of 107 | `make coverage` |
| CI time on eight cores | 10 minutes (lint, test, elab), 30 minutes (all) | whole run 1,036 s (359 passed, 0 failed, 2 known failures); lint, test and elab are not measured apart, and the large coverage build remains the longest job | `.ci/run` |
