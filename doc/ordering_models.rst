===============
Ordering Models
===============

Two Murphi models check the ordering rules of the slice before the miss engine, the
write-back engine, the hold queue and the tag pipeline are written in RTL. The message
model (``dv/murphi/plc_messages.m``) contains the messages between MSHRs, victim records,
the hold queue and both memories. The pipeline model (``dv/murphi/plc_pipeline.m``)
contains the tag pipeline cycle by cycle with the hazard CAM, the hold queue and the set
chain. Both are written for rumur (Debian package ``rumur``).

Running the models
==================

You run both models with ``make model``. For each model X the target runs::

   rumur --output build/model/X.c dv/murphi/X.m
   cc -O2 -mcx16 -o build/model/X build/model/X.c -lpthread
   build/model/X

A model passes when the verifier prints ``No error found``. Any failed assertion or
invariant, a read of an undefined value or a deadlock ends the run with a trace. Note
that rumur builds the verifier with one thread per hardware thread of the machine that
generated it. Add ``--threads 2`` to the rumur command to limit it.

Each model has a constant ``FAULT``, 0 by default. Setting it to another value takes one
rule out, so that you can replay the case that the rule prevents. The cases are listed in
the tables below, and each has a test case description in ``dv/tests/cases``.

Message model
=============

The model holds one set with two super-blocks of two lines in a row of three slots. These
sizes are the smallest at which all three block-miss cases, a wrapping resident and an
eviction can be reached. Every request is decided atomically in acceptance order on the
tag state, so the pipeline timing is left to the second model.

.. list-table:: Message model contents
   :header-rows: 1

   * - Part
     - Size
     - Rules modelled
   * - Tag state
     - 2 super-blocks, 2 lines, 3 slots
     - Placement, the three block-miss cases, merge into the youngest active MSHR
   * - MSHRs
     - 2
     - CAM entry per operation, moves one at a time, fills from the far read buffer,
       op_ready after all handing, retirement once no request is held on it
   * - Victim records
     - 2
     - One record per evicted dirty resident, read-out into the write-back buffer
   * - Set chain
     - 3 items
     - An item hands near operations only after every older item has finished handing
   * - Hold queue
     - 3
     - Held on the youngest MSHR that moves the line, released oldest first once its
       MSHR is ready
   * - Near scheduler
     - 2
     - Handing order per slot, a read waits for older writes, a write waits for older
       reads and writes
   * - Far read buffer
     - 1
     - Reserved in MSHR order, and only after every older live record of the super-block
       has its far B
   * - Write-back buffer
     - 2
     - A far write waits for the B of every older far write of its line
   * - Upstream requests
     - 3 in flight, 4 decisions per run
     - Reads, partial and full writes, flush steps

Both memories are unordered. A near access takes effect when it completes, so a read and
a write of one slot can complete in either order unless the scheduler orders them. Far
reads and far writes complete in any order.

Only one line, the observed line, carries data values (0 or 1). Every other line always
holds 0. The run starts once with each of the four lines observed, which covers every
line position without multiplying the states by every line in flight.

The miss and write-back engines take every step as soon as their rules allow it, while
requests, flush steps, near completions, far write responses and hold releases happen in
any order. Taking an allowed step later can only delay it, because each engine step is
already gated by the chain or by the far-side rules.

A run is a sequence of at most four decisions (requests or flush steps) from reset. When
the budget is spent and everything has drained, the model starts again. A state that
cannot drain after the last decision has no move left and is reported as a deadlock, so
the deadlock check also proves that everything drains. Four decisions are enough for
every review case below.

Pipeline model
==============

The pipeline model holds the same set in a one-port tag array read at stage 1 and written
at stage 4. Stage 3 looks up the hazard CAM, and stage 4 decides, writes the tags and
hands hits, held requests and MSHR allocations. It has two MSHRs, one victim record, a
hold queue of two and a set chain of three items. A structural decision stays in stage 4
for two cycles and stalls every younger request. The S4 write is bypassed into the
stage 1 read and into stages 2 and 3. The hold queue releases one request per cycle, and
an MSHR retires at the end of a cycle in which it is ready and holds no request. Data
and the near and far memories are left out, and every super-block miss fetches only its
demanded line. At most two requests are in the pipeline at once, which is enough for every
two-request race between stages.

Properties
==========

.. list-table:: Checked properties
   :header-rows: 1

   * - Property
     - Model
     - Check
   * - Ownership
     - Both
     - No two residents claim a slot. Every near read, read-out and move read finds the
       line it expects in its slot, so no slot is written by another operation first.
   * - Data
     - Message
     - Every read returns the latest write before it in decision order. Every read-out
       returns the latest write to the evicted line.
   * - Dirty lines
     - Message
     - Once drained, every resident line is in its slot and every line that is not
       resident and dirty has its latest data in far memory.
   * - Order
     - Both
     - Far writes of a line complete in decision order. A request is held exactly when a
       live operation moves its line, on the youngest such operation. Held requests to a
       line are released in decision order. Stage 4 decides on the current tag state.
   * - Deadlock
     - Both
     - rumur deadlock check. The pipeline model adds a rule that stops new requests, so
       a state that cannot drain then stutters and is reported.
   * - Messages
     - Message
     - A near response that no queue entry expects fails an assertion.

Results
=======

The default runs were measured with the three commands of ``make model``, the verifier
pinned to two cores with ``taskset -c 6,7`` on a shared eight-core machine. The fault
runs used ``rumur --threads 2`` on the same machine. Times are the verifier's own.

.. list-table:: Runs
   :header-rows: 1

   * - Model
     - FAULT
     - Rule taken out
     - Result
     - States
     - Time
   * - Message
     - 0
     - None
     - No error
     - 3,070,206
     - 150 s
   * - Message
     - 1
     - Hold on the youngest operation (review R1)
     - Stale read
     - 402,690
     - 14 s
   * - Message
     - 2
     - Merge only without a younger decision (review R2)
     - Read-out finds S's line
     - 2,393,381
     - 107 s
   * - Message
     - 3
     - Far read ignores younger records (review R3)
     - Deadlock
     - 125,787
     - 3 s
   * - Message
     - 4
     - Far writes of a line in order (review R4)
     - Far writes reordered
     - 2,367,438
     - 102 s
   * - Message
     - 5
     - CAM entry lives until held requests drain
     - Stale read
     - 7,390
     - 0 s
   * - Message
     - 6
     - Far read buffer reserved in MSHR order
     - Deadlock
     - 139,320
     - 3 s
   * - Pipeline
     - 0
     - None
     - No error
     - 6,052,833
     - 90 s
   * - Pipeline
     - 1
     - Stage 3 lookup sees the stage 4 allocation
     - Hit on a moving line
     - 380
     - 0 s
   * - Pipeline
     - 2
     - Stage 4 drops a hit on a retired MSHR
     - Held on a retired MSHR
     - 7,422
     - 0 s
   * - Pipeline
     - 3
     - Hold on the youngest operation (review R1)
     - Held on the older MSHR
     - 35,852
     - 1 s
   * - Pipeline
     - 4
     - Bypass into the stage 1 read
     - Stale tag view
     - 4,198
     - 0 s

Findings
========

The models found three rules that the implementation needs in addition to those it
states.

Far writes of one line must be ordered by the write-back engine itself. Waiting for older
victim records before far reads keeps far writes in order only when the new allocation
reads the line from far memory. A full write with a one-line footprint allocates without
any far read, so two records of that line can have far writes outstanding together (FAULT
4, ``murphi_r4_full_write_far_order.txt``). The message model therefore issues a far
write to a line only after the B of every older far write to that line. The write-back
engine of the slice keeps the same rule (Design Review, row M1).

The stage 3 CAM lookup must also match the entry that stage 4 allocates or merges in the
same cycle. Otherwise a read accepted right behind a miss to its line misses the CAM and
is dispatched ahead of the fill and the write (FAULT 1,
``murphi_pipe_lookup_same_cycle.txt``). In the slice a structural decision stalls every
younger request, so the lookup of a younger request always comes at least a cycle after
the allocation.

A lookup hit carried from stage 3 into stage 4 must be dropped when its MSHR has retired
or retires in that cycle. The request is then dispatched as a hit, which is safe because
the MSHR retired only after its line was handed and its held requests were released.
Otherwise the request is held on a retired MSHR (FAULT 2,
``murphi_pipe_retire_after_lookup.txt``). A first fix that kept the MSHR from retiring
while a hit on it was in stage 3 or 4 deadlocked, because a stalled stage 4 miss then
waited for that very MSHR.

With every stated rule in place, the models show that the review cases R1 to R4 and the
two cases of the second review (a younger request overtaking a held one, and younger
fills taking every far read buffer entry) cannot happen. With each rule taken out, the
model finds the case.

Decisions
=========

The following choices were made where the rules left room:

- A block miss merges only into an MSHR that has not raised op_ready.
- A moved line is read into its own move entry and written once the data is back, one
  move at a time per MSHR.
- Every held request, including a demanded read, is answered through the near port after
  the fill, so answering from the far read buffer is not modelled.
- A partial write is modelled as a write of the whole line that still needs the far read.
- A flush step evicts one resident.

Left out
========

The models leave out the predictor, the victim policies and ranks (with two super-blocks
a placement never depends on them), invalidation, errors and repair, reset, upstream R
and B ordering per ID, forwarding from the write-back buffer, and requests in more than
one set. The message model checks runs of at most four decisions from reset. The pipeline
model has no data, no maintenance steps and at most two requests in the pipeline.
