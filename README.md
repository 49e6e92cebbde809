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
- Far reads forwarded from the write-back buffer, and far writes of one line kept in
  decision order.
- Super-block misses allocated in their own pipeline cycle, with far reads started at
  once and the layout finished by a placement unit while requests to the new footprint
  lines attach to it.
- Reads that wait on a line being fetched are answered from the far read buffer as soon
  as that line arrives, without waiting for the rest of the fill, and other held
  requests are released as soon as their own line is placed.
- Far read errors answered SLVERR on the failed line and repaired by an ordered step that
  evicts the super-block.
- Per-row batching on the near port with a programmable run limit.
- APB4 registers for configuration, counters, flush and invalidate by range, tag-debug
  reads and error capture, and a decision trace port for verification.
- Build options of 64 to 2,048 sets, 8 or 16 tags and 32 or 64 lines per super-block.

The behavior at the ports is specified in Porgy-LLC Slice Interface, and the design is
described in Porgy-LLC Slice Design. Design Review keeps the failing cases found in the
plan and in the implementation, and Porgy-LLC Test Plan lists the tests and what each one
covers. The Murphi models, the victim selector proofs and the mutant table have their own
guides. All of them are in `doc/`.

## Build and test

You need Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys and, for the models,
rumur (Debian package `rumur`). `make elab` and `make synth` also need
OpenROAD-flow-scripts in `FLOW_HOME`, for the ASAP7 RAM macro libraries. Run every target
from the repository root. Build output goes to `build/`, or to the folder you give in
`BUILD`.

| Command | What it does |
| --- | --- |
| `make lint` | Checks the generated register files, then Verilator `-Wall` and slang on the default, `tags16`, `sb32` and `small` builds |
| `make elab` | Yosys reads the simulation and synthesis views of the whole design and checks for latches, loops and bad drivers |
| `make test` | Reference model self-test, unit testbenches and the top-level regression |
| `make regs` | Regenerates the register header, the constant package and the register table from `sw/plc_regs.csv` |
| `make formal` | SymbiYosys proofs of the victim selector, stage by stage and as a whole, and two cover tasks, `FORMAL_JOBS` at a time |
| `make mutants` | The mutant table (33 rows), each row run against its own test |
| `make model` | Murphi ordering models, outside CI |
| `make synth` | ASAP7 synthesis, one module at a time, and slow-corner timing, outside CI |

CI runs `.ci/run`, which calls `make lint`, `make elab`, `make test`, `make formal` and
`make mutants` in that order. `make test-ref`, `make test-unit` and `make test-top` run one
part of the tests. The top-level regression list is `dv/tests/cases/regression.txt`, and
the tests that are expected to fail are listed with their reason in
`dv/tests/cases/known_failures.txt`. A listed failure is reported as `KNOWN` and does not
fail the run. To choose a geometry, pass the defines to the tools (for example
`+define+PLC_SETS=64`).

## Repository layout

| Folder | Contents |
| --- | --- |
| `rtl/` | One folder per unit with its `.f` list, the package, RAM wrappers and macro models, and `plc_slice.f` for the whole slice |
| `dv/tb/` | Top-level testbench with AXI and APB bus-functional models and memory models |
| `dv/unit/` | Testbenches of single units |
| `dv/tests/cases/` | Regression list and test inputs |
| `dv/refmodel/` | C reference model, called over DPI |
| `dv/murphi/` | Murphi models of the ordering rules |
| `dv/formal/` | Victim selector proofs and their SVA checker |
| `dv/mutants/` | Mutant table, waivers and runner |
| `dv/scripts/` | Test and model runners |
| `doc/` | Interface specification, design guide, design review, test plan and the guides to the models, proofs and mutants |
| `syn/` | Elaboration and synthesis scripts |
| `sw/` | C register header (`plc_regs.h`), generated together with the SystemVerilog constant package and the register table by `gen_regs.py` from `plc_regs.csv` |

## Measured results

The performance figures come from `make test` on seed 1 with a near latency of 40 cycles
and a far latency of 150 cycles.

| Figure | Target | Result | Measured by |
| --- | --- | --- | --- |
| Hit read throughput | At least 0.9 read responses per cycle | 0.993 on 2,048 sets, 1.000 on 64 sets | `make test` (`hit_stream`) |
| Hit read latency, idle slice | At most near latency + 8 (48 cycles) | 46 cycles | `make test` (`hit_stream`) |
| Hit read latency, under hit load | At most near latency + 8 (48 cycles) | Mean 46.0, maximum 48 on 2,048 sets; mean 46.0, maximum 46 on 64 sets | `make test` (`hit_stream`) |
| Hit read latency, right behind block misses | At most near latency + 8 (48 cycles) | Maximum 48 on all four builds it runs, no hit over | `make test` (`bm_overlap`) |
| Far read channel, super-block misses | Busy at least 0.90 of cycles | 0.989 | `make test` (`miss_stream`) |
| Far read channel, footprint lines also read under one hint | Busy at least 0.90 of cycles | 0.801 (missed) | `make test` (`miss_stream_fp`) |
| Far read channel, footprint reads over dirty victims | Busy at least 0.90 of cycles | 0.426 (missed) | `make test` (`miss_stream_dirty`) |
| Near row switches per 100 near operations, mixed workload | Lower with batching than without | 45.5 with `NEAR_BATCH` 8, 47.9 with 1 | `make test` (`batching`) |
| Near row switches per 100 near reads, hits alternating between two rows | At most half the figure with `NEAR_BATCH` 1 | 12.9 with `NEAR_BATCH` 8, 100.0 with 1 | `make test` (`batching_rows`) |
| Hole slots | Below 10% of the data array | 6.36%, reference model 6.36% | `make test` (`holes`, `PLC_SETS=64`) |
| Victim selector proofs | Every task passes | 45 tasks pass (stage proofs without request cuts, whole-selector proofs on cut layouts, two cover tasks) | `make formal` |
| Murphi models | No error, no deadlock | No error: 3,070,206 states (messages) and 6,498,553 states (pipeline with the decision entry, one set, the default). The two-set pipeline run (`SIDE_SBS=1`) found no error in 80,870,000 states but was stopped before it finished, so it is not a pass | `make model` |
| Mutants (33 rows) | Every row killed, at most two waived | 32 killed, m13 waived | `make mutants` |
| Cell count, whole slice | None stated | 1,247,956 cells, 315,056 µm² | `make synth` |
| Macro count, whole slice | None stated | 169 (48 fakeram7_256x256, 72 fakeregfile_128x64, 49 fakeregfile_32x46) | `make synth` |
| Worst slack, whole slice | Not negative at 333 MHz | -341.9 ps, 21 failing endpoints (missed) | `make synth` |
| Worst paths, whole slice | None stated | The tag pipeline's CAM query through the stage 2 attach decision and the predictor look-up enable into the predictor's forward register, -341.9 ps, 69 logic levels. Every failing endpoint is in `plc_predictor`. The read order of `plc_resp_sched` now has +84.7 ps | `make synth` |
| Victim selector alone, `TAGS` 8 | Not negative at 333 MHz | 60,348 cells, worst slack +1,336.4 ps | `syn/synth.sh` with `DESIGN_NAME=plc_victim_sel` |
| Victim selector alone, `TAGS` 16 | Not negative at 333 MHz | 253,622 cells, worst slack +745.4 ps (an input path of the block-miss sort) | `syn/synth.sh` with `DESIGN_NAME=plc_victim_sel` and `VERILOG_DEFINES=-DPLC_TAGS=16` |

## Known issues

- The far read channel reaches only 0.801 when every footprint line is read after its
  miss, and 0.426 when the victims are also dirty (`miss_stream_fp`, `miss_stream_dirty`,
  listed). The footprint stream takes 20 pipeline cycles per super-block where 17.8 are
  allowed. The miss waits 2 cycles in stage 3 for its predictor lookup, and the first
  attached read waits 2 cycles in stage 4 for the start slot. Over dirty victims it takes
  about 39 cycles, because the placement waits about 17 cycles per miss to hand its
  victim group, and the next miss waits for the one placement entry.
- `m5_reuse` forces a stage 4 request whose MSHR retires and is allocated again while
  it waits for the near port (Design Review, row M5) as far as the ports allow. The MSHR
  index and the stage of the read are not visible at the ports. A copy of the slice
  without the stage 4 fix (mutant m36) fails the test on seeds 1 and 2 through the tag
  pipeline's `a_near_kept` assertion, not through a port check.
- `dec_stage4` shows the stage 4 condition of a decision's hand-off only through the
  trace. With the condition taken out (mutant m35) it fails because a block miss is
  traced while an older read of its set still waits in stage 4 for the near port. No
  wrong data or response order was seen in that run.
- Structural decisions are taken one at a time. A block miss, maintenance step or repair
  step leaves stage 3 and holds only its set, but the placement entry and the decision
  entry are never busy together, so a second structural decision waits in stage 3, and
  the requests behind it wait too, until the first has handed its layout. A super-block
  miss also waits while the previous placement is in flight, because there is one
  placement entry. At most 16 requests (half the hold queue) attach to one placement,
  and a request to the demanded line itself never attaches, so it waits for the layout.
- `plc_attach` synthesized alone (`syn/synth.sh` with `DESIGN_NAME=plc_attach`) has
  101,143 cells and a worst slack of +65.3 ps, on the path from its rotating pointer
  through the 160-entry pick to the far read buffer read enable. Inside the slice that
  enable also drives the buffer address, so the pick may need a register.
- `placement_overlap` reads its own tag-debug values with a poll loop that stops after
  3,000 polls. `tb_env`'s set dump waits as long as the slice makes progress.
- Per-row batching lowers the row switches only from 47.9 to 45.5 per 100 near operations
  on the mixed workload of `batching` (listed), because the near queue offers at most
  eight operations to choose from. The test asks for 10%.
- A full write to a failed line that is decided after an early eviction of its
  super-block, while the failed far read is still out, lets that eviction write back the
  old slot contents of the line (Design Review, row R6). `r6_evict_full_write` (listed)
  holds the failing far read in the far memory model to force the case, and it fails on
  every run of the regression: line 7 reaches far memory twice, first from the early
  eviction with data other than the full write, and `WRITEBACKS` reads one more than the
  model.
- `r6_refetch` fails on 64 sets with 16 tags (seeds 3 to 7, listed). The test slows the
  whole far port to keep the first fill out, so the 17 misses of that build keep every
  MSHR busy. The hit on line 0 then waits to be accepted, and the repair step enters the
  acceptance order ahead of it, as the specification requires. The slice and the model
  agree, and the test's own check that the hit gets SLVERR fails. Holding only lines 1
  to 15 of the first fill instead made the test stop on the watchdog, because the hit
  is never accepted while those reads are held.
- `flush_traffic` checks only that some requests are accepted during a maintenance walk,
  because the specification gives no rate. Steps and upstream requests take turns, and a
  walk of 2,048 sets under a request stream that always waits took about 25,000 cycles and
  admitted about 2,050 requests.
- The slice misses 333 MHz in `make synth`: -341.9 ps worst slack, with 21 failing
  endpoints, all in `plc_predictor`. The path starts at the tag pipeline's CAM query,
  runs about 1,500 ps through the stage 2 attach decision in `plc_tag_attach` to the
  predictor look-up enable, and ends at the predictor's forward register, whose compare
  follows the look-up select of the read index. Timed on the netlist of the previous
  build, the same endpoint had +130.4 ps. The predictor's RTL did not change, and in the
  new netlist one unbuffered net inside it takes 656 ps, so the miss comes from how that
  module was mapped on a path that had little margin. Comparing the merge index with
  both read indexes ahead of the select would take the look-up enable off the compare,
  but that change was not made or synthesized. The read order of `plc_resp_sched`, which
  failed by -166.5 ps in the previous build, now has +84.7 ps.
- Two properties are still proved only on the cut layouts of the whole-selector tasks:
  non-overlap of a placement by expansion under LRU_EXPAND and the MAX_MIN protection
  bound. Their stage contracts did not close within the time limit and are checked without
  cuts only in simulation (Victim Selector Proofs, section Remaining cuts).
- The `coverage` and `pnr` targets are not built, so the cover points of the test plan
  are not measured and no layout has been run.
