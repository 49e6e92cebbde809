===============
Ordering Models
===============

Two Murphi models check the ordering rules of the slice before the miss engine, the
write-back engine, the hold queue and the tag pipeline are written in RTL. The message
model (``dv/murphi/plc_messages.m``) contains the messages between MSHRs, victim records,
the hold queue and both memories. The pipeline model (``dv/murphi/plc_pipeline.m``)
contains the tag pipeline cycle by cycle with the hazard CAM, the hold queue, the set
chain, two placement entries, the decision entry and the predictor update queue. Both are
written for rumur (Debian package ``rumur``).

Running the models
==================

You run both models with ``make model``. It makes four runs, the message model as it is
and the pipeline model in the three cuts given under Pipeline model. For each run X the
target copies the model to ``build/model/X.m`` with its constants set, and runs::

   rumur --threads 2 --output build/model/X.c build/model/X.m
   cc -O2 -mcx16 -o build/model/X build/model/X.c -lpthread
   build/model/X

You can pick the fault with ``FAULT=n`` and the runs with ``RUNS`` (for example
``FAULT=12 RUNS=pipeline_sets make model``). The runs are ``messages``,
``pipeline_set``, ``pipeline_sets`` and ``pipeline_overlap``, and a name that is not one
of them fails the target. A verifier that runs longer than ``MODEL_TIMEOUT`` seconds (300
by default) is stopped, and the target fails, because a model that does not finish is not
a pass.

The source holds the full pipeline model, and each run sets the constants below. A
constant given in the environment replaces its value in every pipeline run (for example
``SETS=2 WRITE_SBS=2``).

==================  ======  ===========================================================
Constant            Source  Meaning
==================  ======  ===========================================================
``SETS``            2       Sets that take requests
``MAIN_SBS``        2       Super-blocks of set 0 that take requests
``SIDE_SBS``        1       Super-blocks of the other sets that take reads
``WRITE_SBS``       2       Super-blocks of set 0 that also take writes
``REQUESTS``        3       Requests in flight
``EARLY_UPDATES``   1       Hits may queue an early predictor update
``POLICY_MARKERS``  1       A policy marker may pass a placement
==================  ======  ===========================================================

A model passes when the verifier prints ``No error found``. Any failed assertion or
invariant, a read of an undefined value or a deadlock ends the run with a trace, and the
target fails. A run with a ``FAULT`` set is expected to fail in this way.

Each model has a constant ``FAULT``, 0 by default. Setting it to another value takes one
rule out, so that you can replay the case that the rule prevents. The cases are listed in
the tables below. Message model cases 1 to 6 and pipeline cases 1 to 19 also have a test
case description in ``dv/tests/cases``. Message model cases 7 and 8, for far read errors,
do not have one yet.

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
     - 3 in flight, 3 decisions per run
     - Reads, partial and full writes, flush steps
   * - Far read errors
     - 1 per run, on the observed line
     - Failed line answered SLVERR, kept by line address until the repair step, dropped
       from the write-back of every eviction, repair step of the failed miss

Both memories are unordered. A near access takes effect when it completes, so a read and
a write of one slot can complete in either order unless the scheduler orders them. Far
reads and far writes complete in any order.

Only one line, the observed line, carries data values (0 or 1). Every other line always
holds 0. The run starts once with each line of super-block 0 observed, which covers every
line position without multiplying the states by every line in flight. Super-block 1 is
never observed, because the two super-blocks are interchangeable: both start absent, and
every rule treats a super-block and the other one alike, so a run that observes
super-block 1 reaches the same states with the two swapped.

A decision that fetches the observed line can also mark that far read as failed, once per
run. The line is failed from that decision, as the Slice Interface states, so the failure
is fixed when the miss is decided rather than when the far response arrives. A failed
fill writes a value that no request wrote (2) into the slot. While the line is failed, a
hit on it is answered SLVERR: a read returns no checked data, and a partial write changes
no data but makes the line dirty. A full write replaces the line and ends the failure. A
miss on the line after its super-block was evicted fetches it again and is served
normally. The failure is kept by line address, so it also covers a hit on such a fetched
line, until the repair step. Every eviction drops the failed line from its write-back,
unless a later miss fetched it again or a full write replaced it. The MSHR of the failed
miss leaves a repair record when it retires, and the repair step then evicts the
super-block, if it is resident, and ends the failure. Like a flush step, it takes a victim
record when the super-block has dirty lines, but it does not count as a decision.

The miss and write-back engines take every step as soon as their rules allow it, while
requests, flush steps, near completions, far write responses and hold releases happen in
any order. Taking an allowed step later can only delay it, because each engine step is
already gated by the chain or by the far-side rules.

A run is a sequence of at most three decisions (requests or flush steps) from reset,
plus the repair step of a failed miss. When the budget is spent, the repair step is
decided and everything has drained, the model starts again. A state that cannot drain
after the last decision has no move left and is reported as a deadlock, so the deadlock
check also proves that everything drains. Three decisions are enough for every review
case below and for both failed-line cases. The model held four decisions before far read
errors were added, and with errors that run takes longer than the five-minute limit.

Pipeline model
==============

The pipeline model holds up to two sets, each with the geometry of the message model, in a
one-port tag array read at stage 1 and written at stage 4. Stage 3 looks up the hazard
CAM, and stage 4 decides, writes the tags and hands held requests and MSHR allocations. A
hit for the near side then waits in a one-entry issue slot, which stands for the slice's
stage 4, until the near scheduler takes it. That can happen at once or any number of
cycles later, so near back-pressure is covered. A request is decided at stage 4 only
while the issue slot is empty. The model's stages 3 and 4 therefore stand for the slice's
stages 2 and 3. The model has two MSHRs, one victim group, a hold queue of two, a set
chain of three items shared by the sets, two placement entries, one decision entry and an
update queue of two records. The S4 write is bypassed into the stage 1 read and into
stages 2 and 3. The hold queue releases one request per cycle, and an MSHR retires at the
end of a cycle in which it is ready and holds no request. Data and the near and far
memories are left out.

Structural decisions
--------------------

A super-block miss starts a placement in a free placement entry. In the cycle the miss is
decided it takes an MSHR, reserves an unfilled record at the tail of the update queue and
captures the victim policy. The footprint is the demanded line and every line above it,
and all of them are pending in the CAM entry of the new MSHR. A miss on line 0 therefore
fetches both lines, and a miss on line 1 leaves line 0 to a later block miss. The
placement fills its record in any later cycle, which stands for the layout being built,
and hands off in any later cycle after that. The hand-off writes the layout (evicting the
neighbor when both do not fit), enters the MSHR and any victim group into the set chain,
holds the demanded request and forwards the new tags into stages 2 to 4 of its set. The
MSHR cannot raise ``op_ready`` before it is in the chain.

A block miss starts the decision entry once the entry is free and the issue slot is empty,
and it reserves an unfilled record in that cycle. It takes no MSHR at the start. It hands
off once it has the MSHR, chain items, victim group and hold queue entry it needs. The
hand-off applies the block-miss case, allocates a new MSHR chained behind the older
operations of the set, fills the record, holds the demanded request and forwards the
layout. A block miss never merges into an older MSHR.

An entry holds its set from its start to its hand-off. Every younger request to the set
waits in stage 3, and stage 4 is left empty behind it, unless the request attaches to a
placement. Requests to other sets pass, hits included. A super-block miss waits in stage
4 while the decision entry holds a block miss, because the block miss allocates its MSHR
at the hand-off. Each entry counts the entries that started before it and are still in
flight, and only an entry whose count is zero hands off. This stands for the order queue
of the slice, so placements and decisions hand off in the order they started.

While a placement is in flight, a request to a footprint line of its super-block other
than the demanded line attaches, as long as fewer than ``HOLD_ENTRIES`` / 2 requests are
attached to all placements in flight together. The count is taken when the request moves
into stage 4. The attacher finds the new MSHR in the CAM and is held on it at stage 4. A
write merges its line state into the placement entry, and every attacher queues a filled
update record. The placement never waits for an attacher. When it hands off while an
attacher waits in stage 4, the hand-off merges the line state of that attacher into the
layout. The attacher is then decided on the written layout like any other request, so it
is held on the youngest MSHR that moves its line, or issued as a hit once that MSHR has
retired, and it still queues its update record.

A policy marker rule can change the policy once while placements are in flight. Only a
change since the capture matters, so the policy starts again from one value once no
placement is left, and a second change is not taken. A marker that toggled the policy
back and forth would keep a stuck placement from being reported as a deadlock.

Predictor updates and lookups
-----------------------------

The update queue writes its oldest record to the predictor table each cycle and stops at
an unfilled record. Placements, decisions and attachers queue a record as above. A hit
queues a filled record when it crosses an update threshold. The model chooses the
crossing freely at each clock edge while an entry is in flight, which is when a record
can wait in the queue, or while stage 3 holds a super-block miss, which can look up the
predictor in the same cycle. Each record carries a checker count of the older decisions
whose update is still unwritten, which an unreserved entry (FAULT 5 or 10) counts too.

Every super-block has one predictor key. The key of super-block s of set c falls in
history set (c + s) mod 2, so keys of different sets share a history set. The record of a
placement or block miss holds the key of its evicted neighbor, if there is one, and then
its own key. The record of a hit or an attacher holds its own key.

A super-block miss looks up the predictor when it moves into stage 4, after the record that
stage 4 queues in the same cycle, and again in every later cycle until the lookup is
made. The youngest queued record that holds a key of the miss's history set decides it.
An unfilled record can hold its own key and the key of every resident of its set. When
there is no such record, the lookup reads the table. When that record is filled and its
last key of the history set is the key of the miss, the lookup takes its answer from the
record. Otherwise the lookup waits. The miss is allocated only once its lookup is made.
The checker fails the lookup when an older record that it passed over, filled or
unfilled, is found to hold a key of its history set.

Runs
----

The full model does not finish within five minutes, so ``make model`` runs it in three
cuts. Each run keeps ``HOLD_ENTRIES`` 2, two MSHRs, two placement entries and one victim
group. Requests in flight count the requests in stages 1 to 4, the entries in flight and
a hit in the issue slot, but not held requests.

.. list-table:: Pipeline runs
   :header-rows: 1

   * - Run
     - Requests
     - In flight
     - What it leaves out
   * - ``pipeline_set``
     - One set. Reads of both super-blocks, writes of super-block 0
     - 2
     - Entries of different sets in flight together and every request that passes an
       entry. Dirty lines of super-block 1. An attacher beside a waiting request.
   * - ``pipeline_sets``
     - Reads of both super-blocks of set 0 and of super-block 0 of set 1
     - 2
     - Writes, dirty lines and victim groups. A third request beside two entries, so
       two placements are never in flight with an attacher or a waiting request.
   * - ``pipeline_overlap``
     - Reads of super-block 0 of sets 0 and 1
     - 3
     - Writes and super-block 1 of each set, so also the relocation and eviction cases,
       victims and a lookup that waits for a victim key.

No run has a block miss in flight beside two placements, because that needs three sets.
Policy markers are left out of every default run. You can set each constant back from
the environment (see Running the models), but the larger runs do not finish within the
limit (see Results).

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
   * - Update order
     - Pipeline
     - The predictor table is written in decision order. The record written must have no
       older decision with an unwritten update.
   * - Placement
     - Pipeline
     - The placement uses the policy captured at allocation. Every line that an attached
       write merged is dirty in the layout written, also when the attacher is still in
       stage 4 at the hand-off. An attacher is held on the placement's MSHR.
   * - Entries
     - Pipeline
     - No request to a set other than an attacher reaches stage 4 while an entry of the
       set is in flight, and no two entries hold one set. Entries hand off in the order
       they started. No super-block miss takes an MSHR while an older block miss has not
       taken its own. An MSHR raises ``op_ready``, and a victim group hands its read-outs,
       only after every request of its set decided before it has left the issue slot.
   * - Lookup
     - Pipeline
     - A predictor lookup never passes over an older unwritten update of its history set,
       unless it takes its answer from the youngest such update, which has its key.
   * - Deadlock
     - Both
     - rumur deadlock check. The pipeline model adds a rule that stops new requests, so
       a state that cannot drain then stutters and is reported.
   * - Messages
     - Message
     - A near response that no queue entry expects fails an assertion.
   * - Failed lines
     - Message
     - No far write carries the data of a failed fill. Once drained, far memory holds the
       latest write of a failed line that is resident, and the dirty-line check above
       covers a line that was fetched again.

Results
=======

The runs below were made with ``make model`` and ``FAULT=n RUNS=X make model`` on the
shared eight-core machine while other jobs held its load average at about 12 to 18. Every
run used ``rumur --threads 2``, and the times are the verifier's own. The ``messages``
FAULT 0 row is from the last ``make model``. The other ``messages`` rows come from
earlier runs of the same message model, which has not changed since, on a machine with a
load average of about 25 to 30. A pipeline fault row names the run it used, with any
constant set from the environment. FAULT 12 no longer takes out the rule of its earlier
rows (decision and placement never busy together), because that rule is gone.

The larger cuts of the current pipeline model did not finish within the limit. Two sets
with writes to super-block 0 of set 0 were stopped at 300 s, with three requests in flight
after 3,240,000 states in 225 s with about 1,000,000 still queued, and with two after
4,040,000 states in 275 s with 368,604 still queued. Without early updates and with two
requests, that run was stopped by hand after 3,250,000 states in 165 s with 141,668 still
queued. One set with three
requests in flight was stopped at 300 s with writes to super-block 0 (3,650,000 states
in 270 s) and by hand with writes to both super-blocks (4,050,000 states in 234 s). Two
sets of one super-block with writes and three requests were stopped at 300 s (2,850,000
states in 247 s), and without early updates by hand (1,630,000 states in 162 s, 363,290
queued). Three sets of one super-block, reads only and three requests, which would have
put a block miss beside two placements, were stopped by hand, with early updates after
1,640,000 states and without them after 820,000 states in 48 s, with 294,467 states
still queued. None of these runs had found an error in the states it explored, which is
not a pass. The message model with four
decisions, far read errors and both super-blocks observed was stopped by hand at 820,000
states after 201 s, and four decisions without errors had taken 3,070,206 states.

.. list-table:: Runs
   :header-rows: 1

   * - Run
     - FAULT
     - Rule taken out
     - Result
     - States
     - Time
   * - ``messages``
     - 0
     - None
     - No error
     - 342,984
     - 32 s
   * - ``messages``
     - 1
     - Hold on the youngest operation (review R1)
     - Read found another line in its slot
     - 141,311
     - 17 s
   * - ``messages``
     - 2
     - Merge only without a younger decision (review R2)
     - Read-out found another line in its slot
     - 338,854
     - 46 s
   * - ``messages``
     - 3
     - Far read ignores younger records (review R3)
     - Deadlock
     - 59,104
     - 4 s
   * - ``messages``
     - 4
     - Far writes of a line in order (review R4)
     - Far writes of a line completed out of order
     - 319,848
     - 37 s
   * - ``messages``
     - 5
     - CAM entry lives until held requests drain
     - Read found another line in its slot
     - 13,389
     - 1 s
   * - ``messages``
     - 6
     - Far read buffer reserved in MSHR order
     - Deadlock
     - 65,224
     - 4 s
   * - ``messages``
     - 7
     - Failed line dropped from every eviction's write-back
     - Read-out missed the latest write
     - 74,469
     - 11 s
   * - ``messages``
     - 8
     - Line fetched again after a failure written back
     - Invariant "drained row and far memory hold the latest writes"
     - 253,394
     - 35 s
   * - ``pipeline_set``
     - 0
     - None
     - No error
     - 809,257
     - 52 s
   * - ``pipeline_sets``
     - 0
     - None
     - No error
     - 1,968,829
     - 131 s
   * - ``pipeline_overlap``
     - 0
     - None
     - No error
     - 482,101
     - 39 s
   * - ``pipeline_set``
     - 1
     - Stage 3 lookup sees the stage 4 allocation
     - Attached request not held on the placement's MSHR
     - 1,272
     - 1 s
   * - ``pipeline_set``
     - 2
     - Lookup hit dropped when its MSHR retires
     - Request held on an operation that no longer moves its line
     - 9,446
     - 1 s
   * - ``pipeline_set``
     - 3
     - Hold on the youngest operation (review R1)
     - Request held on an older operation than the one moving its line
     - 88,828
     - 3 s
   * - ``pipeline_set``
     - 4
     - Bypass into the stage 1 read
     - S4 decided on a stale tag view
     - 7,954
     - 0 s
   * - ``pipeline_set``
     - 5
     - Update record reserved at allocation
     - Predictor table written out of decision order
     - 2,000
     - 0 s
   * - ``pipeline_set``, ``POLICY_MARKERS=1``
     - 6
     - Policy captured at allocation
     - Placement used a policy other than the one captured at allocation
     - 1,702
     - 0 s
   * - ``pipeline_set``
     - 7
     - Stage 3 wait behind a placement in flight
     - Request to the set passed a placement in flight
     - 1,410
     - 0 s
   * - ``pipeline_set``
     - 8
     - Attached line state merged into the placement
     - Placement lost the line state of an attached write
     - 2,338
     - 1 s
   * - ``pipeline_set``
     - 9
     - Stage 3 wait behind a decision in flight
     - Request to the set passed a decision in flight
     - 1,865
     - 0 s
   * - ``pipeline_sets``
     - 10
     - Update record reserved at the decision start
     - Predictor table written out of decision order
     - 1,647
     - 0 s
   * - ``pipeline_set``
     - 11
     - Decision start only with the issue slot empty
     - Operation handed ahead of an older hit of its set in the issue slot
     - 6,592
     - 0 s
   * - ``pipeline_sets``
     - 12
     - Hand-off in start order
     - Entry handed off ahead of an older one
     - 2,458
     - 0 s
   * - ``pipeline_set``
     - 13
     - Set held until the hand-off, not until the layout is built
     - Request to the set passed a placement in flight
     - 3,298
     - 0 s
   * - ``pipeline_sets``
     - 14
     - Super-block miss waits behind a block miss in flight
     - MSHR allocated ahead of an older block miss
     - 74,856
     - 4 s
   * - ``pipeline_sets``
     - 15
     - Lookup waits for a queued update of its history set
     - Lookup missed an older update of its history set
     - 1,269
     - 0 s
   * - ``pipeline_sets``
     - 16
     - Unfilled record counts the key of every resident of its set
     - Lookup missed an older update of its history set (found when the record is filled)
     - 80,052
     - 3 s
   * - ``pipeline_overlap``, ``WRITE_SBS=1``
     - 17
     - Hand-off merges an attacher still in stage 4
     - Placement lost the line state of an attached write
     - 17,007
     - 0 s
   * - ``pipeline_overlap``
     - 18
     - Attach limit over all placements in flight
     - Deadlock
     - 259,584
     - 19 s
   * - ``pipeline_set``
     - 19
     - Placement start only with the issue slot empty
     - Operation handed ahead of an older hit of its set in the issue slot
     - 4,784
     - 0 s

Findings
========

The models found four rules that the implementation needs in addition to those it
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
``murphi_pipe_lookup_same_cycle.txt``). With the two-step decision the first request to
miss the entry is an attacher right behind the allocation, which is then not held on the
new MSHR. In the slice a request to a set whose layout is still to be written waits in
stage 2, so the lookup of a younger request always comes at least a cycle after the
allocation.

A lookup hit carried from stage 3 into stage 4 must be dropped when its MSHR has retired
or retires in that cycle. The request is then dispatched as a hit, which is safe because
the MSHR retired only after its line was handed and its held requests were released.
Otherwise the request is held on a retired MSHR (FAULT 2,
``murphi_pipe_retire_after_lookup.txt``). A first fix that kept the MSHR from retiring
while a hit on it was in stage 3 or 4 deadlocked, because a stalled stage 4 miss then
waited for that very MSHR.

The two-step super-block miss decision needs four rules, and the pipeline model finds a
case for each one taken out. The update record must be reserved at allocation. A record
filled only at placement lands behind the early update of an attached request, so the
predictor table is written out of decision order (FAULT 5). The placement must use the
policy captured at allocation, because a policy marker can pass it (FAULT 6). Every
request to the set other than an attacher must wait until the layout is written, or it
reaches stage 4 with the allocation still unplaced (FAULT 7). The line state of an
attached write must be merged into the placement entry, or the placement writes the line
as clean (FAULT 8). With all four rules in place, the FAULT 0 run finds no error, so no
design case was found in the two-step decision.

The block-miss decision off the main path also needs four rules, and again the model
finds a case for each one taken out. Every younger request to the set must wait until
the decision has written its layout, or it is decided on the layout from before the
block miss (FAULT 9). The update record must be reserved when the block miss leaves for
the decision entry, because a hit to the other set can pass the decision and queue its
early update first (FAULT 10). A block miss must leave stage 4 only once the issue slot
is empty, or its MSHR can hand its near operations ahead of an older hit of the set that
is still waiting for the near scheduler (FAULT 11). The fourth rule kept the decision
entry and the placement entry from being busy together, so that the younger of the two
could not hand off first. The hand-off order of the current structure replaces it, and
FAULT 12 now takes out that order.

A lookup hit must be dropped in the cycle its MSHR retires, not when the request is
decided. Once a decision allocates MSHRs off the main path, a request that found MSHR M
at stage 3 can pass the decision and still be waiting in stage 4 when M retires. The
decision can then allocate M for its own set before the request is decided, and a check
of M's state at that point finds it live, so the request is held on an operation that
does not move its line (``murphi_pipe_lookup_reused_mshr.txt``). The first FAULT 0 run of
the model with the decision entry stopped on this case. The model now clears the lookup
hit in the retirement cycle, both in stage 3 and in a stalled stage 4. The slice's stage
4 read ``mshr_busy_i`` for the recorded MSHR in every cycle, so the same reuse would have
turned a hit that waits for the near port into a hold insert (read from the RTL, not
simulated). Stage 4 now clears its lookup hit for good in the first cycle it sees the
MSHR idle, and an MSHR is idle for at least one cycle between retirement and
reallocation. ``m5_reuse`` forces the case as far as the ports allow, and a copy without
the fix stops it on the ``a_near_kept`` assertion.

The pipeline model had a deadlock of its own that its runs did not report. A request to a
footprint line over the attach limit waits in stage 3, and the placement waited for it as
if it were an attacher, while it waited for the layout. The policy marker rule could
toggle the policy forever in that state, so the state was never a stutter, and the
deadlock showed only once a cut run left the markers out. The model now counts a request
in stage 3 as an attacher only while it can still attach, as ``plc_tag_attach`` does in
the slice, and takes at most one marker per placement. No test sends more than
``HOLD_ENTRIES`` / 2 footprint requests during one placement, so the slice is not checked
in this case.

With the markers limited, a two-set run found a second deadlock of the same kind. A block
miss of set 1 waited in stage 4 for the placement of set 0, an attacher of that placement
waited in stage 3 behind it, and the placement waited for the attacher. The placement now
waits for a stage 3 attacher only while stage 4 is empty. The slice is not affected, as
read from the RTL: a structural decision waits in S3 for ``dec_start``, so the attacher
behind it is still in S2, and ``place_finish`` waits only for an attacher in S3.

A third deadlock of the model came next in the same run. The placement filled its
reserved update record only when it wrote the layout, so an early update from a hit of
the other set filled the queue, the attacher in stage 4 waited for room, and the
placement waited for the attacher. The slice fills the record as soon as the layout is
built, ahead of the placement, for this reason (``plc_tag_place``), and the model now
does the same. The placement no longer waits for an attacher at all, so none of these
three deadlocks can come back.

Two placement entries beside the decision entry need eight more rules, and the pipeline
model finds a case for each one taken out. Entries must hand off in the order they
started, or a block miss that started behind a placement of another set hands its MSHR,
held request and trace ahead of it (FAULT 12,
``murphi_pipe_decision_placement_exclusive.txt``). A set must stay held until its entry
has handed off, not only until the layout is built, or a younger request to the set
reaches stage 4 on the old layout (FAULT 13). A super-block miss must wait while the
decision entry holds a block miss, or it takes an MSHR ahead of the older block miss,
which takes its own only at the hand-off (FAULT 14). A predictor lookup must wait for an
older queued update of its history set, or it reads the table before that update is
written (FAULT 15). An unfilled record must count as holding the key of every resident of
its set, not only its own key, because the neighbor it evicts is written with it (FAULT
16). A hand-off must merge the line state of an attacher that still waits in stage 4, or
the write of that attacher is lost from the layout (FAULT 17). The attach limit must
count the attachers of all placements in flight together. Counted per placement, the
attachers of the younger placement fill the hold queue, and the older placement cannot
hand its demanded request (FAULT 18, a deadlock). A placement, like a block miss, must
start only once the issue slot is empty, or its MSHR and victim group can hand their near
operations ahead of an older hit of the set that still waits for the near scheduler
(FAULT 19).

The first FAULT 0 run of the updated model, on two sets with three requests in flight,
stopped on a case against the design text (``murphi_pipe_attacher_after_retire.txt``). A
placement hands off while its attacher waits in stage 4 behind a hit that waits for the
near scheduler. The MSHR of the placement then fills, releases its demanded request and
retires before the attacher is decided. The design text sends every attacher to the hold
output tagged with that MSHR and with its offset from the start slot, so the attacher
would be held on a retired MSHR, and released by whichever operation takes the MSHR
next, with that operation's start slot. The model now decides an attacher whose
placement has handed off like any other request on the written layout, as the slice
already does for a request whose MSHR retires after its stage 3 lookup (Porgy-LLC Slice
Design, section Ordering model). Porgy-LLC Slice Design now states the same rule
(section Super-block miss placement, Attached requests).

The far read error rules of the Slice Interface hold in the message model: a failed line
answered SLVERR until a full write or the repair step, failures kept by line address
across an early eviction, the failed line dropped from the write-back of every eviction,
and a line fetched again by a later miss written back, by the repair step too. Each
rule taken out is found. Keeping the failed line in the write-back sends the failed fill
data to far memory (FAULT 7). Dropping a line that a later miss fetched again loses the
write of that miss, which was answered OKAY (FAULT 8).
The Slice Interface now states that such a line is written back.

With every stated rule in place, the models show that the review cases R1 to R4 and the
two cases of the second review (a younger request overtaking a held one, and younger
fills taking every far read buffer entry) cannot happen. With each rule taken out, the
model finds the case.

Decisions
=========

The following choices were made where the rules left room:

- In the message model a block miss merges only into an MSHR that has not raised
  op_ready. The pipeline model never merges a block miss, as the slice does not.
- A moved line is read into its own move entry and written once the data is back, one
  move at a time per MSHR.
- Every held request, including a demanded read, is answered through the near port after
  the fill, so answering from the far read buffer is not modelled.
- A partial write is modelled as a write of the whole line that still needs the far read.
- A flush step evicts one resident.
- The pipeline model keeps a request to a set with an entry in flight in stage 3, not
  stage 2, and decides at stage 4 where the slice decides at stage 3. A request counts
  as an attacher when it moves into stage 4 under the attach limit, as ``s2_attach_o``
  of ``plc_tag_attach`` does when the slice's request leaves stage 2.
- An attacher whose placement hands off while it waits in stage 4 is decided on the
  written layout like any other request (see Findings).
- The order queue of the slice is modelled as a count, in each entry, of the older
  entries still in flight. Two hand-offs may come in one cycle in the model, which
  covers every order the slice can take.
- The record of a placement or block miss always holds its own key, as if its request
  crossed a threshold, so that a lookup has the most keys to wait for. An attacher
  always queues a record, and a hit queues one when the model chooses a crossing.
- A far read error is fixed when the miss that issues the read is decided, and it fails
  the observed line only. The slice learns of it when the far response arrives, and
  requests decided in between are answered as the Slice Interface states, so the model
  answers them from the decision on.
- A full write hits only a failed line. Elsewhere a full write that hits is the same as a
  partial write in the model, which writes the whole line.
- The pipeline model hands a block miss to the decision entry from stage 4 and keeps the
  younger requests to its set in stage 3, as behind a placement. Only hits for the near
  side enter the issue slot, because held requests go to the hold queue at stage 4.
- The footprint is fixed by the demanded line. The lookup is modelled for its order
  only, not for the footprint it returns. The victim policy is one bit that the
  placement only has to carry unchanged, because with two super-blocks the victim is
  forced.

Left out
========

The models leave out the predictor table contents and the footprint a lookup returns, the
victim ranks and thresholds (with two super-blocks a placement never depends on them), the
far reads that start before the placement and the parked fills, invalidation, reset,
upstream R and B ordering per ID, and forwarding from the write-back buffer.

The message model holds one set and checks runs of at most three decisions from reset. It
has at most one far read error per run, on the observed line, and no near errors or far
write errors. Because the failure is fixed at the decision, the late arrival of a
failure at the write-back engine, after a victim group has been taken, is left out.
Repair records are not kept per MSHR, because with one failure per run no MSHR waits for
an older repair.

The pipeline model has no data, no errors and no maintenance or repair steps, so the
decision entry holds only block misses. It has two MSHRs, one victim group and a hold
queue of two, so at most one request attaches to the placements in flight. Each run of
``make model`` leaves out what the table under Runs says, and none has a block miss in
flight beside two placements or policy markers. Every super-block has a key of its
own, so a reserved record whose own key is also the key of a miss in another set is left
out. The placement's policy capture is
checked only with ``POLICY_MARKERS=1``, as in the FAULT 6 run. The larger cuts can be set
back (see Running the models), but they do not finish within the limit.
