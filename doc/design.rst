======================
Porgy-LLC Slice Design
======================

The slice takes one request per cycle into a four-stage tag pipeline, which decides every
request in acceptance order and then lets the data move asynchronously. Hits go straight
to the near scheduler. Misses become operations of the miss engine and the write-back
engine, which fill, shift, relocate and write back lines in the near row while later
requests keep flowing. The behavior at the ports is specified in Porgy-LLC Slice
Interface. This guide shows how the units reach it.

Block diagram
=============

::

   s_axi AR, AW, W                                                    apb
         |                                                             |
         v                                                             v
   +-------------+      markers, maintenance steps, debug reads   +---------+
   |  front end  |<-----------------------------------------------|   CSR   |--> irq_o
   +-------------+                                                +---------+
         |                                                             ^
         v                                                             | events
   +-------------+<--> victim selector                                 |
   |tag pipeline |                                                     |
   |  4 stages   |<--> predictor                                       |
   | 8 tag banks |-----------------------------------------------------+
   +-------------+----> trace_o
     |    |    |
     |    |    +-----------+
     |    | held           | decisions
     |    v                v
     | +-------+   +-------------+     chain     +-------------------+
     | | hold  |   | miss engine |<------------->| write-back engine |
     | | queue |   |  16 MSHRs   |               | 16 victim groups  |
     | +-------+   | hazard CAM  |               +-------------------+
     |    |        +-------------+                  |             |
     |    |               | moves, fills            | read-outs   | far writes
     |hits|               |                         |             |
     v    v               v                         v             v
   +--------------------------------------------------+   +---------------+
   |                  near scheduler                  |   | far scheduler |
   +--------------------------------------------------+   +---------------+
          |                        |                              |
          v                        v                              v
        m_near          response scheduler --> s_axi R, B       m_far

The miss engine also issues far reads through the far scheduler and takes their data
from the far read buffer. Those paths are left out of the drawing to keep it readable.

Units
=====

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Unit
     - Module
     - Job
   * - Request front end
     - ``plc_front_end``
     - Accepts AR and AW with W, filters illegal requests, reserves a response buffer
       entry per read and a write-data buffer entry per write, and merges CSR entries
       into one acceptance order of one request per cycle.
   * - Tag pipeline
     - ``plc_tag_pipe``
     - Reads and writes the banked tag SRAM in four stages with a same-set bypass.
       Classifies, computes slots, updates line states, ranks and the predictor, and
       dispatches hits, held requests and structural decisions. Allocates super-block
       misses in stage 3 and leaves their placement to two ``plc_tag_place`` entries,
       beside one ``plc_tag_decide`` entry for the other structural decisions. Holds the
       decision configuration, which markers update as they pass, and emits the trace.
   * - Victim selector
     - ``plc_victim_sel``
     - Placement of super-block misses under the three policies and the case of each
       block miss, with a fixed latency of 3 cycles and one selection per cycle.
   * - Footprint predictor
     - ``plc_predictor``
     - The 512-set, four-way history table. A lookup sees every older update, whether it
       is written or still queued.
   * - Miss engine
     - ``plc_miss_engine``
     - 16 MSHRs, each executing one structural operation (fill, grow, relocate or
       evict neighbor), and the hazard CAM with two entries per MSHR. Issues far reads,
       hands moves and fills to the near scheduler and raises ``op_ready``. Tracks failed
       far reads and keeps one repair record per MSHR.
   * - Attached reads
     - ``plc_attach``
     - Takes the reads held on a line that their MSHR fetches and answers them from the
       far read buffer when the line arrives. Passes every other held request to the
       hold queue.
   * - Hold queue
     - ``plc_hold_queue``
     - 32 requests waiting for their line. Releases one per cycle, oldest first, among
       those whose line is in place or whose MSHR has raised ``op_ready``. Adds the start
       slot of the MSHR to the slot of an attached request when it releases it.
   * - Set chain
     - ``plc_set_chain``
     - Orders the MSHRs and victim groups of each set by age.
   * - Write-back engine
     - ``plc_wb_engine``
     - 16 victim groups. Reads dirty lines out of the row into the write-back buffer
       at one line per cycle when the chain allows, issues their far writes in order per
       line and looks up far reads for forwarding.
   * - Near scheduler
     - ``plc_near_sched``
     - Takes up to two near operations per cycle from the tag pipeline, the hold queue,
       the miss engine and the write-back engine in round-robin order, keeps up to 8 of
       them waiting and issues one read and one write per cycle, out of order across
       slots while keeping per-slot order on the near port. Batches each channel per row.
   * - Far scheduler
     - ``plc_far_sched``
     - Far reads into the far read buffer, forwarded lines copied from the write-back
       buffer into it, and far writes from the write-back buffer, one per cycle. The ID of a far read
       is its far read buffer entry, and the ID of a far write is its write-back buffer
       entry.
   * - Response scheduler
     - ``plc_resp_sched``
     - Holds the response buffer and answers R and B in per-ID order.
   * - CSR block
     - ``plc_csr``
     - APB registers, markers, the maintenance walker, counters, error capture and the
       interrupt.
   * - RAM wrappers
     - ``plc_ram_1p``, ``plc_ram_1r1w``
     - Behavioral arrays in simulation. Under ``SYNTHESIS``, arrays over 4,096 bits map
       to ASAP7 fakeram and fakeregfile macros.

The top level is ``plc_slice``, and every shared type is in ``plc_pkg``.

Ordering model
==============

Decisions are taken in acceptance order, and execution follows dependencies. The rules
below are the ones the units rely on.

#. The tag pipeline applies the effect of every entry on tags, line states, ranks and the
   predictor in acceptance order and never reorders two entries.
#. A super-block miss is decided in two steps, described under Super-block miss
   placement. Stage 3 starts a placement entry in the miss's own cycle, the MSHR is
   allocated then or as soon as every older entry has its MSHR, and the placement entry
   finishes the layout off the pipeline. A block miss, maintenance step or repair step
   leaves stage 3 for the decision entry, described under One-step decisions. Up to two
   placements and one decision are in flight at once, each on its own set, and they hand
   off in decision order (Structural decisions in flight). A stall for a resource (MSHR,
   placement or decision entry, update record, victim group, hold queue or near queue)
   stalls the whole pipeline. Hits never stall it.
#. A request to a set that an entry in flight holds waits in stage 2, and the pipeline
   behind it waits too. The only exception is a request that attaches to a placement.
   The stage 3 CAM lookup of a younger request therefore comes at least one cycle after
   the MSHR allocation of an older decision of its set and always sees the new entry.
#. A decision hands at most one MSHR allocation, one victim group and one hold insert.
   The hand-offs of one decision are raised together, and only when every receiver is
   ready, so a hand-off is never raised and then withdrawn. Every block miss takes a new
   MSHR chained behind the older operations of its set. The miss engine never merges a
   block miss into an older MSHR.
#. A request is held when its line is pending in a live CAM entry, and it is tagged with
   the youngest MSHR that moves the line. The demanded request of a miss is held on its
   own new MSHR. A CAM entry lives until its MSHR retires, and an MSHR retires only after
   it has raised ``op_ready`` and none of its requests is left in the hold queue. A
   younger request to the line is therefore held behind the older ones and released
   after them.
#. A held request is released by its own MSHR, line by line. It becomes eligible once the
   MSHR has handed the near scheduler the write that puts its line into its final slot,
   which is the fill write of a fetched line, the shift write of a line above the demanded
   line or the relocation write of a neighbor line. The near scheduler keeps the request
   behind that write because both touch the same slot, and no later step of the operation
   touches that slot again. The requests of a line that no write of the operation places
   are released at ``op_ready``. These are the demanded line of a full write and a line
   whose far read failed. The requests of a failed line are answered SLVERR up to its
   first full write, and the full write and every request after it are served, because the
   full write defines the whole line (Failed far reads). The hold queue releases the
   oldest eligible request, so the requests of one line of one MSHR leave in decision
   order. A report of one MSHR never releases a request held on another. When two
   operations move one line, the younger one hands its writes only after the older one has
   released its held requests, so their requests leave in decision order.
#. The miss engine reports a placed line one cycle after the near scheduler takes its
   write. The report sets a bit in one of two line vectors of the MSHR, one for its own
   super-block and one for the relocated neighbor, which are cleared at allocation. The
   hold queue marks the waiting entries that match the report. The hold queue takes a
   request into an input register and inserts it into a free entry in the next cycle. It
   takes a request only while an entry is free beyond the one the register fills, so a
   request never waits in the register, and the MSHR of a taken request does not retire
   before the insert. A new entry reads the vectors one cycle after its insert, when they
   already hold the report of that cycle and every report made while the request was in
   the input register, and it is an entry of the neighbor when its super-block matches the
   neighbor tag of a relocation. The input register and the look-up keep the insert
   decision and the MSHR counters off the hold output path.
#. An MSHR can retire after a younger request has found it at the stage 3 lookup and
   before that request reaches stage 4. Stage 4 then sends the request to the near
   scheduler as a hit, because its line is already in place, unless the line failed. Stage
   4 checks the decision failure of every live MSHR and every repair record again, and a
   request to a failed line is answered SLVERR (Failed far reads). Retirement is not
   delayed for such a request, because a stalled stage 4 request could then wait on a hold
   queue filled by a younger MSHR of the same set.
#. Within one set, an operation hands its near operations only after every older
   operation of the set has finished handing, including the release of every request
   held on an older MSHR.
#. Each cycle the near scheduler issues one ready read and one ready write, each chosen by
   the row rule under Near port batching. An operation may pass older operations of other
   slots but never an older operation of its own slot. A read of a slot waits for the B
   of every older write of that slot. A write waits for the R of every older read and the
   B of every older write of that slot.
#. A far read whose line is still to be written back by a victim record decided before
   the read's MSHR never goes to the far port. It takes the data of the youngest such
   record from the write-back buffer, waiting for the read-out when needed. Records
   decided after the MSHR are ignored. A victim group is visible to this look-up from
   the cycle after its hand-off, which is the earliest cycle in which a younger miss of
   the same set can take its MSHR. Far read buffer entries are reserved one at a
   time in MSHR allocation order, and an MSHR reserves only after every older MSHR has
   reserved all of its far reads.
#. Far writes of one line are issued in decision order, each only after the B of the
   one before. The write-back engine enforces this itself, so an MSHR never waits for a
   write-back, also when it issues no far read (a full write with a one-line footprint).
#. Every read answers through the response buffer entry reserved at its acceptance. A held
   read on a line that its MSHR fetches is attached to that line until the line arrives or
   a write is held on it, unless an older live MSHR of the super-block fetches the same
   line and the read is not the demanded request (Attached reads). When the far fill
   arrives, every attached read gets a copy of the line from the far read buffer, or
   SLVERR if the far read failed, without waiting for the rest of the fill. A held read whose line has already arrived, for example while
   its placement was still in flight, is not attached. It goes to the hold queue and is
   served from the row after the fill write. Any other held request, including a held
   write and every request on the line after it, is released to the near scheduler in
   decision order once its own line has been placed. A far read buffer entry is freed once
   both the near fill write and the last copy have read it. A failed fill is written to
   its slot as well, so its entry is freed in the same way. No far read buffer entry or
   MSHR waits for the upstream RREADY.
#. A write is acknowledged when its near write returns its B.

Structural decisions in flight
==============================

The tag pipeline has two placement entries (``plc_tag_place``) and one decision entry
(``plc_tag_decide``). Stage 3 starts a super-block miss in a free placement entry and a
block miss, maintenance step or repair step in the decision entry. An entry holds the
set of its request from its start until its hand-off, and it holds no other set. A
request to a held set waits in stage 2, so no two entries are ever busy on one set, and
a stage 3 request that starts an entry is always of a set that no entry holds. Requests
to other sets pass, hits included.

Stage 2 compares its set with every busy entry that does not hand off in the same cycle
and with a structural request in stage 3, which may start an entry in that cycle. A
request in stage 2 during the hand-off takes the written layout through the hand-off
forward. A request that read the bank in the hand-off cycle, while the layout went into
the bank write buffer, takes it in stage 2 through the write buffer forward.

Hand-off order
--------------

Every entry takes a place in a three-deep order queue when it starts, in stage 3 order.
Only the entry at the head of the queue may hand off, and it leaves the queue in its
hand-off cycle, so the next entry can hand off one cycle later. The hand-off is one
cycle in which the entry does all of the following:

* writes its layout into the tag bank,
* hands its victim group and its held request,
* sends the placement message, which enters a deferred MSHR and its group into the set
  chain, or allocates the MSHR of a block miss,
* fills the update record of a one-step decision,
* emits the trace and the counter events, and frees a repair record or ends a
  maintenance walk.

The hand-off waits until every receiver it needs is ready (MSHR, victim group, hold
queue). Set chain entries, victim groups, hold inserts, traces and counter events are
therefore in decision order. The update records are reserved at the start in stage 3
order, so the predictor is also written in decision order, whenever a record is filled.

MSHR allocations stay in decision order as well. A block miss allocates its MSHR at its
hand-off. A placement allocates its MSHR at its start when every older entry already has
one and an MSHR is free. Otherwise it starts without one and is linked later, in the
first cycle in which it is the oldest entry without an MSHR and an MSHR is free. The
placement keeps the MSHR request of its miss for that cycle. Only one allocation is made
per cycle, and the older entry always goes first. A placement that starts behind a block
miss therefore leaves stage 3 at once and takes its MSHR one cycle after the block miss
hands off at the earliest. Maintenance and repair steps take no MSHR and never hold a
placement back. A block miss that starts behind two placements is allocated after both
of them, because it hands off after them, and a placement hands off only once it is
linked.

A placement without an MSHR takes no attached requests, because the hazard CAM has no
entry for its super-block yet. Requests to its set wait in stage 2 until it is linked.
Its far reads start when it is linked.

The head waits only for receivers that older, already handed operations free. A younger
entry holds no victim group, no MSHR that the head needs (an entry is linked only when
every older entry has an MSHR) and at most the hold queue entries of the requests attached
to it, which the attach limit bounds (Super-block miss placement). The head therefore
always hands off in the end, and a younger entry never waits on a resource held by a still
younger one. An MSHR that the head waits for can be held by a failure whose repair step is
behind the head, but not every MSHR at once (Failed far reads).

Shared ports
------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Port
     - Sharing
   * - Tag bank write
     - The head entry at its hand-off, ahead of a hit in stage 3. The hit waits one cycle
       when both write one bank. A hit that has waited once goes first in the next cycle
       and the head waits, so hand-offs delay a hit by one cycle at most.
   * - Bank read refusal
     - Counts the hit in stage 3 and the head entry, because only the head can write in
       that cycle.
   * - Hold output
     - A held request in stage 4 first, then the head entry. While the head entry waits
       only for the hold output, because stage 4 has it or the hold queue is full, hits
       and attached requests stay in stage 3. Stage 4 empties, and the head entry takes
       the next free hold queue entry.
   * - MSHR allocation
     - The oldest entry without an MSHR, which is the block miss at its hand-off or a
       placement being linked. A super-block miss in stage 3 is allocated directly only
       when no entry is waiting for an MSHR.
   * - Victim selector
     - One placement start per cycle. Answers return in request order after
       ``VSEL_LATENCY`` cycles and go to the oldest placement waiting for one.
   * - Update queue
     - Three writers in one cycle. The request leaving stage 3 writes the tail, either
       the reservation of a new entry or the early update of a hit or attached request.
       The placement whose layout was built in the previous cycle and the decision at its
       hand-off fill their reserved records through two fill ports. Only the tail write
       needs a free record, and the stage 3 request waits when none is free.

Reset clears every entry, the order queue, the queue of victim selector answers, the
attach copies and their counts, the lookup state, the update queue with its reserved
records and the valid bits of the tag bank write buffers, so no hand-off is left half
made. The MSHRs, far reads and victim groups that an
entry started before the reset are cleared by the reset of their own units. Far responses
to transfers issued before the reset are outside the tag pipeline and follow Porgy-LLC
Slice Interface, section Reset.

Super-block miss placement
==========================

Stage 3 starts a super-block miss in the miss's own cycle, and a placement entry
(``plc_tag_place``) finishes it off the main path. The start takes a free placement entry
and a record in the predictor update queue, and it waits until the near output buffer is
empty and stage 4 is empty or hands its held request to the hold queue. An older hit
waiting there can read or write a line of the set that the placement evicts or covers,
and hits do not enter the set chain, so its near access must reach the near scheduler
first. The near scheduler's ready is not part of this condition, so a miss right behind a
hit starts one cycle after the hit has left stage 4. The placement takes an MSHR in the
same cycle, or later by the rule under Hand-off order. The MSHR receives the set, tag,
demanded line, footprint and fetch vector, so its far reads start at once. They need line
addresses and far read buffer entries, but not slots. The miss engine keeps
``go`` low for the MSHR until the placement message brings the start slot, so no near
operation of the MSHR starts earlier. ``op_ready`` also waits for ``go``, so an MSHR
without near operations (a full write with a one-line footprint, or every far read
failed) cannot retire before its placement message. By then its demanded request is in
the hold queue. A fill that returns before the placement message
is parked with its offset from the start slot, and the start is added when the fill is
taken.

The footprint comes from the predictor, or from the youngest update still queued in the
tag pipeline. The lookup is made when the miss moves from stage 2 to stage 3 unless an
older update that has not reached the predictor can still change its answer. This is the
case when an older record, or the update that stage 3 queues in the same cycle, can hold a
key of the same history set (``pred_index``). A filled record holds known keys. A reserved
record can hold the key of its own request and the key of every resident of its set,
because any of them can be an evicted victim or take an early update. If the youngest such
update is the early update of a filled record, or the early update that stage 3 queues in
the same cycle, and it has exactly the key of the miss, the lookup needs no table. A
reserved record that can hold the key always makes the lookup wait. The result is a hit
with that update's used lines, and the miss can start its placement in its first stage 3
cycle. Otherwise the lookup waits in stage 3 until no such update is left outside the
predictor. The rules of the predictor's own queue are under Footprint predictor.

The placement asks the victim selector in its start cycle with the policy of that
cycle, and it keeps the thresholds of that cycle. A marker that passes the placement
therefore changes neither its victims nor its levels. When the result arrives, the
entry builds the layout, the victim group, the held demanded request, the trace and the
update batch, and it fills its update record in the next cycle. It hands off when it is
at the head of the order queue (Structural decisions in flight).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cycle
     - Event
   * - t
     - Start in stage 3. The victim selector is asked. When the MSHR is allocated in
       this cycle, the far reads may start.
   * - t + ``VSEL_LATENCY``
     - The victim selector answers, and the layout is built.
   * - t + ``VSEL_LATENCY`` + 1
     - The update record is filled. The entry hands off at the earliest, if it has its
       MSHR.

Attached requests
-----------------

While the placement is in flight, a younger read or write to the new super-block whose
line is in the footprint attaches to it, unless it asks for the demanded line. It
passes stages 2 and 3, finds the new MSHR in the hazard CAM and goes to the hold output
like any held hit. Each placement entry keeps a copy of its new tag entry
(``plc_tag_attach``) to which the line state change and the early update of its attached
requests are applied, and the entry merges the copy into the layout it writes. An
attached request counts its level with the thresholds in force at its own place in the
acceptance order, like a hit. Its early update takes a record at the tail of the update
queue when it leaves stage 3, like the early update of a hit, so it is written after the
records of every older decision, including placements younger than its own.

A request can attach only while its placement is open, which ends in the hand-off cycle.
A request to the set that leaves stage 2 in the hand-off cycle does not attach. It takes
the written layout through the forward, like every other request to the set.

An attached request never holds back the hand-off. An attached request that is in stage
3 during the hand-off has its line state and level merged into the layout written,
whether it leaves stage 3 in that cycle or later. Its own copy update and early update
then follow when it leaves stage 3, and they change nothing in the bank because the
written layout already contains them. Such a request is then decided on the hazard CAM
like a hit, with its slot counted from the known start. It is held on the MSHR while the
CAM finds it, and it goes to the near scheduler as a hit once the MSHR has retired
(Ordering model, item 7).

An attached request does not wait for the start slot either. Stage 4 sends it to the
hold output with the line's offset from the start slot and the ``rel`` flag set. An
attached read is answered from the far read buffer and never needs the slot. A request
that goes to the hold queue gets the start of its MSHR added when it is released. A
request held on an MSHR can only be released after that MSHR has received its placement
message, so the start is known by then.

Requests held on an MSHR whose placement is still in flight stay in the hold queue
until the placement hands off, and the head placement needs one hold queue entry of its
own. At most ``HOLD_ENTRIES`` / 2 requests (16) are therefore attached to all placements
in flight together, and a request that would pass that count waits in stage 2. The
other entries hold requests of handed operations, which drain without any entry in
flight, so the demanded request of the head always finds room.

Every other request to the set waits in stage 2 until the layout is written, and then
takes it through the forward.

One-step decisions
==================

Block misses, maintenance steps and repair steps are decided in one step by the decision
entry (``plc_tag_decide``). The request leaves stage 3 for the entry once the entry is
free or hands off in the same cycle, an update record is free, and stage 4 and the near
output buffer meet the condition of a placement start. Placements in flight do not hold it
back, except for a maintenance step (see below). At that point it takes its order number
and its place in the order queue, captures the thresholds and reserves its predictor
update record. The decision then asks the block-miss selector (3 cycles) or builds the
maintenance or repair layout (1 cycle). It hands the MSHR, the victim group and the held
request together at the head of the order queue, when every receiver is ready. In that
cycle it writes the tag bank, fills its update record and emits the trace, and the next
decision can leave stage 3 in the same cycle.

While the decision is in flight its set is held like a placement's. A younger request
to the set waits in stage 2 and takes the new layout through the forward, and requests
to other sets pass, hits included. The stage 4 and buffer condition keeps an older hit's
near access to the set ahead of the decision's near operations.

A maintenance step waits in stage 3 until no other entry is busy and a victim group is
free, because its trace is the only record of its place in the acceptance order. Behind
an entry or a victim group that it waits for, that record could come long after younger
hits of other sets were answered. Only hand-offs take victim groups, and nothing can
hand off ahead of the step, so the group is still free when the step hands off, one or
two cycles after it leaves stage 3. A repair step does not wait in this way. The
reference model applies a repair when the slice traces it, and the tag dump is compared
only in runs without injected errors (Porgy-LLC Test Plan), so a repair traced after
younger hits were answered is not checked for its place in the order.

A super-block miss that arrives in stage 3 behind a block miss starts its placement at
once and is linked to its MSHR after the block miss has handed off (Hand-off order). A
second block miss waits in stage 3 until the decision entry is free, so a stream of block
misses over many sets is decided at about one per selector round trip.

Each placement entry and the decision entry has its own copy of one block
(``plc_victim_list``), which lists the evicted residents in the order of their start
slots with their victim group fields and line counts. The copies share no state, so an
entry never waits for another one to build its victims. Block-miss cases do not depend
on the victim policy, so the decision entry captures only the thresholds.

Near port batching
==================

The near scheduler accepts up to two operations per cycle from two different producers,
of any kind. Both grants follow one round-robin pointer over the four producers (hit,
held, move and write-back read). The first grant is the first valid producer at or after
the pointer, the second grant is the next valid producer after it, and the pointer then
moves past the last grant. A waiting producer is therefore granted within three cycles
that accept another producer. The first grant needs one free queue entry and the second
needs two, so the second input never waits for the issue decision of the first.

When both operations of one cycle touch one slot, the first grant is the older one. The
second entry records the first as older and depends on it, exactly as if they had arrived
in consecutive cycles, and a read that is second behind a write of its slot counts as a
wait in ``RAW_WAITS``. Only the first grant can bypass an empty queue. If it does, the
second operation is queued and meets the first in the outstanding tables on the next
cycle. Both inputs are compared with the outstanding read and write tables in the cycle
of their acceptance.

A near row is one set, so the read and the write channel of the near scheduler each keep
the set of their last issue as the open row, together with the length of the current run
to that row (saturating at 255). Every cycle the eight queue entries compare their sets
with both open rows, in parallel with the search for conflicts with operations in flight.

The oldest ready entry is searched in two pools at the same time: the ready entries of
the open row, and the ready entries of the other rows. The open-row pool wins while it is
not empty, unless the run has reached ``batch_limit_i`` and the other pool is not empty.
The pool choice only steers the final multiplexer, so the issue path grows by a reduction
and a 2:1 multiplexer. With a limit of 0 or 1 the second pool holds every ready entry, and
the scheduler issues oldest first. An operation that bypasses the empty queue also moves
the open row and counts in the run.

With limit L, a ready operation is issued after at most 8 × max(L, 1) − 1 other issues on
its channel. At most seven entries are older than it. While it waits outside the open
row, each change of row picks it or an older entry, and a row holds the channel for at
most L issues. While it waits in the open row, only older entries of that row go first.

The scheduler pulses ``row_switch_o`` (bit 0 for reads, bit 1 for writes) one cycle after
an issue to a row other than the previous one on that channel. The first issue after
reset is not a switch. The limit comes from ``NEAR_BATCH`` and the pulses count in
``ROW_SW_RD`` and ``ROW_SW_WR``.

Failed far reads
================

The far scheduler marks a fill whose far R carried an error, and the fill is still written
into its slot. The miss engine (``plc_mshr_fail``) then keeps the following state per
MSHR.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - State
     - Use
   * - Release failure
     - Lines whose held requests are answered SLVERR when the hold queue releases them.
       Set in the MSHR that issued the failed read and in every younger live MSHR that
       moves the line, own super-block or relocated neighbor. A full write leaving the
       hold queue clears the bit in its MSHR and in the younger ones, except where the
       failure comes from the own failure of an MSHR younger than the one that held the
       write. That miss was decided after the write, so the write does not end its failure.
   * - Own failure
     - Lines whose far read by this MSHR failed. The demanded request of the MSHR is checked
       against this alone when it is released.
   * - Decision failure
     - Failed lines with no full write decided since the miss. Stage 3 checks every hit
       against it and marks the request failed, and stage 4 checks again before it sends a
       request as a hit. It also gives the lines that the repair step does not write back.
   * - Full writes
     - Lines with a full write decided since the allocation, so that a failure arriving
       after that write leaves the line out of the decision failure.
   * - First eviction
     - The first victim group taken on the super-block since the allocation, with the
       lines that a full write or a later miss had defined when it was taken.

A failed request that is not held goes from stage 4 straight to the response scheduler,
which answers it SLVERR with zero data and without a near access. A held request is
checked again when it leaves the hold queue, with the flag from stage 3 or the release
failure of its MSHR, and goes to the response scheduler in the same way. A full write is
never failed. Because the hold queue releases the requests of one line in age order, the
requests before a full write are failed and the ones after it are served.

The demanded request of a miss is the exception. The tag pipeline marks it as such
(``demand`` in the held request), and the hold queue checks it against the own failure of
its MSHR instead of the release failure. Its line is absent from the residency that the
miss decides, so a failure passed on from an older MSHR belongs to an evicted residency,
and the miss is served from its own fetch, also when the older read fails later. A later
hit on the line is held on the same MSHR or a younger one and takes the release failure,
so it is answered SLVERR until the repair step.

The older read always returns before such a hit is released, whatever evicted the old
residency and in whatever order far memory answers. The hold queue releases a request only
when its MSHR has placed the line or raised ``op_ready``, and both come after the MSHR's
``go`` from the set chain (``plc_set_chain``). Every older MSHR of the set has then left the
chain, which it does only once it has taken the fill of every line it fetches
(``fills_left`` in ``plc_mshr_near``). The failure of an older read is marked when its fill
arrives, so it is in the release failure by then. The new residency's own far read is not
held back and can return first.

A failed MSHR leaves the set chain as soon as it has finished and released its held
requests, so no younger operation of the set waits for the repair. The MSHR then frees
itself into its repair record, which holds the super-block and the decision failure. The
record offers its repair step to the front end, which takes repair steps ahead of CSR
entries and upstream requests. The tag pipeline decides the step like a maintenance step
of one entry, masks the failed lines out of the victim's dirty vector, traces it with kind
6 and frees the record. While a record is still taken by an older failure of the same
index, the failed MSHR stays allocated and its CAM entry keeps matching.

Every other eviction drops the same lines. The write-back engine looks up the failed
lines of each victim when it takes a victim group. A far read error that arrives after the
super-block was evicted clears its line only from the group of the first eviction, and
only when no full write or later miss had defined the line before that group was taken.
That group is behind the failed MSHR in its set chain, so its read-out has not started. A
full write decided after the eviction belongs to the new residency and is written back
from there. Any later group of the super-block evicts a residency that a younger decision
filled, and the line it holds is defined. A miss that fetches a failed line again ends
the drop for that line but not its SLVERR answers.

A stage 3 request that waits for an MSHR cannot deadlock against repair steps. Only
failed MSHRs wait for repairs, and each can free itself once the older failure on its
index has been repaired. When a request is accepted, at most 16 live operations and the 3
decisions ahead of it in the pipeline can still fail behind it, which is fewer than the
32 places in MSHRs and records, so one MSHR always becomes free.

Write-back engine
=================

Every decision that evicts dirty residents hands one victim group, and each evicted
resident with dirty lines in it is a victim record. A record holds the tag of its
super-block and the dirty lines it has not yet written back, in flops. Its group holds the
set and its age against the other groups, and the start slot and present lines of each
victim go into one row of the victim layout RAM. When the set chain gives a group its
turn, the engine reads its dirty lines out of the near row into write-back buffer
entries. An entry is sent as a far write once its data is in and the per-line order below
releases it. The far B clears the line in the record, and the group is freed once every
line has been read out and has received its B.

Read-out
--------

The read-out is a pipeline of four stages that passes one line per cycle, from one victim
to the next and from one group to the next without an empty cycle.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Stage
     - Work
   * - Pick
     - Takes the oldest group whose chain turn has come and whose read-out has not
       started, marks it started and reads its layout row. The group then waits in this
       stage as the next group.
   * - Scan
     - Holds the current group with its layout row and a copy of its record lines. Each
       cycle it passes on the lowest remaining line of the lowest victim that still has
       one. In the cycle it passes the last line, it takes the next group.
   * - Slot
     - Adds the start slot of the victim and the number of its present lines below the
       line, modulo the row.
   * - Request
     - Takes a free write-back buffer entry, records the group, victim and line of the
       entry and offers the near read to the near scheduler.

Every line leaves the scan stage with its own group, victim, line, start slot, present
lines below it and last-line flag, and the slot and request stages use only these. A line
still in flight therefore keeps its group after the scan stage has taken the next one.

The layout row arrives one cycle after the pick. When the scan stage takes the group in
that cycle, it uses the read data directly, so a stream of one-line groups also keeps
the rate. Otherwise the row is kept in a register, and the engine never relies on the RAM
holding its read data. Each stage keeps its line while the stage after it is full, and
the request stage also waits for a free write-back buffer entry. A full buffer therefore
stops the read-out without losing or repeating a line.

The last line of a group carries a flag, and the read-out of the group is done when the
near scheduler takes the read of that line. In the next cycle the engine reports the
group done to the set chain and raises its bit of ``grp_read``. Younger operations of the
set can then hand their near operations, and the near scheduler keeps their writes to the
old slots behind the read-out reads (Ordering model, item 10). A group that has no line
left when it is picked, because every dirty line was dropped as failed, is done one cycle
after its pick and never enters the scan stage.

A group counts as started from its pick. After that its record lines change only through
the B of its own entries, which cannot come before the lines are read out, so the copy in
the scan stage stays exact. A late failed-line drop names only a group that has not
started (Failed far reads), and the engine asserts it. A drop that names a group in the
cycle of its pick is too late. The pick wins, the drop is ignored and the assertion fails,
so a started group never loses a line that its copy still holds.

Reset clears every group, every write-back buffer entry, the read-out stages and both
look-up pipelines. Far memory is reset together with the slice (Porgy-LLC Slice
Interface, section Reset), so no B of a far write issued before the reset can arrive
afterwards.

Group count
-----------

A group lives from its hand-off to the B of its last far write. On a dirty stream of
16-line victims at a near latency of 40 cycles and a far latency of 150 cycles, that is
about 2 cycles to the pick, 16 cycles of read-out, 42 cycles to the near data, 3 cycles of
order look-up and 150 cycles of far write, or about 215 cycles. At one super-block miss
every 17.8 cycles about 12 groups are live. The 16 groups allow a lifetime of 285 cycles
before a placement waits for a group.

The dirty lines leave at 0.9 lines per cycle, so the far port must accept about 135 far
writes outstanding at a 150-cycle write latency. A far memory that accepts fewer limits
the stream to that count divided by the write latency, whatever the engine does.

A dirty miss of 16 lines also hands the near scheduler 32 operations, the 16 read-out
reads and the 16 fills of the new super-block. The near scheduler takes two operations
per cycle from two producers (Near port batching), so the read-out and the fills enter
side by side, and each near channel carries one line for every far read.

The far scheduler takes one far write per cycle. The write data arrives from the
write-back buffer one cycle after the take, and a W queue entry counts as free only in
the cycle after its W handshake, so the queue has four entries. With two it took two
writes in every three cycles, which held a dirty stream to 0.67 lines per cycle (review
row W8).

On ``miss_stream_dirty`` in the default build the stream then runs at the rate of the
tag pipeline, not of the write-back path. Signal counters bound into a copy of the
testbench (not committed) saw no cycle in which the near queue was full, a producer of the
near scheduler waited, the read-out waited for a write-back buffer entry or a far write
waited. The stream takes about 18 pipeline cycles per miss, one more than the footprint
stream, because every super-block has a fresh hint and its miss waits one cycle in stage
3 for the predictor result (review row O22). A write-back buffer entry lived about 198
cycles, with 151 entries busy on average at 0.76 lines per cycle, so the 192 entries
carry up to 0.97 lines per cycle.

Far writes of one line
----------------------

When an entry is allocated, it looks up the youngest older record of the same set that
still has to write the line. A group starts only after the older operations of its set are
done, so groups of one set read out in age order and that record's entry already exists.
The new entry is linked behind it and released by its B. An entry without such a record is
released as soon as the look-up ends, three cycles after the allocation, which is well
before its near read data arrives.

The link is made in the third cycle, only to an entry that is still open, which means
allocated and without its B. When the older entry receives its B before that cycle, it
is no longer open and the new entry is released at once. When the B arrives in the third
cycle itself, the new entry is released in that cycle and no link is kept. An entry is
never linked behind a B that has already come.

Forwarding
----------

Every far read is looked up before it goes to the far scheduler. The query carries the
groups that were live when the read's MSHR was allocated, so a record decided after the
MSHR is never seen. Such a record can only evict the MSHR's own allocation, and waiting
for it would deadlock (review row R3). Among the matching records only the youngest one
is used, because an older one can hold data that a later write replaced (review row R4).

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Look-up result
     - Action
   * - No record has the line to write
     - The read goes to far memory on AR.
   * - The youngest record has the line in the write-back buffer
     - The entry is pinned, and the read is forwarded. ``FAR_FORWARDS`` counts it when
       the far scheduler takes it.
   * - The youngest record has not read the line out yet
     - The line goes back to its MSHR and waits until that group is done with its
       read-out or has ended, then it is looked up again. The other lines of the MSHR
       keep issuing.

A line of a group that is being read out has a buffer entry from its request stage on.
Until then, a look-up finds the record without an entry and sends the line back, and the
group's ``grp_read`` bit wakes it once every line has an entry.

A far B can arrive while a look-up is in flight, and these rules keep the result right:

- The pin of a hit and a B of the same entry can come in the same cycle. The entry is
  freed only when it has its B and its pin count, including the pin of that cycle, is
  zero, so the copy still finds the data. The data is that of the write just completed,
  which is the latest.
- A B that comes before the third cycle closes the entry, so the look-up finds the record
  without an entry. If that B was the last of the group, the group has ended by the time
  the miss engine acts on the result, and the line goes back to be looked up again at
  once and then goes to far memory. Otherwise the line waits for the group, which has
  started and finishes its read-out without waiting on the MSHR.
- A group index is free for at least one cycle between two groups, because a new group
  takes only an index whose ``grp_live`` bit is already low. The miss engine clears an
  ended group from the live-group set of every MSHR and wakes every line that waits on
  it in that cycle, so no MSHR ever waits on, or looks up, a later group that reuses the
  index.

A look-up takes four cycles from the pick of the far read. The record match is a CAM over
the record registers in two stages (tag, set and line, then the youngest group), and the
third stage finds the entry by group, victim and line among the open write-back buffer
entries. The read then waits in an eight-entry queue for the far scheduler. A read whose
MSHR has no older live group skips the look-up while no other look-up is in flight, so a
quiet slice keeps its far read latency. The far read look-up and the per-line order
look-up each have their own CAM, so one far read and one read-out are looked up every
cycle.

The far scheduler takes a forwarded read with a far read buffer entry, like any far read,
and puts it in a four-entry copy queue instead of on AR. The head of the queue waits until
its write-back buffer entry holds data. It then reads the write-back buffer, and a far
write offered in that cycle waits, because far writes can be offered every cycle and
would otherwise starve the copy. The copy writes the far read buffer in a cycle without a
far R beat, because RREADY is always high. A copy that meets an R beat waits in a register. The
fill is reported to the miss engine in the next cycle exactly like an R beat with OKAY.
The pin is removed when the copy reads the write-back buffer, and an entry is freed by its
far B or by the last copy from it, whichever comes later.

Attached reads
==============

``plc_attach`` sits between the hold output of stage 4 and the hold queue. It attaches
a held read when the youngest MSHR that moves the line fetches it from far memory for
the read's own super-block, the line has not arrived, no write has been held on the
line since the MSHR was allocated, and the read is not marked failed. A read whose MSHR
is allocated in the same cycle, which is always the demanded read of a block miss, takes
its line state from the allocation hand-off, and every other read takes it from the
registers. A request that is not attached goes to the hold queue unchanged.
``hold_ready`` is the hold queue's ready, which never depends on the request.

A read other than the demanded one is not attached to a shadowed line, which is a line
that an older live MSHR of the same super-block also fetches. That MSHR fetched the line
for a residency that has since been evicted, and its read can still fail and can return
after the younger one. A hit on the line must then be answered SLVERR, so it waits in the
hold queue and takes the release failure of its MSHR (Failed far reads). The shadowed
lines are found once, at the allocation, by comparing the new super-block with every live
MSHR, and they are kept as a registered line vector per MSHR, so the attach decision reads
one more bit.

The attached reads of one (MSHR, line) form a list through a 256-entry link RAM indexed by
response buffer entry. A list is kept by its last read, and each read links to the one
attached before it, so attaching takes one cycle and no table is searched. The per-line
tails sit in two ``plc_ram_1r1w`` copies that take the same writes, one read by attaches
and one by fills, because both can read a tail in one cycle. An attach reads the old tail
of its line in the cycle it writes the new one, and the link RAM is written one cycle
later. Per-line flags stay in registers. Arrival and write-seen bits per (MSHR, line) are
cleared at allocation. When the fill of a line arrives, the line's far read buffer entry
is pinned, and one cycle later, once the tail has been read, its list moves to a register
indexed by that entry. The MSHR can therefore retire and be reused while its copies are
still pending.

One read is answered per cycle. When the near scheduler reads a pinned entry for its
fill write, the same read data also serves the next read of that entry's list, so the
common case of one read per line costs no extra far read buffer cycle. Otherwise the
pinned entries take turns from a rotating pointer. A good line is then read in a cycle
that the near scheduler leaves free, and a failed line is answered SLVERR through a
third SLVERR port of the response scheduler without a read. A copy writes the line into
the read's response buffer entry in the next cycle, which also marks it ready. If near R
data takes the response buffer write port in that cycle, the copy waits in a register
and no new copy starts. An entry that has just been served sits out one cycle while the
link RAM gives the next read of its list. The read order of the response scheduler
keeps the answers in per-ID acceptance order.

The far scheduler frees a pinned entry when both its near fill read and the unpin after
the last read of its list have happened, whichever comes second. A near read and an
unpin can free two different entries in one cycle.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Held request
     - Path
   * - Read of a fetched line, before its data and before any write on it
     - Attached, answered from the far read buffer at the fill
   * - Read of a fetched line after its data arrived
     - Hold queue and near port
   * - Write, and every later request on the same line
     - Hold queue and near port, in decision order
   * - Read of a moved line, or marked failed
     - Hold queue and near port
   * - Read of a shadowed line, other than the demanded read
     - Hold queue, then near port or SLVERR by the release failure

Buffers and resources
=====================

.. list-table::
   :header-rows: 1

   * - Array
     - Entries
     - Width
     - Ports
     - Taken by
     - Freed by
   * - Tags
     - ``SETS`` in 8 banks by low set bits
     - One set
     - 1P, two-entry write buffer per bank with read forwarding
     - Tag pipeline
     - None
   * - History table
     - 512
     - Four ways
     - 1R1W
     - Predictor
     - None
   * - Response buffer
     - 256
     - 512
     - 1R1W, written by near R data first and by the attached-read copies
     - Every accepted read
     - Last R beat
   * - Far read buffer
     - 160
     - 512
     - 1R1W, read by the near scheduler first and by the attached-read copies
     - Every far read, one at a time in MSHR order
     - Fill written to the row and the unpin after the last attached read
   * - Write-data buffer
     - 32
     - 512 + 64 strobes
     - 1R1W
     - Every accepted write
     - B
   * - Write-back buffer
     - 192
     - 512
     - 1R1W
     - Every dirty-line read-out
     - Far B and the last forward copy
   * - Move buffer
     - 16
     - 512
     - 1R1W
     - Every relocation or shift read
     - Move written back
   * - MSHRs
     - 16
     - Operation
     - Flops
     - Every structural decision with data to move
     - Retirement
   * - Hazard CAM
     - 32
     - Super-block and pending lines
     - Flops
     - Two per MSHR
     - Retirement
   * - Victim groups
     - 16
     - Set, age and up to ``TAGS`` victim records
     - Flops
     - Every decision that evicts dirty lines
     - Last far B
   * - Victim layouts
     - 16
     - Start slot and present lines of up to ``TAGS`` victims
     - 1R1W
     - With the group
     - With the group
   * - Read-out stages
     - Next group, current group, one line in each of two stages
     - Layout row and record lines of a group, or one line with its group, victim, start
       slot, present lines below it and last-line flag
     - Flops
     - Pick of a started group
     - Near scheduler taking the read
   * - Attached-read links
     - 256
     - Previous read and a flag
     - 1R1W
     - Every attached read
     - Its copy or SLVERR answer
   * - Attached-read lists
     - 16 x ``SB_LINES`` before the fill, 160 after it
     - Last read, then next read to answer and error
     - Flops
     - First read attached to a line, then the fill
     - Last read of the list answered
   * - Hold queue
     - 32
     - Request
     - Flops
     - Every request on a pending line that is not attached
     - Release
   * - Repair records
     - 16
     - Super-block and failed lines
     - Flops
     - A finished MSHR with a failed far read
     - Repair step decided

At most 64 near reads, 64 near writes and 160 far reads are outstanding.

A tag write goes straight to its bank unless stage 1 reads that bank in the same cycle.
It is then placed in the bank's two-entry write buffer, which forwards it to later reads.
A read of a bank is refused while the buffered sets and the writes that can reach the
bank in that cycle (a hit in stage 3 and the entry at the head of the order queue) add up
to two. A write to a set that is already buffered merges into its entry and is not
counted. Only such a write can meet the read, so requests still in stage 2 are not
counted. A full buffer takes no reads and drains whenever the bank port is otherwise
idle. A refusal costs one cycle. The merge rule keeps a run of hits to one set, such as
the footprint reads right after a placement, from being refused every other cycle.

Footprint predictor
===================

The history table is a 1R1W SRAM of 512 rows, one per history set, each holding the four
ways and their ranks. An update reads its row and, in the next cycle, merges it and writes
it back. Because the read and the write use separate ports, a new update reads its row in
the same cycle, and the predictor takes one update per cycle. Updates wait in an
eight-entry queue and are written strictly in the order they arrive. The tag pipeline
hands them to the predictor one per cycle from its own queue of four records
(``plc_tag_updates``), each record with the victims of a decision first and its early
update last. A super-block miss reserves its record when its placement starts, and the
placement fills it. A one-step decision reserves its record when it leaves stage 3 and
fills it when it hands its layout. The queue stops at a reserved record until it is
filled, so updates decided after the start queue behind it without stalling stage 3.

The table has two ports, where one would hold the bits, because a one-port table takes
two cycles per update. When the hits of a stream cross a threshold one after another, each
makes an early update, the records fill, and stage 3 stalls the hits behind them,
which takes the hit latency past its target. With the second port, updates drain as fast
as hits make them. Only a hit that makes an early update waits in stage 3 for room in the
update queue. Hits without an early update never wait for the queue, and no request
passes an older one that waits.

A read of a row in the cycle that row is written returns the old row. The predictor
compares the two indices in the read cycle, and in the next cycle it takes the written row
from a register in place of the read data. Back-to-back updates of one set therefore
merge onto each other, and a lookup sees the update written in its own read cycle.

A lookup reads its row in the cycle it is accepted, and its result is valid two cycles
later. It is never refused after the reset walk, and it takes the read port ahead of the
head update, which starts one cycle later. The tag pipeline makes at most one lookup per
decision, so updates lose at most one cycle per decision.

A super-block miss issues its lookup once no older update that can hold a key of its
history set is left in the tag pipeline's queue, which can be in the same cycle as the
last of them is handed to the predictor (Super-block miss placement). Updates of other
history sets change neither the row it reads nor its result, so the lookup does not wait
for them, and it does not wait for any update to be written. The queue entries
accepted up to and including the lookup's cycle are marked as older, and the result is
formed from the row and the marked entries of the same history set. It is the result the
lookup would have had if every marked update had been written first. An update leaves
the queue in its read cycle, and none starts in the lookup's cycle, so every update that
is not marked is already in the row the lookup reads, from the table or through the
forward.

The rule relies on every update making its key the most recent in its set. The lowest
invalid way or the way of rank 3 takes a new key, so a set behaves as a recency stack of
distinct keys, and a key is present exactly when fewer than four other keys are more
recent than it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Result
   * - A marked entry has the looked-up key
     - The youngest such entry gives the footprint. The lookup hits when fewer than four
       distinct other keys appear in younger marked entries of the set.
   * - The row holds the key at rank ``r``, and no marked entry has it
     - The row gives the footprint. The lookup hits when ``r``, plus the number of
       distinct keys of marked entries that are not in a row way of rank below ``r``,
       is less than four.
   * - Neither
     - Miss.

The comparisons are between registers and the row that was read. Each of the eight queue
entries is compared with the lookup's index and with every other entry's partial tag,
and with the partial tags of the four ways. No RAM is searched, and a lookup writes
nothing, so later updates find the same ranks as if no lookup had been made.

Budgets
=======

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Figure
     - Budget
   * - Hit latency
     - Near latency + 7 cycles against a target of + 8, using the hit path below. The
       hit_stream test measures 46 cycles at a near latency of 40, one less than the
       table. The difference comes from how the two count the handshake cycles and has
       not been traced further.
   * - Hit throughput
     - Every stage of the hit path takes one line per cycle. Eight tag banks with write
       buffers remove most read and write conflicts, which leaves margin over 0.9
       responses per cycle. A read delayed by a full tag-bank write buffer takes one cycle
       more than the hit path below, and a hit behind hand-offs to its bank one more. Both
       can exceed the latency target under full hit load beside structural decisions. A
       hit that makes an early update while every update record is taken waits for a
       record, which can take as long as the oldest reserved record waits for its victim
       group. The latency target is met only without such waits.
   * - Predictor updates
     - One per cycle, which needs the 1R1W history table, so the early updates of a hit
       stream never stall stage 3. Under the hit_stream load the test measures a maximum
       hit latency of 48 cycles at 0.993 responses per cycle in the default build, and 46
       cycles at 1.000 in the 64-set builds.
   * - Far read channel
     - 160 reads over 150 cycles allow 1.07 lines per cycle. At 16-line footprints, 90%
       busy needs one super-block miss every 17.8 cycles, with about 11 MSHRs busy. A
       stream that also reads its footprint lines spends 16 pipeline cycles per
       super-block, so the decision stall must stay below 1.8 cycles per miss. The miss
       takes its footprint from the update of the last footprint read when both share a
       key, and the attached reads pass stage 4 without the start slot, so neither costs a
       stage 3 cycle. ``miss_stream_fp`` measures 0.941 busy on 2,048 and on 64 sets
       (``make test-top``). Over dirty victims a placement can wait for a victim group
       while the next miss starts in the second placement entry. A stream that writes its
       footprint lines instead is not covered. Each write to a pending line holds a hold
       queue entry and a write-data buffer entry (32 each) for about a far latency, so
       such a stream reaches about 32 / 150 writes per cycle and the far read channel
       about 0.2 busy.
   * - Response buffer
     - About 210 entries in use on a miss stream that reads its footprint.
   * - Write-back buffer
     - About 172 entries for dirty victims at the far read rate with a 150-cycle far
       write.
   * - Clock
     - 333 MHz on ASAP7 at the slow corner. A 32-bit add takes 1.1 ns there, and each
       stage holds about two adder delays.

Hit path
--------

The table follows a read hit with a near latency of 40 cycles. Cycles count clock edges
from the upstream AR handshake.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Action
   * - 0
     - AR handshake. The front end reserves the response buffer entry.
   * - 1
     - The tag SRAM address is presented to the bank.
   * - 2 to 3
     - Tag compare, classification, slot popcount and the hazard CAM query.
   * - 4
     - The hit is dispatched, and the near AR is valid.
   * - 5
     - Near AR handshake.
   * - 45
     - Near R data arrives.
   * - 46
     - The beat heads its ID and goes straight into the R output register, which skips
       the registered read of the response buffer.
   * - 47
     - Upstream R handshake.

Stage 4 sends hits to the near scheduler through a two-entry near output buffer. While
the buffer is empty, a hit is offered straight from stage 4 in cycle 4 and is written into
the buffer only when the near scheduler refuses it, so the buffer adds no latency. Stage 4
passes a request on whenever the buffer has room by its registered count, so that the
near scheduler's ready never reaches back into the pipeline in the same cycle. A request
answered SLVERR leaves stage 4 only with the buffer empty, so its answer never passes an
older hit.

A near R beat that does not head its ID is written into the response buffer and read out
in turn, which adds a cycle. A line copied from the far read buffer always takes that
path, even when its read heads its ID.

Synthesis
=========

RAM macros
----------

Under ``SYNTHESIS``, ``plc_ram_1p`` and ``plc_ram_1r1w`` place every array over 4,096
bits in ASAP7 macros, tiled in rows and columns: fakeram macros for the one-port wrapper
and fakeregfile macros for the two-port wrapper. The wrapper picks the macro whose tiling
has the smallest footprint, counting each macro at its LEF size plus the 2 µm placement
halo on every side. A choice by bit count alone favours many narrow macros, which cost
area in halos and put one pin per macro on the address and enable nets. A two-port array
that would need more than 64 register files falls back to the one-port 2048x39 RAM, and
such an array must never be read and written in the same cycle.

.. list-table::
   :header-rows: 1
   :widths: 34 18 30 18

   * - Array
     - Words x bits
     - Macro
     - Macros
   * - Tag bank (each of eight)
     - 256 x 1,488
     - ``fakeram7_256x256``
     - 6
   * - Predictor history table
     - 512 x 320
     - ``fakeram7_128x64``
     - 20
   * - Far read buffer
     - 160 x 512
     - ``fakeregfile_128x64``
     - 16
   * - Response buffer
     - 256 x 512
     - ``fakeregfile_128x64``
     - 16
   * - Write-back buffer
     - 192 x 512
     - ``fakeregfile_128x64``
     - 16
   * - Far read information
     - 160 x 52
     - ``fakeregfile_128x64``
     - 2
   * - Far write information
     - 192 x 42
     - ``fakeregfile_128x64``
     - 2
   * - Write-data buffer
     - 32 x 576
     - ``fakeregfile_32x46``
     - 13
   * - Move buffer
     - 16 x 512
     - ``fakeregfile_32x46``
     - 12
   * - Victim layouts
     - 16 x 576
     - ``fakeregfile_32x46``
     - 13

The arrays in the table take 158 macros, and ``make elab`` counts 174 in the whole
default build. The macro tiling is not simulated by the tests, which run the behavioral
arrays.

Elaboration checks
------------------

``make elab`` reads the slice twice in Yosys through slang. The simulation view is read
without ``SYNTHESIS``. The synthesis view is read as the flow reads it, with
``SYNTHESIS`` defined, the hierarchy kept, and the macros listed in ``syn/config.mk``
read as blackboxes from their liberty files in
``$FLOW_HOME/platforms/asap7/lib/NLDM``. Each view must pass ``hierarchy -check`` and
``check -assert`` after ``proc``, and must contain no latch. slang ties a variable that
nothing assigns to x through a buffer, so ``check`` counts it as driven. The elaboration
therefore also fails on every buffer fed by an all-x constant and names the signal. It
fails as well when ``FLOW_HOME`` is not set or a macro library is missing.

Undriven bits in the write-back engine
--------------------------------------

The synthesis log reports 11 bits of an internal wire of ``plc_wb_engine`` as used but
undriven. The warning does not point to an RTL fault. ``group_set_q`` is inferred as a
memory, and ``far_wr_o`` loads ``group_set_q[send_info.group]`` together with other
fields under one enable. Yosys ``memory_dff`` moves the 11 register bits that hold the
array read into a synchronous read port. The rest of the ``far_wr_o`` register stays, and
those 11 bits are left in it with their outputs disconnected and their inputs on the old
asynchronous read data, which has lost its driver. The bits drive nothing and the next
optimization removes them, so the later checks in the same log and the check of the
mapped netlist (``synth_check.txt``) report no problem. The warning also appears with
``plc_wb_engine`` synthesized alone, and with a five-line module that loads an array read
and another signal into one enabled register (Yosys 0.69).

Timing
------

``make synth`` runs the synthesis step of OpenROAD-flow-scripts with the slang front end,
maps each large module on its own and uses the flow's area script for ABC. OpenSTA then
times the netlist at the slow corner (WC) and 333 MHz, on data pins only. This is timing
before placement, with no wire load, an ideal clock, and no buffering of high-fanout nets
beyond the chains of small buffers that ABC inserts. A net that drives many macro pins is
therefore much slower here than after the repair in the floorplan step. Besides the 200
worst paths, the reports give the worst path into each module that has a failing
endpoint (``sta_modules.txt``).
