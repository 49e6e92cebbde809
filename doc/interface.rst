=========================
Porgy-LLC Slice Interface
=========================

The Porgy-LLC slice is a memory-side cache for one eighth of the physical address
space. Its data lives in one stacked-DRAM channel behind the near port, its tags and
footprint predictor live in on-chip SRAM, and its misses and write-backs go to the
DDR5/CXL home behind the far port. Data is cached in super-blocks of 64 lines. Each set
is one 16 KB near row of 256 slots, and a super-block occupies a contiguous run of slots
that holds only the lines its predicted footprint brought in. The default build has 2,048
sets and keeps 32 MB of data.

You can build a reference model and its tests from this document alone. The rules that
change tags, placement and the predictor are applied in one acceptance order. A model
that replays that order therefore predicts the state of each set whatever the memory
latencies are. The algorithm follows Efficient Memory Architecture Design for Emerging
Technologies, chapter 2, sections 2.3.1 to 2.3.4. Its sizes and simulation results do not
apply.

Build parameters
================

You choose the geometry of a build with preprocessor defines, which ``plc_pkg`` reads.

.. list-table::
   :header-rows: 1

   * - Define
     - Default
     - Range
     - Meaning
   * - ``PLC_SETS``
     - 2048
     - 64 to 2048, power of two
     - Sets, one near row each
   * - ``PLC_TAGS``
     - 8
     - 8, 16
     - Tags per set
   * - ``PLC_SB_LINES``
     - 64
     - 32, 64
     - Lines per super-block

A build with a value outside its range stops at elaboration with an error that names the
parameter.

The following values are fixed or derived from the defines.

.. list-table::
   :header-rows: 1

   * - Name
     - Value
     - Default build
   * - ``ROW_SLOTS``
     - 256 slots of 64 bytes per set
     - 256
   * - ``ADDR_W``
     - 48
     - 48
   * - ``DATA_W``
     - 512
     - 512
   * - ``ID_W``
     - 8 (upstream)
     - 8
   * - ``USER_W``
     - 16
     - 16
   * - ``NEAR_ID_W``
     - 7
     - 7
   * - ``FAR_ID_W``
     - 8
     - 8
   * - ``LINE_W``
     - log2(``SB_LINES``)
     - 6
   * - ``SET_W``
     - log2(``SETS``)
     - 11
   * - ``TAG_W``
     - 39 - ``LINE_W`` - ``SET_W``
     - 22
   * - ``RANK_W``
     - log2(``TAGS``)
     - 3
   * - ``NEAR_ADDR_W``
     - ``SET_W`` + 14
     - 25
   * - ``TRACE_W``
     - 51 + ``SET_W`` + ``TAG_W`` + ``TAGS`` * (``TAG_W`` + 9)
     - 332

The APB interface has a 12-bit address and 32-bit data in all builds.

Ports
=====

The ports of ``plc_slice`` are flat. The slice has one clock and one reset.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Clock, 333 MHz
   * - ``rst_ni``
     - in
     - 1
     - Reset, active low, asserted asynchronously and released synchronously inside
       the slice
   * - ``slice_id_i``
     - in
     - 3
     - Static strap, the slice select bits of the addresses this slice owns
   * - ``irq_o``
     - out
     - 1
     - Level interrupt, high while ``IRQ_STATUS & IRQ_ENABLE`` is not zero
   * - ``trace_valid_o``
     - out
     - 1
     - One-cycle pulse per decision trace record
   * - ``trace_o``
     - out
     - ``TRACE_W``
     - Decision trace record (``plc_pkg::trace_t``)

Upstream AXI4 slave
-------------------

The upstream port is an AXI4 slave with the prefix ``s_axi_``. The address channels have
the same fields.

.. list-table::
   :header-rows: 1

   * - Write address
     - Read address
     - Width
     - Description
   * - ``s_axi_awid_i``
     - ``s_axi_arid_i``
     - 8
     - Transaction ID
   * - ``s_axi_awaddr_i``
     - ``s_axi_araddr_i``
     - 48
     - Byte address
   * - ``s_axi_awlen_i``
     - ``s_axi_arlen_i``
     - 8
     - Burst length minus one
   * - ``s_axi_awsize_i``
     - ``s_axi_arsize_i``
     - 3
     - Beat size
   * - ``s_axi_awburst_i``
     - ``s_axi_arburst_i``
     - 2
     - Burst type, ignored
   * - ``s_axi_awlock_i``
     - ``s_axi_arlock_i``
     - 1
     - Exclusive access, served as a normal access
   * - ``s_axi_awcache_i``
     - ``s_axi_arcache_i``
     - 4
     - Ignored
   * - ``s_axi_awprot_i``
     - ``s_axi_arprot_i``
     - 3
     - Ignored
   * - ``s_axi_awuser_i``
     - ``s_axi_aruser_i``
     - 16
     - Requester hint, a hash of the PC of the missing load
   * - ``s_axi_awvalid_i``
     - ``s_axi_arvalid_i``
     - 1
     - Valid
   * - ``s_axi_awready_o``
     - ``s_axi_arready_o``
     - 1
     - Ready

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Description
   * - ``s_axi_wdata_i``
     - in
     - 512
     - Write data
   * - ``s_axi_wstrb_i``
     - in
     - 64
     - Byte strobes
   * - ``s_axi_wlast_i``
     - in
     - 1
     - Last beat
   * - ``s_axi_wvalid_i``
     - in
     - 1
     - Valid
   * - ``s_axi_wready_o``
     - out
     - 1
     - Ready
   * - ``s_axi_bid_o``
     - out
     - 8
     - Response ID
   * - ``s_axi_bresp_o``
     - out
     - 2
     - OKAY or SLVERR
   * - ``s_axi_bvalid_o``
     - out
     - 1
     - Valid
   * - ``s_axi_bready_i``
     - in
     - 1
     - Ready
   * - ``s_axi_rid_o``
     - out
     - 8
     - Response ID
   * - ``s_axi_rdata_o``
     - out
     - 512
     - Read data
   * - ``s_axi_rresp_o``
     - out
     - 2
     - OKAY or SLVERR
   * - ``s_axi_rlast_o``
     - out
     - 1
     - Last beat
   * - ``s_axi_rvalid_o``
     - out
     - 1
     - Valid
   * - ``s_axi_rready_i``
     - in
     - 1
     - Ready

Near and far AXI4 masters
-------------------------

The near master (prefix ``m_near_``) addresses slots of the stacked DRAM, and the far
master (prefix ``m_far_``) addresses lines of the home memory. Both carry the same
signals and differ only in their widths.

.. list-table::
   :header-rows: 1

   * - Signal suffix
     - Dir
     - Near width
     - Far width
   * - ``awid_o``, ``arid_o``
     - out
     - 7
     - 8
   * - ``awaddr_o``, ``araddr_o``
     - out
     - 32
     - 48
   * - ``awlen_o``, ``arlen_o``
     - out
     - 8
     - 8
   * - ``awsize_o``, ``arsize_o``
     - out
     - 3
     - 3
   * - ``awburst_o``, ``arburst_o``
     - out
     - 2
     - 2
   * - ``awvalid_o``, ``arvalid_o``
     - out
     - 1
     - 1
   * - ``awready_i``, ``arready_i``
     - in
     - 1
     - 1
   * - ``wdata_o``
     - out
     - 512
     - 512
   * - ``wstrb_o``
     - out
     - 64
     - 64
   * - ``wlast_o``, ``wvalid_o``
     - out
     - 1
     - 1
   * - ``wready_i``
     - in
     - 1
     - 1
   * - ``bid_i``, ``rid_i``
     - in
     - 7
     - 8
   * - ``bresp_i``, ``rresp_i``
     - in
     - 2
     - 2
   * - ``bvalid_i``
     - in
     - 1
     - 1
   * - ``bready_o``
     - out
     - 1
     - 1
   * - ``rdata_i``
     - in
     - 512
     - 512
   * - ``rlast_i``, ``rvalid_i``
     - in
     - 1
     - 1
   * - ``rready_o``
     - out
     - 1
     - 1

Master transfers are single beats (AxLEN 0, AxSIZE 6, AxBURST INCR, WLAST 1). Near
addresses are ``NEAR_ADDR_W`` bits wide and zero-extended to 32. A near write of upstream
data carries the upstream strobes, and all other near and far writes have all strobes set.
The slice keeps ``rready_o`` and ``bready_o`` high on both masters from the end of reset,
because a read is issued only with its destination buffer entry reserved. At most 160
far reads and 64 near reads are outstanding. An ID is never reused on a channel while a
transfer with that ID is outstanding there.

The memories behind the masters may return R and B out of order across IDs, and they never
order a read against a write. Testbench models should do both to expose missing hazard
checks.

Near access order
-----------------

A near row holds the 256 slots of one set (16 KB), so the row of a near access is its
set. The near master issues at most one read on AR and one write on AW per cycle, and it
may reorder accesses to different slots. An access may issue only after every older
access to its slot has issued. A read also waits for the B of every older write to its
slot, and a write waits for the R of every older read and the B of every older write to
its slot. Older means generated earlier by the slice.

Among the accesses that may issue, each channel takes the oldest one to the row of the
last access it issued. It takes the oldest access to another row instead when no access
to its row may issue, or when its last ``NEAR_BATCH.LIMIT`` accesses all went to its row
and an access to another row may issue. A limit of 0 or 1 turns the preference off, and
the channel then takes the oldest access that may issue. A new limit applies from the
next issue.

With a limit of L, an access that may issue waits for at most 8 × max(L, 1) − 1 other
accesses on its channel. Each change of row on a channel is counted in ``ROW_SW_RD`` or
``ROW_SW_WR``. The first access after reset is not a change of row.

APB4 slave
----------

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Description
   * - ``apb_psel_i``
     - in
     - 1
     - Select
   * - ``apb_penable_i``
     - in
     - 1
     - Enable
   * - ``apb_pwrite_i``
     - in
     - 1
     - Write
   * - ``apb_paddr_i``
     - in
     - 12
     - Byte address
   * - ``apb_pwdata_i``
     - in
     - 32
     - Write data
   * - ``apb_pstrb_i``
     - in
     - 4
     - Ignored, registers are written whole
   * - ``apb_pprot_i``
     - in
     - 3
     - Ignored
   * - ``apb_prdata_o``
     - out
     - 32
     - Read data
   * - ``apb_pready_o``
     - out
     - 1
     - Ready, which can be held low for wait states
   * - ``apb_pslverr_o``
     - out
     - 1
     - Error

A testbench must wait for ``apb_pready_o`` on each access.

Addresses
=========

An upstream address splits into the fields below, from bit 0 up.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Default build
   * - Byte offset
     - ``[5:0]``
     - ``[5:0]``
   * - Line index ``L``
     - ``[6 +: LINE_W]``
     - ``[11:6]``
   * - Slice select
     - ``[6+LINE_W +: 3]``
     - ``[14:12]``
   * - Set
     - ``[9+LINE_W +: SET_W]``
     - ``[25:15]``
   * - Tag
     - ``[47 : 9+LINE_W+SET_W]``
     - ``[47:26]``

The slice select bits of an incoming address are ignored, because the interconnect has
already routed by them. The super-block address is ``{tag, set}``, and its base address
is ``{tag, set, slice_id_i, LINE_W'b0, 6'b0}``. Line ``L`` of a super-block is read from
and written back to the far address base + ``L`` * 64. The near address of slot ``k`` of
set ``s`` is (``s`` * 256 + ``k``) * 64.

Requests
========

A request is legal when AxLEN is 0, AxSIZE is 6 (64 bytes) and ``addr[5:0]`` is 0.
AxBURST, AxCACHE and AxPROT are ignored. An exclusive access (AxLOCK 1) is served as a
normal one and answered OKAY, never EXOKAY.

An illegal request is not cached and never changes tag state. An illegal read is answered
with AxLEN + 1 beats of SLVERR with zero data and RLAST on the last beat. All the W beats
of an illegal write up to WLAST are accepted and dropped, and the write then gets one B
with SLVERR.

A write whose 64 strobes are all set is a full write, and any other write is partial.
Strobes apply byte by byte.

R and B carry OKAY unless this document says otherwise. Responses are returned in
acceptance order per AXI ID, on each of the two channels separately, and illegal requests
keep their place in that order. Across IDs the order is free.

Acceptance order
================

The slice serializes the entries below into one acceptance order, at most one entry per
cycle:

* legal and illegal reads,
* legal and illegal writes,
* configuration markers, which are APB writes to ``POLICY``, ``THRESH``,
  ``DEFAULT_FP_LO``, ``DEFAULT_FP_HI`` and ``DBG_CTRL``,
* maintenance steps, inserted by the walker,
* repair steps after far read errors, inserted by the miss engine.

A write enters when both its AW and its first W beat are valid, and AWREADY and WREADY are
asserted together for it. AR and AW alternate when both are waiting. A repair step enters
ahead of every other waiting entry, and markers and maintenance steps take turns with
upstream requests when both are waiting. A marker enters in
the cycle its APB access completes, because PREADY is held low until the marker has
entered. A marker applies to every request accepted after it and to none before. An APB
write answered with PSLVERR is not a marker.

No two of an AR handshake, an AW and W handshake and a marker completion happen in one
cycle. The order of the entries you can see at the ports (reads, writes and markers) is
therefore the order of those events. Maintenance steps are invisible at the ports, and the
decision trace tells you where each one was placed.

The rules in the sections that follow are applied per entry in this order. For data, a
read returns, byte by byte, the latest write to its line before it in the acceptance
order, or the far memory contents at reset if there is none. Written data reaches far
memory exactly once per dirty residency, by a write-back at eviction or flush, before its
slot holds other data. An invalidate drops dirty lines without a write-back.

Tag state
=========

Each set holds ``TAGS`` tag entries and a recency rank for each valid entry. Way numbers
are not architectural. When you compare the tags of a set, sort its valid entries by start
slot.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - valid
     - 1
     - The entry holds a resident super-block
   * - tag
     - ``TAG_W``
     - Tag of the super-block
   * - start
     - 8
     - First slot of the resident
   * - state
     - 2 per line
     - Line state, see below
   * - level
     - 2
     - Highest early-update threshold already applied
   * - key
     - 22
     - Predictor key of the request that allocated the entry

.. list-table::
   :header-rows: 1

   * - Value
     - Line state
     - Meaning
   * - 0
     - ABSENT
     - Not in the slice
   * - 1
     - FETCHED
     - Brought in by the footprint, not demanded yet
   * - 2
     - CLEAN
     - Demanded, equal to far memory
   * - 3
     - DIRTY
     - Written since allocation

A line is present when its state is not ABSENT and used when it is CLEAN or DIRTY. The size
of a resident is the number of its present lines. A resident occupies slots start to
start + size - 1, modulo 256, and may wrap past slot 255. Its present lines sit there in
line order, and present line ``L`` is at slot
(start + popcount(present & ((1 << ``L``) - 1))) mod 256.

Ranks run from 0 (most recent) to the number of valid entries minus one, and no two valid
entries share one. The ranks change as follows:

* A read or write that takes effect on a resident (a hit or a block miss) makes it rank 0
  and adds one to the rank of every entry that was more recent than it.
* A new resident enters at rank 0, and all other entries add one.
* Evicted residents leave, and the ranks of the rest are compacted in their old order.
* Relocation, tag-debug reads and maintenance steps change no rank of a surviving entry.

Request outcomes
================

A legal read or write to line ``L`` of super-block (tag, set) is classified against the
valid entries of its set:

* hit, when an entry has the tag and ``state[L]`` is not ABSENT,
* block miss, when an entry has the tag and ``state[L]`` is ABSENT,
* super-block miss, when no entry has the tag.

Hit
---

A read moves a FETCHED line to CLEAN and leaves CLEAN and DIRTY lines unchanged. A write
makes the line DIRTY. The entry becomes rank 0, and the early update rule is then applied.

Super-block miss
----------------

A super-block miss is decided in these steps:

#. The predictor is looked up with key ``k`` = key(hint, ``L``). On a table hit the
   footprint ``F`` is the stored vector, and otherwise it is the low ``SB_LINES`` bits of
   the default footprint registers. Line ``L`` is then added to ``F``, and ``n`` is
   popcount(``F``).
#. Placement gives the start slot ``p`` and the set ``E`` of evicted entries, which can be
   empty.
#. Each entry in ``E`` makes its eviction update to the predictor, and its dirty lines
   are written back.
#. The new entry gets the tag, start ``p``, state FETCHED for the lines of ``F``,
   ``state[L]`` CLEAN for a read or DIRTY for a write, level 0, key ``k`` and rank 0.
#. The early update rule is applied to the new entry.

All lines of ``F`` are read from far memory, except line ``L`` when the request is a full
write. Note that the lookup in step 1 does not see the eviction updates that the same miss
makes in step 3.

Block miss
----------

A block miss on line ``L`` of resident ``S`` is resolved against the valid residents
sorted by start slot. ``N`` is the resident that follows ``S`` in slot order, wrapping
around the row. For a resident ``X``, end(``X``) is start + size, and gap_after(``X``) is
(start(next(``X``)) - end(``X``)) mod 256. For a sole resident, gap_after is 256 - size.
A gap is identified by its start slot end(``X``) and its length gap_after(``X``). Exactly
one of three cases applies.

.. list-table::
   :header-rows: 1

   * - Case
     - Condition
     - Effect
   * - 1, grow
     - gap_after(``S``) is at least 1.
     - ``S`` grows by one slot into the gap.
   * - 2, relocate
     - gap_after(``S``) is 0, and a gap other than gap_after(``S``) has at least
       size(``N``) slots. The gaps of all residents count, including the gap after ``N``.
     - ``N`` moves to the start of the smallest such gap, with the lowest start slot
       winning a tie. Its lines, states, rank and key are unchanged. ``S`` grows into the
       old first slot of ``N``.
   * - 3, evict neighbor
     - Neither of the above.
     - ``N`` is evicted. It makes its eviction update to the predictor, and its dirty
       lines are written back. ``S`` grows into the old first slot of ``N``.

In every case ``state[L]`` becomes CLEAN for a read or DIRTY for a write. The start and
the other line states of ``S`` are unchanged, so the lines of ``S`` above ``L`` now map
one slot higher. ``S`` becomes rank 0, and the early update rule is applied. Line ``L`` is
read from far memory unless the request is a full write.

Maintenance step
----------------

A maintenance step covers one set. It removes each valid entry whose super-block base
address lies in the range ``MAINT_LO`` to ``MAINT_HI``, both inclusive, compared as 48-bit
values. A flush writes back the dirty lines of each such entry and then invalidates it,
and an invalidate drops it without a write-back. Maintenance evictions make no predictor
update. Evicted entries leave the ranking.

Footprint predictor
===================

Key and hash
------------

The key of a request is the 22-bit value ``x`` = ``{hint[15:0], L[5:0]}``, with ``L``
zero-extended to six bits in a 32-line build. The table index is
``x[8:0] ^ x[17:9] ^ {5'b0, x[21:18]}`` (9 bits), and the partial tag is ``x[21:9]``
(13 bits). No two keys share a pair of index and partial tag.

History table
-------------

The table has 512 sets of four ways. Each way holds a valid bit, a partial tag and a
footprint of ``SB_LINES`` bits. Each set keeps an LRU rank for all four ways, from 0 (most
recent) to 3, which is way 0 at 0 up to way 3 at 3 after reset.

* A lookup is made only at a super-block miss. It hits when a valid way has the partial
  tag, and it changes nothing.
* An update (key, vector) writes the footprint of the valid way that has the partial tag.
  If none has it, the lowest-numbered invalid way is written, or else the way of rank 3.
  The written way becomes valid, takes the partial tag and the vector, and becomes rank 0,
  and every way that was more recent than it adds one.
* A lookup sees all updates made by the entries before it in acceptance order.
* Reset clears all valid bits.

Early update
------------

The thresholds ``T1``, ``T2`` and ``T3`` come from ``THRESH``, and a threshold of 0 is
disabled. After a request has taken effect on entry ``X`` (a hit, a block miss on ``X`` or
the allocation of ``X``), let ``u`` be popcount(used(``X``)) and let ``k`` be the largest
of 1, 2 and 3 for which ``Tk`` is not 0 and ``u`` is at least ``Tk``. If ``k`` exists and
is above level(``X``), the slice makes one update (key(``X``), used(``X``)) and sets
level(``X``) to ``k``. A request makes at most one early update.

Eviction update
---------------

An entry evicted by a super-block miss or by case 3 of a block miss makes the update
(key, used vector). Maintenance evictions and error repairs make none. Within one request,
the eviction updates of its victims come first, in increasing start order of the evicted
entries, followed by the early update of the requested super-block.

Placement
=========

A super-block miss of ``n`` lines in a set is placed by the first rule that applies. The
residents are sorted by start slot, prev and next wrap around, and end(``X``) is
(start + size) mod 256.

#. With no residents, ``p`` is 0 and nothing is evicted.
#. When a tag is free and some gap_after(``X``) is at least ``n``, ``p`` is end(``X``) of
   the smallest such gap, with the lowest ``p`` winning a tie. Nothing is evicted.
#. Otherwise residents are evicted as described below.

For each resident ``i``, the candidate run is the shortest sequence ``i``, next(``i``),
and so on, of at least one resident, whose span covers ``n``. The span is
(start(next(last)) - end(prev(``i``))) mod 256, or 256 when the run holds every resident.
The placement slot of a run is end(prev(``i``)), or start(``i``) when the run holds every
resident. The ``POLICY`` register chooses the run.

.. list-table::
   :header-rows: 1

   * - Value
     - Policy
     - Choice
   * - 0
     - LRU_EXPAND
     - Start from the resident with the largest rank. While the span does not cover
       ``n``, add the neighbor before or after the run that has the larger rank. When
       both neighbors are the same resident, add it. The placement slot is the end of the
       resident before the run, or the start of the first resident when the run holds
       every resident.
   * - 1
     - MAX_AVG
     - Score each candidate run by its mean rank and take the highest. Means are compared
       as ``sum_a * count_b`` against ``sum_b * count_a``.
   * - 2
     - MAX_MIN
     - Score each candidate run by its smallest rank and take the highest.

Ties under MAX_AVG and MAX_MIN go to the smaller span and then to the lower placement slot.
The evicted set ``E`` is the chosen run, and ``p`` is its placement slot. The new layout
never overlaps two residents. The victim selector is proved to keep slots disjoint and,
with equal-size residents and every tag valid, to keep the floor(``TAGS``/R) - 1 most
recent super-blocks under MAX_MIN and the most recent one under LRU_EXPAND, where R is the
number of residents in the longest candidate run.

Decision trace
==============

``trace_valid_o`` pulses for one cycle for each structural decision (a super-block miss
or a block miss of any case) and for each maintenance step, including a step that evicts
nothing. Records come out in acceptance order. The fields of ``trace_o`` are listed from
the most significant bit down.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Content
   * - order
     - 32
     - Number of reads, writes (legal or illegal) and markers accepted before this entry
   * - kind
     - 3
     - 1 super-block miss, 2 grow, 3 relocate, 4 evict neighbor, 5 maintenance step,
       6 repair step
   * - set
     - ``SET_W``
     - Set of the decision
   * - tag
     - ``TAG_W``
     - Tag of the requested super-block, 0 for a maintenance step
   * - start
     - 8
     - Placement slot of a super-block miss, start of ``S`` for a block miss, 0 for a
       maintenance step
   * - evict_mask
     - ``TAGS``
     - Bit ``i`` set when evicted entry ``i`` is listed
   * - evict_tag
     - ``TAGS`` * ``TAG_W``
     - Tags of the evicted entries
   * - evict_start
     - ``TAGS`` * 8
     - Start slots of the evicted entries
   * - reloc_start
     - 8
     - New start of ``N`` for a relocation, 0 otherwise

Evicted entries are listed in increasing start order from index 0, and index 0 sits in the
least significant bits of ``evict_tag`` and ``evict_start``. Unused list positions are
zero.

Registers
=========

The registers are 32 bits wide at the byte offsets below and little-endian. A register
marked marker is written through the acceptance order.

.. begin generated register table

.. Generated by sw/gen_regs.py from sw/plc_regs.csv. Edit the definition and run make regs.

.. list-table::
   :header-rows: 1
   :widths: 12 18 12 14 44

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x504C4301
     - Constant
   * - 0x004
     - ``GEOMETRY``
     - RO
     - build
     - [4:0] log2 ``SETS``, [12:8] ``TAGS``, [22:16] ``SB_LINES``
   * - 0x008
     - ``POLICY``
     - RW, marker
     - 0
     - [1:0] 0 LRU_EXPAND, 1 MAX_AVG, 2 MAX_MIN. Writing 3 answers PSLVERR.
   * - 0x00C
     - ``THRESH``
     - RW, marker
     - 0x00302010
     - [7:0] ``T1``, [15:8] ``T2``, [23:16] ``T3``. A threshold set to 0 is disabled.
   * - 0x010
     - ``DEFAULT_FP_LO``
     - RW, marker
     - 0x0000FFFF
     - Default footprint, lines 31 to 0
   * - 0x014
     - ``DEFAULT_FP_HI``
     - RW, marker
     - 0
     - Default footprint, lines 63 to 32
   * - 0x018
     - ``NEAR_BATCH``
     - RW
     - 8
     - [7:0] number of consecutive near operations to one row after which a near channel
       switches rows if another row has an allowed operation. 0 and 1 both mean no
       batching. A write applies at once, outside the acceptance order.
   * - 0x020
     - ``MAINT_LO_L``
     - RW
     - 0
     - Range low address [31:0]
   * - 0x024
     - ``MAINT_LO_H``
     - RW
     - 0
     - [15:0] range low address [47:32]
   * - 0x028
     - ``MAINT_HI_L``
     - RW
     - 0
     - Range high address [31:0]
   * - 0x02C
     - ``MAINT_HI_H``
     - RW
     - 0
     - [15:0] range high address [47:32]
   * - 0x030
     - ``MAINT_CMD``
     - WO
     - none
     - [0] flush, [1] invalidate. PSLVERR while busy, or with both or neither bit set.
   * - 0x034
     - ``MAINT_STATUS``
     - RO
     - 0
     - [0] busy
   * - 0x040
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [0] maintenance done, [1] error
   * - 0x044
     - ``IRQ_STATUS``
     - RW1C
     - 0
     - [0] maintenance done, [1] error
   * - 0x048
     - ``ERR_ADDR_L``
     - RO
     - 0
     - Captured error address [31:0]
   * - 0x04C
     - ``ERR_ADDR_H``
     - RO
     - 0
     - [15:0] captured error address [47:32]
   * - 0x050
     - ``ERR_INFO``
     - RO
     - 0
     - [0] valid, [3:1] kind (1 near read, 2 near write, 3 far read, 4 far write). Cleared
       with ``IRQ_STATUS`` bit 1.
   * - 0x060
     - ``DBG_CTRL``
     - WO, marker
     - none
     - [10:0] set, [15:12] way. Reads that tag entry in acceptance order. Set bits from
       ``SET_W`` up and way bits from log2(``TAGS``) up are ignored.
   * - 0x064
     - ``DBG_STATUS``
     - RO
     - 0
     - [0] done, cleared by a ``DBG_CTRL`` write
   * - 0x068 to 0x0A4
     - ``DBG_DATA0`` to ``DBG_DATA15``
     - RO
     - 0
     - Entry dump, see below
   * - 0x100
     - ``HITS``
     - RO
     - 0
     - Hits
   * - 0x104
     - ``SB_MISSES``
     - RO
     - 0
     - Super-block misses
   * - 0x108
     - ``BM_GROW``
     - RO
     - 0
     - Block misses, case 1
   * - 0x10C
     - ``BM_RELOCATE``
     - RO
     - 0
     - Block misses, case 2
   * - 0x110
     - ``BM_EVICT``
     - RO
     - 0
     - Block misses, case 3
   * - 0x114
     - ``PRED_HITS``
     - RO
     - 0
     - Table hits at super-block misses
   * - 0x118
     - ``PRED_MISSES``
     - RO
     - 0
     - Table misses at super-block misses
   * - 0x11C
     - ``LINES_FETCHED``
     - RO
     - 0
     - Far line reads decided by misses
   * - 0x120
     - ``LINES_USED``
     - RO
     - 0
     - Used lines of entries evicted by misses and maintenance
   * - 0x124
     - ``LINES_UNUSED``
     - RO
     - 0
     - Present but unused lines of those entries
   * - 0x128
     - ``WRITEBACKS``
     - RO
     - 0
     - Dirty lines written back
   * - 0x12C
     - ``FAR_FORWARDS``
     - RO
     - 0
     - Far reads served from the write-back buffer
   * - 0x130
     - ``RAW_WAITS``
     - RO
     - 0
     - Near reads delayed behind a near write of their slot
   * - 0x134
     - ``ERR_NEAR_RD``
     - RO
     - 0
     - Near read errors
   * - 0x138
     - ``ERR_NEAR_WR``
     - RO
     - 0
     - Near write errors
   * - 0x13C
     - ``ERR_FAR_RD``
     - RO
     - 0
     - Far read errors
   * - 0x140
     - ``ERR_FAR_WR``
     - RO
     - 0
     - Far write errors
   * - 0x144
     - ``HOLE_SLOTS``
     - RO
     - ``SETS`` * 256
     - Free slots over all sets
   * - 0x148
     - ``ROW_SW_RD``
     - RO
     - 0
     - Row switches on the near read channel
   * - 0x14C
     - ``ROW_SW_WR``
     - RO
     - 0
     - Row switches on the near write channel
   * - 0x150
     - ``REPAIRS``
     - RO
     - 0
     - Repair steps decided after far read errors

.. end generated register table

Any other address, and a write to a read-only register, answers PSLVERR and the write is
ignored. Bits outside the fields of a register are ignored on write and read as 0, and a
read of a write-only register returns 0. Counters are 32 bits and wrap. ``HITS`` to ``LINES_UNUSED`` count at decision, in
acceptance order. After the slice drains they equal the counts of a model that replays
that order. The other counters and ``HOLE_SLOTS`` change when their event happens.

Tag-debug reads
---------------

A write to ``DBG_CTRL`` enters the acceptance order as a marker. When the entry has been
read, ``DBG_STATUS.done`` is set and ``DBG_DATA0`` to ``DBG_DATA15`` hold the dump below.
A debug read changes no state.

.. list-table::
   :header-rows: 1

   * - Register
     - Content
   * - ``DBG_DATA0``
     - [7:4] rank, [3:2] level, [0] valid
   * - ``DBG_DATA1``
     - Tag
   * - ``DBG_DATA2``
     - Start
   * - ``DBG_DATA3``
     - Key, 22 bits
   * - ``DBG_DATA4`` to ``DBG_DATA7``
     - State vector bits [127:0], line ``j`` in bits 2j+1 to 2j, zero above the last line
   * - ``DBG_DATA8`` to ``DBG_DATA15``
     - Zero

The other fields carry no meaning when valid is 0. To dump a set, read every way and sort
the valid entries by start.

Flush and invalidate
--------------------

To flush or invalidate a range, write ``MAINT_LO`` and ``MAINT_HI`` and then write
``MAINT_CMD``. The range is copied when the command is accepted, and later writes to the
range registers apply to the next command only. The walker inserts
one maintenance step per set into the acceptance order, from set 0 up, interleaved with
traffic that keeps flowing. Busy clears when the last step has been decided and every
write-back decided up to then, whatever caused it, has its far B. ``IRQ_STATUS`` bit 0 is
then set. Lines written after the command can still be dirty when busy clears.

Where requests meet
===================

Requests can meet on one address, line, slot, super-block or set. The table gives the
outcome for each such place, or states that the order is free.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Meeting point
     - Outcome
   * - Two requests to one line
     - They take effect in acceptance order, for data and for line state. A read right
       after a write can wait for the near B of that write, and such waits are counted in
       ``RAW_WAITS``.
   * - Requests to different lines
     - Completion order is free, except for per-ID R and B order.
   * - One slot through relocation or shift
     - A request decided before a relocation or shift acts on its line at the old slot,
       and one decided after acts on it at the new slot. The data moves with the line,
       and only the latency shows the move.
   * - One super-block during a fill
     - A request decided after the miss sees the fill data overlaid with every write to
       the line decided before it. Fill data that arrives after a full write to its line
       never replaces that write. A block miss on a super-block whose fill is still
       running is decided like any other, in acceptance order.
   * - One set during a structural decision
     - An entry accepted after a super-block miss, block miss or maintenance step sees
       the layout that decision wrote. Acceptance may pause while the layout is written,
       and the outcome is still acceptance order. Two decisions in one
       set are resolved one after the other on the layout the older one left.
   * - A maintenance step and traffic
     - They take effect in acceptance order. A request to a super-block in the range
       accepted before its set's step completes first, and a flush then writes its data
       back. A request accepted after the step finds the super-block gone. The response to
       a legal request never precedes the trace record of a step accepted before it.
       Illegal requests are answered without waiting for the tag pipeline.
   * - A marker and traffic
     - They are ordered as described under Acceptance order. A ``DBG_CTRL`` read shows the entry as every entry before it left it.
   * - An early update and an eviction of one super-block
     - The updates are made in acceptance order. When a threshold crossing and the
       eviction of the super-block are decided back to back, the table ends with the
       vector of the eviction.
   * - Two write-backs of one line
     - Far writes of one line are issued in decision order, and the younger one only
       after the B of the older. Far memory ends with the younger data. Write-backs of
       different lines complete in any order.
   * - A far read and a write-back of its line
     - A far read of a line with a write-back decided before the read's own miss gets
       the data of the youngest such write-back. It is served from the write-back buffer
       when the line is there (counted in ``FAR_FORWARDS``), waits for the line to be
       read out of the row when it is not there yet, and reads far memory only after the
       B of that write. A write-back decided after the read's own miss evicts the
       allocation that the read is filling, and the read does not wait for it. On one
       line the far port never has a read and a write, or two writes, outstanding
       together.
   * - The hold queue and a younger request
     - A request whose line has older requests still held is held as well, and it is
       released after them in age order. A younger request to a line never takes effect
       before an older one, even when the line's move finishes while the younger request
       is in the pipeline.
   * - Illegal and legal requests on one ID
     - Responses keep per-ID acceptance order.

Errors
======

Illegal requests are answered as described under Requests. An error on a master port is
an R or B response with RRESP or BRESP bit 1 set (SLVERR or DECERR). Each such error
increments the counter of its kind. The first error is captured in ``ERR_ADDR`` and
``ERR_INFO`` with the address that the failed transfer carried on its port, and
``IRQ_STATUS`` bit 1 is set. Clearing that bit also clears ``ERR_INFO``, and the next
error is then captured. An error whose R or B handshake comes at most one cycle before the
cycle in which the clearing write completes is captured, and an earlier one is cleared with
it. A near write error on a write of upstream data answers SLVERR on
the B of that write.

The data of an SLVERR beat is zero for an illegal read and carries no meaning for any
other read. After a near write error, a far write error, or a near read error on the
slice's own read of a line (the read-out of a write-back, or the read of a relocation or a
shift), the contents of that line are not defined until a full write to it. A near read error on the read of a held request is
answered to that request with SLVERR. No error stops the slice or leaves a request
unanswered. In runs with injected memory errors, a testbench compares responses, data of
OKAY responses and the invariants, and it compares the tag dump only in runs without
errors.

Far read errors
---------------

A far read error fails one line of the super-block that the read was filling. The line
stays failed from the decision of the miss that issued the read until the repair step of
that miss. A failure is kept by line address. If another decision evicts the super-block
before its repair step, a hit on the failed line of a new residency that is decided
before the repair is still answered SLVERR, and a miss on that line, a partial write
included, is served normally. Both hold whenever the failing read returns.

* A request to a failed line, other than the miss of a new residency, that is decided
  after the miss, before the repair step and before any full write to that line decided
  after the miss is answered SLVERR. A read gets SLVERR on R. A partial write gets SLVERR on B and changes no data, and it still
  makes the line DIRTY in the tag state.
* A full write to a failed line, or to a line whose far read is still pending, replaces
  the fill data and is answered OKAY even when that far read fails. From that write on,
  requests to the line are served normally, and the line is written back like any other
  dirty line.
* Requests to the other lines of the super-block complete normally, and their writes
  reach far memory through the repair.
* An eviction by a miss, a maintenance step or the repair step writes back a failed line
  only when a full write to it was decided between the failing miss and that eviction,
  or when the evicted residency fetched the line again as described next. This holds
  also when the failing far read is still outstanding at the eviction.
* A later miss can fetch a failed line again, in a new residency of the super-block,
  before the repair step. When that far read succeeds, the slot holds defined data. The
  line stays failed by address, so a later hit on it is still answered SLVERR and a later
  partial write to it gets SLVERR and changes no data. If the line is dirty when that residency is
  evicted, by the repair step or by any other decision, it is written back with the data
  of that fetch like any other dirty line.
* A partial write is acknowledged only once the line it merges into is in the slice, so
  a far read error on that line can still be answered.

Every miss with at least one failed far read is followed by one repair step in the
acceptance order, traced with kind 6. Like a maintenance step, it is not counted in the
order field. It evicts the whole
super-block with the failed tag when that tag is resident in the set, because dropping one
line would shift every line above it. The trace record carries the tag and start of the
super-block and lists it as the only evicted entry. When the tag is not resident, the step
evicts nothing and carries start 0. The step writes back the dirty lines of the
super-block except failed lines that neither a full write replaced nor a later miss
fetched again, makes no predictor update,
adds nothing to ``LINES_USED`` or ``LINES_UNUSED``, and frees its slots in ``HOLE_SLOTS``.
Requests decided after the repair find the super-block absent.

The repair step of a miss enters the acceptance order after the MSHR of the miss has
finished all its far reads and near operations and has released its held requests. A
repair step goes ahead of every request and register write that waits to enter the
acceptance order. Each MSHR has one repair record. A finished MSHR with a failed read
frees itself into its record, and it stays allocated only while the record still holds an
older failure whose repair step has not been decided. No other resource waits for a
repair step. A request that waits for an MSHR can have at most 19 failures behind it in
the acceptance order, from the 16 live operations and the 3 decisions ahead of it in the
tag pipeline. All 16 MSHRs can only be kept together with 32 such failures, so an MSHR
always becomes free and repairs never deadlock the slice.

Reset
=====

The slice has one clock domain, and ``rst_ni`` resets all of it. While ``rst_ni`` is low
all control registers are reset, all ports are idle and nothing is accepted. The masters
drive no valid, and ``rready_o`` and ``bready_o`` are low. Requests in flight when reset
is asserted are dropped and get no response.

After reset is released APB works at once, and the registers hold their reset values. The
slice then clears all tag and history table entries, and AR, AW and W stay not ready until
that walk ends, which takes at most ``SETS``/8 + 520 cycles. After the walk all sets are
empty and the history table holds no valid way.

A reset discards the near DRAM contents, dirty lines included. The near and far memories
must be reset together with the slice, and far memory then holds its reset contents. The
behavior must not depend on the initial state of flops or RAMs.

Performance targets
===================

.. list-table::
   :header-rows: 1
   :widths: 25 30 45

   * - Figure
     - Target
     - Conditions
   * - Hit read throughput
     - At least 0.9 read responses per cycle
     - Hit traffic spread over all sets, no upstream backpressure
   * - Hit read latency
     - Near latency + 8 cycles
     - From the AR handshake to the R handshake, for a hit whose line has no write in
       flight, on an idle slice and under the hit throughput load. The near latency is
       measured from the near AR handshake to the near R valid.
   * - Far read channel
     - Busy at least 90% of cycles
     - A stream of super-block misses with 16-line footprints, far latency 150 cycles
   * - Hole slots
     - Below 10% of the data array
     - After warm-up on a stationary workload with fixed footprints per requester class

Hole-slot workload
------------------

You measure hole slots on a build with 64 sets, 8 tags and 64-line super-blocks. The
slice runs under the MAX_MIN policy, and every other register keeps its reset value. The
workload has three requester classes, and each class has its own hint, footprint and
super-blocks.

.. list-table::
   :header-rows: 1

   * - Class
     - Hint
     - Footprint
     - Share of visits
     - Super-block tags
   * - 0
     - 0x0101
     - Lines 0 to 15
     - 34%
     - 1 to 8
   * - 1
     - 0x0102
     - Lines 0 to 31
     - 33%
     - 9 to 16
   * - 2
     - 0x0103
     - Lines 0 to 63
     - 33%
     - 17 to 24

A visit reads every line of one footprint in order from line 0, with the hint of its
class. The visits come from a 32-bit linear congruential generator that starts at x = 1
and steps as x = (1664525 x + 1013904223) mod 2^32, and each draw returns x >> 8. A
visit takes three draws in turn. The first, modulo 100, picks the class by its cumulative
share (below 34 is class 0, below 67 class 1). The second, modulo 64, picks the set. The
third, modulo 8, picks block ``b``, and class ``c`` then reads the super-block with tag
8 * ``c`` + ``b`` + 1 in that set.

The first 1,000 visits warm the slice up. During the next 1,000 visits you drain the slice
after every 100th visit and read ``HOLE_SLOTS``. The figure is the mean of these ten
readings as a fraction of the 16,384 slots. The reference model gives 6.36% on this
workload, and the slice must read the same value as the model at every sample.

Note that the same shares with 20, 40 and 60-line footprints miss the target, at 11.29%
on the reference model.
