==========================
Layout and Gate-Level Runs
==========================

Unit layouts
============

The whole slice is far past 40,000 cells even at 64 sets, so ``make pnr`` lays it out unit
by unit. Each unit is the top (``DESIGN_NAME``) of its own run of OpenROAD-flow-scripts on
ASAP7, at 64 sets (``PLC_SETS=64``) and 333 MHz, with the ``syn/config.mk`` and
``syn/constraint.sdc`` that ``make synth`` also uses. The SDC gives
every data port of a unit top a minimum and a maximum input or output delay. A run passes
when every net is routed, the router reports no DRC violation, and neither setup nor
hold slack is negative at the slow (WC) or the fast (BC) corner.

The units are the blocks of the block diagram in the README, which are the instances in ``plc_slice``:
front end, CSR, tag pipeline, victim selector, footprint predictor, hold queue, miss
engine, set chain, write-back engine, near scheduler, far scheduler, response scheduler
and attach unit (``plc_attach``, which the diagram does not draw). The hold queue and the
set chain (the chain between the miss engine and the write-back engine) are instances at
the top level, so they are units of their own. The reset synchronizer is not laid out.

A unit past 40,000 cells at 64 sets is listed in ``PNR_UNITS`` as ``NAME:sb32`` and runs with
32 lines per super-block (``PLC_SB_LINES=32``). The victim selector is the exception. Its
logic does not depend on the super-block size, and the flow's synthesis step gives the
same 60,348 cells with ``PLC_SB_LINES=32``, so it runs at 64 sets. The cell counts below come from the synthesis step of
``make pnr`` (``synth_stat.txt``). The counts of the other units at 32 lines were not
measured.

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Cells after synthesis at 64 sets (macros)
     - Size in ``make pnr``
   * - Front end
     - ``plc_front_end``
     - 3,995 (13)
     - 64 sets
   * - Set chain
     - ``plc_set_chain``
     - 4,334 (0)
     - 64 sets
   * - CSR
     - ``plc_csr``
     - 8,442 (0)
     - 64 sets
   * - Footprint predictor
     - ``plc_predictor``
     - 14,105 (20)
     - 64 sets
   * - Far scheduler
     - ``plc_far_sched``
     - 16,163 (20)
     - 64 sets
   * - Hold queue
     - ``plc_hold_queue``
     - 22,324 (0)
     - 64 sets
   * - Victim selector
     - ``plc_victim_sel``
     - 60,348 (0)
     - 64 sets
   * - Near scheduler
     - ``plc_near_sched``
     - 62,852 (0)
     - 64 sets, 32 lines
   * - Response scheduler
     - ``plc_resp_sched``
     - 100,037 (16)
     - 64 sets, 32 lines
   * - Attach unit
     - ``plc_attach``
     - Not synthesized at 64 sets (101,143 at the default size)
     - 64 sets, 32 lines
   * - Write-back engine
     - ``plc_wb_engine``
     - 187,359 (40)
     - 64 sets, 32 lines
   * - Miss engine
     - ``plc_miss_engine``
     - 239,378 (12)
     - 64 sets, 32 lines
   * - Tag pipeline
     - ``plc_tag_pipe``
     - 431,909 (48)
     - 64 sets, 32 lines


You can run some of the units with ``PNR_UNITS`` (for example
``make pnr PNR_UNITS="plc_set_chain plc_csr"``). Each unit has its own flow folder under
``build/pnr/``, with its log in ``flow.log``. After its final report the flow runs
``syn/pnr_final.tcl``, which writes the worst slack per corner, the unrouted net count and
the port list of the unit. ``syn/pnr_report.py`` then prints one line per unit and fails
when a report or a section of one is missing, when a criterion is missed, or when a port
bit has no minimum or maximum delay in the final constraints.

Port timing
-----------

The SDC times the inputs of a unit against ``clk_in`` and its outputs against ``clk_out``,
two virtual clocks with the period of ``clk``. In the slice, the register on the other side
of a unit port is clocked from the same tree as the unit, so its edge arrives about one
insertion delay after the clock source. With ideal clocks (``make synth``, floorplan and
placement) both port clocks have no latency, and the ports are timed exactly as against
``clk``. After clock tree synthesis, ``syn/pnr_cts.tcl`` takes the mean clock arrival over
the register and macro clock pins of the unit at each corner, gives the port clocks the
latencies below and then runs the flow's timing repair. The config skips the repair inside
the CTS step, because it would otherwise run before the latencies are set, and against an
ideal port clock every input that reaches a register or a macro through one buffer fails
hold by about the insertion delay.

.. list-table::
   :header-rows: 1

   * - Port clock
     - Early latency (launch of hold checks, capture of setup checks)
     - Late latency (launch of setup checks, capture of hold checks)
   * - ``clk_in``
     - Mean BC arrival
     - Mean WC arrival
   * - ``clk_out``
     - Midpoint of the two means
     - Midpoint of the two means

OpenSTA applies the early latency of a port clock to every hold launch and the late
latency to every setup launch, at both corners. This was checked on a small netlist with
two corners. Input hold at BC is therefore timed against a driving register that launches
at the unit's mean BC insertion delay, and input setup at WC against one that launches at
the mean WC insertion delay. Input hold at WC and input setup at BC are pessimistic by the
whole corner spread of the tree.

For outputs the mid latency is pessimistic by about half the corner spread for hold at BC
and for setup at WC, because the unit's own registers launch earlier than the far-side edge
at BC and later at WC. It is optimistic by the same amount for hold at WC and setup at BC.
These two checks are covered by the other two, because the same path is slower at WC
against the same port delay.

The minimum input delay is 32 ps, the fastest clock-to-output of an ASAP7 flip-flop. This
is the falling CLK to QN arc of ``DFFHQNx1_ASAP7_75t_R`` in the BC library at the smallest
slew (5 ps) and load (0.72 fF) of its table, 32.2 ps. The RAM macros take 218 ps. The
minimum output delay is 0, and the maximum input and output delays are 20% of the cycle.
The CTS log gives the latencies, and ``syn/pnr_report.py`` prints them with the unit's
results.

Hold is repaired to a margin of 50 ps (``HOLD_SLACK_MARGIN``), because the last repair runs
after global routing and the routed wires take time from paths that it passed. With a
20 ps margin, flop-to-port paths of the front end and the CSR ended at -1.4 ps and -0.3 ps
at BC after detailed routing.

Because every unit is timed against the port delays of the SDC, a path that crosses units,
and the reset net from the synchronizer, is checked only by ``make synth`` (Slice timing).

Four units have been laid out with these port clocks, and all four meet every criterion.
Every unit is at 64 sets, and every run ended with no DRC violation and no unrouted net.
The set chain, the CSR and the front end were run together (``PNR_JOBS=3``,
``NUM_CORES=2``), and their RTL has not changed since. The footprint predictor was run
alone with ``NUM_CORES=2`` on a machine shared with two whole-slice syntheses.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Standard cell area (µm²)
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - ``clk_in`` early and late latency (ps)
     - ``clk_out`` latency (ps)
   * - Set chain
     - 4,802
     - 0
     - 539.3
     - +1,359.8
     - +59.5
     - +1,841.4
     - +33.0
     - 83.9, 167.9
     - 125.9
   * - CSR
     - 12,196
     - 0
     - 1,420.5
     - +1,341.8
     - +67.1
     - +1,603.0
     - +27.6
     - 100.6, 169.3
     - 134.9
   * - Front end
     - 10,946
     - 13
     - 976.7
     - +1,124.1
     - +71.1
     - +1,469.9
     - +28.3
     - 105.7, 183.6
     - 144.7
   * - Footprint predictor
     - 19,230
     - 20
     - 1,990.8
     - +722.2
     - +102.4
     - +1,881.1
     - +16.1
     - 191.4, 301.7
     - 246.6

The cells after layout include the tap cells and the clock, hold and repair buffers that
the flow adds. In the first three units the worst hold path at BC runs from a register to
an output port (``grp_go_o[0]``, ``maint_lo_o[2]`` and ``wr_drained_o``). Paths from input
ports into registers and macros have at least +39.2 ps of hold slack at BC in those units.

The three runs took 11 minutes (set chain), 25 minutes (CSR) and 28 minutes (front end),
and detailed routing of the front end peaked at 3.9 GB. Detailed routing of the predictor
took 1 h 46 min and peaked at 8.5 GB, and its first iteration ended with 4,725
violations that later iterations removed.

Detailed routing needs far more memory per cell on the larger units, so ``make pnr`` lays
out one unit at a time on every core by default (``PNR_JOBS=1``, ``NUM_CORES`` set to the
core count). In runs with three units at once, the kernel stopped detailed routing of the
victim selector (11.4 GB at 60% of its first iteration, 4,727 violations) and of the near
scheduler at 32 lines (17.3 GB at 60% of its first iteration, 13,388 violations) for lack
of memory. The far scheduler was stopped by hand at 90% of its first iteration (11.9 GB,
6,260 violations), and the hold queue, before its input register was added, at the end of
its first iteration (5,806 violations after 37 minutes, 6.7 GB). The hold queue, the far
scheduler, the victim selector and the near scheduler have no complete layout, and the
response scheduler, attach unit, write-back engine, miss engine and tag pipeline, each
past 100,000 cells at 64 sets and 64 lines in the table above, have not been started
(README, Known issues).

Slice timing
============

``make synth`` times the synthesized netlist of the whole slice with OpenSTA at the slow
(WC) and the fast (BC) corner, with ideal clocks and without wires. It reports the worst
setup slack over both corners, each unit's worst setup slack, and the recovery and removal
slack of the reset tree, and ``syn/report.py`` fails when any of them is negative or
missing, or when the constraint check lists a problem. Hold is not checked, because the
hold buffers are added in the layout.

The reset synchronizer (``u_reset_sync``) asserts ``rst_n`` as soon as ``rst_ni`` falls and
releases it two clock edges after ``rst_ni`` rises. ``rst_ni`` is a false path into the
synchronizer, and ``syn/sta.tcl`` fails if it reaches anything else. The release register
drives the asynchronous reset and set pins of every control flop in the slice, and the net is not
buffered until placement. ``syn/sta.tcl`` finds the register from the net ``rst_n``,
follows it through every buffer and inverter, and replaces the delays of that net by the
budget below. Every pin where it ends, an asynchronous reset or a data input, sees the
release that much after the register's output. The recovery check then shows that the
release reaches every control flop in time for the next edge, and the removal check that
it reaches none of them within its removal time after the edge that released it.

.. list-table::
   :header-rows: 1

   * - Budget
     - Value
     - Reason
   * - Longest delay from the release register to a reset pin
     - 1,500 ps
     - About twice the longest reset tree of the unit layouts, 783 ps at WC in the front end
   * - Shortest delay from the release register to a reset pin
     - 20 ps
     - The reset trees of the unit layouts took at least 73 ps at BC, and their clocks
       arrived within 33 ps of each other, which leaves 40 ps with ideal clocks
   * - Slew at a reset pin
     - 200 ps, at both corners
     - Above the largest slew of the unit layouts, 182 ps at WC in the front end
   * - Load of the release register
     - 0.58 fF for removal, 2.6 fF for recovery
     - One tree buffer, from ``BUFx2`` to ``BUFx24``

The unit figures were read with OpenSTA from the clock tree results of the ``make pnr``
runs above (``4_cts.odb``, placement parasitics), where ``rst_ni`` is a port that the flow
buffers and repairs for removal. The budget is a requirement on the layout of the whole
slice, which is not run. Its reset tree must reach every pin within 1,500 ps at WC with
slews of at most 200 ps, and its shortest delay must exceed the clock skew between the
synchronizer and any control flop by 20 ps at BC.

On the current RTL, ``make synth`` finds the release register ``u_reset_sync.sync_q[1]``,
one inverter after it and 49,002 pins at the end of the tree, all of them asynchronous
reset or set pins. Every check of the budget passes, and the run fails on setup (README,
Known issues).

.. list-table::
   :header-rows: 1

   * - Check
     - WC (ps)
     - BC (ps)
   * - Recovery
     - +1,371.3
     - +1,434.7
   * - Removal
     - +50.3
     - +20.2

Gate-level checks
=================

``make gls`` and ``make xcheck`` share one netlist, which ``syn/synth.sh`` writes with
``VERILOG_DEFINES=-DPLC_SETS=64`` and the other geometry options at their defaults to
``build/gls/synth/results/asap7/plc_slice/base/1_2_yosys.v``. The netlist is not committed.
It is made again whenever a file under ``rtl/``, ``syn/config.mk`` or the SDC is newer, and
that synthesis takes well over an hour, so you should start it in the background. `make
gls`` needs Verilator, ``make xcheck`` needs Icarus Verilog 13, and both need ``FLOW_HOME`.
The RAM macros are simulated
with the models in ``rtl/ram/macros/``, and the standard cells with the ASAP7 Verilog
models in ``$FLOW_HOME/platforms/asap7/verilog/stdcell`` (the ``*RVT*.v`` files and
``empty.v``).

``make gls`` builds ``tb_top`` from ``dv/tb/tb.f`` with the netlist in place of
``rtl/plc_slice.f``. Every variable starts from a random value (``--x-initial unique``,
``--x-assign unique`` and ``+verilator+rand+reset+2``). You can choose another test with
``GLS_TEST`` and ``GLS_SEED``. The testbench reaches the slice only through its ports. It has
no binds or hierarchical references, and it reads the decision trace from ``trace_o``, which
the netlist keeps as a port. The checks of ``smoke`` therefore apply to the netlist as they
do to the RTL, except the assertions inside the RTL modules. The known issues below say
how far both targets have been run.

.. list-table::
   :header-rows: 1

   * - Check of ``smoke``
     - Against the netlist
   * - Register reset values, read-only and unmapped register errors
     - Included
   * - Read data and write responses against the reference model and the memory image, response order per ID
     - Included
   * - Decision trace against the reference model's events
     - Included
   * - Far write-backs, each once and with the latest data
     - Included
   * - Near and far request checks of the memory models (address, length, size, burst)
     - Included
   * - Tag dump of all 64 sets through the debug registers, slot overlap and ranks
     - Included
   * - Counters against the reference model, error capture and interrupt status
     - Included
   * - Watchdog and cycle limit
     - Included
   * - Assertions inside the RTL modules (``PLC_ASSERT`` and the simulation-only checks of ``plc_wb_engine`` and ``plc_vsel_place``)
     - Left out, because synthesis reads the RTL with ``SYNTHESIS`` defined and ``--ignore-assertions``, so the netlist has none of them
   * - Unknown values
     - Left out, because Verilator has two states. ``make xcheck`` covers them after reset


``make xcheck`` compiles ``dv/gls/tb_xcheck.sv`` with the netlist in Icarus Verilog, where
every register and RAM word starts as X. The testbench holds ``rst_ni`` low for 16 cycles
with every input idle, releases it and runs 200 idle cycles. In the middle of every cycle
after the release it samples the outputs below and prints each one that holds an X or Z
bit, with the cycle and the value. One unknown bit fails the check.

.. list-table::
   :header-rows: 1

   * - Outputs checked
     - Ports
   * - Upstream
     - ``s_axi_awready_o``, ``s_axi_wready_o``, ``s_axi_bvalid_o``, ``s_axi_bresp_o``, ``s_axi_arready_o``, ``s_axi_rvalid_o``, ``s_axi_rresp_o``, ``s_axi_rlast_o``
   * - Near and far masters
     - ``awvalid``, ``wvalid``, ``wlast``, ``bready``, ``arvalid`` and ``rready`` of ``m_near`` and ``m_far``
   * - Registers and trace
     - ``apb_prdata_o``, ``apb_pready_o``, ``apb_pslverr_o``, ``irq_o``, ``trace_valid_o``

