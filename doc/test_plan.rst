===================
Porgy-LLC Test Plan
===================

The slice is verified at three levels. Unit testbenches drive one unit against its own
model, the top-level testbench drives the whole slice against the C reference model, and
the Murphi models and the victim selector proofs check rules that simulation reaches
only by chance. Every test is self-checking, runs on a fixed seed and ends with a line
``N passed, N failed``.

Top-level testbench
===================

The testbench (``dv/tb``) drives the upstream AXI4 and APB4 ports with bus-functional
models and answers the near and far ports with memory models that have their own
latency, jitter, ready patterns and error injection. A test can also hold the R of
chosen lines in a memory model until it releases them, or hold every B of the far
memory, which fixes the order of a response against later decisions on every seed. It can
give the next reads of a line their own latencies, and the memory model then keeps the
issue and R cycles of every read of that line, so a test can check on which side of a
request a read returned. An armed far read error can be limited to the oldest outstanding
read of its line, so that it fails the read that the model expects when two reads of one
line are outstanding.
The default near latency is 40 cycles and the default far latency is 150 cycles. The
near memory model accepts 64 outstanding reads and 64 outstanding writes, and the far
memory model 160 of each. The requirements give the far side 160 outstanding line reads
and no separate write limit, and a stream of misses over dirty victims writes as many
lines as it reads. Every accepted entry is passed to the reference model over DPI in
acceptance order. At the end of a test the slice is drained,
and the testbench compares every response and its data, the decision trace, the far
write-backs, the tag dump, the counters and the error status with the model. The tag
dump is compared only in runs without injected errors.

The reference model also predicts far read errors. A test arms an error on a line in the
far memory model and in the reference model together, and the next far read of that line
that a decision makes then fails in both. The model answers SLVERR to every request to
the failed line until a full write to it or the repair step, except a miss of a new
residency after an early eviction, which is served normally. It changes no data on a
failed partial write, and applies the repair when the slice traces a step of kind 6. Each
miss with a failed far read owes its own step, also a block miss on a residency whose earlier miss
still owes one, and a traced step takes the oldest step owed to its super-block. The repair
evicts the super-block with no predictor update and nothing added to ``LINES_USED`` or
``LINES_UNUSED``. The repair and every earlier eviction write back the dirty lines except
a failed line that no full write has replaced, and a failed line that a later miss fetched
again is written back like any other dirty line. The trace record, the responses, the
write-backs and the far memory contents are then compared as in any other run. A test fails if an armed error was never
read or a failed super-block was never repaired.

You run the regression with ``make test-top``. The list ``dv/tests/cases/regression.txt``
gives each run as test, seed, defines and run arguments. To run one test by hand, you
build the testbench as the runner does and start it with ``+test=<name> +seed=<n>``. A
test listed in ``dv/tests/cases/known_failures.txt`` is reported as ``KNOWN`` and does not
fail the run.

Traffic and register tests
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 16 34 34 16

   * - Test
     - Drives
     - Checks
     - Status
   * - ``smoke``
     - Register reads after reset, a miss and hits on its footprint, full and partial
       writes, a block miss and a write miss, on four geometries
     - Reset values, data, refused register writes
     - Passes
   * - ``random``
     - 3,000 mixed requests over 4 sets and ``TAGS`` + 6 super-blocks with
       configuration markers and memory jitter, on eight geometries from 64 to 2,048
       sets with both tag counts and both super-block sizes
     - Everything against the model
     - Passes
   * - ``backpressure``
     - ``random`` traffic with random ready on every port and R and B backpressure
     - Everything against the model
     - Passes
   * - ``reset``
     - Resets in mid-traffic and during the array walk, with a read and an APB read
       queued while reset is held
     - The APB read starts in the first cycle after reset and ends within 3 cycles, and
       the first read is accepted within ``SETS``/8 + 520 cycles
     - Passes
   * - ``reset_kinds``
     - A reset during hits, during misses with fills in flight, during write-backs with
       their far B outstanding, during a flush walk and during APB marker writes. Before
       each reset, residents are left in the first and last set and history under keys of
       the first and last predictor set. A read, a full write and an APB read wait from
       the first cycle after reset.
     - AR, AW and W ready from the ports within ``SETS``/8 + 520 cycles, the APB read
       within 3 cycles, and the first read and write are super-block misses that miss the
       history table (31 far reads, ``PRED_HITS`` 0). Register reset values after a reset
       that cut APB transfers and a walk short.
     - Passes
   * - ``marker_traffic``
     - Changes of ``POLICY``, ``THRESH`` and ``DEFAULT_FP_LO``, each written among eight
       probe requests while other reads, writes and misses stream. The policy probes are
       32-line misses into sets where LRU_EXPAND and MAX_MIN evict different residents,
       the threshold probes are hits that reach three used lines, and the footprint
       probes are misses under empty history.
     - Every probe accepted before the marker shows the old setting and every probe after
       it the new one, in its trace, its victims, its tag dump (level, present lines) and
       a later miss under the probe's key
     - Passes
   * - ``early_evict``
     - A threshold crossing, the case 3 eviction of the same super-block and a miss under
       its key, back to back, with a read and with a write crossing. Two instances cross
       on another super-block that shares the key.
     - The three requests take consecutive orders, and misses under the key right after
       the eviction and after drain get the eviction vector
     - Passes
   * - ``illegal``
     - Legal, illegal and exclusive requests on shared IDs, and APB access errors
     - SLVERR answers, per-ID order, PSLVERR on refused register accesses
     - Passes
   * - ``flush``
     - Flush on a quiet slice, invalidate of dirty lines, and both under traffic
     - Written lines read back equal far memory, invalidated lines are dropped
     - Passes
   * - ``flush_traffic``
     - A flush whose bounds fall in mid-set, an invalidate whose bounds lie one line past a
       base address and a flush of everything, under reads and writes with no gaps and far
       B latencies of 300 to 600 cycles. The range registers are rewritten during each walk.
     - Busy clears only under the rule of Design Review row R5, at most 64 cycles after
       that rule is met, requests are accepted during the walk, and the interrupt is set
     - Passes

Performance tests
-----------------

.. list-table::
   :header-rows: 1
   :widths: 16 34 34 16

   * - Test
     - Drives
     - Checks
     - Status
   * - ``hit_stream``
     - A 16-line super-block in every set, eight hits on an idle slice, then
       back-to-back hits over every set in shuffled order
     - Idle and loaded hit latency, mean and maximum, at most near latency + 8, and at
       least 0.9 responses per cycle. The highest number of reads awaiting R and of far
       reads and writes outstanding is reported for both phases.
     - Passes. The loaded maximum is 48 cycles on 2,048 sets and 46 on 64 sets.
   * - ``miss_stream``
     - 1,024 super-block misses with 16-line footprints that read only the demanded line,
       then 256 misses whose 16 lines are all read under one hint with the reset
       thresholds, then a read stream of such misses whose victims were made dirty
       beforehand
     - Far read channel busy at least 0.90 on the demanded-line stream. All three
       figures and the occupancy of each stream are reported.
     - Passes
   * - ``miss_stream_fp``
     - The streams of ``miss_stream``
     - Far read channel busy at least 0.90 on the footprint stream, on 2,048 and on 64
       sets
     - Passes, 0.941 on both
   * - ``miss_stream_dirty``
     - The streams of ``miss_stream``
     - Far read channel busy at least 0.90 on the dirty-victim stream
     - Fails, listed, at 0.889 on 2,048 and on 64 sets, because every super-block of the
       dirty stream has a fresh hint and its miss waits one cycle for its predictor lookup
   * - ``bm_rate``
     - A 4-line resident in each of 256 sets (every set on 64 sets), then one block miss
       on the next line of every resident, back to back, at the far latency of 150
       cycles and again at 10. A third stream at 10 cycles puts a super-block miss to a
       set four places back right behind every block miss.
     - Every block miss is traced as a growth into the hole, and every super-block miss
       as a placement without victims. The decisions per 100 cycles between the first
       and the last trace of each stream are reported, with no target.
     - Passes. On 2,048 sets, 9.9 block misses per 100 cycles at a far latency of 150
       cycles (the MSHRs limit it), 25.0 at 10, and 40.1 decisions in the mixed stream.
       On 64 sets, 11.2, 25.0 and 40.6
   * - ``batching``
     - One stream of fills, hits and write-backs over four sets, run from reset with
       ``NEAR_BATCH`` at its reset value of 8, then after another reset at 1
     - Row switches per 100 near operations, counted at the near port as consecutive AR,
       and consecutive AW, to different rows, equal ``ROW_SW_RD`` and ``ROW_SW_WR``, and
       batching lowers the figure by at least 10%. Data against the model.
     - Fails, listed. Batching lowers the figure only from 46.2 to 43.9 on seed 1, because
       the near queue offers at most 8 operations to choose from
   * - ``batching_rows``
     - Two full super-blocks in two sets, then 512 hits that alternate between the two
       rows, with the near AR ready on about a quarter of the cycles so that the near queue
       fills. The stream runs with ``NEAR_BATCH`` 8 and then 1, on two geometries.
     - Row switches per 100 near reads at the port equal ``ROW_SW_RD``, every hit makes
       one near read, the stream without batching switches on at least half of the reads,
       and batching at least halves the figure. Data against the model.
     - Passes. 12.9 against 100.0 switches per 100 near reads on seed 1
   * - ``holes``
     - The hole-slot workload of Porgy-LLC Slice Interface on 64 sets
     - ``HOLE_SLOTS`` equals the model at every sample, and the mean is below 10%
     - Passes

Review tests
------------

Each test replays one case of Design Review in several sets or with both kinds of write.

.. list-table::
   :header-rows: 1
   :widths: 22 44 12 22

   * - Test
     - Drives
     - Row
     - Status
   * - ``r1_two_ops_one_line``
     - A fill and a shift that both move line 8, with reads and writes held on each
     - R1
     - Passes
   * - ``r2_merge_flush``
     - A flush of dirty ``V`` behind the fill of ``S``, then a block miss of ``S`` into
       the slots of ``V``. The far reads of ``S`` are held until the block miss is
       accepted, so the fill is still running at the flush step on every seed.
     - R2
     - Passes on two geometries
   * - ``r3_own_victim``
     - A block miss of ``S`` that evicts ``N`` while ``N`` fills and holds a write
     - R3
     - Passes
   * - ``r4_two_records``
     - Line 5 of ``Y`` evicted dirty twice while the far model reorders writes
     - R4, M1
     - Passes
   * - ``r5_flush_busy``
     - A flush over an evicted super-block whose far B is delayed
     - R5
     - Passes
   * - ``r11_raw``
     - A read right after a write to the same line, eight times
     - R11
     - Passes
   * - ``c1_overtake``
     - Requests to a relocating neighbor with a write held on it
     - S1
     - Passes
   * - ``c2_rready_low``
     - 16 read misses with RREADY low, then 32 writes
     - S2
     - Passes
   * - ``c3_frb_deadlock``
     - A fill, a flush of a dirty line, its refetch and three 64-line misses in one set
     - S3
     - Passes
   * - ``r1_held_both``
     - A fill of lines 0 to 3 and 8 with a read, a full write and a read held on line 8,
       then a block miss on line 5 that shifts line 8 while the fill is in flight, with
       reads, a full and a partial write held on the shift. The test checks that no far
       data arrived before the block miss and that line 8 moved up one slot.
     - R1
     - Passes

Corner tests
------------

These tests drive the miss engine into layouts and races that random traffic reaches
rarely. Each one is checked against the model like every other run, and the checks below
are made in addition. Unless noted, they run on the default build.

.. list-table::
   :header-rows: 1
   :widths: 22 56 22

   * - Test
     - Drives and checks
     - Status
   * - ``wrap_evict``
     - A 47-line resident placed at slot 224, so that lines 32 and up sit past slot 255,
       with reads and full and partial writes on both sides of the row end, a block miss
       that grows it into slot 15, and its eviction by a super-block miss with dirty lines
       on both sides. The placement, the slots of lines 31, 32 and 63 and the far writes of
       six dirty lines on both sides are checked, and the tag dump is compared after the
       growth and after the eviction.
     - Passes
   * - ``reloc_inflight``
     - Block miss case 2 on ``S`` while its neighbor ``N`` has dirty lines, 16 near reads
       held for 300 cycles and near writes outstanding, followed by reads and writes of
       ``N`` decided after the relocation. ``N`` moves into the gap behind it and, in
       alternate rounds, past a third resident.
     - Passes
   * - ``wbb_read``
     - Dirty lines evicted by a super-block miss and read again while the far B of their
       write-back is held for 1,500 cycles. The reads must return the written data, and
       every read of line 5 must be decided while its write-back is still open. The far model fails
       the run if a read and a write of one line are outstanding together.
       ``FAR_FORWARDS`` is reported.
     - Passes
   * - ``forward_wbb``
     - ``wbb_read`` with ``FAR_FORWARDS`` required to be above 0
     - Passes
   * - ``pending_merge``
     - A partial write, a read and a full write attached to one pending line in that
       order, on the demanded line and on fetched lines. The read returns the fill data
       merged with the partial write, worked out in the test as well as in the model, and
       the line ends with the full write's data.
     - Passes
   * - ``bm_policies``
     - 2,500 random requests under each of LRU_EXPAND, MAX_AVG and MAX_MIN, over four
       sets and ``TAGS`` + 1 super-blocks, with footprints of 16 lines and up. The count
       of each block-miss case traced under each policy must equal the model's and be at
       least 10. The counts are printed. Runs on the default build and on 64 sets with 16
       tags.
     - Passes

Error tests
-----------

The error tests inject memory errors and check the error rules of Porgy-LLC Slice
Interface, section Errors, together with the counters, ``ERR_ADDR``, ``ERR_INFO`` and the
interrupt.

.. list-table::
   :header-rows: 1
   :widths: 18 58 24

   * - Test
     - Drives and checks
     - Status
   * - ``err_near_read``
     - Near read errors on hits are answered SLVERR to their reader and the line stays
       defined. Capture, a second error, the interrupt enable and a clear are checked.
     - Passes
   * - ``err_near_write``
     - A failed near write answers SLVERR and leaves its line undefined until a full
       write, for hits, an allocating write and a write to a pending line
     - Passes
   * - ``err_far_write``
     - Failed write-backs of a flush and of random traffic. The flush still ends once
       every write-back has its B.
     - Passes
   * - ``err_far_read``
     - A far read error on line 7 of a 16-line fill with dirty lines above it (review row
       R6). Requests to line 7 decided before the repair get SLVERR, a partial write to it
       changes nothing, reads above it return their data, and the repair writes lines 10,
       12 and 15 back. A new resident then takes the freed slots, and the old lines are
       read back from far memory. The same key must miss the history table.
     - Passes
   * - ``r6_evict_failed``
     - A far read error on line 7 of a 16-line fill, a partial write to line 7 and writes
       to lines 10 and 12, then eight more tags in the set, the last of which evicts the
       super-block before its repair (review row R6). The repair evicts nothing, line 7 is
       never written back, lines 10 and 12 are written back once, and line 7 reads back
       the old far data.
     - Passes
   * - ``r6_refetch``
     - A far read error on line 0 of a 16-line fill, given early while the rest of the
       fill is slowed, then ``TAGS`` more tags that evict the super-block before its
       repair (review row R6). A new miss fetches the super-block again without line 0, a
       miss on line 0 is served normally and a hit on it before the repair gets SLVERR.
       After the repair, line 0 reads the old far data. Runs on the default build, on 64
       sets and on 64 sets with 16 tags (seed 3).
     - Passes on all three builds. On 64 sets with 16 tags it passes only because a
       placement starts without its MSHR, so the hit is accepted ahead of the repair
       step. Before, the repair step legally entered ahead of the hit there.
   * - ``r6_evict_full_write``
     - The far read of line 7 of a 16-line fill is held and armed to fail, a partial write
       makes line 7 dirty, and eight more tags evict the super-block before the read
       returns (review row R6). A full write to line 7 then misses and is decided before
       the read is released with its error. The early eviction must not write line 7
       back, and line 7 must reach far memory once, with the full write's data, through
       the repair of the new residency. Far writes of line 7 and far memory are checked
       against the model. Runs on the default geometry with two seeds and on 64 sets.
     - Passes. Before the fix of review row M6 it failed on every run, with line 7
       written back twice, first by the early eviction with data other than the full
       write.
   * - ``r6_refetch_dirty``
     - A far read error on line 0 of a 16-line fill, given early while the rest of the
       fill is held, then eight more tags that evict the super-block before its repair
       (review row R6). A new miss fetches the super-block without line 0, a miss fetches
       line 0 with good data, a partial write to it gets SLVERR and a hit on it gets
       SLVERR. The repair evicts the new residency and must write line 0 back once with
       the fetched data. Runs on the default geometry with two seeds and on 64 sets.
     - Passes
   * - ``r6_refetch_partial_write``
     - A far read error on line 0 of a 16-line fill, given early while the rest of the
       fill is held, then eight more tags that evict the super-block before its repair
       (review row R6). A partial write to line 0 then misses and fetches line 0 again. It
       must be decided before the repair and answered OKAY. The repair evicts the new
       residency and must write line 0 back once, merged with the partial write, and a
       read of line 0 must return that data with OKAY. Runs on the default geometry and on 64 sets.
     - Passes
   * - ``r6_refetch_hit_late``
     - Line 2 of a 16-line fill fails, nine 32-line misses evict the super-block before its
       repair, a read of line 0 allocates it again with lines 0 to 15 and a read of line 2
       then hits the fetched line (review row R6). Far reads take 60 cycles, and the
       failing first read of line 2 takes 700, so it returns after a tag-debug read behind
       the hit is done. The run fails unless it does. The hit must get SLVERR, the reads of
       line 0 OKAY with far data, line 2 must be read twice from far memory, and line 2
       reads far data after the repair. Runs on the default build and on 64 sets.
     - Passes on both builds
   * - ``r6_refetch_hit_early``
     - ``r6_refetch_hit_late`` with the failing read of line 2 taking 20 cycles, returned
       before the nine misses are accepted, and line 15 slowed to 2,000 cycles on its first
       read to hold the repair back. The run fails unless the read returned before the
       first of the nine misses was accepted.
     - Passes on both builds
   * - ``r6_refetch_partial_miss_late``
     - The fill and eviction of ``r6_refetch_hit_late``, then a partial write to line 2
       (WSTRB 0x0F0F0F0F0F0F0F0F) that misses and fetches line 2 again, followed by a
       partial write and a read of line 2 and a read of line 5 (review row M9). The first
       read of line 2 takes 300 cycles and the second 600, and the first must return after
       a tag-debug read behind these requests is done. The partial-write miss must get
       OKAY, the later partial write and read SLVERR, and the repair must write line 2 back
       once, merged with the first partial write only, which a read after the repair
       returns. Runs on the default build and on 64 sets.
     - Passes on both builds
   * - ``r6_refetch_partial_miss_early``
     - ``r6_refetch_partial_miss_late`` with the failing read of line 2 taking 20 cycles,
       returned before the nine misses are accepted, and line 15 slowed to 2,000 cycles on
       its first read to hold the repair back
     - Passes on both builds
   * - ``r6_refetch_partial_block_miss_late``
     - ``r6_refetch_partial_miss_late`` with a read of line 0 that first allocates the
       super-block again without line 2, so that the partial write to line 2 is a block
       miss (traced as grow on both builds) that fetches line 2 again
     - Passes on both builds
   * - ``r6_refetch_partial_block_miss_early``
     - ``r6_refetch_partial_block_miss_late`` at the timing of
       ``r6_refetch_partial_miss_early``
     - Passes on both builds
   * - ``r6_full_write_refetch``
     - A fill whose far read of line 2 takes 12,000 cycles, a full write to line 2 held on
       it, and a range invalidate of the super-block (review row F3). A new miss then
       fetches line 2 again, and that read fails and returns first, so the full write
       leaves the hold queue after the error. A read and a partial write of line 2 decided
       after the new miss must get SLVERR. The run fails unless the failing read returned
       while the slow one was outstanding. Runs on the default build and on 64 sets.
     - Passes on both builds
   * - ``r6_refetch_overtake``
     - Line 2 of a 16-line fill fails on a first far read that takes 12,000 cycles, and a
       range invalidate drops the clean super-block without a write-back. A read of line 0
       allocates it again, and its read of line 2 takes 20 cycles. A read and a partial
       write of line 2 then hit the new residency. The run fails unless the second read of
       line 2 returned good data while the failing one was outstanding. The hit and the
       partial write must get SLVERR, both reads of line 0 OKAY with far data, and line 2
       reads far data after the repair. Runs on the default build and on 64 sets.
     - Passes on both builds
   * - ``s6_full_write_failed_fill``
     - A full write attached to a pending line before its far read fails, with a read and
       a partial write before it in two of three rounds and a partial write after it in
       one. The earlier requests get SLVERR, the full write and later requests are OKAY,
       and after the repair far memory holds the full write merged with the later partial
       write, checked in the test against the far memory model.
     - Passes
   * - ``s5_error_mshrs_full``
     - Sixteen one-line read misses in different sets whose far reads all fail, a 17th
       miss behind them, and a read and a write to every failed line. Every request must
       be answered, requests to failed lines get SLVERR, 16 repairs must be traced, and
       the failed lines then read far memory.
     - Passes
   * - ``err_reset``
     - Errors of every kind except far reads, then a reset and a full comparison
       against a fresh model
     - Passes

Decision order tests
--------------------

These tests crowd requests, markers and tag-debug reads behind super-block misses, where
a decision split into allocation and placement could let a younger entry pass an older
one. They pass on the current one-step decision and must keep passing once the decision
is split. Each run is compared with the model like every other run, and the checks below
are made in addition. Unless noted, they run on the default build.

.. list-table::
   :header-rows: 1
   :widths: 22 56 22

   * - Test
     - Drives and checks
     - Status
   * - ``d1_update_slot``
     - Design Review row D1 with T1 = 3. V in set s has lines 0 and 1 used, and D in set t,
       allocated under the same key, has lines 0 and 2 used. A miss B evicts V, and a read
       of line 5 of D crosses T1 0 to 12 requests behind B, or right before B in a last
       instance. B must evict V alone, the read of D must take its planned order, and a
       later miss under the key must fetch lines 0, 2 and 5 (lines 0 and 1 in the last
       instance), in the slice and in the model. Also runs on 64 sets with 16 tags.
     - Passes
   * - ``d4_stale_row``
     - Design Review row D4. Two chains of ten misses under one hint, with the reset
       thresholds and a 20-line default footprint. Each miss reads 15 more lines, at least
       two of them outside its footprint, so the last read crosses T1 with a new vector.
       In the first chain that read is accepted right before the next miss, and in the
       second right after it. Each miss must hold the vector of the last crossing before
       its lookup plus its block-miss lines, and a miss after drain the last vector. Also
       runs on 128 sets with 32-line super-blocks.
     - Passes
   * - ``d5_policy_marker``
     - Design Review row D5. Under MAX_MIN a 64-line miss goes into a set of eight 16-line
       residents, and POLICY is written to LRU_EXPAND 0 to 8 requests behind it, and once
       with the APB write started together with the miss. The miss must evict the
       resident at slot 0, and a probe miss after the marker must evict the four residents
       at slots 48 to 96. THRESH is written from T1 = 1 back to its reset value right
       behind misses under their own keys, which must reach level 1 and leave line 0 for a
       later miss under the key. DEFAULT_FP_LO is written right behind misses, which must
       fetch the old default while a probe after the marker fetches the new one.
     - Passes
   * - ``d3_full_write_failed``
     - Design Review row D3 with a far latency of 400 cycles, in four rounds whose far read
       of one line fails: the demanded line of a read miss with two reads attached, a
       fetched line with three reads attached, the same with a full write of another line,
       and a full write pushed while reads stream, so that AR and AW alternate around it.
       Reads accepted before the full write get SLVERR, and the write and later reads are
       OKAY with its data. Far memory must hold the write after the repair, and a read
       after the repair must return it.
     - Passes
   * - ``pipe_lookup_footprint``
     - ``pipe_lookup_same_cycle`` with the younger request on another footprint line of
       the missing super-block, and in every third pair on a line of a resident that a
       block miss is growing. At least 8 of 12 pairs must be accepted in consecutive
       cycles, and the set is compared with the model after each pair. Also runs on 64
       sets.
     - Passes
   * - ``pipe_lookup_resident``
     - The same with the younger request on another resident of the set, which the miss
       evicts in every third pair. Also runs on 64 sets with 16 tags.
     - Passes
   * - ``placement_overlap``
     - 2,500 requests in bursts. Each burst is a super-block miss and up to six requests
       to its lines 0 to 15, to other residents of its set, to another super-block of the
       set and to other sets, with four hints shared by six sets, low thresholds and near
       and far latencies that change during the run. A quarter of the bursts also starts
       a marker or a tag-debug read of the miss's set once the miss is accepted, and half of
       these hold the rest of the burst back until it is in. Every debug read must equal
       the model's entry at its place in the acceptance order, and at least one marker or
       debug read must be accepted right behind its miss (79 to 98 of about 100 per run in
       the regression). Runs on the eight geometries of ``random``, two seeds each.
     - Passes
   * - ``attach_limit``
     - Three read misses with a 32-line default footprint, demanding line 0, line 9 and
       line 40, each in a set filled with dirty residents while every victim group waits
       for a held far B, so that the placement stays in flight. The far read of the
       demanded line is held, and 24 reads over 16 other footprint lines and 8 full and
       partial writes (three to one line) are queued right behind the miss. More than
       ``HOLD_ENTRIES`` / 2 of them must be accepted and the miss must not be traced while
       the far B are held. Once they are released, the demanded read must stay unanswered
       for 400 cycles after the last request is accepted. The read is then released, and
       every response is compared with the model. Runs on the default build and on 64 sets
       with 16 tags.
     - Passes on the default build. Fails, listed, on 64 sets with 16 tags, where the
       second and third rounds hold only 14 of the 16 victim groups, so only 3 requests
       are accepted while the placement is in flight

Overlap tests
-------------

These tests issue other traffic right behind block misses, maintenance steps and random
decisions, both to the decision's own set and to other sets. Each run is compared with the
model like every other run, tag dump after drain included, and the checks below are made
in addition.

.. list-table::
   :header-rows: 1
   :widths: 18 60 22

   * - Test
     - Drives and checks
     - Status
   * - ``bm_overlap``
     - 36 block misses, twelve of each case, each a read, a partial write or a full write
       in turn. A grow miss goes to a 4-line resident alone in its set, a relocate miss to
       a 4-line resident with a 1-line neighbor right after it, and an evict miss to a row
       filled by ``TAGS`` residents, with dirty neighbors in half of those sets. Each miss
       is followed back to back by 16 reads, one to each of 16 sets that cover every tag
       bank twice, and by three requests to its own set. Every miss must trace its case,
       all 19 requests behind it must be hits in the model, and the first read must be
       accepted in the cycle after the miss in at least half the rounds. Every hit to
       another set must finish within near latency + 8 cycles, measured as in
       ``hit_stream``. Runs on the default build, 64 sets, 64 sets with 16 tags and 256
       sets with 32-line super-blocks.
     - Passes. On all four builds the highest hit latency is 48 cycles, while the same
       hits with no block miss ahead take at most 46.
   * - ``maint_overlap``
     - Four 8-line residents with dirty lines in each of eight sets. An invalidate of tag
       2 in four sets, then a flush from tag 3 in the second set to tag 4 in the fourth
       set, each under a stream of reads of tag 1 lines 0 to 3, writes of its lines 4 to 7
       and reads and writes inside the range. Each walk must trace one step per set, evict
       exactly the residents in its range (4, then 11) and accept requests while it runs.
       The highest latency of the hits outside the range is printed and not checked. Runs
       on the default build and on 64 sets with 16 tags.
     - Passes. Hits outside the range take at most 66 cycles on the default build and 71
       on 64 sets with 16 tags.
   * - ``decision_overlap``
     - 3,000 random requests over four sets, two of them in one tag bank, and ``TAGS`` + 4
       super-blocks, with markers and near and far latencies that change during the run.
       Half the requests carry a hint of their own, and most footprint markers set a run
       of nearly 256 / ``TAGS`` lines, so that rows fill and block misses also evict. The
       run has four phases, each with a flush or invalidate between two random
       super-blocks of the traffic, and each phase ends with a drain and a tag dump of the
       four sets. Every decision kind must be traced, a maintenance step must evict a
       resident, and requests to the decision's own set and to other sets must both be
       accepted right behind decisions. Runs on the geometries of ``placement_overlap``,
       two seeds each.
     - Passes

In-flight decision tests
========================

These tests put two super-block placements and a block miss in flight together. The
decisions are held with the memory model on every seed, so that they overlap whatever
the latency of the decision path. Every run is compared with the model like every other
run, tag dump after drain included, and the checks below are made in addition. They
pass on the design that takes one structural decision at a time and check the same
ordering rules on a design that overlaps them.

Most of the tests hold the hand-off of a decision with a full hold queue. A read miss
whose 16 far reads are held is followed by 16 partial writes to its lines 1 to 15 and then
16 reads of the same lines, 33 requests in all. Reads of a fetched line with no write
ahead of them wait outside the hold queue, so only the writes and the reads behind them
fill it. None of the 33 requests may be answered while the fill is held. The decisions
behind them are released together when the test releases the fill. On the current design
no decision behind the filler is traced before the release. ``two_placements``,
``handoff_full`` and ``reset_inflight`` print how many were, and ``two_placements``,
``placement_block_miss`` and ``handoff_full`` print when each decision was traced.

.. list-table::
   :header-rows: 1
   :widths: 22 56 22

   * - Test
     - Drives and checks
     - Status
   * - ``two_placements``
     - Eight rounds of two super-block misses ``A`` and ``B`` in different sets, accepted
       back to back behind a full hold queue, with reads, full and partial writes to
       their footprint lines and reads after the writes. One of the two evicts a row of
       dirty residents, the sets of ``A`` and ``B`` share a tag bank in half the rounds,
       and ``A`` is a full write in a quarter. The fills of both are held. The two misses
       must take consecutive orders and be traced as super-block misses in their sets.
       When the fill of ``B`` alone is released, every request of ``B`` must complete
       while the first four reads of ``A`` stay open. Runs on the default build and on 64
       sets.
     - Passes
   * - ``placement_block_miss``
     - Eight rounds of a super-block miss in set ``x`` and a block miss in set ``z``,
       each first in turn, behind a full hold queue. The block miss is a read or a partial
       write of line 8 of a 15-line resident with dirty lines above it, and it grows the
       resident or relocates a 4-line neighbor. Reads and writes to another resident of
       ``x``, to the placement's lines and to lines of ``z`` above and at line 8 are queued
       behind. When the far read of line 8 is released, every request to ``z`` must
       complete while the placement's fill is still held. Runs on the default build and on
       64 sets with 16 tags.
     - Passes
   * - ``handoff_full``
     - A placement with dirty victims, a block miss and a placement of another set back to
       back, then hits to eight other sets and requests to the three sets, each time with
       one receiver full: the hold queue (filler as above), the victim groups (16 dirty
       evictions with every far B held, at least 16 far writes must be waiting) and the
       MSHRs (16 one-line misses with their far reads held, released youngest first). The
       three decisions must take consecutive orders and trace their kinds and sets. Runs
       on the default build and on 64 sets.
     - Passes
   * - ``threshold_older_placement``
     - With ``T1`` = 1 and ``T2`` = 2, misses ``A`` and ``B`` in two sets under one key
       behind a full hold queue, then a read or full write of line 5 of ``A`` that crosses
       ``T2``, right behind ``B`` or one hit later, and a miss ``D`` under the key right
       behind the crossing. ``B`` must hold only line 0, ``D`` lines 0 and 5, and a miss
       under the key after drain only line 0, read from the tag dump. The tag dump must
       show ``A`` at level 2 and ``B`` and ``D`` at level 1. Four instances, on the default
       build and on 64 sets with 16 tags.
     - Passes
   * - ``reset_inflight``
     - Two placements and a block miss behind a full hold queue with their fills held, and
       a reset of 1 to 8 cycles after 0 to 40 more cycles. A read queued during the reset
       must be the first entry and be accepted within ``SETS``/8 + 522 cycles, and no
       response may come for a request accepted before the reset. The same decisions then
       run on the fresh slice and are released, followed by 1,000 random requests over
       their sets. Three runs, from random initial state (Verilator seeds 31 to 33).
     - Passes
   * - ``overlap_random``
     - ``decision_overlap`` traffic (2,400 requests over four sets, two of them in one tag
       bank, markers and a flush or invalidate walk in each of four phases) with random
       ready on every near and far channel, upstream R and B backpressure and AW and W
       skew. Four of the ``TAGS`` + 4 super-blocks are only read. In the last two phases,
       far read errors are armed on lines of read-only super-blocks that are not resident
       on a drained slice, four per phase, and lines that the traffic did not fetch are
       read at the end of the phase. Every armed error must be given and repaired, every
       decision kind must be traced and requests must follow decisions in their own set
       and in others. The tag dump is compared after the first two phases only. Runs on the
       eight geometries of ``random``.
     - Passes
   * - ``bm_stream``
     - A 4-line resident in each of the first 512 sets (all sets on smaller builds), then
       two block misses per set by reads and two by full writes, each stream sent at once.
       Every decision must be traced as a growth, and the rate of each stream is printed
       as block misses per 100 cycles, from the first to the last trace. The only bound is
       one block miss per 100 cycles, which catches a stall. Runs on the default build and
       on 64 sets with 16 tags.
     - Passes. Before the decisions overlap, seed 1 on the default build gives 9.67 block
       misses per 100 cycles by reads, where the 16 MSHRs wait for the far reads, and 25.00
       by full writes, one decision every 4 cycles (``make test``).

Pipeline model tests
--------------------

Each of these tests replays one counterexample of the pipeline Murphi model (files
``dv/tests/cases/murphi_pipe_*.txt``, whose last line names the test). The model finds
the order, and the test builds the layout and the stalls that give it on the slice with
held far reads, held far B, a stalled near AR channel or busy MSHRs. Every run is
compared with the model like every other run, tag dump after drain included, and the
checks below are made in addition. The hold of every far B keeps a placement with dirty
victims waiting for a victim group, so that it stays in flight as long as the test needs.
Where a test stalls the near AR channel, it first counts the reads that the slice takes
with the channel stalled and then sweeps the number of stalled reads ahead of its own
requests across that depth, so that one round puts the hit in stage 4.

.. list-table::
   :header-rows: 1
   :widths: 22 56 22

   * - Test
     - Drives and checks
     - Status
   * - ``pipe_attach_limit_shared``
     - Two placements in sets with dirty rows, both waiting for a victim group, then 32
       reads of their footprint lines 1 to 15, alternating, with both fills held. No read
       may be answered while the fills are held. Once the far B and then the fills are
       released, every read must be answered within 5,000 cycles. Default build and 64 sets.
     - Passes
   * - ``pipe_attacher_after_retire``
     - With ``T1`` = 1 and ``T2`` = 2, 15 MSHRs busy and every victim group waiting for a
       B, a placement ``P`` with dirty victims, a block miss of another set, 2 to 4 hits
       that cross ``T2`` and fill the update queue, and a read of line 1 of ``P`` that
       crosses ``T2`` too. The block miss can only take the MSHR of ``P`` after it retires,
       and its far read is held. Once the far B are released, the attached read must be
       answered within 4,000 cycles while the block miss is still open. Three rounds,
       default build and 64 sets.
     - Passes
   * - ``pipe_attacher_merged_at_handoff``
     - A miss, a hit of another set and a full write of line 1 of the miss's super-block,
       behind 5 to 11 near reads stalled for 200 cycles, with the write sent before or
       after the hit. The tag dump must hold the write's line dirty, and after other tags
       evict the super-block, a read of line 1 must return the written data in the slice
       and in the model. Fourteen rounds, default build and 64 sets with 16 tags.
     - Passes
   * - ``pipe_lookup_history_set``
     - With ``T1`` = 1 and ``T2`` = 2, keys ``K2`` to ``K5`` of one history set written
       after ``K1``, so that ``K2`` is its oldest way. With every MSHR busy, a block miss
       of another set, a hit of the resident under ``K1`` that crosses ``T2``, 0 to 2 hits,
       and a miss under ``K2``. The miss must fetch the default footprint (lines 0 to 15).
       Three instances, default build and 64 sets.
     - Passes
   * - ``pipe_lookup_reserved_victim``
     - With ``T1`` = 1, ``V`` is the oldest resident of a full row and ``KM`` the oldest
       way of the history set of ``V``'s key. A miss that evicts ``V``, 0 to 3 hits and a
       miss under ``KM``. The first miss must evict ``V``, and the second must fetch the
       default footprint. Four instances, default build, 64 sets with 16 tags and 128
       sets with 32-line super-blocks.
     - Passes
   * - ``pipe_mshr_order``
     - A block miss and, 0 to 4 cycles later, a miss of another set whose fill is held,
       with 15 MSHRs busy. The block miss must be answered within 1,000 cycles while the
       miss waits. Four instances, default build and 64 sets.
     - Passes
   * - ``pipe_placement_after_s4``
     - Under ``MAX_AVG``, sixteen 16-line residents whose ranks make the run of the four
       first ones, which holds ``R``, score highest. A hit of dirty line 1 of ``R`` and a
       64-line miss behind 7 to 14 near reads stalled for 300 cycles. The miss must evict
       the four residents, and the hit must return ``R``'s data. The test prints how many
       misses were traced after the near reads were released. Eight rounds, on 64 and 512
       sets with 16 tags, because with 8 tags no run that holds the most recent resident
       can win.
     - Passes. On the design with one structural decision at a time, 5 of 8 misses are
       traced after the release, and with the overlapped decisions 6 of 8, where the miss
       behind 9 stalled reads also waits for stage 4.
   * - ``dec_stage4_write``
     - A full write hit and a block miss on line 1 of its set right behind it, behind 4 to
       depth - 2 near reads stalled for 60 cycles. In alternate rounds the block miss
       shifts line 2 of a resident with lines 0 and 2 one slot up, or relocates a 1-line
       neighbor from slot 1 to slot 2, so that the move reads the written slot first. The
       written line is read back against the model, and every round must have moved it to
       slot 2. Default build, 64 sets and 64 sets with 16 tags.
     - Passes. With the stage 4 term of a decision's start taken out (mutant m35), the
       moved line returns its old data in the rounds behind 9 stalled reads.
   * - ``pipe_set_held_to_handoff``
     - ``R`` is the oldest resident of a full row. A miss of ``S`` that evicts ``R``, then
       reads of lines 0 and 1 of ``R`` 2 to 7 cycles after it, and in four more instances
       4 to 12 cycles after it with an older placement that waits for a victim group. The
       miss must evict ``R``, and the read of line 0 must be traced as a super-block miss.
       Default build and 64 sets with 16 tags.
     - Passes
   * - ``pipe_decision_update_reserved``
     - With ``T1`` = 3, ``R`` and ``D`` allocated under one key with two used lines each.
       A block miss of line 9 of ``R`` and a hit of line 3 of ``D`` right behind it or 1 to
       2 hits later, both crossing ``T1``, in one instance with every MSHR busy, where the
       hit must be answered while the block miss waits. A later miss under the key must
       fetch lines 0, 2 and 3. Four instances, default build and 64 sets with 16 tags.
     - Passes

The pipeline model tests were run on a merge with the overlapped decision path on every
build of the list except 512 sets with 16 tags, and every run passed. On the design with
one structural decision at a time, every run on the default build and on 64 sets with 16
tags passed, except that ``pipe_decision_update_reserved`` on 64 sets with 16 tags was
run only before its hits were moved off the ID of the held reads. The runs on 64 sets,
on 128 sets with 32-line super-blocks and on 512 sets with 16 tags were not run on that
design.

Near port and hold queue timing tests
-------------------------------------

These tests stall a near channel or hold a fill so that a hit or a held request is still
waiting when a younger decision, the end of a fetch or an SLVERR answer of the same ID
reaches it, and they check from the ports that each round reached that order. Every run is
compared with the model like every other run, tag dump after drain included, except
``fail_behind_hits``, which injects far read errors and so compares no tag dump.

.. list-table::
   :header-rows: 1
   :widths: 22 56 22

   * - Test
     - Drives and checks
     - Status
   * - ``near_stall_then_evict``
     - Under ``MAX_AVG``, a row of eight residents in which the run of a 4-line resident
       of rank 7 and the 64-line resident ``R`` of rank 0 scores highest. Three hits of
       lines 0 to 2 of ``R`` (lines 1 and 2 dirty), 0 to 3 other requests, then a 64-line
       miss that evicts ``R``, or a block miss on line 4 of the 4-line resident that evicts
       ``R`` as its neighbor. The hits are reads with the near AR channel stalled or their
       near R held, or writes with the near AW channel stalled or every near B held. The
       stall lasts 8 to 400 cycles after the miss is traced, and 0 to 2 below the stalled
       depth of requests go ahead of the hits. The hits and the miss must take consecutive
       orders with the chosen distance, the miss must evict ``R``, and the slot of every
       hit must be written by the new layout after the hit's own near access. A round
       reaches the order when the miss is traced before the release and every hit's
       stalled near handshake comes after that trace. At least half the 32 rounds, and
       one round of each of the eight kinds, must reach it. Default build and 64 sets.
     - Passes, with 22 of 32 rounds reaching the order. In the 10 other rounds requests
       go ahead of the hits under a stalled address channel, and the miss is traced
       only after the release.
   * - ``held_at_finish``
     - A 16-line fill with all far reads held, partial writes and reads to lines 1 to 14
       released line by line, then partial writes and reads to line 15 every 1 or 2 cycles
       while its far read is released. Another held fill keeps 0, 20, 28, 31 or 32
       partial writes in the hold queue, and the stream is sized to leave the queue full
       less 0 to 2 entries or over-full. No partial write to line 15 may be acknowledged
       before its far R. Every request must be answered within the watchdog. At least
       half the 20 rounds must hold a request to line 15 at its far R and accept one
       within 4 cycles of it, and at least one round must end the fetch with the hold
       queue full and one with it near full. Default build and 64 sets.
     - Passes
   * - ``fail_behind_hits``
     - A 16-line resident ``H`` and a 16-line fetch ``F`` whose far read of line 3 fails
       (before the reads below are sent, or while they wait) and whose line 15 is held.
       With the near AR channel stalled, or the near R of lines 0 to 2 of ``H`` held,
       hits of lines 0 and 2 on ID A and of line 1 on ID B, 0 to 3 reads on other IDs,
       reads of line 3 of ``F`` on ID A and on ID B, then hits of lines 4 (ID A) and 5
       (ID B). Line 15 is then released, and the stall lasts 8 to 400 cycles after the
       repair step is traced. The reads of line 3 must be answered SLVERR by the model and
       at the port, the hits OKAY, and each round must give one far read error and one
       repair step. The order per ID is taken from the responses themselves, each matched
       by its code and data to exactly one request, and it must be the acceptance order. A
       round reaches the order when both reads of line 3 are accepted, and the repair step
       is traced, before the stalled near handshake of every older hit of their ID. At
       least half the 16 rounds, and one round of each of the four kinds, must reach it.
       Default build and 64 sets.
     - Passes, with 16 of 16 rounds reaching the order. A read of line 3 sent after its
       far read failed is answered only once the fetch ends, which is why line 15 is
       released during the stall.

Unit tests
==========

``make test-unit`` builds and runs every folder under ``dv/unit``, and every unit
testbench passes. ``make test-ref`` runs the reference model self-test and its hole-slot
run.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Testbench
     - Checks
   * - ``csr``
     - Reset values and access types, markers held until accepted, the maintenance walk,
       error capture, counters against a model and tag-debug reads, ``NEAR_BATCH`` and its
       output, the ``ROW_SW_RD``, ``ROW_SW_WR`` and ``REPAIRS`` counters, PSLVERR on a write
       to every counter, and the elaboration check of the geometry range
   * - ``front_end``
     - Acceptance order, AR and AW alternation, write data and buffer reservation under
       random backpressure
   * - ``resp_sched``
     - Per-ID R and B order, the R output bypass, illegal bursts, one beat per cycle and
       reads answered through the copy port
   * - ``predictor``
     - Reset walk, lookups and updates in order, one update per cycle alone and with
       lookups in between, replacement of the least recent way, reads of a row in its write
       cycle, lookups behind unwritten updates of their set (hit, eviction and new
       footprint, back to back and with a full queue), the two-cycle lookup latency, and
       the update queue's reserved records filled out of order and written in order
   * - ``victim_sel``
     - The worked example of Efficient Memory Architecture Design for Emerging
       Technologies, Figure 2.2, then random placements and block misses against a model
   * - ``victim_sel_props``
     - The proof properties as SVA on 40,000 requests without the proof cuts
   * - ``miss_engine``
     - Random operations of every kind until a set number retire, with far reads, moves
       and CAM hits checked against a model, 3% injected far read errors with their
       repair records, repair steps and failed-line answers, and far read look-ups that
       answer wait while an older live group of the super-block exists. Every line-in-place
       report is checked against the move or fill that caused it, and at ``op_ready`` the
       reported lines must equal the lines the operation places. Deferred fills are placed
       1 to 20 cycles after their allocation in nine directed cases, a phase of sparse
       random fills and the random operations, with far data returning before and after
       the placement. A deferred MSHR must not write a fill, report a line, raise
       ``op_ready`` or retire before its placement, and each fill must land at the
       placement start plus its offset. The set chain entry must come with the placement,
       in decision order with the other operations of the set. On a quiet engine, a
       deferred MSHR placed 11 or more cycles after its allocation must have offered a far
       read by then. Two more directed cases place four deferred fills only after all their
       far data is parked (120 lines), and stall the near side while four 64-line fills
       fetch, which must take all 160 far read buffer entries. Every victim group is
       checked for the failed lines it must drop. Random full writes and taken groups
       check that a failure arriving after the first eviction of its super-block is sent
       to that group only, and only when no full write or refetch decided before the
       group had defined the line. Every coverage minimum is printed with its count, and the plusargs
       ``+skip_cases``, ``+skip_park``, ``+skip_stall``, ``+skip_fills`` and
       ``+skip_random`` leave out a phase so that its minimums can be seen to fail
   * - ``hold_queue``
     - Release order and stability under random ``op_ready`` and a full pool, SLVERR
       releases of failed lines and full writes that end a failure, and per-line release by
       line reports against a model, including two MSHRs moving one line and a relocated
       neighbor with the same line index, the ready of the input register against the
       free entries, and line reports in each cycle from the take to after the look-up
   * - ``attach``
     - Attach or pass of every held request against a model (fetched line, arrival, write
       seen, the demanded read in its allocation cycle), copy data and SLVERR answers,
       copies sharing the near fill read, far read buffer reads only in free cycles, and
       pins, with the entry's data overwritten at unpin
   * - ``set_chain``
     - Age order of random allocations and completions per set
   * - ``near_sched``
     - Per-slot order and read data under same-slot conflicts, then conflict-free
       throughput from one producer. Two grants per cycle in round-robin order, checked
       against a model of the pointer, with two producers offering reads and writes every
       cycle, all four producers busy on eight slots, and a write and a read of one slot
       offered in one cycle in both grant orders. An independent model checks every issue for the row preference, the
       run limit (8, 4 with a hot row, 1, 0, and 2 changed to 16 under traffic), oldest
       first, the wait bound of 8 times the limit minus 1 issues, and the row-switch
       pulses
   * - ``far_sched``
     - Far read buffer accounting and data, write data from the write-back buffer, the
       outstanding limit, and every read and write error reported once, including read
       and write errors in the same and in consecutive cycles. Forwarded copies from the
       write-back buffer beside R beats and far write data, where every copy must still be
       made while far writes are offered in every cycle. Pinned entries copied and freed
       by the later of the near read and the unpin. Far writes offered in every cycle with
       the far port always ready, where fewer than 1% of the offers may be refused
   * - ``wb_engine``
     - Random victim groups of three tags in two sets, B in any order, far read look-ups
       against earlier snapshots of the live groups, far write order and data per line,
       and forwarded data taken from the youngest older record. Late far read failures
       name one group that waits behind an older group of its set, and the line must be
       dropped from that group only while other records of the same line still write it.
       Three directed bursts follow, each handed while the chain holds the groups. In the
       first, 14 groups of 14 sets, a third of them of one line, must read out one line in
       every cycle from the first near read to the last while the near port is always
       ready. The second reads out 12 groups of one set in turn, and the third 14 groups
       of three sets under a slow near port. In every phase the chain release and
       ``grp_read`` of a group must come exactly one cycle after the near handshake of its
       last line, never before it.

Murphi cases
============

Each counterexample of the Murphi models is written up as a test case in
``dv/tests/cases``. The table gives the top-level test that covers the same scenario.

.. list-table::
   :header-rows: 1
   :widths: 36 18 46

   * - Case
     - Model fault
     - Top-level coverage
   * - ``murphi_r1_line_moved_twice``
     - Message 1, pipeline 3
     - ``r1_two_ops_one_line``
   * - ``murphi_r2_merge_past_victim``
     - Message 2
     - ``r2_merge_flush``
   * - ``murphi_r3_far_read_own_victim``
     - Message 3
     - ``r3_own_victim``
   * - ``murphi_r4_full_write_far_order``
     - Message 4
     - ``m1_full_write_far_order``, and ``r4_two_records`` with far reads
   * - ``murphi_held_write_overtaken``
     - Message 5
     - ``c1_overtake``
   * - ``murphi_frb_out_of_order_deadlock``
     - Message 6
     - ``c3_frb_deadlock``
   * - ``murphi_pipe_lookup_same_cycle``
     - Pipeline 1
     - ``pipe_lookup_same_cycle``
   * - ``murphi_pipe_retire_after_lookup``
     - Pipeline 2
     - ``pipe_retire_after_lookup``
   * - ``murphi_pipe_s1_bypass``
     - Pipeline 4
     - ``pipe_s1_bypass``
   * - ``murphi_pipe_update_reserved``
     - Pipeline 5
     - ``d1_update_slot``
   * - ``murphi_pipe_policy_captured``
     - Pipeline 6
     - ``d5_policy_marker``
   * - ``murphi_pipe_nonattacher_waits``
     - Pipeline 7
     - ``pipe_lookup_resident``, ``placement_overlap``
   * - ``murphi_pipe_attach_merge``
     - Pipeline 8
     - ``pipe_lookup_footprint``, ``placement_overlap``
   * - ``murphi_pipe_decision_holds_set``
     - Pipeline 9
     - ``bm_overlap``, ``decision_overlap``
   * - ``murphi_pipe_decision_update_reserved``
     - Pipeline 10
     - ``pipe_decision_update_reserved``, and ``decision_overlap`` by chance
   * - ``murphi_pipe_decision_after_s4``
     - Pipeline 11
     - ``dec_stage4``, and ``dec_stage4_write`` with a full write in place of the read, which
       fails on mutant m35
   * - ``murphi_pipe_decision_placement_exclusive``
     - Pipeline 12
     - ``placement_block_miss``, ``decision_overlap``, ``placement_overlap``
   * - ``murphi_pipe_set_held_to_handoff``
     - Pipeline 13
     - ``pipe_set_held_to_handoff``
   * - ``murphi_pipe_mshr_order``
     - Pipeline 14
     - ``pipe_mshr_order``
   * - ``murphi_pipe_lookup_history_set``
     - Pipeline 15
     - ``pipe_lookup_history_set``
   * - ``murphi_pipe_lookup_reserved_victim``
     - Pipeline 16
     - ``pipe_lookup_reserved_victim``
   * - ``murphi_pipe_attacher_merged_at_handoff``
     - Pipeline 17
     - ``pipe_attacher_merged_at_handoff``
   * - ``murphi_pipe_attach_limit_shared``
     - Pipeline 18
     - ``pipe_attach_limit_shared``
   * - ``murphi_pipe_placement_after_s4``
     - Pipeline 19
     - ``pipe_placement_after_s4``
   * - ``murphi_pipe_attacher_after_retire``
     - Pipeline 0 (attacher after retirement)
     - ``pipe_attacher_after_retire``
   * - ``murphi_pipe_lookup_reused_mshr``
     - Pipeline 0 (finding)
     - ``m5_reuse``, which fails on mutant m36 through an assertion
   * - ``murphi_pipe_attach_behind_block_miss``
     - Pipeline 3 (finding)
     - ``pipe_attach_behind_block_miss``
   * - ``murphi_pipe_update_queue_attacher``
     - Pipeline 3 (finding)
     - ``pipe_update_queue_attacher``
   * - ``murphi_msg_refetch_write_repair``
     - Message 8
     - ``r6_refetch_partial_write``

The three findings of Ordering Models, section Findings, are covered as follows. The
ordering of far writes after full-write allocations is ``m1_full_write_far_order``, the
stage 3 lookup in the cycle of the allocation is ``pipe_lookup_same_cycle``, and the
lookup hit on an MSHR that retires is ``pipe_retire_after_lookup``.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Drives and checks
     - Status
   * - ``m1_full_write_far_order``
     - With an empty default footprint, a full write allocates line 3 of ``Y``, a
       super-block miss evicts ``Y`` while the far B of its write-back is held for 300 to
       900 cycles, a second full write allocates the line again without a far read, and a
       flush evicts it. Far memory must end with the second data, and the far model fails
       the run if two writes of the line are outstanding together. At least two of the
       four rounds must decide the second allocation while the first write-back is open.
     - Passes
   * - ``pipe_lookup_same_cycle``
     - A read miss and a write of its line, a write miss and a read of its line, and a
       block miss and a write of its line, each pair accepted in consecutive cycles (at
       least 8 of 12 pairs must be), then a read of the line
     - Passes
   * - ``pipe_retire_after_lookup``
     - A read miss on ``S``, a read of ``T`` in its set, and a second read of ``S`` swept
       cycle by cycle over the 96 cycles before the measured miss latency. The sweep must
       include second reads answered after the fill and second reads answered as hits.
     - Passes
   * - ``pipe_s1_bypass``
     - Two reads of one absent super-block accepted 1 to 5 cycles apart, four times each.
       The trace must show one super-block miss per pair, and ``HITS`` is compared.
     - Passes
   * - ``pipe_attach_behind_block_miss``
     - A super-block miss in set ``s`` with its fill held, a block miss of ``S0`` in set
       ``t`` and a read of a footprint line of the placement, sent 0 to 3 cycles apart in
       six pairs of sets. The block miss must be answered while the fill is held, the
       read of the placement must not be, and after the release every read completes and
       the placed super-block holds lines 0 and 1. Runs on the default geometry and on 64
       sets.
     - Passes
   * - ``pipe_update_queue_attacher``
     - With thresholds 1, 2 and 3, a super-block miss that evicts a dirty resident and
       has its fill held is followed by 32 hits in 16 other sets that each cross a
       threshold, mixed with eight reads of the placement's footprint lines, in three
       rounds. Every hit must be answered while the fill is held, and only the reads of
       the placement stay open. Later misses under each key must fetch the vector of its
       level 3 update, including the placement's own key. Runs on the default geometry and
       on 64 sets.
     - Passes

Cover points
============

Every cover point is a SystemVerilog ``cover property`` named ``cp_<area>_<point>``. The
points are kept in bind files under ``dv/cover``, one file for each module they are bound
into, and each file reads the signals of that unit. Points that combine several units are
bound into ``plc_slice``. ``dv/cover/cover.f`` lists the files and ``dv/tb/tb.f`` includes
it, so every top-level build contains them. They are counted only when the testbench is
built with ``--coverage-user``. A point counts the clock edges at which its event holds
outside reset, except the two reset points, which count resets.

A coverage run must reach every point below in the regression. ``make coverage`` reads
every point named ``cp_*`` from the merged coverage data, prints its count and fails on a
count of 0. Note that a failing run ends at ``$fatal`` and writes no coverage data, so the
runs listed as known failures add nothing to the counts.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cover point
     - Event
   * - ``cp_decision_read_hit``
     - A read hit leaves stage 3
   * - ``cp_decision_write_hit``
     - A write hit leaves stage 3
   * - ``cp_decision_block_miss_grow``
     - A block miss is decided as a grow into the hole after its super-block
   * - ``cp_decision_block_miss_relocate``
     - A block miss is decided as a relocation of the neighbor
   * - ``cp_decision_block_miss_evict``
     - A block miss is decided as an eviction of the neighbor
   * - ``cp_decision_miss_empty_set``
     - A super-block miss is placed in a set with no resident
   * - ``cp_decision_miss_free_tag_hole``
     - A super-block miss is placed in a gap, with a tag free and at least one
       resident, and evicts nothing
   * - ``cp_decision_miss_evict_lru_expand``
     - A super-block miss evicts residents under LRU_EXPAND
   * - ``cp_decision_miss_evict_max_avg``
     - A super-block miss evicts residents under MAX_AVG
   * - ``cp_decision_miss_evict_max_min``
     - A super-block miss evicts residents under MAX_MIN
   * - ``cp_placement_resident_wraps``
     - The victim selector is asked to place a miss in a set where a resident runs past
       slot 255
   * - ``cp_placement_relocation_wraps``
     - A relocated neighbor is given a new start from which it runs past slot 255
   * - ``cp_placement_run_every_resident``
     - Under MAX_AVG or MAX_MIN, with no gap taken, a candidate run holds every
       resident of the set
   * - ``cp_placement_max_avg_tie``
     - Two candidate runs have the same mean rank under MAX_AVG
   * - ``cp_placement_max_min_tie``
     - Two candidate runs have the same smallest rank under MAX_MIN
   * - ``cp_predictor_table_hit``
     - A predictor lookup hits
   * - ``cp_predictor_table_miss``
     - A predictor lookup misses
   * - ``cp_predictor_rank3_replaced``
     - An update of a new key is merged into a row whose four ways are valid, so the
       rank-3 way is replaced
   * - ``cp_predictor_early_update_first_threshold``
     - A hit or an attached request raises the level of its super-block to 1
   * - ``cp_predictor_early_update_second_threshold``
     - A hit or an attached request raises the level of its super-block to 2
   * - ``cp_predictor_early_update_third_threshold``
     - A hit or an attached request raises the level of its super-block to 3
   * - ``cp_predictor_early_update_then_eviction``
     - The decision accepted right after an early update evicts the super-block of that
       update
   * - ``cp_holding_pending_line``
     - A stage 4 request is inserted into the hold queue because its line is pending
   * - ``cp_holding_behind_held``
     - A request is inserted into the hold queue while an older request to its line
       waits there
   * - ``cp_holding_younger_mshr``
     - A stage 3 lookup finds two or more live MSHRs that move its line
   * - ``cp_holding_stage4_retired_hit``
     - A stage 4 request found pending at the lookup goes to the near scheduler as a
       hit, because its MSHR has retired
   * - ``cp_handoff_decision_waits_receiver``
     - A one-step decision is done but waits for the MSHR pool, the write-back engine
       or the hold queue
   * - ``cp_handoff_mshr_waits_group``
     - A busy MSHR that fetches no line has not raised ``op_ready`` and waits in the
       set chain behind a victim group
   * - ``cp_handoff_far_read_waits_group``
     - A far read waits for the read-out of an older victim group that holds its line
   * - ``cp_near_pass_other_slot``
     - A queued near operation is issued while an older one of another slot stays in
       the queue
   * - ``cp_near_kept_own_slot``
     - A queued near operation waits behind an older operation of its own slot
   * - ``cp_near_read_after_write``
     - A near read is delayed behind a near write of its slot (``RAW_WAITS``)
   * - ``cp_tag_bank_write_buffered``
     - A tag write meets a read of its bank and goes to the write buffer
   * - ``cp_tag_bank_read_refused``
     - Stage 1 refuses a request because the write buffer of its bank could fill
   * - ``cp_full_mshrs``
     - All 16 MSHRs are busy
   * - ``cp_full_victim_groups``
     - All 16 victim groups are live
   * - ``cp_full_hold_queue``
     - All 32 hold queue entries are valid
   * - ``cp_full_write_data_buffer``
     - All 32 write-data buffer entries are in use
   * - ``cp_full_response_buffer``
     - All 256 response buffer entries are in use
   * - ``cp_full_far_read_buffer``
     - All 160 far read buffer entries are in use
   * - ``cp_full_write_back_buffer``
     - All 192 write-back buffer entries are in use
   * - ``cp_full_move_buffer``
     - All 16 move buffer entries are in use
   * - ``cp_full_near_queue``
     - All 8 near scheduler queue entries are valid
   * - ``cp_full_near_reads``
     - 64 near reads are outstanding
   * - ``cp_full_near_writes``
     - 64 near writes are outstanding
   * - ``cp_maintenance_flush_none``
     - A flush step evicts nothing
   * - ``cp_maintenance_flush_one``
     - A flush step evicts one resident
   * - ``cp_maintenance_flush_several``
     - A flush step evicts two or more residents
   * - ``cp_maintenance_invalidate_none``
     - An invalidate step evicts nothing
   * - ``cp_maintenance_invalidate_one``
     - An invalidate step evicts one resident
   * - ``cp_maintenance_invalidate_several``
     - An invalidate step evicts two or more residents
   * - ``cp_maintenance_flush_waits_victims``
     - A flush has decided its last step and stays busy for a victim group of a
       decision other than a maintenance step
   * - ``cp_maintenance_step_under_traffic``
     - A maintenance step leaves stage 3 with an upstream access in stage 2 or a hit in
       stage 4
   * - ``cp_maintenance_debug_read``
     - A tag-debug read passes stage 3
   * - ``cp_request_illegal_read_length``
     - A read with ARLEN above 0 is accepted
   * - ``cp_request_illegal_write_beats``
     - A W beat after the first of an illegal write is dropped
   * - ``cp_request_exclusive``
     - A read or write with AxLOCK set is accepted
   * - ``cp_request_policy_marker_traffic``
     - A ``POLICY`` marker passes stage 3 with an upstream access in stage 2 or a hit
       in stage 4
   * - ``cp_request_threshold_marker_traffic``
     - The same for a ``THRESH`` marker
   * - ``cp_request_footprint_low_marker_traffic``
     - The same for a ``DEFAULT_FP_LO`` marker
   * - ``cp_request_footprint_high_marker_traffic``
     - The same for a ``DEFAULT_FP_HI`` marker
   * - ``cp_backpressure_rready_low``
     - RVALID is high and RREADY low while an MSHR is busy
   * - ``cp_backpressure_bready_low``
     - BVALID is high and BREADY low while an MSHR is busy
   * - ``cp_reset_during_traffic``
     - ``rst_ni`` falls while an MSHR is busy or a read awaits its R
   * - ``cp_reset_during_walk``
     - ``rst_ni`` falls while the tag and history array walk after an earlier reset is
       running
   * - ``cp_error_near_read``
     - A near read error is reported to the CSR block
   * - ``cp_error_near_write``
     - A near write error is reported to the CSR block
   * - ``cp_error_far_read``
     - A far read error is reported to the CSR block
   * - ``cp_error_far_write``
     - A far write error is reported to the CSR block
   * - ``cp_error_second_while_captured``
     - An error is reported while an earlier one is still captured
   * - ``cp_error_interrupt_enabled``
     - An error is reported with the error interrupt enabled
   * - ``cp_error_far_read_repair``
     - The repair step of a failed far read is decided

``cp_placement_run_every_resident`` cannot be reached in the shipped builds. A run from
resident ``i`` that holds every other resident spans 256 minus the size of prev(``i``),
which is at least 192 slots because a resident holds at most 64 lines. That span already
covers any miss, so the run closes before it takes prev(``i``). With a single resident, a
tag is free and the gap of at least 192 slots fits, so no run is scored. The point stays
in the list and is reported with a count of 0.

The test below reaches the points that the other tests leave at 0. Every request in it is
checked against the reference model like in any other test.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Drives and checks
     - Status
   * - ``cover_limits``
     - With RREADY low, 272 read hits are sent, and exactly 256 must be accepted with
       none answered until RREADY returns. Read hits behind a near read latency of 400
       cycles must reach 64 near reads outstanding, and read misses behind a near write
       latency of 400 cycles must reach 64 near writes. Four dirty 64-line super-blocks
       are then evicted from full rows while far B is delayed by 3,000 cycles, which
       fills the write-back buffer, and every dirty line must be written back.
     - Passes
