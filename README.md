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

The main path for host-memory lines is being built unit by unit. What is in
this repository and what runs today is listed below; everything else is in
the known-issues list (`doc/known_issues.rst`).

| Part | State |
|---|---|
| Packages, top-level ports, interface specification | Written |
| Common cells (FIFO, credits, arbiters, SECDED, PLRU, RAM wrappers, synchronizer) | Built, unit tests pass |
| Accelerator port | Built, unit test passes |
| Data array | Built, unit test passes |
| Protocol models (host memory, device memory) | Run with no error (`make model`) |
| Tag pipeline model | Runs with no error (`make model`) |
| Top-level testbench (host model, channel model, reference model, AXI masters) | Built, self-test passes |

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
| `syn/` | Elaboration checks |

## Running

The test command is `make ci`, which runs three targets:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each shipped build |
| `make test` | Unit tests and top-level tests, directed and random on fixed seeds, assertions on |
| `make elab` | Yosys reads each build and fails on latches, loops, undriven or multiply driven nets |

Outside CI: `make model` runs the Murphi models (needs the Debian package
`rumur`), `make mutants` runs the mutant table, and `make measure` runs the
target measurements.

## Measured results

No target figure has been measured on the block yet, because the main path
does not yet run end to end.
