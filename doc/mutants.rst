==========================
Porgy-LLC Mutation Testing
==========================

The mutant table (``dv/mutants/mutants.tsv``) holds one-line faults in the RTL of the
units. Thirty were drawn first. Rows m10, m11 and m16 left the table when later RTL
changes removed their lines, and later draws under the seeds ``porgy-llc-mutants-2`` and
``porgy-llc-mutants-3`` added m31 to m34. When the placement unit took over the
super-block miss decision, rows m21, m22, m33 and m34 were redrawn by hand on the
equivalent lines of ``plc_tag_place``, ``plc_tag_attach`` and ``plc_tag_lookup``. Rows
m35 and m36 were written by hand to check two stage 4 rules of ``plc_tag_pipe`` that the
pipeline model found, and they run against ``dec_stage4_write`` and ``m5_reuse``. m08 was
moved by hand to the link decode of the rewritten read order. Each one is a deliberate test bug. It is applied only to a copy of the design in the
build folder and never to ``rtl/``, and no switch in the product selects it. A mutant is
run against the one test that should catch it, and you learn from the outcome whether that
test can see a fault on the line.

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

The script prints one line per mutant and ends with ``N passed, N failed``. It exits with
an error when any row counts as failed.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Outcome
     - Counted as
   * - killed (test failed, assertion or cycle watchdog)
     - passed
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

A surviving mutant gets a new or stronger test, or it is shown equivalent to the design
with eqy or mcy. At most two rows may be waived. A waiver is a line in
``dv/mutants/waivers.tsv`` with the row id and the reason, separated by a tab. The script
fails when the file lists more than two.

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
     - Row name (``m01`` to ``m34``)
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
     - Unit testbench folder, or ``dv/tb`` with its run arguments for the top level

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

The table below is the outcome of one ``make mutants`` run (the run of ``.ci/run``) on all
33 rows. It printed ``32 passed, 0 failed``.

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
   * - survived, waived
     - m13, the reset value of a count that is loaded before it is used (reason in
       ``dv/mutants/waivers.tsv``)

Two later sets of RTL changes touched ``plc_predictor``, ``plc_attach`` and
``plc_resp_order`` (timing), and ``plc_wb_engine``, ``plc_mshr_fail``, ``plc_miss_engine``
and ``plc_slice`` (the late drop of failed lines). After each, ``bash dv/mutants/run.sh
--check`` printed ``33 passed, 0 failed``, so every line is still in place, no row left
the table and no new draw was needed. Two of the changed files hold rows:

* m08 (``plc_resp_order``) was run again alone with ``bash dv/mutants/run.sh m08`` after
  the first set of changes. It was killed by an assertion, and the run printed
  ``1 passed, 0 failed``.
* m30 (``plc_wb_engine``) was not run again. Its test is the top-level ``random`` test,
  whose build had not finished after 20 minutes on the loaded machine when the run was
  stopped.

The miss engine testbench also changed, and m12 and m13 (``plc_mshr_near``, whose RTL did
not change) were started against it, but their baseline build had not finished either.
The other rows were not run again after these changes.

Those checks accepted a line that had moved, at the nearest line with the same text. Under
the exact rule, 24 of the 33 rows stood at other numbers on the current RTL. Each was
traced through the history of its file to the line it was drawn on, which is the line
the earlier rule had picked, and its number was set there. m23 (``plc_tag_decide``) was
also re-indented, because its statement moved out of an ``else`` branch. Then
``bash dv/mutants/run.sh --check`` printed ``33 passed, 0 failed``, and m04, the row
whose text occurs four times in its file, was run alone and killed by a failing check.

In the last ``.ci/run``, m35 survived ``dec_stage4``, because the fault moves the stage 4
room that the test measures with block misses. Its row now names ``dec_stage4_write``.
Run alone with ``bash dv/mutants/run.sh m35``, it was killed by a failing check (the read
data of a moved line), and the run printed ``1 passed, 0 failed``.

Three rows left the table when fixes removed their lines. m11 had first survived the
miss engine test, which then gained a check on delayed hold inserts and killed it, before
the retirement rule it tested was replaced. m16 survived because no test sent a read error
and a write error in back-to-back cycles. The far scheduler testbench written for it found
that such errors were dropped, and the fix removed the line. m10 was the reset value of a
register that was removed.
