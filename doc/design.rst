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
       dispatches hits, held requests and structural decisions. Holds the decision
       configuration, which markers update as they pass, and emits the trace.
   * - Victim selector
     - ``plc_victim_sel``
     - Placement of super-block misses under the three policies and the case of each
       block miss, with a fixed latency of 3 cycles and one selection per cycle.
   * - Footprint predictor
     - ``plc_predictor``
     - The 512-set, four-way history table. Lookups and updates are served in order.
   * - Miss engine
     - ``plc_miss_engine``
     - 16 MSHRs, each executing one structural operation (fill, grow, relocate or
       evict neighbor), and the hazard CAM with two entries per MSHR. Issues far reads,
       hands moves and fills to the near scheduler and raises ``op_ready``.
   * - Hold queue
     - ``plc_hold_queue``
     - 32 requests waiting for their line. Releases one per cycle, oldest first, among
       those whose MSHR has raised ``op_ready``.
   * - Set chain
     - ``plc_set_chain``
     - Orders the MSHRs and victim groups of each set by age.
   * - Write-back engine
     - ``plc_wb_engine``
     - 16 victim groups. Reads dirty lines out of the row into the write-back buffer
       when the chain allows, issues their far writes in order per line and looks up
       far reads for forwarding.
   * - Near scheduler
     - ``plc_near_sched``
     - Takes near operations from the tag pipeline, the hold queue, the miss engine and
       the write-back engine in round-robin order, keeps up to 8 of them waiting and
       issues out of order across slots while keeping per-slot order on the near port.
   * - Far scheduler
     - ``plc_far_sched``
     - Far reads into the far read buffer, forwarded lines copied from the write-back
       buffer into it, and far writes from the write-back buffer. The ID of a far read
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
#. A structural decision (super-block miss, block miss or maintenance eviction) stalls the
   whole pipeline until its new layout is written, which takes about 7 to 8 cycles for a
   super-block miss. A stall for a resource (MSHR, victim group, hold queue or near
   queue) also stalls the whole pipeline. Hits never stall it.
#. Because of that stall, the stage 3 CAM lookup of a younger request comes at least one
   cycle after the MSHR allocation of an older decision at stage 4 and always sees the
   new entry.
#. A decision hands at most one MSHR allocation, one victim group and one hold insert.
   The three hand-offs are raised together, and only when every receiver is ready, so a
   hand-off is never raised and then withdrawn. Every block miss takes a new MSHR
   chained behind the older operations of its set. The miss engine never merges a block
   miss into an older MSHR.
#. A request is held when its line is pending in a live CAM entry, and it is tagged with
   the youngest MSHR that moves the line. The demanded request of a miss is held on its
   own new MSHR. A CAM entry lives until its MSHR retires, and an MSHR retires only after
   it has raised ``op_ready`` and none of its requests is left in the hold queue. A
   younger request to the line is therefore held behind the older ones and released
   after them.
#. An MSHR can retire after a younger request has found it at the stage 3 lookup and
   before that request reaches stage 4. Stage 4 then sends the request to the near
   scheduler as a hit, because its line is already in place. Retirement is not delayed
   for such a request, because a stalled stage 4 request could then wait on a hold queue
   filled by a younger MSHR of the same set.
#. Within one set, an operation hands its near operations only after every older
   operation of the set has finished handing, including the release of every request
   held on an older MSHR.
#. Each cycle the near scheduler issues the oldest ready read and the oldest ready write.
   An operation may pass older operations of other slots but never an older operation of
   its own slot. A read of a slot waits for the B of every older write of that slot. A
   write waits for the R of every older read and the B of every older write of that
   slot.
#. A far read whose line is still to be written back by a victim record decided before
   the read's MSHR never goes to the far port. It takes the data of the youngest such
   record from the write-back buffer, waiting for the read-out when needed. Records
   decided after the MSHR are ignored. Far read buffer entries are reserved one at a
   time in MSHR allocation order, and an MSHR reserves only after every older MSHR has
   reserved all of its far reads.
#. Far writes of one line are issued in decision order, each only after the B of the
   one before. The write-back engine enforces this itself, so an MSHR never waits for a
   write-back, also when it issues no far read (a full write with a one-line footprint).
#. Every read answers through the response buffer entry reserved at its acceptance. A
   held read is released to the near scheduler after its fill has been handed, and a far
   read buffer entry is freed when the near scheduler writes it into the row. Held reads
   are not answered from the far read buffer, so a held read waits for the whole fill.
   No far read buffer entry or MSHR waits for the upstream RREADY.
#. A write is acknowledged when its near write returns its B.

The near scheduler does not prefer an open row, so near accesses are not batched per row.

Write-back engine
=================

Every decision that evicts dirty residents hands one victim group, and each evicted dirty
resident in it is a victim record. A record holds the tag of its super-block and the
dirty lines it has not yet written back, in flops, and its group holds the set. When the
set chain gives the group its turn, the engine reads the dirty lines out of the row one
per cycle into write-back buffer entries. An entry is sent as a far write once its data
is in and it is released by the per-line order below. The far B clears the line in the
record, and the group is freed once it has read out every line and received every B.

Far writes of one line
----------------------

When an entry is allocated, it looks up the youngest older record of the same set that
still has to write the line. Groups of one set read out in age order, so that record's
entry already exists. The new entry is linked behind it and released by its B. An entry
without such a record is released as soon as the look-up ends, three cycles after the
allocation, which is well before its near read data arrives.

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
     - The line goes back to its MSHR and waits until that group has finished its
       read-out or has ended, then it is looked up again. The other lines of the MSHR
       keep issuing.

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
its write-back buffer entry holds data. It then reads the write-back buffer in a cycle
without far write data and writes the far read buffer in a cycle without a far R beat,
because RREADY is always high. A copy that meets an R beat waits in a register. The
fill is reported to the miss engine in the next cycle exactly like an R beat with OKAY.
The pin is removed when the copy reads the write-back buffer, and an entry is freed by its
far B or by the last copy from it, whichever comes later.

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
     - 1P
     - Predictor
     - None
   * - Response buffer
     - 256
     - 512
     - 1R1W
     - Every accepted read
     - Last R beat
   * - Far read buffer
     - 160
     - 512
     - 1R1W
     - Every far read, one at a time in MSHR order
     - Fill written to the row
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
     - Up to ``TAGS`` victims
     - Flops
     - Every decision that evicts dirty lines
     - Last far B
   * - Hold queue
     - 32
     - Request
     - Flops
     - Every request on a pending line
     - Release

At most 64 near reads, 64 near writes and 160 far reads are outstanding.

A tag write goes straight to its bank unless stage 1 reads that bank in the same cycle.
It is then placed in the bank's two-entry write buffer, which forwards it to later reads.
A read of a bank is refused while the buffer could not take its own write and those of
the requests of that bank already between their read and their write (stages 2 and 3).
Such a refusal costs one cycle and is rare on spread traffic.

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
       responses per cycle. A read delayed by a full tag-bank write buffer takes one cycle more
       than the hit path below, which can exceed the latency target under full hit load.
   * - Far read channel
     - 160 reads over 150 cycles allow 1.07 lines per cycle. At 16-line footprints, 90%
       busy needs one super-block miss every 17.8 cycles, with about 11 MSHRs busy. A
       stream that also reads its footprint lines spends 16 pipeline cycles per
       super-block, so the decision stall must stay below 1.8 cycles per miss. With the
       present stall of 7 to 8 cycles such a stream is capped near 67%. It is held lower
       still by the 32-entry hold queue, because its reads wait for the whole fill.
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

A near R beat that does not head its ID is written into the response buffer and read out
in turn, which adds a cycle.
