=============
Design Review
=============

The plan of the slice was reviewed before design work by reviewers who had only the
requirements and the plan, and the revised plan was reviewed a second time in the same
way. Rows R1 to R11 come from the first review and rows S1 to S6 from the second. Rows D1
to D5 come from the review of the two-step super-block miss decision. Rows M1 to M10 are
faults that the Murphi models and the tests found after both reviews, in the
implementation or, in M7 to M10, in a model. Rows O1 to O7 come from the review of
overlapped structural decisions (two placements and a decision entry in flight), row O8
from its implementation, and rows O9 to O21 from a second review of its design text. Each
row gives the failing case, its severity, the fix in the design or the reason for none,
and the test or run that covers it with its outcome. Tests are named by their testbench
names, and the Murphi models run with ``make model``. A failing test that is marked listed
is a known issue in ``known_failures.txt``. Later work that changes the architecture is
reviewed the same way and adds rows here. Rows W1 to W6 come from the review of the
pipelined victim read-out, and W7 and W8 from its measurement. Rows F1 to F3 are far read
error answers that depended on when a failing far read returned, found after the
implementation. Rows T1 to T4 come from the re-timing that keeps the near scheduler's ready,
the attach decision and the hold queue insert off the paths between units, and from its
review.

.. list-table::
   :header-rows: 1
   :widths: 5 35 12 33 15

   * - Row
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - R1
     - A fill M1 has line 8 of ``S`` pending and a read Ra held on it. A block miss,
       chained behind M1 as M2, shifts line 8 up one slot, and a read Rb is held on the
       same pending bit. M1 reports line 8 in place and releases both, and Rb reads the
       new slot before M2 has moved the line there. If M2 keeps the bit set instead, Ra
       is never released and M1, M2 and Ra wait for each other.
     - Stale data or deadlock
     - The hazard CAM has an entry per super-block per operation, two per MSHR. A held
       request is tagged with the youngest MSHR that moves its line and is released only
       by that MSHR.
     - ``r1_two_ops_one_line`` and ``r1_held_both`` pass. Both Murphi models find the case
       with the rule taken out.
   * - R2
     - ``S`` is filling in M1. A flush step evicts dirty ``V`` after ``S`` and creates
       a victim record chained behind M1. A block miss on the top line of ``S`` grows
       into the old slot of ``V`` and merges into M1, which fills the slot before the
       record reads it out. The record then writes the line of ``S`` to the far address
       of ``V``.
     - Data loss and far memory corruption
     - The plan allowed a merge only when nothing in the set is younger than the MSHR.
       The design never merges a block miss into an older MSHR. Every block miss takes a
       new MSHR chained behind the older operations of its set. The merge cannot
       happen.
     - ``r2_merge_flush`` passes. The message model finds the case with the rule taken
       out.
   * - R3
     - ``N`` is filling a 48-line footprint and a write to line 40 of ``N`` is held. A
       block miss on ``S`` evicts ``N``. The far read of line 40 waits for the victim
       record of ``N``, the record waits for the MSHR of ``N`` in the chain, and that
       MSHR waits for line 40.
     - Deadlock
     - A far read looks up only the victim records of groups that were live when its own
       MSHR was allocated, so the eviction of its own allocation never blocks it. The
       miss engine asserts that no look-up result comes from a younger record.
     - ``r3_own_victim`` passes with that assertion. The message model reports a
       deadlock with the rule taken out.
   * - R4
     - ``Y`` is evicted with line ``X`` dirty (D1), and its record waits. ``X`` is read
       again, forwarded D1, written with D2 and evicted again by a flush. A later read of
       ``X`` is forwarded D1 from the older record, and the two far writes of ``X`` can
       complete as D2 then D1.
     - Stale data and data loss
     - A far read uses only the youngest record decided before its MSHR that still has
       the line to write, forwarded from the write-back buffer or after the read-out. The
       write-back engine issues the far writes of one line in decision order, each after
       the B of the one before, and asserts it. See Porgy-LLC Slice Design, section
       Write-back engine.
     - ``r4_two_records`` passes on both seeds with the far model reordering writes and
       the line-order assertion of the write-back engine. ``forward_wbb`` passes and sees
       ``FAR_FORWARDS`` count. The ``wb_engine`` unit test fails when the write order is
       removed or the oldest record is used.
   * - R5
     - ``S`` is evicted by a miss and its record waits in the chain. A flush over the
       range of ``S`` then finds nothing resident and clears busy while a dirty line of
       ``S`` is still only in the row.
     - Data loss after software trusts the flush
     - Busy clears only when every victim group decided before the last step of the walk
       has its far B responses.
     - ``r5_flush_busy`` passes on both seeds.
   * - R6
     - The far read of line 7 of a 16-line super-block fails and the line is dropped.
       Lines 8 to 15 then map one slot lower and return wrong data with OKAY, and the old
       top slot, still dirty, becomes a hole that the next placement overwrites.
     - Wrong data and data loss
     - A far read error never drops a line. Requests to the failed line decided before the
       repair are answered SLVERR, and an ordered repair step evicts the whole
       super-block. The MSHR frees itself into a repair record per MSHR index, so no
       request that waits for an MSHR can block the repair. The rules are in Porgy-LLC
       Slice Interface, section Errors. Every eviction, not only the repair, drops the
       write-back of a failed line that no full write replaced. The write-back engine
       looks up the failures of each victim when it takes a victim group, and a failure
       that arrives later clears the line from the first group that evicted the
       super-block after the miss (M6). A later miss that fetches the failed line again
       gives it defined data, so evictions and the repair then write it back.
     - ``err_far_read``, ``r6_evict_failed``, ``r6_evict_full_write``,
       ``r6_refetch_dirty`` and ``r6_refetch_partial_write`` pass. ``r6_evict_failed`` fails on the
       design without the drop, with line 7 written back once. The ``miss_engine`` unit
       test injects 3% far read errors and checks the records, repairs, failed-line
       answers and the drops of random victim groups.
   * - R7
     - With 0.9 dirty lines per cycle held for a 41-cycle near read and a 150-cycle far
       write, the write-back buffer needs about 172 entries. The planned 32 entries carry
       0.17 lines per cycle.
     - Far read target missed on dirty streams
     - The write-back buffer has 192 entries.
     - ``miss_stream`` passes on its checked figure. ``miss_stream_dirty`` reaches 0.889
       busy, listed as a known issue, limited by the predictor lookup of every fresh hint
       (O22). With the placement path of the single decision entry it reached 0.800, with
       about 151 entries busy on average at 0.76 lines per cycle.
   * - R8
     - Reads served through the near port after their fill live about 240 cycles. At one
       super-block miss per 17.8 cycles that needs about 207 response buffer entries
       against the planned 128.
     - Far read target missed
     - The response buffer has 256 entries. A read attached to a pending line is answered
       by a copy from the far read buffer into its reserved entry when its line arrives,
       and other held requests are released as soon as their own line is placed.
     - ``miss_stream`` and ``miss_stream_fp`` pass, the footprint stream at 0.941 busy on
       2,048 and on 64 sets.
   * - R9
     - The hit latency split had no slack and counted the registered read of the
       response buffer as free, which gives 49 to 50 cycles against 48.
     - Hit latency target missed
     - The cycle budget is fixed in Porgy-LLC Slice Design, section Budgets. A near R beat that heads its
       ID goes straight to the R output register, which gives near latency + 7.
     - ``hit_stream`` passes with 46 cycles on an idle slice, and a mean of 46.0 and a
       maximum of 48 under load.
   * - R10
     - The rule for a reachable hole-slot figure was wrong both ways. Equal 30-line
       footprints leave 6% holes at 8 tags, equal 52-line footprints leave 19%, and a
       mix of 20, 40 and 60 lines gave 10.6% on the placement rule.
     - Target unreachable or met trivially
     - The workload is fixed in Porgy-LLC Slice Interface, section Hole-slot workload,
       as three classes of 16, 32 and 64 lines. The reference model gives 6.36% on it.
     - ``holes`` passes at 6.36%, equal to the reference model at every sample.
   * - R11
     - Because near AXI does not order a read against a write, a read hit right after a
       write to the same line waits about 40 cycles for the near B of the write.
     - Hit latency beyond the target for that access
     - Not changed. Forwarding strobed bytes from the write-data buffer would add a merge
       path and a third reader of that buffer. The latency target is defined for hits
       with no write in flight to the line, and these waits are counted in
       ``RAW_WAITS``.
     - ``r11_raw`` passes. It checks the wait, the data and the counter.
   * - S1
     - A write W1 to a line of neighbor ``N`` is held while ``N`` is relocated. The move
       reports the line in place while a younger request to it is in stage 4, which then
       sees a plain hit and reaches the near scheduler before W1. A younger read returns
       the data from before W1, or a younger write is overwritten by W1.
     - Stale data or lost write
     - A CAM entry lives until its MSHR retires, and an MSHR retires only once none of
       its requests is left in the hold queue. The younger request still finds the line
       pending, is held behind W1 and is released after it in age order.
     - Handled. ``c1_overtake`` passes, and the message model finds the case when the
       CAM entry is dropped at ``op_ready``.
   * - S2
     - A master holds RREADY low after 16 read misses, and each demanded line pins its
       far read buffer entry and MSHR until the R transfer. A 17th miss stalls the tag
       pipeline and both memory ports go idle. If MSHRs are freed earlier, the pins
       accumulate and block every far read instead.
     - Deadlock, memory ports stalled by upstream backpressure
     - All read data goes through the response buffer entry reserved at acceptance. No
       far read buffer entry or MSHR waits for RREADY.
     - Handled. ``c2_rready_low`` passes.
   * - S3
     - A fill P is in flight in a set, and a flush evicts ``A`` whose line a0 is dirty.
       A read of a0 allocates MSHR O, whose far read waits for the read-out of a0.
       Younger misses in the set with 64-line footprints take all 160 far read buffer
       entries and can only drain after O. O then finds no free entry.
     - Deadlock
     - Far read buffer entries are reserved in MSHR allocation order. An MSHR reserves
       one at a time and only after every older MSHR has reserved all its far reads. O is
       therefore served before the younger misses.
     - Handled. ``c3_frb_deadlock`` passes, and the message model reports a deadlock
       with the rule taken out.
   * - S4
     - A stream that reads its footprint lines spends 16 pipeline cycles per super-block
       miss. With the 8-cycle decision stall that is 24 cycles per 16 far reads, or 67%
       busy against the 90% target, which leaves only 1.8 stall cycles per miss.
     - Far read target missed
     - Partly handled. A super-block miss is allocated at stage 3 in its own cycle, and a
       placement unit finishes its layout while requests to its footprint lines attach
       and requests to other sets pass. Block misses, maintenance and repair steps are
       decided off the main path and hold only their set. The footprint stream still
       takes 20
       pipeline cycles per super-block where 17.8 are allowed, and the dirty-victim
       stream about 39. Listed as a
       known issue.
     - ``miss_stream`` passes at 0.989 busy on the pure miss stream.
   * - S5
     - Sixteen read misses hold every MSHR and every far read fails. A 17th miss waits in
       the pipeline for an MSHR, and the repair steps queue behind it. Keeping the MSHRs
       hangs the slice, and freeing them at the error lets a read decided before the
       repair return old slot contents with OKAY.
     - Hang, or wrong data with OKAY
     - A failed MSHR frees itself into a repair record, one per MSHR index, once it has
       finished, and requests to the failed line are answered SLVERR until a full write or
       the repair. No other resource waits for a repair step, so no request that waits
       for an MSHR can block one (see R6).
     - ``s5_error_mshrs_full`` passes.
   * - S6
     - A full write to a line that a super-block miss is still fetching is answered OKAY
       at once. The far read of that line then fails, and the repair writes back only
       the other dirty lines and drops the acknowledged write.
     - Loss of an acknowledged write
     - Handled as in D3.
     - ``s6_full_write_failed_fill`` passes.
   * - D1
     - Residents V in set s and D in set t share key K. Miss B in set s is allocated and will
       evict V. A read of D passes stage 3 a cycle later and queues an early update of K,
       and B's placement then queues V's eviction update of K. The table ends with V's
       vector, and the model with D's.
     - Footprints, layouts and tag dumps diverge from the model
     - The allocation reserves a record in the update queue, which the placement fills
       with its eviction updates. The queue writes in order and stops at an unfilled
       record, so an early update decided after the allocation queues behind it.
     - ``early_evict``, ``marker_traffic``, ``d1_update_slot`` and ``placement_overlap``
       pass against the model. ``d1_update_slot`` accepts the read of D 0 to 12 requests
       behind B, and its first instance one cycle behind it. The ``predictor`` unit test
       fills reserved records out of order.
   * - D2
     - A partial write PW, a read R1 and a full write FW attach to pending line X in that
       order. If FW discarded the far data, PW would merge into the old slot contents and
       R1 would return stale bytes.
     - Stale data or hang
     - A full write never discards the fill. Every write attached to a pending line waits
       for the fill and is applied in decision order.
     - ``pending_merge`` passes.
   * - D3
     - A full write FW to pending line X is acknowledged, and the far read of X then
       fails. A repair that writes back only the other dirty lines loses FW.
     - Loss of an acknowledged write
     - A full write replaces the failed data, stays dirty and is written back by the
       repair. Only requests decided before it get SLVERR. A partial write to the failed
       line decided before the repair and before any full write gets SLVERR on B and
       changes no data, and the repair does not write that line back.
     - ``s6_full_write_failed_fill``, ``err_far_read`` and ``d3_full_write_failed`` pass.
   * - D4
     - Under one requester hint, the footprint read of M1 crosses a threshold at c+15,
       and M2, which read its history row at c+14, must read it again. With the two-step
       cost that is 16 cycles for every 19, or 0.84 busy.
     - Far read target missed
     - Lookups bypass the queued and in-flight updates of their history set, including
       their effect on the in-set replacement, so a lookup never re-reads a row and never
       waits for a table write. Early updates queue behind a placement's record without
       stalling stage 3. A lookup made while a placement's record is still unfilled waits
       for it, because the record's keys are not known yet.
     - The ``predictor`` unit test checks lookups behind unwritten updates.
       ``d4_stale_row`` passes with the crossing read accepted right before and right
       after the next miss. ``miss_stream_fp`` passes at 0.941 busy.
   * - D5
     - Under MAX_MIN a 64-line miss in set s is allocated, and a marker selecting
       LRU_EXPAND passes stage 3 a cycle later. The placement then reads LRU_EXPAND and
       evicts other residents than the model.
     - Victim and tag dump mismatch
     - The placement asks the victim selector in the allocation cycle with that cycle's
       policy and keeps that cycle's thresholds.
     - ``marker_traffic`` passes with a policy marker right behind misses.
       ``d5_policy_marker`` passes with POLICY, THRESH and DEFAULT_FP_LO markers 0 to 8
       requests behind misses, and with a POLICY marker one cycle behind one.
   * - M1
     - A full write to an absent line with a one-line footprint issues no far read, so
       its MSHR never waited for the older victim groups of its super-block. Two
       write-backs of one line could then be outstanding together and complete out of
       order.
     - Far memory keeps the older data
     - The write-back engine issues the far writes of one line in decision order, each
       after the B of the one before, so the MSHR of the full write needs no wait.
     - ``r4_two_records`` and ``m1_full_write_far_order`` pass. The message model finds
       the case with the rule taken out.
   * - M2
     - An MSHR retires between the CAM lookup of a request at stage 3 and its hold insert
       at stage 4, and the request is held on a dead MSHR. A first fix that kept the MSHR
       from retiring while such a request waited deadlocked against a hold queue filled
       by a younger MSHR of the same set.
     - Hang or stale data
     - The MSHR may retire. A stage 4 request whose MSHR is no longer busy is sent to the
       near scheduler as a hit, because its line is in place.
     - The pipeline model, the miss engine unit test, ``random`` and the review tests
       pass.
   * - M3
     - A decision raised its hold hand-off before the hold queue was ready and could then
       withdraw it.
     - Assertion failure, lost held request
     - The MSHR, victim group and hold hand-offs of a decision are raised together, and
       only when every receiver is ready.
     - ``illegal`` seed 2 (``PLC_SETS=64``), which had hit the stability assertion of the
       hold queue, passes.
   * - M4
     - Each memory scheduler reported its errors on one port with a one-entry holding
       register. Read and write errors arriving together on back-to-back cycles
       overflowed it, and a write error was dropped.
     - Error counters and capture miss events
     - Read and write errors have a port each, registered straight from the response.
     - The far scheduler unit test, which injects read and write errors in the same and in
       consecutive cycles, passes. ``err_near_write`` and ``err_far_write`` pass.
   * - M5
     - A request found MSHR M at the stage 3 lookup and then waited in stage 4 for the
       near port. M retired, and a younger block-miss decision, which had passed the
       request off the main path, allocated M again for another set. Stage 4 read M as
       busy and turned the request into a hold insert on an operation that never moves
       its line.
     - Request held on an unrelated MSHR, released late and out of line order
     - Stage 4 clears its lookup hit for good in the first cycle it sees the MSHR idle.
       An MSHR is idle for at least one cycle between retirement and reallocation.
     - Found by the pipeline model (Ordering Models, section Findings). ``m5_reuse``
       passes in three geometries. Fifteen misses hold their MSHRs, so the block miss can
       only take the MSHR that the read found, and the stalled near reads keep the read
       in the pipeline while that MSHR retires and is taken again. The read is answered
       through the near port before the block miss in every round. With the fix taken
       out (mutant m36) the test stops on the ``a_near_kept`` assertion of the tag
       pipeline. ``pipe_retire_after_lookup`` covers the retirement without the reuse.
   * - M6
     - The far read of line 7 of ``S`` is still out when another decision evicts ``S``
       and hands its victim group. A full write to line 7 is decided next and allocates
       ``S`` again without a far read. The far read then fails. The failure record saw
       the full write and did not pass the failure on to the group, so the eviction wrote
       the old slot contents of line 7 to far memory ahead of the full write.
     - Undefined data written to far memory
     - The drop of a group depends only on decisions older than the group. Each MSHR
       keeps the first victim group taken on its super-block since the allocation, with
       the lines that a full write or a later miss had defined by then. A failure that
       arrives later clears its line from that group only, unless the line was defined
       before it. The write-back engine asserts that the group has not started its
       read-out.
     - ``r6_evict_full_write`` passes on seeds 1 (default) and 2 (``PLC_SETS=64``), with
       line 7 written back once. The ``miss_engine`` unit test decides random full
       writes, takes random victim groups and checks every late drop and its group
       against a model. It fails on a copy that decides the drop from the full writes at
       the time of the failure. The ``wb_engine`` unit test names one waiting group per
       late failure while other records still write the line, and it fails on a copy
       that clears the line from every waiting group.
   * - M7
     - A read misses super-block ``S`` and opens a placement. While the placement is in
       flight, one more read of a footprint line of ``S`` arrives than the attach limit
       (``HOLD_ENTRIES`` / 2) allows. The pipeline model let the placement wait for any
       request of its footprint in stage 3, including the one over the limit, which
       itself waited for the layout.
     - Deadlock in the model
     - The placement waits only for a request that can still attach. The slice already
       works this way. ``plc_tag_attach`` raises ``s2_attach_o`` only below the limit,
       a request over it waits in stage 2 for the layout, and the placement waits only
       for an attached request in stage 3.
     - Found by the pipeline model (Ordering Models). No slice test sends more than
       ``HOLD_ENTRIES`` / 2 footprint requests during one placement.
   * - M8
     - A read of ``S1`` in set s opens a placement. A block miss in set t follows, and a
       read of a footprint line of ``S1`` comes right behind it. In the two-set pipeline
       model the block miss waited in stage 4 for the placement, the read waited in
       stage 3 behind it, and the placement waited for the read as an attacher.
     - Deadlock in the model
     - The placement may finish when the attacher in stage 3 is behind another request.
       The slice does not need it, because a structural decision waits for the placement
       in stage 3. The attacher then stays in stage 2, and the placement waits only for
       an attacher in stage 3.
     - Found by the pipeline model with two sets (Ordering Models). Read from the RTL and
       not simulated. No slice test sends a block miss of one set right ahead of an
       attacher of a placement in another set.
   * - M9
     - The far read of line L of ``S`` fails, and an eviction of ``S`` drops L. A
       partial write to L then misses, fetches L again without error and is answered
       OKAY. The repair step of the first miss evicts the new residency. The reference
       model dropped L there as well, and the acknowledged write was lost.
     - Loss of an acknowledged write in the model
     - The refetch gives L defined data, so the repair writes it back like any other
       dirty line while hits on L are still answered SLVERR. The RTL already does this,
       because a refetch clears the line from the drops of the older MSHR and its record.
       The rule is stated in Porgy-LLC Slice Interface, section Far read errors.
     - Found by the message model with the drop rule put in place of the stated one.
       ``r6_refetch_dirty`` passes on seeds 1 (default) and 2 (``PLC_SETS=64``).
   * - M10
     - A read of ``S1`` in set s opens a placement and reserves an update record. A hit
       in set t crosses an early-update threshold and fills the update queue behind that
       record. A read of a footprint line of ``S1`` then needs room in the queue to
       attach. The pipeline model filled the reserved record only with the layout write,
       so the queue, the attacher and the placement waited for each other.
     - Deadlock in the model
     - The reserved record is filled before the layout is written. The slice already
       does this, because ``plc_tag_place`` fills it one cycle after the layout is built,
       whether or not the placement can finish.
     - Found by the pipeline model with two sets (Ordering Models). Read from the RTL and
       not simulated. No slice test fills the update queue while an attacher waits on a
       placement.
   * - W1
     - At a group boundary the scan stage already holds the next group while the last
       line of the previous group is still in the slot and request stages. If those stages
       took the group, start slot and present lines from the scan stage, the line would be
       read from a slot of the next group and recorded under that group.
     - Wrong data written to far memory, and a group that is never freed
     - Every line leaves the scan stage with its own group, victim, line, start slot,
       present lines below it and last-line flag (Write-back engine, Read-out). The RTL
       already worked this way, and the text now says so.
     - The ``wb_engine`` unit test reads out 14 groups of 14 sets back to back, a third
       of them of one line, and checks every near read against the owner of its slot and
       every far write against its record's data. It passes, with one line in every cycle.
   * - W2
     - A far B arrives while a forwarding look-up is in flight. A B in the cycle of the pin
       could free the entry before the copy reads it. A B before the entry search could end
       the group, and a later group given the same index could then hold the line, so the
       MSHR would wait on a group that waits for it.
     - Wrong data or deadlock
     - An entry is freed only when it has its B and its pin count, with the pin of that
       cycle, is zero. The miss engine makes a line wait only on a group that is live and
       not read out in the result cycle, and an index stays free for at least one cycle
       between two groups, which wakes every line that waits on it (Write-back engine,
       Forwarding). The RTL already worked this way, and the text now says so.
     - The ``wb_engine`` unit test passes and counts 123 pins in the cycle of their
       entry's B and 237 B responses before the entry search, with every forwarded copy
       checked against the youngest older record. ``forward_wbb``, ``r4_two_records`` and
       ``random`` pass with the miss engine's ``a_record_older`` assertion.
   * - W3
     - A far B of the older entry arrives during the three cycles of the per-line order
       look-up. If the new entry were linked behind it, it would wait for a B that has
       already come.
     - A dirty line held until reset, or two entries waiting for each other
     - A link is made only to an entry that is open in the third cycle. A B before that
       cycle closes the entry, and a B in that cycle releases the new entry at once
       (Write-back engine, Far writes of one line). The RTL already worked this way, and
       the text now says so.
     - The ``wb_engine`` unit test passes and counts 133 B responses in the third cycle
       and 231 before it, with the far write order and data of every line checked and
       every group drained.
   * - W4
     - An MSHR keeps the groups that were live at its allocation. If an index ended and
       was given to a later group of the MSHR's set, a look-up would take the later group
       as older and wait for it, while that group waits for the MSHR in the chain.
     - Deadlock
     - The miss engine clears an ended group from the set of every MSHR in the cycle its
       ``grp_live`` bit falls, and a new group never enters an existing set. An index is
       free for at least one cycle between two groups, so the bit is always cleared before
       the index is reused.
     - Every top-level test runs the ``a_record_older`` assertion of the miss engine.
       ``r3_own_victim``, ``random`` and ``miss_stream_dirty``, where groups turn over
       about every 18 cycles, pass.
   * - W5
     - A super-block ``X`` with an older group that has not started fails a far read
       after a later group evicted it again. The drop could go to the older group and
       leave the undefined line in the later one. A drop could also meet the pick of its
       group in one cycle, and the scan stage would then copy a group with no lines.
     - Undefined data written to far memory, or a read-out that never ends
     - The drop goes only to the first group taken on ``X`` since the allocation of the
       failing MSHR (Failed far reads, row M6). That group is behind the failing MSHR in
       its set chain, so it cannot be picked before the drop. If a drop ever met the pick,
       the pick wins and the drop is ignored, and ``a_late_waiting`` fails.
     - The ``miss_engine`` unit test checks every late drop and its group against a
       model. The ``wb_engine`` unit test drops 666 lines from waiting groups while other
       records still write the line in 383 of them. ``r6_evict_full_write`` and the other
       ``r6_*`` tests pass with ``a_late_waiting``.
   * - W6
     - Reset arrives while far writes are outstanding. A B that arrived after the reset
       would free a write-back buffer entry that has been allocated again.
     - Early release of a far write, wrong data
     - Reset clears every group, every write-back buffer entry, the read-out stages and
       both look-up pipelines. Far memory is reset together with the slice (Porgy-LLC
       Slice Interface, section Reset), so no B of an earlier write arrives afterwards.
     - ``reset_kinds`` and ``err_reset`` pass, with the slice and both memory models reset
       in mid-traffic.
   * - W7
     - A stream of super-block misses over dirty 16-line victims hands the near scheduler
       32 operations per miss (16 read-out reads and 16 fills). The near scheduler takes
       one operation per cycle from its four producers, so the stream needs 32 cycles per
       miss where 17.8 are allowed.
     - Far read target missed on dirty streams
     - The near scheduler takes two operations per cycle from two different producers,
       in round-robin order, with the second ordered behind the first when both touch one
       slot (Porgy-LLC Slice Design, section Near port batching).
     - The ``near_sched`` unit test checks the grants, per-slot order and read data with
       two and with four producers busy. ``miss_stream_dirty`` stays listed, at 0.800
       busy with one placement in flight and 0.889 with two, where the near queue never
       fills and no producer waits.
   * - W8
     - With the near port fixed (W7), far writes leave at two in every three cycles. The
       far scheduler's W queue has two entries, its data arrives a cycle after the take,
       and a popped entry counts as free only a cycle later. The dirty stream cannot pass
       0.67 lines per cycle.
     - Far read target missed on dirty streams
     - The W queue has four entries, so a far write is taken every cycle. A forward copy
       whose line is filled then takes the write-back buffer read port ahead of a far
       write, because writes offered every cycle would otherwise starve it.
     - The ``far_sched`` unit test refuses fewer than 1% of writes offered every cycle
       (0 of 3,999). A copy with two entries refuses 1,333 and fails. With the writes
       ahead of the copies, only 5 forwards are copied in the forward phase, and it fails.
       ``miss_stream_dirty`` reaches 0.800, where it was 0.559 before.

   * - O1
     - Read H of line 0 of resident ``Z`` in set s waits in stage 4 for the near port. A
       full write to a new super-block ``X`` of set s allocates a placement behind it,
       which evicts ``Z`` and places ``X`` over slot 0. The demanded write of ``X``
       reaches the near scheduler before H, and H returns the new data.
     - Wrong read data, or a lost write when H is a write and ``Z`` is dirty
     - A super-block miss starts its placement only when stage 4 is empty or moving on,
       as a one-step decision does.
     - Read from the RTL and not simulated. ``dec_stage4`` and ``dec_stage4_write``
       check the same rule for block misses.
   * - O2
     - Placement P0 hands off while a partial write W to a footprint line of its
       super-block is in stage 2. If W attached in that cycle, its line state would go
       to the copy of an entry that no longer exists, and the line would stay clean.
     - Loss of a write at eviction
     - The RTL already ends attaching in the hand-off cycle, and W takes the written
       layout through the forward. The guide now states it.
     - ``placement_overlap`` (all 16 runs) and ``random`` compare the tag dumps with the
       model. Whether the cycles line up in those runs is not measured.
   * - O3
     - Placements P0 and P1 are in flight, and read C attached to P0 crosses a threshold.
       If C's early update were queued right behind P0's record, it would be written
       before P1's eviction update of a key in the same history set.
     - Footprints diverge from the model
     - The RTL already queues the early update of an attached request at the tail of the
       update queue when it leaves stage 3, like a hit's. The guide now states it.
     - ``pipe_update_queue_attacher``, ``placement_overlap`` and ``random`` pass
       against the model.
   * - O4
     - A maintenance step and a placement fill their records in the cycle that a hit in
       stage 3 queues its early update. The guide gave two writers and said that hits
       pass a hit that waits for the queue.
     - Unclear rule
     - The update queue takes three writes a cycle: the stage 3 tail write and two fills
       of reserved records. Only the tail write needs a free record, and no request
       passes an older one that waits.
     - Assertions ``a_place_fill_reserved``, ``a_dec_fill_reserved`` and
       ``a_fills_apart`` of ``plc_tag_updates`` hold in every passing top-level test.
   * - O5
     - The thresholds change between a placement and a read that attaches to it. The
       guide did not say which values the read counts against.
     - Footprints diverge from the model
     - An attached request uses the thresholds in force at its own place in the
       acceptance order, like a hit. The RTL already does this.
     - ``random`` sends threshold markers among attached reads and passes against the
       model.
   * - O6
     - Reset arrives while a placement has far reads out and its update record
       reserved. The guide named only the entries and the order queue.
     - Unclear rule
     - Reset clears the update queue with its reserved records, the attach copies, the
       lookup state and both queues of the tag pipeline. Far responses to transfers made
       before the reset follow Porgy-LLC Slice Interface, section Reset.
     - ``reset`` and ``err_reset`` pass.
   * - O7
     - A full write F, a read R and a partial write P attach to a line in that order, and
       the far read of the line fails. R and P would get SLVERR although F defines the
       line.
     - Wrong responses
     - The rule of D3 already serves every request from the first full write on, and
       the guide now says so in the ordering model.
     - ``d3_full_write_failed`` and ``pending_merge`` pass.
   * - O8
     - A flush step waits in the decision entry behind a placement that waits for a victim
       group. Hits of other sets accepted after the step are answered before its trace,
       which is the only record of the step's place in the acceptance order.
     - Trace too late for verification
     - A maintenance step leaves stage 3 only when no placement is in flight. Block misses
       and repair steps still start beside placements.
     - Found by ``flush_traffic`` on seed 1 in the implementation. ``flush_traffic``,
       ``maint_overlap`` and ``flush`` pass with the fix.
   * - O9
     - A full write misses with a one-line footprint, so its MSHR has no far read and no
       fill, and its placement waits at the head for 40 cycles. If the MSHR raised
       ``op_ready`` at once, it would retire, be allocated to a younger miss, and receive
       the older placement message and held request.
     - Wrong slot written, a lost write
     - None needed in the RTL. ``op_ready`` waits for ``go``, which waits for the
       placement message, and the guide now says so (Super-block miss placement).
     - ``m1_full_write_far_order`` and ``random`` pass with the miss engine's
       ``a_go_placed`` and ``a_place_deferred`` assertions.
   * - O10
     - Under a far error burst every finished MSHR needs a repair record, and a block miss
       at the head waits for an MSHR while the repair steps are behind it in stage 3.
     - Deadlock
     - None needed. Records are kept per MSHR index, and only an MSHR whose older failure
       on the same index is not yet repaired waits. At most 16 live operations and the 3
       entries ahead of a request can fail behind it, fewer than the 32 places in MSHRs
       and records (Failed far reads). Hand-off order now cites that argument.
     - ``s5_error_mshrs_full`` and the ``r6_*`` tests pass.
   * - O11
     - A read finds MSHR m at the stage 3 lookup with its line pending, the line's far read
       has failed, and m retires before the read reaches stage 4. Stage 4 would send it as
       a hit on a slot that no fill wrote.
     - Wrong read data with OKAY
     - None needed in the RTL. Stage 4 checks the decision failure of the live MSHRs and
       of the repair records before it sends a hit, and every eviction drops failed
       lines. Ordering model, item 7, now says so.
     - ``r6_evict_failed``, ``s6_full_write_failed_fill`` and ``d3_full_write_failed``
       pass.
   * - O12
     - A far fill arrives while its placement waits at the head, and a read of the line
       reaches stage 4 after that. If it attached to the line, it would wait for an
       arrival that has passed.
     - Lost response, blocked ID
     - None needed in the RTL. The attach unit attaches a read only when its line has not
       arrived, and otherwise passes it to the hold queue, which serves it from the row
       after the fill write. Ordering model, item 12, now says so.
     - Read from the RTL. No test makes a read reach stage 4 after its line arrived while
       its placement was still in flight.
   * - O13
     - A far read fails and no read waits on its line. If the failed fill were not written,
       its far read buffer entry would never be freed.
     - Far read buffer leak, then a hang
     - None needed. The failed fill is written to its slot like any other, which frees
       the entry. Ordering model, item 12, now says so.
     - ``r6_evict_failed`` and ``err_reset`` pass.
   * - O14
     - A maintenance step leaves stage 3 with no placement in flight and then waits at
       the head for a victim group, while hits of other sets pass it and are answered.
     - Trace too late for verification
     - A maintenance step now leaves stage 3 only when no entry is busy and a victim group
       is free, so it hands off within two cycles. Repair steps still do not wait, and
       their place in the order is not checked (One-step decisions).
     - ``flush_traffic``, ``maint_overlap``, ``flush`` and ``r5_flush_busy`` pass.
   * - O15
     - Two misses with one key follow each other, and the first one's placement record is
       reserved but not filled when the second one looks up. The text allowed the second
       to take the key's footprint from the empty record.
     - Wrong footprint, model mismatch
     - None needed in the RTL. Only a filled record or the update queued by stage 3 in the
       same cycle forwards its footprint, and a reserved record that can hold the key
       makes the lookup wait. The guide now says so.
     - ``pipe_lookup_footprint``, ``pipe_lookup_same_cycle`` and ``d4_stale_row`` pass.
   * - O16
     - A request of set s is in stage 2 in the cycle a miss of set s starts an entry in
       stage 3. A second form reads the bank in the hand-off cycle while the layout goes
       into the bank write buffer.
     - Lost write, stale tags
     - None needed in the RTL. Stage 2 also compares its set with a structural request in
       stage 3, and the write buffer forwards the layout to stage 2. Structural decisions
       in flight now says so.
     - ``placement_overlap``, ``decision_overlap`` and ``pipe_s1_bypass`` pass.
   * - O17
     - Three entries of one tag bank hand off in three cycles while a hit of that bank
       waits in stage 3, so the hit waits three cycles.
     - Hit latency over the target
     - A hit that has waited once for a hand-off to its bank now goes first, and the head
       waits one cycle. A hit that makes an early update can still wait for an update
       record as long as a reserved record waits for its victim group, and the Budgets
       section now says that the target holds only without such waits.
     - ``bm_overlap`` and ``hit_stream`` pass within near latency + 8 (README, Measured
       results). No test builds three hand-offs to one bank in a row.
   * - O18
     - The head needs a hold queue entry while the queue is full and a held request
       reaches stage 4 in every cycle, so every freed entry goes to stage 4.
     - Head starved, pipeline hang
     - While the head waits only for the hold output, also when the queue is full, hits
       and attached requests now stay in stage 3, so stage 4 empties and the head takes
       the next free entry.
     - Read from the RTL. ``attach_limit`` and ``placement_overlap`` pass, and no test
       fills the hold queue under a placement at the head.
   * - O19
     - Minor: a wrong item cited for the stage 4 hit rule, the bank write buffers missing
       from the reset list, the policy of a one-step decision, the sharing of the victim
       listing and two heading underlines.
     - Unclear rule
     - Citation, reset list and headings corrected. Block-miss cases do not use the
       policy, and each entry has its own victim listing (One-step decisions).
     - ``reset`` and ``err_reset`` pass.
   * - O20
     - A decision evicts a super-block with a dirty line and hands its group in cycle h, and
       a miss to the same super-block takes its MSHR at h + 1 and reads the line at once.
     - Stale far data
     - None needed in the RTL. A group is live from the cycle after its take, and the MSHR
       takes its snapshot of live groups at allocation, so the far read is forwarded.
       Ordering model, item 10, now says so.
     - ``forward_wbb`` and ``r3_own_victim`` pass.
   * - O21
     - A stream of super-block misses writes its footprint lines instead of reading them.
       Each write waits in the hold queue and the write-data buffer for about a far
       latency.
     - Far read target missed for such a stream
     - None in this design. The far read budget now states that it covers streams that
       read their footprint, and that a write stream reaches about 0.2 busy with 32-entry
       hold queue and write-data buffer. This is listed as a known issue.
     - Not measured. No test runs a write footprint stream.
   * - O22
     - Every super-block of ``miss_stream_dirty`` has a fresh hint. The predictor lookup of
       its miss is issued as the miss leaves stage 2 and answers two cycles later, so the
       miss waits one cycle in stage 3 for its footprint. The next line of its super-block
       cannot attach before the footprint is known, and waits in stage 2 behind it. The
       stream takes 18.0 pipeline cycles per miss, where 17.8 are allowed. The footprint
       stream, whose footprints are all forwarded from the update queue, takes 17.2.
     - Far read target missed on streams with a fresh hint per super-block
     - None in this design. The result could come a cycle sooner from a lookup issued in
       stage 1, with the clash and forward checks repeated against the records pushed or
       reserved in stages 2 and 3, or from a one-cycle predictor.
     - ``miss_stream_dirty``, listed, 0.889 on 2,048 and on 64 sets. The wait was counted
       with signal counters bound into a copy of the testbench (not committed).
   * - F1
     - The far read of line L of ``S`` by miss M1 is outstanding when other misses evict
       ``S``. Miss M2 allocates ``S`` again and fetches L, and a read of L hits the
       pending line. It was attached to M2 and answered from M2's good fill, so it got
       OKAY when M1's read failed after the attach, and SLVERR when it failed before.
     - Wrong response code, OKAY for a failed line
     - A read other than the demanded one is not attached to a line that an older live
       MSHR of the super-block also fetches (``plc_attach``, shadowed lines found at the
       allocation). It waits in the hold queue and takes the release failure of its MSHR,
       which M1's failure reaches before M2 places the line.
     - ``r6_refetch_hit_late`` and ``r6_refetch_hit_early`` pass on the default build and
       on 64 sets. Before the fix the late run answered the hit OKAY. In these runs M2's
       read of L is issued only after M1's read returns. ``r6_refetch_overtake``, in which
       M2's good read of L returns first, passes on both builds and answered the hit OKAY
       before the fix.
   * - F2
     - As F1, but the request that misses and fetches L again in M2 is a partial write.
       M1's failure arriving after M2's allocation was passed on to M2's release failure,
       so the write was answered SLVERR and not merged. A block miss that fetches L in a
       new residency met the same path.
     - Wrong response code and a lost write
     - The demanded request of a miss is marked in the held request and checked at release
       against the MSHR's own failed reads only (``plc_mshr_fail``). Later requests on L
       held on M2 still take the release failure and are answered SLVERR.
     - ``r6_refetch_partial_miss_late``, ``r6_refetch_partial_miss_early``,
       ``r6_refetch_partial_block_miss_late`` and ``r6_refetch_partial_block_miss_early``
       pass on the default build and on 64 sets. Before the fix both late runs answered the
       miss SLVERR.
   * - F3
     - A full write W to L is held on M1 while M1's read of L is outstanding. A range
       invalidate drops ``S`` without a write-back, M2 fetches L again from far memory and
       its own read of L fails, and a partial write of L is held on M2. W left the hold
       queue after M2's error and cleared the release failure of M2, so the partial write
       was answered OKAY and merged into the failed line. With F1 fixed, a read of L held
       on M2 takes the same path.
     - Wrong response code, a write merged into failed data
     - A released full write keeps the failures that come from the own failed reads of MSHRs
       younger than the one that held it, because those misses were decided after the
       write. The clear is applied before a failure that arrives in the same cycle.
     - ``r6_full_write_refetch`` passes on the default build and on 64 sets. Before the fix
       it answered the partial write OKAY.
   * - T1
     - Stage 4 passes a hit to the near output buffer while the near scheduler refuses it,
       and the next request, a super-block miss of the same set, starts its placement. The
       placement's victim read-out of a slot that the hit reads can reach the near
       scheduler first, so the hit returns the evicted line's new contents.
     - Stale data
     - A placement, block miss, maintenance or repair step leaves stage 3 only when the
       buffer is empty and stage 4 is empty or hands its held request to the hold queue,
       all from registers. A miss right behind a hit starts one cycle later than before.
     - ``near_stall_then_evict`` passes on the default build and on 64 sets, with the order
       reached in 22 of 32 rounds on each build. ``dec_stage4`` and ``dec_stage4_write``
       pass.
   * - T2
     - A read of a failed line reaches stage 4 while an older hit of the same ID waits in
       the near output buffer. The SLVERR answer, which has no ready, is given at once and
       overtakes the hit's data.
     - Wrong response order per ID
     - A request answered SLVERR leaves stage 4 only with the buffer empty.
     - ``fail_behind_hits`` passes on the default build and on 64 sets, with the order
       reached in all 16 rounds.
   * - T3
     - The hold queue takes a request into its input register whenever an entry is free.
       The pool then fills with requests held on younger MSHRs of one set, the register
       keeps a request of the oldest MSHR of that set, and that MSHR cannot finish while
       its request waits. The younger MSHRs get no go from the set chain, so nothing
       drains.
     - Deadlock
     - The register takes a request only while an entry is free beyond the one it fills in
       that cycle, so it always inserts in the next cycle, and ``finish`` excludes the MSHR
       in the take cycle (from the registered stage 4 request) and in the insert cycle.
     - Found in the design of the change, never built. ``held_at_finish`` passes on the
       default build and on 64 sets, ending the fetch with the pool full in 12 of 20
       rounds. The hold queue bench checks the ready rule against the free entries.
   * - T4
     - An MSHR index k keeps a repair record of an older failure, so its next fill of
       super-block B stays busy after it has left its set chain. A partial write W to a good
       line of B is held on k and released at once, but waits behind other eligible
       entries of the hold queue. A younger super-block miss of the set evicts B, and its
       victim group gets go from the chain, which no longer holds k. The read-out of W's
       line can reach the near scheduler before W, so the write-back carries the old data
       and W is lost after its OKAY.
     - Lost write
     - None in this design. A fix would let the CAM and stage 4 treat an MSHR that has left
       its chain as no longer holding requests (``busy`` and not ``chained``), so that such
       a request is decided as a hit.
     - Found by review, worked by hand from the RTL. ``held_on_failed_mshr`` aims at it
       (Known issues).

Known issues
============

The following cases stay open in the current design:

* A stream of super-block misses that writes its footprint lines reaches about 0.2 far
  read busy by the budget, because every write to a pending line holds a hold queue and
  a write-data buffer entry for about a far latency (O21). It is not measured.
* Streams with a fresh hint per super-block, such as the dirty-victim stream, reach 0.889
  far read busy against 0.90, because each miss waits one cycle in stage 3 for its
  predictor result (O22). The footprint stream reaches 0.941.
* The ports show neither MSHR indices nor pipeline stages, so ``m5_reuse`` infers the
  MSHR reuse of M5 from the trace and the timing of the near reads. Without the fix it
  fails on an internal assertion, not on a port check.
