==========================
Porgy-LLC Mutation Testing
==========================

The mutant table (``dv/mutants/mutants.tsv``) holds one-line faults in the RTL of the
units. Each one is a deliberate test bug. It is applied only to a copy of the design in the
build folder and never to ``rtl/``, and no switch in the product selects it. A mutant is
run against the one test that should catch it, and you learn from the outcome whether that
test can see a fault on the line. A fault that no test can see because it does not change
what the design does is instead proved equivalent to the design with eqy, and its row
names the proof script in place of a test.

Running the table
=================

Run every row, or one row by its id::

   make mutants
   bash dv/mutants/run.sh m07

For each row the script copies ``rtl/`` to ``build/mutants/<id>/``, checks that the given
line of the file holds the old text exactly, indentation included, and writes the new
text into the copy. It then builds the test with Verilator inside the copy, on relative
paths, and runs it. The build is rejected if it read any file from ``rtl/`` or did not
read the mutated file.

A row whose test is an eqy script (``dv/mutants/eqy/<id>.eqy``) is not built. The runner
links ``gold`` in the copy's folder to ``rtl/`` and runs eqy there, and the eqy script
reads the design from ``gold/`` and the mutated copy from ``rtl/``. A script that does not
read the row's file from both is rejected. The row counts as proved only when eqy ends
with ``DONE (PASS, rc=0)``. Any other end, a missing eqy and a run that is still going
after ``PROOF_TIMEOUT`` seconds (1,800 by default) count as failed. eqy runs
``PROOF_JOBS`` partitions at a time (1 by default), inside one job of the schedule.

A row whose line no longer holds its old text is not built and counts as failed, so an
RTL change that moves lines also fails ``make mutants`` until the table is re-pointed.
The line is never looked for elsewhere in the file, because the same text can stand for
another statement a few lines away (the CSR file holds ``reg_marker = 1'b1;`` four
times). To re-point a row, you set its line number to where the same statement now
stands, and its old and new text to the new indentation when the statement was
re-indented.

Each testbench that a selected row needs is built once without a fault, and every test
of the selected rows is run on that build. The cycle count of the run sets the watchdog
of its mutants. When a test does not pass without the fault, its rows are not run and
count as failed.

The builds keep every generated C++ file apart (Verilator ``--output-groups 0``), so a
mutated line changes only the few files that hold its logic. ccache serves the other
files from the baseline build of the same testbench, and a top-level mutant builds in
about a minute instead of about ten. The builds use the function split and optimization
levels of ``make test``.

A watchdog module is bound into the testbench top. It stops a mutant at twice the
unmutated cycle count plus 10,000 cycles, and that stop counts as a kill. A run that is
still going after ``MUTANT_TIMEOUT`` seconds of wall-clock time (600 by default) is cut off
and is not a kill. The baselines and the mutants run in one make schedule, ``JOBS`` (2 by
default) at a time, and the C++ compiles of a build take their slots from the same
schedule. A mutant waits only for the baseline of its own testbench. You can check that
every row's line is still in place, without building anything, with
``bash dv/mutants/run.sh --check``.

The script prints one line per mutant, then the counts of killed, proved, waived, failed
and not run rows, and ends with ``N passed, N failed``, where passed counts the killed and
proved rows. It exits with an error when any row counts as failed.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Outcome
     - Counted as
   * - killed (test failed, assertion or cycle watchdog)
     - passed
   * - proved (eqy)
     - passed
   * - not proved, proof error or proof time-out
     - failed
   * - survived
     - failed, unless the row is waived
   * - build error
     - failed, and the row leaves the table
   * - line not in place
     - failed, until the row is re-pointed or, when the statement is gone, leaves the table
   * - time-out
     - failed, because it is not a kill
   * - not run: its test fails without the fault
     - failed
   * - not run: top-level tests not passing yet
     - not counted

Rows whose test is the top-level testbench are not run until the file
``dv/mutants/top_ready`` exists. It is added when the top-level tests pass. The script
says so in its first line while the file is missing.

Survivors
---------

A surviving mutant gets a new or stronger test, or it is proved equivalent to the design
with eqy, and its test column then names the proof script. At most two rows may be
waived. A waiver is a line in ``dv/mutants/waivers.tsv`` with the row id and the reason,
separated by a tab. The script fails when the file lists more than two.

Drawing the table
=================

``dv/mutants/draw.sh`` wrote the table once, and it refuses to run while the table exists.
The table is committed before any row is run. A row leaves it only when it does not build
or its statement is gone from the RTL. A later draw is written to a separate file under a new seed
(``TABLE=<file> SEED=<seed> bash dv/mutants/draw.sh``), and its rows are appended to the
table with new ids.

Lines are drawn from every unit's RTL file. The package, the RAM wrappers and the reset
synchronizer are left out. A line can be drawn when at least one operator changes it.
Comments, blank lines, declarations, assertion macros, the module header with its ports,
instance connections and the reset condition are never drawn.

Each candidate line falls into one of two classes:

* control, for a line with an ``if`` condition, a right-hand side built from logic or
  comparison operators, or a target named as a handshake, state or enable (valid, ready,
  fire, state, busy, pending, live, stall, grant, hit, found, full, empty, done, wait,
  en, enable, load, go, start, ack, pop, push, retire, accept, clear, irq)
* data, for every other line (datapath, slot and address arithmetic, muxes)

The script shuffles each class with ``shuf``, fed by an AES counter stream from
``openssl`` under the seed ``porgy-llc-mutants-1``, and takes 15 lines from each. The same
seed on the same RTL gives the same draw. The 30 lines are then numbered in file order.

Later rows and rows placed by hand
----------------------------------

Draws under the seeds ``porgy-llc-mutants-2`` and ``porgy-llc-mutants-3`` added m31 to
m34. Rows m10, m11 and m16 left the table when fixes removed their lines. m10 was the reset
value of a register that was removed. m11 had been killed by a new miss engine check
before its retirement rule was replaced. m16 survived, and the far scheduler testbench
written for it found the dropped errors whose fix removed the line.

The rows below were moved, redrawn or written by hand.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Row
     - Placement
   * - m08
     - The same fault (``alloc_link`` inverted) moved twice to the line that took over the
       link when the read order was rewritten, first the ``entry_decode`` call and then the
       valid input of the shared decoder. It was killed on each line.
   * - m21
     - Drawn on ``plc_tag_decide`` as the inverted kind condition of a rank increment, and
       redrawn on ``plc_tag_place`` as the same rank step without its increment when the
       placement unit took over super-block misses.
   * - m22
     - Drawn on ``plc_tag_decide`` as the flipped level of a placed way. Redrawn on
       ``plc_tag_place`` as the swapped line state of the demanded line, which survived, and
       then redrawn on the same statement in ``plc_tag_attach``. The ``plc_tag_place`` fault
       is in the table again as m37.
   * - m33
     - Drawn on ``plc_tag_decide`` as ``||`` for ``&&`` in the lookup state condition, and
       redrawn on ``plc_tag_lookup`` as the early condition without its last term. When that
       condition changed, the row's text changed with it, and it still drops the last
       term.
   * - m34
     - Drawn on ``plc_tag_decide`` as the flipped level of a placed way. Redrawn on
       ``plc_tag_place`` as the owner's level stuck at all ones, which survived, and then
       redrawn on ``plc_tag_attach`` as the written line left absent. The ``plc_tag_place``
       fault is in the table again as m38.
   * - m35, m36
     - Written for two stage 4 rules of ``plc_tag_pipe`` that the pipeline model found,
       and run against ``dec_stage4_write`` and ``m5_reuse``. m35 followed its condition
       through two rewrites of the decision hand-off and still drops ``s4_free``.
   * - m37, m38
     - The ``plc_tag_place`` faults of the second m22 and m34, on the same statements. Both
       survive every test they were run against and are proved equivalent (Results).

The level of a placed way that the first m22 and m34 flipped was set to zero in
``plc_tag_place`` before the early-update level overwrote it, and that assignment was
removed. A level of all ones on the line that sets the level now is the fault of m38.

Operators
---------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Operator
     - Change
   * - invert
     - Wraps a control condition or logic right-hand side in ``!( )``
   * - and-or
     - Swaps the first ``&&`` and ``||``
   * - eq-ne
     - Swaps the first ``==`` and ``!=``
   * - lt-le
     - Swaps the first ``<`` and ``<=``, or ``>`` and ``>=``
   * - plus-minus
     - Swaps the first binary ``+`` and ``-``
   * - const-plus-one
     - Adds one to the first plain decimal constant
   * - flip-bit
     - Flips the first ``1'b0``, ``1'b1``, ``'0`` or ``'1``
   * - drop-term
     - Removes the last operand of an ``&&``, ``||``, ``&`` or ``|`` chain
   * - swap-arms
     - Swaps the two arms of a ``? :`` mux
   * - stuck-0, stuck-1
     - Replaces the whole right-hand side or condition with all zeros or all ones

Width casts and part-select bounds are never changed. A stuck-at is not applied to a
constant or to an enum-typed target, because Verilator rejects the implicit conversion.

The operators in the first nine rows of the table that change a line are kept in table
order, and row *n* takes the one at position (*n* - 1) modulo their count. When none of
them changes the line, it is stuck at 0 on odd rows and at 1 on even rows. The operators
live in ``dv/mutants/mutate.pl``.

Table columns
-------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Column
     - Contents
   * - id
     - Row name (``m01`` to ``m38``)
   * - unit
     - Module whose file holds the line
   * - file
     - RTL file, relative to the repository root
   * - line
     - Line number in that file
   * - class
     - control or data
   * - operator
     - Operator applied
   * - old
     - The exact line as drawn
   * - new
     - The line that replaces it in the copy
   * - test
     - Unit testbench folder, ``dv/tb`` with its run arguments for the top level, or the eqy
       script that proves the row equivalent

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Modules
     - Test
   * - plc_front_end
     - ``dv/unit/front_end``
   * - plc_resp_sched, plc_resp_order, plc_decode, plc_find_first
     - ``dv/unit/resp_sched``
   * - plc_attach
     - ``dv/unit/attach``
   * - plc_csr
     - ``dv/unit/csr``
   * - plc_victim_sel, plc_vsel_*
     - ``dv/unit/victim_sel``
   * - plc_predictor
     - ``dv/unit/predictor``
   * - plc_miss_engine, plc_hazard_cam, plc_mshr_*
     - ``dv/unit/miss_engine``
   * - plc_hold_queue
     - ``dv/unit/hold_queue``
   * - plc_set_chain
     - ``dv/unit/set_chain``
   * - plc_near_sched
     - ``dv/unit/near_sched``
   * - plc_tag_*, plc_victim_list, plc_wb_engine, plc_wb_match, plc_far_sched, plc_slice
     - ``dv/tb +test=random +seed=1``

Results
=======

The table below gives the outcome of every row in the last whole ``make mutants`` run
(``.ci/run`` on 8 cores), which printed ``32 killed, 3 proved, 0 waived, 0 failed, 0 not
run`` for the 35 rows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Outcome
     - Rows
   * - killed by a failing check
     - m01 to m04, m06, m09, m17, m22 to m26, m31 to m35
   * - killed by an assertion
     - m07, m08, m12, m14, m15, m18 to m21, m27 to m30, m36
   * - killed by the cycle watchdog
     - m05
   * - proved equivalent by eqy
     - m13, m37, m38

m35 survives ``dec_stage4``, because the fault moves the stage 4 room that the test
measures with block misses. Its row names ``dec_stage4_write``, which catches it through
the read data of a moved line.

m37 and m38 survived the top-level tests ``random``, ``flush`` and ``placement_overlap``,
each on seed 1 and the default build, on the RTL before the refetch changes of the miss
engine, and ``random`` again on the current RTL before their rows named the proofs. They
were not run against ``early_evict``.

Proofs
------

A proof compares the design with its mutated copy in eqy, which matches the two by signal
name and proves each partition between matched signals. The partitions are proved with
abc ``pdr`` in SymbiYosys, whose structural hashing settles the unchanged logic at once.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Row
     - Proof
   * - m13
     - ``plc_mshr_near`` at the default geometry. Both designs start from their reset
       state, taken from a Yosys simulation of the reset. The fill counts and the armed
       flags are left unmatched, and the three outputs of the armed flags are proved
       without x values, because the gate's fill counts differ from the design's until an
       MSHR is set up. The same script fails on a copy whose armed flags reset to ones.
   * - m37, m38
     - The two placement units, the merge of the attach copies into their layouts and the
       readers of the merged layouts, cut out of ``plc_tag_pipe`` at 64 sets, 8 tags and
       32 lines per super-block. The faulty lines and the merge are the same code at every
       geometry. The script checks that the tag pipeline reads the layout and owner of a
       placement only in that merge and that the cut leaves no used signal undriven, and
       it compares only the outputs that the faulty line reaches. The layout register and
       owner are left unmatched, because the two layouts differ only in the owner's line
       states and level, which the merge replaces. The victim listing is the same module
       on both sides and is kept as a black box. The m37 script fails on a copy that
       writes the demanded line's state into the next way instead of the owner.
       The merged layouts (``place_set``) are the longest partition, several minutes of
       abc ``pdr``.

m13 was proved in 106 s with ``PROOF_JOBS`` 1 on a machine with a load average of about
10. m37 and m38 were proved with ``PROOF_JOBS`` 2 in 700 s and 599 s, most of it in abc
``pdr`` on the merged layouts, which took 678 s alone in an earlier run on a busier
machine. The scripts give ``pdr`` 1,500 s per partition.
