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
  as that line arrives, without waiting for the rest of the fill, unless an older miss of
  an evicted residency still fetches the same line. Other held requests are released as
  soon as their own line is placed.
- Far read errors answered SLVERR on the failed line and repaired by an ordered step that
  evicts the super-block.
- Per-row batching on the near port with a programmable run limit.
- APB4 registers for configuration, counters, flush and invalidate by range, tag-debug
  reads and error capture, and a decision trace port for verification.
- Build options of 64 to 2,048 sets, 8 or 16 tags and 32 or 64 lines per super-block.

The behavior at the ports is specified in Porgy-LLC Slice Interface, and the design is
described in Porgy-LLC Slice Design. Design Review keeps the failing cases found in the
plan and in the implementation, and Porgy-LLC Test Plan lists the tests and what each one
covers. The Murphi models, the victim selector proofs, the mutant table and the layout and
gate-level runs have their own guides. All of them are in `doc/`.

## Build and test

You need Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, eqy, ccache and, for the
models, rumur (Debian package `rumur`). `make elab`, `make synth` and `make pnr` also need
OpenROAD-flow-scripts in `FLOW_HOME`, for the ASAP7 RAM macro libraries. Run every target
from the repository root. Build output goes to `build/`, or to the folder you give in
`BUILD`.

| Command | What it does |
| --- | --- |
| `make lint` | Checks the generated register files, then Verilator `-Wall` and slang on the default, `tags16`, `sb32` and `small` builds |
| `make elab` | Yosys reads the simulation and synthesis views of the whole design and checks for latches, loops and bad drivers |
| `make test` | Reference model self-test, unit testbenches and the top-level regression, every Verilator build instrumented for coverage |
| `make coverage` | Line, branch and cover point coverage of `rtl/` over the unit testbenches and the top-level regression |
| `make regs` | Regenerates the register header, the constant package and the register table from `sw/plc_regs.csv` |
| `make formal` | SymbiYosys proofs of the victim selector, stage by stage and as a whole, and two cover tasks, `FORMAL_JOBS` at a time |
| `make mutants` | The mutant table (35 rows), each row run against its own test or proved equivalent with eqy |
| `make model` | Murphi ordering models, outside CI |
| `make synth` | ASAP7 synthesis, one module at a time, setup timing at the slow and fast corners, recovery and removal of the reset tree against its budget, and a table of cells, flip-flops, macros and worst slack per unit. Fails on negative slack, outside CI |
| `make gls` | Runs one top-level test (`smoke`, seed 1) on the synthesized 64-set netlist in Verilator, outside CI |
| `make xcheck` | Starts the 64-set netlist from X in Icarus Verilog and checks that every control output is known after reset, outside CI |
| `make pnr` | ASAP7 layout of each unit at 64 sets, one at a time on every core, and a summary of the results, outside CI |

`make test-ref`, `make test-unit` and `make test-top` run one part of the tests. The
top-level regression list is `dv/tests/cases/regression.txt`, and the tests that are
expected to fail are listed with their reason in `dv/tests/cases/known_failures.txt`. A
listed failure is reported as `KNOWN` and does not fail the run. To choose a geometry, pass
the defines to the tools (for example `+define+PLC_SETS=64`). The builds and runs of
`make test` are scheduled together, `PAR` at a time, so the tests of a geometry start as
soon as its build is done. The C++ compiles go through ccache, with the cache in
`build/ccache`.

### Coverage

Every Verilator build of `make test`, unit and top level, is instrumented for line, branch and
user coverage (`COVERAGE=0` turns this off), and each run writes its own data file under
`build/coverage/data/`. `make coverage` merges the files with `verilator_coverage` and
prints the figures of each `rtl/` folder and of the whole RTL, then the count of every
cover point named `cp_*`. Only passing runs are counted, because a run that ends in
`$fatal` writes no data, and the listed known failures are named as not counted. When no
file under `rtl/` or `dv/` has changed since the last `make test`, it reuses that run's data. Otherwise it runs the tests first.

A line is covered when every line point that spans it was hit, as in the annotated
sources. Verilator places line points only in procedural code, so continuous assignments
are not counted. The branches are Verilator's branch points, which are both arms of each `if` and
`?:`. Case items count as line points. The target must reach 90% of lines and 90% of
branches of `rtl/`, and it fails when:

- a passing run left no data file, or a line of the data cannot be parsed,
- a run failed that is not a listed known failure,
- lines or branches of `rtl/` are below 90%,
- a `cp_*` cover point has a count of 0, or the data holds none, unless the point is
  listed with its reason in `dv/tests/cases/known_failures.txt` (reported as `KNOWN`),
- a listed cover point was reached, or is not in the data,
- an entry of `dv/coverage/exclusions.txt` has no reason or matches no point.

Every exclusion is listed with its reason in `dv/coverage/exclusions.txt`, and nothing else
is excluded. You can read the annotated sources in `build/coverage/annotated/`, the
uncovered lines and branches in `build/coverage/uncovered.txt` and an lcov file in
`build/coverage/merged.info`.

### CI

CI runs `.ci/run`. It installs the Debian packages it uses, starts `make formal` and
`make elab` in the background, because they share no build with the other stages, and
then calls `make lint`, `make test`, `make coverage` and `make mutants`. Every stage runs
even when an earlier one failed, and each prints its wall and CPU time. The run ends with
its whole wall time, the load average and the CPU time of all stages together. It takes
`JOBS`, `PAR` and `FORMAL_JOBS` from the environment and otherwise sizes them to the
machine.

Nearly all of the CPU time goes into the C++ compiles of the Verilator builds, so the
builds are set up to compile as little as possible:

- The generated functions are split at 1,000 statements (`--output-split-cfuncs 1000`).
  GCC takes far longer on the 20,000-line evaluation functions than on the same code in
  pieces. A top-level compile drops by about half, and a run slows by about 13%.
- The evaluation code is compiled at `-O1` and the run-once code (constructors, coverage
  point setup) at `-O0`.
- `make coverage` reads the data of `make test`, so each instrumented build is
  built once.
- `make mutants` builds each testbench once without a fault, and runs every baseline test
  on that build. The mutant builds keep every generated file apart
  (`--output-groups 0`), so ccache serves every file that the mutated line does not
  change. A top-level mutant then builds in about a minute instead of about five CPU
  minutes.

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
| `dv/mutants/` | Mutant table, waivers, runner and eqy proof scripts |
| `dv/scripts/` | Test and model runners |
| `dv/cover/` | Cover points of the test plan, bound into the slice |
| `dv/coverage/` | Coverage runner, report and exclusion list |
| `dv/gls/` | Gate-level runners and the Icarus reset testbench |
| `doc/` | Interface specification, design guide, design review, test plan and the guides to the models, proofs, mutants and the layout and gate-level runs |
| `syn/` | Elaboration, synthesis and layout scripts |
| `sw/` | C register header (`plc_regs.h`), generated together with the SystemVerilog constant package and the register table by `gen_regs.py` from `plc_regs.csv` |

## Measured results

The performance figures come from `make test` on seed 1 with a near latency of 40 cycles
and a far latency of 150 cycles.

| Figure | Target | Result | Measured by |
| --- | --- | --- | --- |
| Hit read throughput | At least 0.9 read responses per cycle | 0.993 on 2,048 sets, 1.000 on 64 sets | `make test` (`hit_stream`) |
| Hit read latency, idle slice | At most near latency + 8 (48 cycles) | 46 cycles | `make test` (`hit_stream`) |
| Hit read latency, under hit load | At most near latency + 8 (48 cycles) | Mean 46.0, maximum 48 on 2,048 sets; mean 46.0, maximum 46 on 64 sets | `make test` (`hit_stream`) |
| Hit read latency, right behind block misses | At most near latency + 8 (48 cycles) | Maximum 47 on all four builds it runs, no hit over | `make test` (`bm_overlap`) |
| Far read channel, super-block misses | Busy at least 0.90 of cycles | 0.989 | `make test` (`miss_stream`) |
| Far read channel, footprint lines also read under one hint | Busy at least 0.90 of cycles | 0.941 on 2,048 sets, 0.941 on 64 sets | `make test-top` with `COVERAGE=0` (`miss_stream_fp`) |
| Far read channel, footprint reads over dirty victims | Busy at least 0.90 of cycles | 0.889 on 2,048 sets, 0.889 on 64 sets (missed) | `make test` (`miss_stream_dirty` on 2,048 sets, `miss_stream_fp` on 64 sets, which prints the figure of every stream) |
| Block misses decided per 100 cycles, two per set over 512 sets | None stated, a figure | 9.67 by reads, 25.00 by full writes | `make test` (`bm_stream`) |
| Block misses decided per 100 cycles, one per set over 256 sets | None stated | 9.9 at a far latency of 150 cycles, 25.0 at 10, and 40.1 decisions when a super-block miss follows each block miss, on 2,048 sets | `make test-top` with `COVERAGE=0` (`bm_rate`) |
| Near row switches per 100 near operations, mixed workload | Lower with batching than without | 43.9 with `NEAR_BATCH` 8, 46.2 with 1 | `make test` (`batching`) |
| Near row switches per 100 near reads, hits alternating between two rows | At most half the figure with `NEAR_BATCH` 1 | 12.9 with `NEAR_BATCH` 8, 100.0 with 1 | `make test-top` with `COVERAGE=0` (`batching_rows`) |
| Hole slots | Below 10% of the data array | 6.36%, reference model 6.36% | `make test` (`holes`, `PLC_SETS=64`) |
| Victim selector proofs | Every task passes | 54 tasks pass (stage proofs without request cuts, whole-selector proofs on cut layouts, two cover tasks), about 10 minutes with `FORMAL_JOBS=3` and the 1,200 s task limit | `make formal` |
| Murphi models | No error, no deadlock, each run within five minutes | No error in the four runs, on a machine with a load average of about 15: messages 342,984 states in 32 s (three decisions, with far read errors and repair), `pipeline_set` 809,257 states in 52 s (one set, writes to super-block 0, two requests in flight), `pipeline_sets` 1,968,829 states in 131 s (two sets, reads, two placements on different sets or a placement beside a block miss) and `pipeline_overlap` 482,101 states in 39 s (two sets of one super-block, reads, three requests in flight). Larger cuts, and three sets for a block miss beside two placements, do not finish within the limit and are not run | `make model` |
| Mutants (35 rows) | Every row killed or proved equivalent, at most two waived | 32 killed, m13, m37 and m38 proved equivalent by eqy, none waived, in the last whole run. m36 has since survived its row run (missed, see Known issues) | `make mutants` in `.ci/run` |
| Cell count, whole slice | None stated | 1,328,284 cells | `make synth` |
| Macro count, whole slice | None stated | 174 (48 fakeram7_256x256, 88 fakeregfile_128x64, 38 fakeregfile_32x46) | `make synth` |
| Worst slack, whole slice | Not negative at 333 MHz | -728.6 ps over WC and BC (missed), 42,905 failing endpoints: 36,336 in the tag pipeline, 3,601 in the hold queue, 2,752 in the miss engine, 160 in the predictor, 48 in the set chain and 8 in the attach unit | `make synth` |
| Worst paths, whole slice | None stated | The tag pipeline's `head` register through the attach unit, the hold queue and the miss engine into the set chain's wait state, -728.6 ps, 69 logic levels. Next: the same start into the miss engine's failure records (-661.2 ps, 64 levels), and the hold queue's `release_mshr_o` register into the read address of the predictor's history macros (-433.8 ps, 71 levels) and of the tag macros (-206.3 ps, 78 levels) | `make synth` |
| Footprint predictor alone | Not negative at 333 MHz | 14,037 cells (20 fakeregfile_128x64), worst slack +1,530.8 ps (`lookup_valid_i` to the history RAM read address) | `syn/synth.sh` with `DESIGN_NAME=plc_predictor` |
| Response scheduler alone | Not negative at 333 MHz | 100,881 cells (16 fakeregfile_128x64), worst slack +567.2 ps (the read order pick from `head_q` through the issue into `busy_q`) | `syn/synth.sh` with `DESIGN_NAME=plc_resp_sched` |
| Attached reads alone | Not negative at 333 MHz | 60,456 cells (16 fakeregfile_128x64), worst slack +1,089.8 ps (an input path from `hold_req_i` to `pass_valid_o`) | `syn/synth.sh` with `DESIGN_NAME=plc_attach` |
| Victim selector alone, `TAGS` 8 | Not negative at 333 MHz | 60,348 cells, worst slack +1,336.4 ps | `syn/synth.sh` with `DESIGN_NAME=plc_victim_sel` |
| Victim selector alone, `TAGS` 16 | Not negative at 333 MHz | 253,622 cells, worst slack +745.4 ps (an input path of the block-miss sort) | `syn/synth.sh` with `DESIGN_NAME=plc_victim_sel` and `VERILOG_DEFINES=-DPLC_TAGS=16` |
| Reset release, whole slice | Not negative at 333 MHz | Recovery +1,371.3 ps at WC, removal +20.2 ps at BC and +50.3 ps at WC, at all 49,002 asynchronous reset and set pins, against the reset tree budget (Layout and Gate-Level Runs, section Slice timing) | `make synth` |
| Unit layouts at 64 sets | Every net routed, no DRC violation, no negative setup or hold slack at WC and BC | 3 of 13 units laid out, and all 3 meet every criterion: set chain, CSR and front end, with a worst hold slack of +33.0, +27.6 and +28.3 ps at BC. The other 10 units have no layout figures (Layout and Gate-Level Runs) | `make pnr` |
| 64-set netlist, one top-level test | Passes | Not run, the flat Verilator build needs about 40 GB | `make gls` |
| 64-set netlist from X after reset | Every control output known | Not run to the end, Icarus needs about 21 GB | `make xcheck` |
| `.ci/run`, 8 cores | About 30 minutes | 29 minutes, passed, with a whole-slice synthesis on the machine (lint 1, test 13, coverage 0.1, mutants 15, with formal 4 and elab 3 beside them) | `.ci/run` |
| `.ci/run`, 2 cores | Under 100 minutes | Past the target. After 101 minutes lint (3 minutes), test (98, 158 passed, 5 listed known failures) and coverage (0.2) had passed, elab (6) and formal (51, all 54 tasks) had passed beside them, and make mutants was still running. These stages used 179 CPU minutes (test 139, formal 30, elab 3, lint 1.5). Run with `JOBS=2 PAR=2 FORMAL_JOBS=1` and an empty `HOME`, on the RTL before the overlapped decisions | `.ci/run` under `taskset -c 6,7` |
| Line coverage of `rtl/` | At least 90% | 99.4% (1,699 of 1,709 lines that carry a line point), lowest unit the CSR at 94.9% | `make coverage` over the 219 passing runs of `.ci/run` on 8 cores |
| Branch coverage of `rtl/` | At least 90% | 99.3% (1,365 of 1,374 branches), lowest unit the victim selector at 97.0% | As above |
| Cover points of Porgy-LLC Test Plan | Every point reached | 71 of 72 reached, `cp_placement_run_every_resident` listed as unreachable | As above |


The table below gives each unit of that `make synth` run on the current RTL, with the tag,
history and buffer arrays as macros. The slack of a unit is the worst setup or recovery
slack, over WC and BC, of the paths that end in it.

| Unit | Cells | Flip-flops | Macros | Worst slack (ps) |
| --- | --- | --- | --- | --- |
| Tag pipeline | 486,981 | 49,512 | 48 | -206.3 |
| Miss engine | 249,889 | 29,240 | 12 | -661.2 |
| Write-back engine | 206,792 | 19,719 | 29 | +264.6 |
| Response scheduler | 101,576 | 14,308 | 16 | +129.8 |
| Near scheduler | 79,242 | 6,059 | 0 | +898.5 |
| Attach unit | 67,892 | 10,286 | 16 | -70.6 |
| Victim selector | 60,906 | 1,761 | 0 | +925.0 |
| Far scheduler | 21,800 | 3,428 | 20 | +352.2 |
| Hold queue | 21,544 | 3,839 | 0 | -218.4 |
| Footprint predictor | 13,793 | 1,215 | 20 | -433.8 |
| CSR | 8,369 | 1,330 | 0 | +1,371.3 |
| Set chain | 5,456 | 608 | 0 | -728.6 |
| Front end | 4,001 | 544 | 13 | +182.5 |
| Reset synchronizer and top | 43 | 2 | 0 | +1,497.3 |

## Known issues

- `.ci/run` is too slow for its limits. Pinned to two cores it had not finished after 101
  minutes, past the 100-minute target, and make mutants was still to run. `make test`
  alone took 98 minutes and 139 CPU minutes there. By the times of its build and run
  logs, roughly 60 of them go into the eight top-level builds (a default build took 466
  CPU seconds when built alone) and roughly 60 into the 161 runs, and the rest into the
  unit builds, which are now instrumented for coverage too.
  `make formal` used 30 CPU minutes beside it. Even packed perfectly, the stages before
  the mutants need 90 minutes of two cores. The 2-core run has not been repeated since the
  overlapped decisions and the eqy rows of the mutant table were added.
- The eqy proofs of m37 and m38 take most of the time of `make mutants` on 8 cores (861 s
  and 1,031 s in the last `.ci/run`, nearly all of it in abc `pdr` on the merged layouts
  of the placement units). The level that `plc_tag_place` writes into the owner's entry
  of a new layout, and its choice between clean and dirty for the demanded line, have no
  effect on the slice, because the tag pipeline replaces both with the attach unit's copy.
- The mutant builds keep every generated file apart, so that ccache serves a mutant from
  its baseline. A whole top-level build in that form takes about three times the CPU time
  of the grouped build of `make test` (about 1,400 CPU seconds, extrapolated from its first
  113 of 370 files, against 466), which the baseline of each testbench pays once.
- The far read channel reaches only 0.889 when the footprint stream evicts dirty victims
  (`miss_stream_dirty`, listed), on 2,048 and on 64 sets. The write-back path is no
  longer the limit: signal counters bound into a copy of the testbench (not committed)
  saw no cycle in which the near queue was full, a near producer waited, the read-out
  waited for a write-back buffer entry or a far write waited. Every super-block of the
  dirty stream has a fresh hint, so its miss waits one cycle in stage 3 for the predictor
  result, and the next request of its set waits behind it. The stream takes 18.0 tag
  pipeline cycles per miss where 17.8 are allowed (Design Review, row O22). Any stream
  with a fresh hint per super-block is expected to fall short in the same way, and none
  with clean victims is run.
- `m5_reuse` aims at a stage 4 request whose MSHR retires and is allocated again while
  it waits for the near port (Design Review, row M5) as far as the ports allow. The MSHR
  index and the stage of the read are not visible at the ports. Stage 4 now hands such a
  request to the near output buffer, and it waits in stage 4 only while the buffer is
  full. The test no longer builds that case, so mutant m36, which drops the stage 4 fix,
  survives it on seed 1. A run with the reads ahead of the request swept from 8 to 18
  never left a request in stage 4 after its MSHR had retired. Where the case arises, the
  tag pipeline's `a_s4_unheld_stays` assertion fails on the mutant.
- `dec_stage4` does not catch mutant m35, which drops the stage 4 term of a decision's
  start. The mutant moves the room that the test measures with block misses by one read,
  and a read that waits in stage 4 or the near output buffer still returns the right data,
  because the move of its line can overwrite the old slot only after a near read has
  returned. `dec_stage4_write` catches it with a full write hit waiting there in place of
  the read, whose shifted or relocated line then returns its old data. No test puts a
  maintenance or repair step behind a request in stage 4.
- The pipeline model tests (`pipe_attach_limit_shared` to `pipe_decision_update_reserved`)
  build the order of each counterexample with held far reads, held far B, busy MSHRs or
  a stalled near AR channel, but the stage of a request is not visible at the ports.
  Where a request must wait in stage 3 or 4, the test sweeps the number of stalled reads
  ahead of it and does not confirm which round reached the order. The tests were also run
  on the earlier design, which takes one structural decision at a time. There the attach
  and hand-off orders that they aim at do not arise, and they pass on the model comparison
  alone, so a pass there says nothing about the orders. `pipe_attach_limit_shared` checks the shared attach
  limit only through the deadlock that a per-placement limit would cause, which the
  watchdog reports. `pipe_placement_after_s4` runs only on builds with 16 tags and 64-line
  super-blocks, because the hit makes its resident the most recent one, and only a
  `MAX_AVG` run of four residents with high ranks around it can then evict it.
- Two placements and one block miss, maintenance step or repair step can be in flight,
  each on its own set, but a second block miss waits in stage 3 until the decision entry
  hands off, so block misses over many sets are decided at most one per four cycles
  (`bm_rate`). A placement that starts behind a block miss takes its MSHR only after the
  block miss has handed off, and takes no attached requests until then. A maintenance
  step leaves stage 3 only when no other entry is busy and a victim group is free. At
  most 16 requests (half the hold queue) attach to the placements in flight together,
  and a request to the demanded line itself never attaches, so it waits for the layout.
- A repair step can be traced after younger hits of other sets were answered, when it
  waits at the head for a victim group. The testbench checks the trace position of
  maintenance steps only, so the place of a repair step in the order is not checked.
- A hit that makes an early update while every update record is taken waits in stage 3
  for a record, which can take as long as a reserved record waits for its victim group.
  The hit latency target is then missed. No test measures hits beside a placement that
  waits for a victim group.
- A stream of super-block misses that writes its footprint lines, instead of reading
  them, is outside the far read budget. Every write to a pending line holds a hold
  queue entry and a write-data buffer entry (32 each) for about a far latency, so such
  a stream would reach about 0.2 far read busy. It has not been measured.
- The deferred MSHR link of a placement behind a block miss, the first-come rule of a
  hit against hand-offs to its bank, the stage 3 hold while the head waits for a full
  hold queue and the maintenance start rule (Design Review, rows O14, O17 and O18) were
  not reviewed again after they were written. No test builds three hand-offs to one
  bank in a row or a full hold queue under a placement at the head.
- `attach_limit` on 64 sets with 16 tags fails (listed as `attach_limit:2`). The test
  holds its placement open by filling every victim group with dirty evictions whose far
  B are held, because a placement now hands off about 10 cycles after its miss when
  nothing holds it. In the second and third rounds only 14 of the 16 far writes are
  still waiting for B, so the placement finds a free group and hands off with 3 of its
  32 requests in. Every response and the tag dump match the model. The default build
  passes.
- A super-block miss now waits in stage 3 while an older request waits in stage 4 or the
  near output buffer (Design Review, row O1). No test builds the case where that older
  request touches a line that the placement evicts, so the fix was read from the RTL and
  not simulated. `dec_stage4` finds its calibration point through this rule.
- `placement_overlap` reads its own tag-debug values with a poll loop that stops after
  3,000 polls. `tb_env`'s set dump waits as long as the slice makes progress.
- Per-row batching lowers the row switches only from 46.2 to 43.9 per 100 near operations
  on the mixed workload of `batching` (listed), because the near queue offers at most
  eight operations to choose from. The test asks for 10%.
- `r6_refetch` on 64 sets with 16 tags (seed 3) depends on timing. The test slows the
  whole far port to keep the first fill out, so the 17 misses of that build keep every
  MSHR busy. It passes now because a placement starts without its MSHR, so the hit on
  line 0 is accepted ahead of the repair step. When the hit waited to be accepted, the
  repair step entered the acceptance order ahead of it, as the specification allows,
  and the test's own check that the hit gets SLVERR failed.
- `flush_traffic` checks only that some requests are accepted during a maintenance walk,
  because the specification gives no rate. Steps and upstream requests take turns, and a
  walk of 2,048 sets under a request stream that always waits took about 25,000 cycles and
  admitted about 2,050 requests.
- `make synth` fails at 333 MHz on the current RTL, which has the overlapped decisions
  and the far read error answers by acceptance order: -728.6 ps and 42,905 failing
  endpoints over WC and BC, timed without wires. The worst paths start at the tag
  pipeline's `head` register or the hold queue's `release_mshr_o` register and end in
  the set chain, the miss engine, the hold queue and the predictor's and tag pipeline's
  macros. They cross units, so `make pnr` does not time them. The RTL before the
  overlapped decisions ended at +39.6 ps. The same `make synth` on the RTL just before the
  far read error answers by acceptance order ended at -898.7 ps with 43,917 failing
  endpoints and the same worst path (from `head` into the set chain's wait state, 63
  levels), so the failure comes from the overlapped decisions. The run on the current
  RTL took 1 h 11 min in Yosys (3.9 GB at its peak) and 3 minutes in OpenSTA.
- The overlapped decision path has been synthesized only within the whole slice, so its
  own depth is not known. It adds a second placement entry with its attach copy, and it
  puts the history-set compare of the queued update records and the stage 4 condition of
  a placement on the early lookup path, beside terms that were already there. The hit-first rule at a bank and the hold queue term of
  the head also reach that path, because they decide whether a hit leaves stage 3 and so
  whether stage 2 moves and looks up. The MSHR ready and the block-miss term no longer
  reach it, because a placement can start without its MSHR.
- Two properties are still proved only on the layouts of the whole-selector tasks (every
  tag valid, every resident 32 slots long): non-overlap of a placement by expansion under
  LRU_EXPAND and the MAX_MIN protection bound. For other layouts they rest on a written
  argument and on the simulation checker, because the stage contracts that remain
  (`choice_lru_ok`, `choice_max_min_ok`) did not close within the time limit (Victim
  Selector Proofs, section Remaining cuts).
- `make model` runs the pipeline model in three cuts, because the full model does not
  finish within five minutes. No default run has writes together with two sets, a block
  miss in flight beside two placements (three sets) or policy markers, so an attached
  write beside a placement of another set is checked only in a fault run and the policy
  capture only with `POLICY_MARKERS=1` (Ordering Models, section Runs).
- `cp_placement_run_every_resident` is never reached (listed). A candidate run that
  holds every resident cannot be scored in any shipped build, because a run over every
  resident but one already spans at least 192 slots and covers any incoming super-block
  (Porgy-LLC Test Plan, section Cover points).
- `make gls` has not been run to the end on the 64-set netlist, so the netlist has not
  passed a top-level test. Verilator builds the netlist flat, and that build needs more
  memory than a 24 GB machine has. With the ASAP7 cell models, Verilator took about 32 KB
  per cell to convert netlists of 11,234 and 44,936 cells (copies of `plc_csr` mapped by
  Yosys alone), and its conversion time grew faster than the cell count. The 64-set
  netlist has 1,251,619 cells, 169 of them RAM macros (`syn/synth.sh` with
  `VERILOG_DEFINES=-DPLC_SETS=64`, as `make gls` runs it), which would need about 40 GB.
  Every cell type in it has an ASAP7 Verilog model. Verilator's hierarchical
  mode would hold one unit at a time, but it refuses `--timing`, which the testbench
  needs. `dv/gls/run_gls.sh` was checked only with the RTL (with `SYNTHESIS` defined, so
  the RAM macro models are used) in place of the netlist, where `smoke` passed.
- `make gls` and `make xcheck` make their netlist with `syn/synth.sh`, which fails on
  negative setup slack. Their first build therefore stops after the netlist is written,
  and only a second call runs the check on it.
- `make xcheck` has not been run on the 64-set netlist. Icarus Verilog took about 17 KB
  per cell to compile 112,340 cells with the ASAP7 cell models (1.9 GB), which would be
  about 21 GB for the 64-set netlist. One `make xcheck` on that netlist, limited to 8 GB
  of virtual memory, was still compiling after 15 minutes and was stopped, with 6.5 GB in
  use after 4 minutes. `tb_xcheck` was checked against a stub of `plc_slice` that
  drives X on two outputs, and it printed both and failed.
- Only the set chain, the CSR and the front end have been laid out (`make pnr`), in 11,
  25 and 28 minutes on the shared machine. The far scheduler, the hold queue, the
  predictor and the seven units past 40,000 cells have no layout figures. They are expected
  to need hours each (an earlier far scheduler run was still in detailed routing after
  3 h 10 min), and the victim selector (60,348 cells) has no smaller build option.
- In every laid-out unit the worst hold path at BC runs from a register to an output port
  (+27.6 to +33.0 ps). Outputs are timed against `clk_out`, whose one latency is the
  midpoint of the BC and WC insertion delays, so at BC a register that drives an output
  port is timed against a far-side edge about half the tree's corner spread too late. This
  is pessimistic, but it puts hold buffers on the output ports, and the routed wires took
  up to 22.4 ps of the 50 ps repair margin.
