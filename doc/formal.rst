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
it hands on. A final lemma turns the contract at the end of the pipeline into the
request-level properties. The stage proofs have no cuts on the request: any number of
valid tags, free tags, holes anywhere, sizes 1 to SB_LINES, any way numbering and every
policy.

Running the proofs
==================

You run every task with ``make formal`` from the repository root. Each task runs in its
own folder under ``build/formal``, and ``FORMAL_JOBS`` tasks (2 unless you set it) run at a
time. To run one task by hand, for example ``choice_fit_3``::

   sby -f -d build/formal/choice_fit_3 dv/formal/plc_victim_sel.sby choice_fit_3

The ``.sby`` file names its sources relative to the repository root, so it must be run from
there. A task passes only when sby reports PASS. A failed, timed-out (600 s) or undecided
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
``opt_merge`` would otherwise share logic between the harness and the selector and the cut
would free the harness side as well.

======================  ==========================  ==========================================
Contract                Signals                     Holds when
======================  ==========================  ==========================================
positions               ``count``, ``pos``          ``count`` is the number of valid tags, each
                                                    valid resident's position is below it,
                                                    positions follow start slots and every
                                                    position below ``count`` is taken
                                                    (``positions_ok``)
list                    stage 1 registers           the first ``count`` entries are the valid
                        (``r1_*_q``)                residents in start-slot order, each ends
                                                    before any later one starts, entries
                                                    ``count`` to ``2 * count - 1`` repeat them,
                                                    and ``lru_pos`` points at rank
                                                    ``count - 1`` (``sorted_ok``), and they
                                                    match the request (``sorted_from``)
choice                  stage 2 registers           every fitting gap clears every resident,
                        (``r2_*_q``)                every candidate run clears every resident
                                                    outside its mask, every expansion of ``a``
                                                    left and ``b`` right steps that covers
                                                    ``need`` clears every resident outside
                                                    its masks, and under MAX_MIN with equal
                                                    sizes some run has a minimum rank of at
                                                    least floor(8/R) - 1 (``choice_*_ok``)
result                  ``result`` and              the request-level properties over the
                        ``vsel_result_o``           list
======================  ==========================  ==========================================

Composition
===========

The stage proofs compose into the request-level properties as follows. For a request
that is valid in cycle t:

#. ``positions`` proves the positions contract for the sort network's ``count`` and
   ``pos`` in cycle t.
#. ``list_*`` proves, with ``count`` and ``pos`` cut and assumed to meet the positions
   contract, that the values loaded into the stage 1 registers meet the list contract
   for the request. The real ``count`` and ``pos`` meet that assumption by step 1.
#. ``transfer`` proves that each register stage holds in cycle t + 1, t + 2 and t + 3
   what the stage before it computed in the cycle before, and that the valid bits follow
   each other.
#. ``choice_*`` proves, with the stage 1 registers cut and assumed to hold any list that
   meets ``sorted_ok``, that the values loaded into the stage 2 registers meet the choice
   contract for that list. By steps 2 and 3 the real stage 1 registers meet the
   assumption in cycle t + 1.
#. ``result`` proves, with the stage 2 registers cut and assumed to meet the choice
   contract for a free list that meets ``sorted_ok``, that the result meets the
   properties over that list. Taking the free list to be the stage 1 registers of cycle
   t + 1 gives the real case.
#. ``glue_*`` proves that the properties over a list imply the request-level properties
   for any request the list matches (``sorted_from``). It has no selector logic.

``pipeline_lru`` proves ``a_lru_kept`` over stages 2 and 3 together, from the stage 1
registers cut as in step 4, and joins the chain at step 4 in the same way.

Each stage proof other than ``transfer`` and ``pipeline_lru`` checks logic without state,
because everything it reads is either a free input or a cut. Such a problem is a one-step
bounded check (``mode bmc``, depth 1), which covers every cycle since any value the
signals can take in a later cycle is also free in the first.

Tasks
=====

=========================  ========  ============================================================
Task                       Mode      Checks
=========================  ========  ============================================================
``positions``              bmc, 1    positions contract
``list_head``              bmc, 1    count, free way, request fields and ``lru_pos`` of the list
``list_entries``           bmc, 1    size, rank and way of each entry, and the match with the
                                     request
``list_order``             bmc, 1    slot order of every pair of entries and the repeated copy
``choice_fit_<k>``         bmc, 1    gap ``k`` (0 to 7) clears every resident when it fits
``choice_run_<i>``         bmc, 1    candidate run ``i`` (0 to 7) clears every resident outside
                                     its mask
``choice_lru_<a>``         bmc, 1    every expansion with ``a`` (0 to 7) left steps clears every
                                     resident outside its masks
``choice_max_min``         bmc, 1    MAX_MIN run bound and run minimum ranks
``result``                 bmc, 1    ``a_no_overlap``, ``a_evict_valid``, ``a_way_free`` and
                                     ``a_max_min_kept`` over the list
``pipeline_lru``           prove, 5  ``a_lru_kept`` over the list
``transfer``               prove, 3  register transfer and valid bits
``glue_overlap``           bmc, 1    list to request for the placement checks
``glue_kept``              bmc, 1    list to request for the protection checks
``cover_hole``             cover, 6  the whole selector reaches a placement into a hole
=========================  ========  ============================================================

Whole-selector tasks
====================

The earlier whole-selector tasks are kept. ``dv/formal/plc_victim_sel_props.sv``
instantiates the selector, drives ``vsel_req_i`` from free inputs and carries each request
alongside the pipeline for ``VSEL_LATENCY`` cycles. These tasks prove cuts of the full
problem, in which the ways are numbered in slot order (``SORTED``) and every tag is valid.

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

RESULTS

Simulation checker
==================

``dv/formal/plc_vsel_props_sva.sv`` states the request-level properties as concurrent SVA
and is bound into ``plc_victim_sel`` by the unit test ``dv/unit/victim_sel_props``, which
runs with ``make test-unit``. ``dv/formal/plc_vsel_stage_sva.sv`` states the stage
contracts on the registers of ``plc_vsel_place`` and is bound there by the same test: the
positions for each request, the list one cycle later, the stage 2 registers against the
list one cycle after that, and the result against the list. Neither has any cut.
Requests have any number of valid residents, sizes from 1 to SB_LINES, packed, even or
random holes, and any way numbering. The test sends 40,000 requests on seed 11 with random
idle cycles and reports one check per request and property.

SIMULATION

Deliberate test bugs
====================

Each proof was shown to fail on a copy of the selector with one line changed. These bugs
are deliberate test bugs. They exist only in that copy and never in the repository. To
repeat one, you copy ``rtl/victim_sel``, change the line and point the ``rtl/victim_sel``
line of the ``[files]`` section at the copy. The simulation counts were taken with
``+verilator+error+limit+1000000``, so that the module's own assertions do not end the run.

BUGS
