# Porgy-LLC

Porgy-LLC is a memory-side stacked-DRAM cache slice. In its default build one slice
keeps 32 MB of data in an in-package DRAM channel under on-chip SRAM tags, in 4 KB
super-blocks of 64 lines that are packed contiguously by their predicted footprint. Every 16 KB near row is one set with
eight tags, and each of the three AXI4 ports moves one 64-byte line per cycle. Eight
slices are interleaved by super-block address in front of DDR5 and CXL memory. The slice
is written in SystemVerilog for ASAP7 at 333 MHz.

```
  upstream AXI4 (s_axi)                              APB4 (apb)
          |                                              |
   +-------------+                                 +-----------+
   |  front end  |<-------- markers, maintenance --|    CSR    |--> irq_o
   +-------------+                                 +-----------+
          |
   +--------------+<--> victim selector
   | tag pipeline |<--> footprint predictor
   +--------------+---> trace_o
     |      |      |
     |      v      v
     |   hold    miss engine <--- chain ---> write-back engine
     |   queue       |                         |             |
     v      v        v                         v             v
   +--------------------------------------------------+  +---------------+
   |                  near scheduler                  |  | far scheduler |
   +--------------------------------------------------+  +---------------+
          |                     |                               |
   near AXI4 (m_near)    response scheduler              far AXI4 (m_far)
                         (R and B to s_axi)
```

## Features

- Upstream AXI4 slave with 512-bit data and 64-byte requests, with a 16-bit requester
  hint in AxUSER.
- Near and far AXI4 masters with 512-bit single beats, out-of-order IDs, and R and B
  always ready because every read has its buffer reserved.
- Contiguous placement with a start offset per tag, including runs that wrap the row end.
- Footprint predictor with a 2,048-entry four-way history table indexed by a hash of the
  requester hint and line offset, a default footprint, and early updates at three
  programmable thresholds.
- LRU-expand, max-of-average and max-of-minimum victim selection, chosen at run time,
  with a deterministic tie-break.
- The three block-miss cases: grow into a hole, relocate the neighbor and evict the
  neighbor.
- 16 MSHRs, 16 victim groups, a hazard CAM and a hold queue that keep requests to one
  set in acceptance order.
- APB4 registers for configuration, counters, flush and invalidate by range, tag-debug
  reads and error capture, and a decision trace port for verification.
- Build options of 64 to 2,048 sets, 8 or 16 tags and 32 or 64 lines per super-block.

The behavior at the ports is specified in Porgy-LLC Slice Interface, the design is
described in Porgy-LLC Slice Design, and the review of the plan is kept in Design Review.
All three are in `doc/`.

## Build and test

You need Verilator 5.052, slang, Yosys and, for the models, rumur. The package versions
used are the ones Debian ships, and the Murphi models run with the Debian package
`rumur`. Run every target from the repository root. Build output goes to `build/`, or to
the folder you give in `BUILD`.

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default, `tags16`, `sb32` and `small` builds |
| `make test` | Reference model self-test, unit testbenches and the top-level regression |
| `make elab` | Yosys reads the whole design and checks for latches, loops and bad drivers |
| `make model` | Murphi ordering models, outside CI |
| `make synth` | Full-size synthesis and timing on ASAP7, to be added |

`make test-ref`, `make test-unit` and `make test-top` run one part of the tests. The
top-level regression list is `dv/tests/cases/regression.txt`. To choose a geometry, pass
the defines to the tools (for example `+define+PLC_SETS=64`).

## Repository layout

| Folder | Contents |
| --- | --- |
| `rtl/` | One folder per unit with its `.f` list, the package, RAM wrappers and macro models, and `plc_slice.f` for the whole slice |
| `dv/tb/` | Top-level testbench with AXI and APB bus-functional models and memory models |
| `dv/unit/` | Testbenches of single units |
| `dv/tests/cases/` | Regression list and test inputs |
| `dv/refmodel/` | C reference model, called over DPI |
| `dv/murphi/` | Murphi models of the ordering rules |
| `dv/scripts/` | Test and model runners |
| `doc/` | Interface specification, design guide and design review |
| `syn/` | Elaboration and synthesis scripts |
| `sw/` | C register header for software (`plc_regs.h`) |

## Measured results

| Figure | Target | Result | Measured by |
| --- | --- | --- | --- |
| Hit read throughput | At least 0.9 read responses per cycle | not measured yet | `make test` (`hit_stream`) |
| Hit read latency | At most near latency + 8 cycles | not measured yet | `make test` (`hit_stream`) |
| Far read channel busy | At least 90% of cycles | not measured yet | `make test` (`miss_stream`) |
| Hole slots | Below 10% of the data array | not measured yet | `make test` (holes target test) |
| Cell count | None stated | not measured yet | `make synth` |
| Worst slack | Not negative at 333 MHz | not measured yet | `make synth` |

## Known issues

- The decision stall caps the far read channel (Design Review, row S4). The pipeline
  stalls as a whole for every structural decision, which limits a stream that reads its
  footprint to about 67% busy against the 90% target.
- Far reads are not forwarded from the write-back buffer. A far read waits for the older
  write-backs of its super-block to finish instead.
- Far and near error handling is not built. The repair step after a far read error and
  the error answer to a read waiting on a failed near read are missing.
- Per-row batching on the near port is not built. The near scheduler issues strictly in
  the order it accepts.
- The workload classes of the hole-slot target are not fixed in the specification yet.
- The `synth`, `coverage`, `formal`, `mutants` and `pnr` targets are not built yet.
