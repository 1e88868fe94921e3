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
              +-------------------v---------------------+
              |  au_req_arb: priority pick, replay      |
              |  queue, same-set interlock              |
              +-------------------+---------------------+
                                  |
   +------------+   +-------------v--------------+   +-------------+
   | au_mshr    |<->| au_tag_pipe S1..S4: tags,  |<->| au_evict    |
   | 192 misses |   | MESI, PLRU, SECDED, decide |   | 32 victims  |
   +--+------+--+   +-------------+--------------+   +--+-------+--+
      |      |                    |                     |       |
      |   +--v--------------------v---------------------v--+    |
      |   |  au_data_array: 8 banks, SECDED per word,      |    |
      |   |  byte-masked read-modify-write, bank queues    |    |
      |   +------------------------------------------------+    |
   +--v---------------------------------------------------------v--+
   |  au_host_agent: D2H request lanes, H2D response lanes,        |
   |  credits, GO and data routing                                 |
   +---------------------------+-----------------------------------+
                               | D2H / H2D / M2S / S2M channels
                        CXL controller (not part of the block)
```

## Status

The main path for host-memory lines runs end to end on both builds: an
accelerator read or write enters an AXI port, passes the arbiter and the tag
pipeline, hits in the data array or misses through an MSHR and the host
agent to the protocol channels, and comes back. The snoop engine,
device-memory home, bias table and flip engine, memory ports, maintenance
engine and register block are specified in the interface specification but not
built; their ports are tied idle. The known-issues list in the documents gives everything
that is missing or open.

| Part | State |
|---|---|
| Accelerator port, arbiter, tag pipeline, data array, MSHR file, eviction buffer, host agent | Built; unit tests and top-level tests pass |
| Snoop engine, device-memory home, bias table, memory ports, maintenance, registers | Not built |
| Protocol models (host memory, device memory) and tag pipeline model | Run with no error (`make model`) |
| Top-level testbench: C host home agent and reference model over DPI, channel model, AXI masters | Built; second caching agent switched off until the snoop engine exists |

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
- A small build for edge cards: 256 KiB, 8 ways, one 256-bit port, 64 MSHRs,
  8 eviction entries, four data banks.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one module per file, with the file lists `au_large.f` and `au_small.f` |
| `dv/` | Testbench, C reference and host models, unit tests, Murphi models, mutants, test cases |
| `doc/` | Interface specification, design documents, verification guide, review, known issues |
| `syn/` | Elaboration checks, flow configuration, constraints, timing and summary scripts |

## Running

The test command is `make ci`, which `.ci/run` calls after checking the
tools. It runs four targets:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each shipped build |
| `make test` | Unit tests, and top-level tests on both builds and two grid points, directed and random on fixed seeds, assertions on |
| `make elab` | Yosys reads each build and fails on latches, loops, undriven or multiply driven nets |
| `make mutants` | The drawn one-line RTL faults of every unit whose own tests pass, each run against its test (see Mutants in the documents) |

Outside CI: `make model` runs the Murphi models (it needs the Debian package
`rumur`), `make measure` runs the target measurements of the large
build, and `make synth` synthesizes both builds with the OpenROAD flow on
ASAP7 and times them (it needs `FLOW_HOME`; `make synth-large
UNIT=<module>` runs one unit at full size, see Synthesis and timing in the
documents).

## Measured results

Measured by the top-level tests named below, against the testbench host
with the round trip the requirement gives. The read-miss window starts
after the cache is full, so every fill evicts a victim.

| Figure | Target | Measured | Test and make target |
|---|---|---|---|
| Large build, random read misses, four ports, 180-cycle round trip | 0.90 lines per cycle | 0.98 | `perf_read_miss_all_ports`, `make measure` |
| Large build, random read misses, one port | 0.90 lines per cycle | 0.98 | `perf_read_miss_one_port`, `make measure` |
| Small build, random read misses, 112-cycle round trip | 0.45 lines per cycle | 0.50 | `perf_read_miss_one_port` (small), `make top` |
| Unloaded read hit, AR to first R beat | 12 cycles | 8 | `perf_read_hit_latency`, `make measure` |
| Snoop without conflict under full load | 24 cycles | not measured (no snoop engine) | |
| Clock on ASAP7, slow corner, before placement | 450 MHz | met between registers in every unit synthesized (port, arbiter, tag pipeline, data array, eviction buffer, host agent); port paths of the arbiter (-356 ps) and port (-216 ps) fail their unit budgets; MSHR file and whole block not finished | `make synth`, `make synth-large UNIT=<module>` |
