=======================
Victim Selector Proofs
=======================

The victim selector (``plc_victim_sel``) is proved in SymbiYosys at TAGS = 8 and
SB_LINES = 64. Its placement must never overlap a resident that survives, and with
equal-size residents the MAX_MIN and LRU_EXPAND policies must keep the most recent
super-blocks. The protection bounds are Properties 2.3.1 and 2.3.2 of Efficient Memory
Architecture Design for Emerging Technologies, section 2.3.1.

The selector as a whole is too large to prove in one problem, so it is proved one pipeline
stage at a time. Each stage proof cuts the signals that feed the stage free, assumes the
contract that the stage before it guarantees, and proves the stage's own contract on what
it hands on. Lemmas without selector logic then turn the contract at the end of the
pipeline into the request-level properties. The stage proofs make no cut on the request:
any number of valid tags, free tags, holes anywhere, sizes 1 to SB_LINES and any way
numbering. They do not yet cover every property under every policy, so the earlier
whole-selector tasks, which prove cuts of the problem, are kept for the rest.

Running the proofs
==================

You run every task with ``make formal`` from the repository root. Each task runs in its
own folder under ``build/formal``, and ``FORMAL_JOBS`` tasks (2 unless you set it) run at a
time. To run one task by hand, for example ``choice_fit_3``::

   sby -f -d build/formal/choice_fit_3 dv/formal/plc_victim_sel.sby choice_fit_3

The ``.sby`` file names its sources relative to the repository root, so it must be run from
there. A task passes only when sby reports PASS. A failed, timed-out (1,200 s) or undecided
task fails the target.

Request assumptions
===================

Every request that is valid is assumed to be one that the tag pipeline can send:

- ``need`` is 1 to SB_LINES and the policy is 0, 1 or 2.
- Every valid resident has a size of 1 to SB_LINES and no two valid residents share a
  slot (modulo 256).
- The ranks of the valid residents are distinct and below the number of valid residents.
- The fields of invalid ways are free.

Properties
==========

The request-level properties are the following. Each is checked for the request that
entered the selector ``VSEL_LATENCY`` cycles before the result.

=====================  ===========================================================
Property               Checks
=====================  ===========================================================
``a_latency``          ``vsel_valid_o`` rises exactly ``VSEL_LATENCY`` cycles after
                       ``vsel_valid_i``
``a_no_overlap``       the block ``place`` .. ``place + need - 1`` (modulo 256) shares no
                       slot with a valid resident that is not evicted
``a_evict_valid``      only valid residents are evicted
``a_way_free``         ``way`` is a free way or an evicted one
``a_max_min_kept``     MAX_MIN evicts no resident with a rank below floor(8/R) - 1
``a_lru_kept``         LRU_EXPAND never evicts rank 0
=====================  ===========================================================

The two protection checks apply when every tag is valid and every resident has the same
size. R is the number of residents in the longest candidate run, where each resident's
candidate run is the shortest run starting there that covers ``need``. When the holes are
spread evenly every candidate run has R residents, which is the setting of the reference.
The bound also holds when the runs differ, because each resident can still lie in at most
R candidate runs.

Stage contracts
===============

The contracts are functions in ``dv/formal/plc_vsel_props_pkg.sv``. They are stated on
the named signals of ``plc_vsel_place``, which the stage harness
``dv/formal/plc_vsel_stage_props.sv`` reads by hierarchical reference. A cut is made with
the Yosys ``cutpoint`` command after ``flatten`` and before ``prep``, so that the cut signal
is driven by a free value in every cycle. The cut must come before ``prep``, because
``opt_merge`` would otherwise share logic between the harness and the selector, and the cut
would then free the harness side as well.

=========  ===========================  ===============================================
Contract   Signals                      Holds when
=========  ===========================  ===============================================
positions  ``count``, ``pos``           ``count`` is the number of valid tags, each valid
                                        resident's position is below it, positions
                                        follow start slots, every position below
                                        ``count`` is taken, and a resident at a later
                                        position starts after one at an earlier position
                                        ends and ends before it starts again
                                        (``positions_ok``)
list       stage 1 registers            the first ``count`` entries are the valid
           (``r1_*_q``)                 residents in start-slot order with distinct ways
                                        and ranks, every pair is apart as above, entries
                                        ``count`` to ``2 * count - 1`` repeat them,
                                        ``lru_pos`` points at rank ``count - 1``
                                        (``sorted_ok``), and the entries match the
                                        request (``sorted_from``)
choice     stage 2 registers            every gap that fits clears every resident, every
           (``r2_*_q``)                 candidate run clears every resident outside its
                                        mask, and the counts and request fields match
                                        the list (``choice_fit_ok``, ``choice_run_ok``,
                                        ``choice_copy_ok``)
pick       ``result``                   the result is one of the stage 2 candidates that
                                        the policy allows: a fitting gap with no eviction
                                        when a tag is free, a candidate run under MAX_AVG
                                        and MAX_MIN, or an expansion of ``a`` left and
                                        ``b`` right steps under LRU_EXPAND
                                        (``result_pick_ok``)
order      ``run_beats``                the stage 3 comparison of every pair of
                                        candidate runs equals ``run_above``
                                        (``runs_compared``), and ``run_above`` is a
                                        strict total order on runs of nonzero length
                                        with distinct indices
=========  ===========================  ===============================================

The expansion under LRU_EXPAND has two stage 2 contracts. ``choice_steps_ok`` is proved:
every left mask below ``count`` is nonempty, and left resident ``j`` is taken at step
``j - 1`` or later. ``choice_lru_ok`` is checked in simulation but not proved, because its
problem did not close (see Remaining cuts): every expansion from the least recent resident
that covers ``need`` clears every resident outside its masks. Under MAX_MIN with equal
sizes, ``choice_max_min_ok`` states that some run has a minimum rank of at least
floor(8/R) - 1, and it is also checked in simulation only.

Composition
===========

The proofs compose as follows for a request that is valid in cycle t.

#. ``positions`` proves the positions contract for ``count`` and ``pos`` in cycle t.
#. ``list_head``, ``list_entries`` and ``list_order`` prove, with ``count`` and ``pos``
   cut and assumed to meet the positions contract, that the values loaded into the stage
   1 registers meet the list contract for the request.
#. ``transfer`` proves that each register stage holds in cycles t + 1, t + 2 and t + 3
   what the stage before it computed one cycle earlier, and that the valid bits follow
   each other, so ``vsel_valid_o`` rises exactly ``VSEL_LATENCY`` cycles after
   ``vsel_valid_i``.
#. ``choice_fit_<k>`` and ``choice_run_<k>`` prove, with the stage 1 registers cut and
   assumed to meet ``sorted_ok``, that the values loaded into the stage 2 registers meet
   the choice contract for gap and run ``k``. Together they cover every gap and run.
#. ``result_max_min`` and ``result_hole`` prove, with the stage 2 registers cut and
   assumed only to hold legal counts and nonempty run masks, which the choice contract
   gives, that ``result`` meets the pick contract under MAX_MIN, and under LRU_EXPAND
   when a tag is free and a gap fits. ``choice_steps`` proves, with the stage 1 registers
   cut as in step 4, that every left mask is nonempty and that left step ``j`` comes at
   step ``j - 1`` or later. ``result_lru`` takes these two facts and proves the whole pick
   contract under LRU_EXPAND: the result is an expansion of ``a`` left and ``b`` right
   steps that covers ``need``, or that takes every resident.
#. ``order_match`` proves, with the stage 2 registers cut as in step 5, that
   ``run_beats`` equals ``run_above`` on every pair of candidate runs, and ``order_runs``
   proves that ``run_above`` is a strict total order on any three runs of nonzero length
   with distinct indices. ``result_max_avg`` then proves the pick contract under MAX_AVG,
   with the stage 2 registers cut as in step 5 and ``run_beats`` assumed to be a strict
   total order on the candidates. ``order_runs`` has no selector logic.
   ``result_best_run`` proves, with the stage 2 registers cut as in step 5, that under
   MAX_MIN the result evicts a candidate run whose minimum rank no other candidate
   exceeds (``result_best_ok``).
#. ``pick_<k>`` proves that a result equal to gap or run ``k`` of a stage 2 contract for a
   list meets ``a_no_overlap``, ``a_evict_valid`` and ``a_way_free`` over the list. The
   pick contract names some gap or run under MAX_MIN and MAX_AVG, and some gap under
   LRU_EXPAND when a tag is free and a gap fits, so the eight tasks together cover those
   results. They have no selector logic.
#. ``glue_overlap_<k>`` proves that these list-level properties imply ``a_no_overlap`` for
   way ``k`` of any request the list matches, and ``glue_overlap_0`` also proves
   ``a_evict_valid`` and ``a_way_free``. The eight tasks together cover every way.
   ``glue_kept`` does the same for ``a_lru_kept``. None of them has selector logic, and
   the join was split by way because in one problem it ran past the 600 s limit on a
   loaded machine.

``pipeline_lru`` proves ``a_lru_kept`` over the list across stages 2 and 3 together, from
the stage 1 registers cut as in step 4, and is joined to the request by ``glue_kept``.

The chain therefore proves ``a_latency`` for every policy, ``a_no_overlap``,
``a_evict_valid`` and ``a_way_free`` under MAX_MIN and MAX_AVG for any layout, the same
three under LRU_EXPAND when the block goes into a hole without eviction, and
``a_lru_kept`` for any layout of equal-size residents. Under LRU_EXPAND with eviction it
proves that the result is one of the expansions of stage 2, but not that the expansion
clears the residents it keeps. It has no cut on the request: any
number of valid tags, free tags, holes anywhere, sizes 1 to SB_LINES and any way
numbering.

Every stage proof other than ``transfer`` and ``pipeline_lru`` checks logic without state,
because everything it reads is a free input or a cut. Such a problem is a one-step bounded
check (``mode bmc``, depth 1), which covers every cycle because any value the signals can
take in a later cycle is also free in the first.

Tasks
=====

======================  ========  ===========================================================
Task                    Mode      Checks
======================  ========  ===========================================================
``positions``           bmc, 1    positions contract
``list_head``           bmc, 1    count, free way, request fields and ``lru_pos`` of the list
``list_entries``        bmc, 1    size, rank and way of each entry and the match with the
                                  request
``list_order``          bmc, 1    slot order of every pair of entries and the repeated copy
``choice_fit_<k>``      bmc, 1    gap ``k`` (0 to 7) clears every resident when it fits
``choice_run_<k>``      bmc, 1    candidate run ``k`` (0 to 7) clears every resident outside
                                  its mask
``result_hole``         bmc, 1    pick contract under LRU_EXPAND when the block goes into a
                                  hole
``choice_steps``        bmc, 1    every left mask is nonempty and the left steps come in
                                  order
``result_lru``          bmc, 1    pick contract under LRU_EXPAND, with the facts of
                                  ``choice_steps`` taken as given
``result_max_min``      bmc, 1    pick contract under MAX_MIN
``result_max_avg``      bmc, 1    pick contract under MAX_AVG, with the run order taken as
                                  given
``result_best_run``     bmc, 1    under MAX_MIN the result is a candidate run with the
                                  largest minimum rank
``order_match``         bmc, 1    ``run_beats`` equals ``run_above`` on every pair of
                                  candidates
``order_runs``          bmc, 1    ``run_above`` is strict, total and transitive
``pick_<k>``            bmc, 1    gap or run ``k`` picked meets the list-level placement
                                  checks
``pipeline_lru``        prove, 5  ``a_lru_kept`` over the list
``transfer``            prove, 3  register transfer and valid bits
``glue_overlap_<k>``    bmc, 1    list to request for the placement checks of way ``k``
``glue_kept``           bmc, 1    list to request for ``a_lru_kept``
``cover_hole``          cover, 6  the whole selector reaches a placement into a hole and an
                                  eviction, with any layout
======================  ========  ===========================================================

Remaining cuts
==============

Two properties are still proved only on the layouts of the whole-selector tasks:
non-overlap of a placement by expansion under LRU_EXPAND, and ``a_max_min_kept``. For
every other layout they rest on the argument given below for each, which you can check
against ``plc_vsel_place``, and on the simulation checker, which states both without any
cut.

What the whole-selector tasks prove
-----------------------------------

``overlap_lru`` proves ``a_no_overlap``, ``a_evict_valid`` and ``a_way_free`` under
LRU_EXPAND, and ``max_min`` proves ``a_max_min_kept``. Both are unbounded proofs by
k-induction at depth 6, on requests with every tag valid, every resident 32 slots long
and the ways numbered in slot order. Eight residents of 32 slots fill the row, so every
gap is empty. With ``need`` up to 32 every candidate run holds one resident (R = 1, and
MAX_MIN must keep ranks 0 to 6), and with ``need`` from 33 to 64 it holds two (R = 2, ranks
0 to 2 kept).

Two of the three cuts lose nothing:

* The policy is fixed, and each property applies to one policy only.
* The ways numbered in slot order (``SORTED``) stand for every numbering. Stages 2 and 3
  read the request only through the stage 1 list, and the list proofs show that two
  requests that differ only in their way numbering give lists that differ only in the
  ``way`` entries. Those entries are used only to build the eviction masks and to choose
  ``result.way``, so the evicted residents, the place and the kept residents are the same
  for both, and ``result.way`` is an evicted way in both.

The third cut, one size of 32 with every tag valid, is a restriction. The two arguments
below cover the other layouts.

Expansion under LRU_EXPAND
--------------------------

The stage chain proves every step of non-overlap by expansion except two:
``choice_lru_ok`` on the stage 2 registers, and the join of a picked expansion to the
list-level properties. The second follows from the first without selector logic,
because a picked expansion is one whose masks and place ``choice_lru_ok`` covers, and
its way is in the mask. The first holds for every list by this argument.

Take a list of n residents in slot order, with positions counted modulo n, and the least
recent at position L. Stage 2 reads entry L + n - j for left step j, which lies between 0
and 2n - 1, and the list contract makes entries n to 2n - 1 repeat entries 0 to n - 1. For
``a`` left and ``b`` right steps with ``a + b + 1`` below n:

* ``left_mask[a] | right_mask[b]`` holds the ways of positions L - ``a`` to L + ``b``,
  because step j compares the way of position L - j (left) or L + j (right) for j from 1
  to ``a`` or ``b``, and ``lru_way`` is always in the left mask.
* ``left_place[a]`` is the end of position P = L - ``a`` - 1, ``left_reach[a]`` is the
  distance up from that end to the start of L, and ``right_reach[b]`` is the distance up
  from the start of L to the start of position Q = L + ``b`` + 1.
* Going up the row from the end of P, the evicted positions P + 1 to Q - 1 come first and
  then Q, because every resident ends before the next one in slot order starts. The start
  of L lies between the end of P and the start of Q, so the two reaches add up to the
  distance from the end of P to the start of Q.
* The block starts at the end of P and is ``need`` long, which the span check keeps within
  that distance. Every kept resident lies in positions Q to P going up, which starts at the
  start of Q and ends at the end of P, so none of them meets the block.

When ``a + b + 1`` equals n every resident is evicted, and there is nothing to clear.

Some of the split problems did close. ``choice_lru_ok`` for n = 5 and ``a`` = 1 (every
``b``) passed in 130 s, and for n = 8, ``a`` = 0 and ``b`` = 0 in 136 s, with
bitwuzla on a machine with a load average of about 25. Covering every n, ``a`` and ``b``
that way takes 36 or more tasks of that size, which is too long for CI, so none of them is
kept as a task.

MAX_MIN protection bound
------------------------

The stage chain proves that MAX_MIN evicts the residents of a candidate run with the
largest minimum rank among the candidates (``result_max_min`` and
``result_best_run``). The bound holds for every layout of eight equal-size residents by
this argument.

Let R be the number of residents in the longest candidate run, and K = floor(8/R) - 1.
Candidate run i holds the residents i to i + ``run_len[i]`` - 1, and ``run_len[i]`` is at
most R because the run closes at the first span that covers ``need``. A resident therefore
lies in at most R candidate runs, the runs that start at it or at one of the R - 1
residents before it. The K most recent residents (ranks 0 to K - 1) lie in at most
K * R runs, which is at most 8 - R and so fewer than 8. Some run i holds none of them, and
its ``run_min[i]``, the minimum rank over its members, is at least K. The run that MAX_MIN
takes has a minimum of at least that, so every resident it evicts has a rank of at least
K.

What is not proved is that ``run_min`` is the minimum over the members of the run and
that ``run_len`` is at most R (``choice_max_min_ok``), and the join from the list to the
request, where R is computed from the request in slot order.

Problems that did not close
---------------------------

The following problems were run and stopped, or timed out, before they closed.

=============================================  ==========================  ===========
Problem                                        Engine                      Stopped at
=============================================  ==========================  ===========
expansion contract (``choice_lru_ok``), every  smtbmc bitwuzla, bmc 1      10 min
n, ``a`` and ``b`` in one problem
expansion contract for n = 8, every ``a``      smtbmc bitwuzla, bmc 1      10 min
and ``b``
expansion contract for ``a`` = 0, every n      smtbmc bitwuzla, bmc 1      10 min
expansion contract for n = 5 and ``a`` = 1     smtbmc yices, smtbmc        3 min
                                               boolector, bmc 1
expansion contract for n = 5 and ``a`` = 1     abc bmc3                    passed, 518 s
expansion contract and step facts for n = 8,   smtbmc bitwuzla, bmc 1      passed, 394 s
``a`` = 0 and ``b`` = 0 in one problem
join of a picked expansion to the list         smtbmc bitwuzla, bmc 1      5 min
MAX_MIN run bound (``choice_max_min_ok``)      smtbmc bitwuzla, bmc 1      7 min
pick contract under MAX_AVG, run order not     smtbmc bitwuzla, bmc 1      600 s
taken as given                                                             (timeout)
``run_above`` transitive through run 0 of      smtbmc bitwuzla, bmc 1      600 s
eight, all 42 triples in one problem                                       (timeout)
list-to-request join of ``a_max_min_kept``     smtbmc bitwuzla, bmc 1      5 min
stage 1 in one problem, sort network uncut     smtbmc bitwuzla, prove 3    5.5 min
stage 1 in one problem, sort network uncut     smtbmc yices, prove 3       6 min
stage 1 in one problem, sort network uncut     abc pdr                     5 min
stages 2 and 3 in one problem, non-overlap     smtbmc bitwuzla, prove 4    6 min
under MAX_MIN or under LRU_EXPAND
all eight gaps in one problem                  smtbmc bitwuzla, bmc 1      6 min
all eight gaps in one problem                  smtbmc yices, bmc 1         4 min
=============================================  ==========================  ===========

These were run while the machine was loaded by other jobs, so the times are only a lower
bound on what the problems need. Splitting the step facts out of the expansion contract
made it about three times faster (394 s to 136 s for the same case), and the step facts
alone closed in 12 s, which is the ``choice_steps`` task. The MAX_AVG pick problem holds
the cross-multiplied scores of every pair of runs, which the solver must order to find a
winner. It closes once the order is split out as above, because ``order_runs`` needs only
three runs and ``result_max_avg`` then reasons about the order bits alone. The
whole-selector problems that were run earlier and did not finish within their limit are:
the unrestricted layout (600 s), free way numbering with any equal size (600 s), MAX_MIN
with any equal size (400 s) or with size 16 or 8 (240 s), and non-overlap with any equal
size (240 s).

Whole-selector tasks
====================

``dv/formal/plc_victim_sel_props.sv`` instantiates the whole selector, drives
``vsel_req_i`` from free inputs and carries each request alongside the pipeline for
``VSEL_LATENCY`` cycles. Its tasks prove cuts of the full problem, in which the ways are
numbered in slot order (``SORTED``) and every tag is valid, with k-induction at depth 6.
They still hold the only proofs of LRU_EXPAND placement by expansion and of
``a_max_min_kept`` (see Remaining cuts). ``cover_hole`` uses the same harness without cuts.

===================  ===========  ===========================================================
Task                 Policy       Layout
===================  ===========  ===========================================================
``overlap_lru``      LRU_EXPAND   every tag valid, size 32 (the row is full)
``overlap_max_avg``  MAX_AVG      every tag valid, size 32
``overlap_max_min``  MAX_MIN      every tag valid, size 32
``max_min``          MAX_MIN      every tag valid, size 32, so R is 1 or 2
``lru``              LRU_EXPAND   every tag valid, any equal size (1 to 32), holes anywhere
``cover``            any          every tag valid, any equal size
===================  ===========  ===========================================================

Results
=======

The times are the elapsed times that sby reports for each task, measured in one run of
``time make formal FORMAL_JOBS=2``, which reported 54 passed and 0 failed and took
25 min 28 s in all. The shared 8-core machine carried a load average of about 28 from
other jobs during the run, so the times are long.

==========================  ======  ========  ======================  ======  ========
Task                        Result  Time (s)  Task                    Result  Time (s)
==========================  ======  ========  ======================  ======  ========
``positions``               PASS    228       ``result_best_run``     PASS    18
``list_head``               PASS    42        ``order_match``         PASS    21
``list_entries``            PASS    523       ``order_runs``          PASS    87
``list_order``              PASS    351       ``choice_steps``        PASS    11
``choice_fit_0`` to _7      PASS    27 to 47  ``pipeline_lru``        PASS    97
``choice_run_0`` to _7      PASS    25 to 92  ``transfer``            PASS    52
``pick_0`` to _7            PASS    7 to 18   ``glue_kept``           PASS    12
``glue_overlap_0`` to _7    PASS    9 to 13   ``cover_hole``          PASS    104
``result_hole``             PASS    24        ``overlap_lru``         PASS    73
``result_lru``              PASS    29        ``overlap_max_avg``     PASS    107
``result_max_min``          PASS    30        ``overlap_max_min``     PASS    84
``result_max_avg``          PASS    28        ``max_min``             PASS    62
``lru``                     PASS    78        ``cover``               PASS    45
==========================  ======  ========  ======================  ======  ========

The three tasks added in this form take 11 s (``choice_steps``), 18 s
(``result_best_run``) and 9 to 13 s each (``glue_overlap_<k>``). The join they replace,
``glue_overlap`` in one problem, timed out at 600 s in the run before on the same loaded
machine. Note that ``list_entries`` took 523 s there, and it did time out at 600 s in a
``.ci/run`` on 8 cores while two layouts and a synthesis shared the machine, where it
passes in 230 CPU seconds alone. The limit is therefore
1,200 s. It bounds only the wall time of a task, and the depth of every proof is the same.

The ``cover_hole`` task reaches one trace for each of: an eviction, and a placement into a
hole with no eviction and more than two valid residents. The ``cover`` task reaches one
trace for each of: an eviction, a MAX_MIN request with R = 1, and an LRU_EXPAND request
with every tag valid.

Simulation checker
==================

``dv/formal/plc_vsel_props_sva.sv`` states the request-level properties as concurrent SVA
and is bound into ``plc_victim_sel`` by the unit test ``dv/unit/victim_sel_props``, which
runs with ``make test-unit``. ``dv/formal/plc_vsel_stage_sva.sv`` states the stage
contracts on the registers of ``plc_vsel_place`` and is bound there by the same test: the
positions for each request, the list one cycle later, the stage 2 registers against the
list one cycle after that, the result against the stage 2 registers (the pick, and under
MAX_MIN the run with the largest minimum), and the result against the list. Neither has any cut.
Requests have any number of valid residents, sizes from 1 to SB_LINES, packed, even or
random holes, and any way numbering. The test sends 40,000 requests on seed 11 with random
idle cycles and reports one check per request and property.

On the unchanged selector the test passes 253,430 checks in about three seconds: 40,000
non-overlap, 6,626 MAX_MIN, 6,804 LRU_EXPAND, and 40,000 each for the positions, the list,
the stage 2 registers, the pick and the result against the list. The stage 2 check
includes the expansion and MAX_MIN contracts that are not proved (``choice_lru_ok`` and
``choice_max_min_ok``), and the step facts that ``choice_steps`` proves.

Deliberate test bugs
====================

Each proof in the table below was shown to fail on a copy of the selector with one line
changed. ``list_order``, ``result_lru``, the gap and run tasks other than index 0, and the
lemmas without selector logic (``pick_<k>``, ``glue_overlap_<k>`` and ``glue_kept``) were not
run against a bug. Bug 4 could not be reached under the whole-selector cuts and is now
found by ``choice_fit_0``. These bugs are deliberate test bugs. They exist only in that copy and never in the repository. To
repeat one, you copy ``rtl/victim_sel``, change the line and point the ``rtl/victim_sel``
line of the ``[files]`` section at the copy. The simulation counts were taken with
``+verilator+error+limit+1000000``, so that the module's own assertions do not end the run.

Bugs 5 and 6 change ``plc_vsel_sort.sv`` and the others change ``plc_vsel_place.sv``. The
proof column gives the task that was run against the bug and the time it took to fail.
The simulation column counts failed checks of both checkers out of 253,430.

===  =============================================  ====================  ======================  ===========
Bug  Change                                         Effect                Proof                   Simulation
===  =============================================  ====================  ======================  ===========
1    ``span >= r1_need_q`` to                       candidate run one     ``choice_run_0`` fails  4,170 failed
     ``span + 1'b1 >= r1_need_q``                   slot short            (12 s)
2    ``return score_a > score_b`` to                lowest score wins     ``max_min`` fails at    12,538 failed
     ``return score_a < score_b``                                         step 5 (36 s)
3    ``right_min[l] > left_min[j]`` to              expands toward the    ``pipeline_lru`` fails  2,096 failed
     ``right_min[l] < left_min[j]``                 more recent side      at step 4 (34 s)
4    ``gap[k] >= r1_need_q`` to                     hole one slot short   ``choice_fit_0`` fails  1,507 failed
     ``gap[k] + 1'b1 >= r1_need_q``                                       (10 s)
5    ``start_i[j] < start_i[i]`` to                 each resident counts  ``positions`` fails     134,041 failed
     ``start_i[j] <= start_i[i]``                   itself                (10 s)
6    ``start_i[i] + size_i[i][SLOT_W-1:0]`` to      end one slot early    ``list_entries`` fails  82,133 failed
     ``start_i[i] + size_i[i][SLOT_W-1:0] - 1'b1``                        (14 s)
7    ``count - 1'b1) lru_pos`` to                   expansion starts at   ``list_head`` fails     37,794 failed
     ``count - 2'd2) lru_pos``                      the wrong resident    (11 s)
8    ``result.place = r2_gap_place_q[k]`` to        hole placement one    ``result_hole`` fails   6,042 failed
     ``result.place = r2_gap_place_q[k] + 1'b1``    slot late             (26 s)
9    ``r2_need_q <= r1_need_q`` to                  stage 2 register      ``transfer`` fails at   40,000 failed
     ``r2_need_q <= r1_need_q + 1'b1``              off by one            step 3 (34 s)
10   ``result.way = WAY_W'(i)`` to                  new tag goes to a     ``result_max_min``      88,610 failed
     ``result.way = WAY_W'(i + 1)``                 surviving way         fails (14 s)
===  =============================================  ====================  ======================  ===========

Bug 2 was found first by the whole-selector task ``max_min`` and is now also found by
``result_best_run``, which fails in 16 s. Bug 1 also fails ``overlap_max_min`` (22 s), and
bug 3 also fails ``lru`` (21 s). ``choice_steps`` still passes with bug 3, because the
steps stay in order, and it fails in 12 s when ``left_pos[j]`` is computed from
``NUM_W'(j) - 2'd2`` in place of ``NUM_W'(j) - 1'b1``.
