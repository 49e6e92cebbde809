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
       when the chain allows and issues their far writes.
   * - Near scheduler
     - ``plc_near_sched``
     - Takes near operations from the tag pipeline, the hold queue, the miss engine and
       the write-back engine in round-robin order, keeps up to 8 of them waiting and
       issues out of order across slots while keeping per-slot order on the near port.
   * - Far scheduler
     - ``plc_far_sched``
     - Far reads into the far read buffer and far writes from the write-back buffer.
       The ID of a far read is its far read buffer entry, and the ID of a far write is
       its write-back buffer entry.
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
#. An MSHR issues no far read and does not raise ``op_ready`` until every victim group
   that was live at its allocation and contains its super-block has received all its far
   B responses. This lets far reads see written-back data and keeps the far writes of
   one line in order, also when the MSHR issues no far read (a full write with a
   one-line footprint). Far read buffer entries are reserved one at a time in MSHR
   allocation order, and an MSHR reserves only after every older MSHR has reserved all
   of its far reads.
#. Every read answers through the response buffer entry reserved at its acceptance. A
   held read is released to the near scheduler after its fill has been handed, and a far
   read buffer entry is freed when the near scheduler writes it into the row. Held reads
   are not answered from the far read buffer, so a held read waits for the whole fill.
   No far read buffer entry or MSHR waits for the upstream RREADY.
#. A write is acknowledged when its near write returns its B.

Far reads are not forwarded from the write-back buffer. A far read of a line with an older
write-back waits for that write-back to finish, and ``FAR_FORWARDS`` stays at zero. The
near scheduler does not prefer an open row, so near accesses are not batched per row.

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
     - Far B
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
     - 16 x 1,088
     - ``fakeregfile_32x46``
     - 24

The default build holds 169 macros. The macro tiling is not simulated by the tests,
which run the behavioral arrays.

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
