=======================
Victim Selector Proofs
=======================

The victim selector (``plc_victim_sel``) is proved in SymbiYosys at TAGS = 8 and
SB_LINES = 64. Its placement must never overlap a resident that survives, and with
equal-size residents the MAX_MIN and LRU_EXPAND policies must keep the most recent
super-blocks. The protection bounds are Properties 2.3.1 and 2.3.2 of Efficient Memory
Architecture Design for Emerging Technologies, section 2.3.1.

Running the proofs
==================

You run every task with ``make formal`` from the repository root. Each task runs in its
own folder under ``build/formal``. To run one task by hand, for example ``lru``::

   sby -f -d build/formal/lru dv/formal/plc_victim_sel.sby lru

The ``.sby`` file names its sources relative to the repository root, so it must be run from
there. A task passes only when sby reports PASS. A failed, timed-out (600 s) or undecided
task fails the target.

Harness
=======

``dv/formal/plc_victim_sel_props.sv`` instantiates the selector, drives ``vsel_req_i``
from free inputs and carries each request alongside the pipeline for ``VSEL_LATENCY``
cycles. The result is then checked against the request that produced it. The property
functions are in ``dv/formal/plc_vsel_props_pkg.sv`` and are shared with the simulation
checker. Reset is asserted in the first cycle only. The block-miss port is tied off.

Every request that is valid is assumed to be one that the tag pipeline can send:

- ``need`` is 1 to SB_LINES and the policy is 0, 1 or 2.
- Every valid resident has a size of 1 to SB_LINES and no two valid residents share a
  slot (modulo 256).
- The ranks of the valid residents are distinct and below the number of valid residents.
- The fields of invalid ways are free.

The checks are listed below. ``a_latency`` is part of every task.

=====================  ===========================================================
Assertion              Checks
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

Cuts
====

The full problem does not close in ten minutes, so each task proves a cut of it. The
ways are numbered in slot order in every task (``SORTED``), which leaves the selector's
sort network with a single ordering to handle. The policy and the layout are fixed per
task with the harness parameters ``POLICY``, ``SIZE`` and ``SORTED``.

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

Note that the proofs never see a free tag, so placement into a hole (no eviction) is
covered only by the simulation checker below. The following problems were run and did
not finish within their limit: the unrestricted layout (600 s), free way numbering with
any equal size (600 s), MAX_MIN with any equal size (400 s) or with size 16 or 8 (240 s),
and non-overlap with any equal size (240 s).

Results
=======

Every proof task is an unbounded proof by k-induction (``smtbmc bitwuzla``, depth 6).
The times are the elapsed times that sby reports for
``sby -f -d build/formal/<task> dv/formal/plc_victim_sel.sby <task>``, measured one task
at a time on a shared 8-core machine.

===================  ======  ========
Task                 Result  Time (s)
===================  ======  ========
``overlap_lru``      PASS    33
``overlap_max_avg``  PASS    33
``overlap_max_min``  PASS    29
``max_min``          PASS    23
``lru``              PASS    24
``cover``            PASS    29
===================  ======  ========

``make formal`` took 2 min 55 s in all, measured with ``time make formal``.

The ``cover`` task reaches one trace for each of: an eviction, a MAX_MIN request with
R = 1, and an LRU_EXPAND request with every tag valid.

Simulation checker
==================

``dv/formal/plc_vsel_props_sva.sv`` states the same properties as concurrent SVA and is
bound into ``plc_victim_sel`` by the unit test ``dv/unit/victim_sel_props``, which runs
with ``make test-unit``. It has none of the cuts. Requests have any number of valid
residents, sizes from 1 to SB_LINES, packed, even or random holes, and any way numbering.
The test sends 40,000 requests on seed 11 with random idle cycles and reports one check
per request and property. It passes 53,430 checks (40,000 non-overlap, 6,626 MAX_MIN and
6,804 LRU_EXPAND) in under a second.

Deliberate test bugs
====================

Each proof was shown to fail on a copy of the selector with one line of
``plc_vsel_place.sv`` changed. These bugs are deliberate test bugs. They exist only in
that copy and never in the repository. To repeat one, you copy ``rtl/victim_sel``, change
the line and point the ``rtl/victim_sel`` line of the ``[files]`` section at the copy.
The simulation counts were taken with ``+verilator+error+limit+1000000``, so that the
module's own assertions do not end the run.

===  ============================================  ===================  ========================  ===========
Bug  Change                                        Effect               Proof                     Simulation
===  ============================================  ===================  ========================  ===========
1    ``span >= r1_need_q`` to                      candidate run one    ``overlap_max_min``       508 failed
     ``span + 1'b1 >= r1_need_q``                  slot short           fails at step 5 (22 s)
2    ``return score_a > score_b`` to               lowest score wins    ``max_min`` fails at      6,269 failed
     ``return score_a < score_b``                                       step 5 (19 s)
3    ``right_min[l] > left_min[j]`` to             expands toward the   ``lru`` fails at          1,048 failed
     ``right_min[l] < left_min[j]``                more recent side     step 5 (21 s)
4    ``gap[k] >= r1_need_q`` to                    hole one slot short  not reachable under       189 failed
     ``gap[k] + 1'b1 >= r1_need_q``                                     the cuts
===  ============================================  ===================  ========================  ===========
