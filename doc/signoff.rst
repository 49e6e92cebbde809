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

The port delays of the SDC are taken against ``clk_io``, a virtual clock with the period
of ``clk``. In the slice, the register on the other side of a unit port is clocked from
the same tree as the unit, so its edge arrives about one insertion delay after the clock
source. With ideal clocks (``make synth``, floorplan and placement) the latency of
``clk_io`` is 0, and the ports are timed exactly as against ``clk``. After clock tree
synthesis, ``syn/pnr_cts.tcl`` sets the latency of ``clk_io`` to the mean clock arrival at
the register and macro clock pins of the unit and then runs the flow's timing repair. The
config skips the repair inside the CTS step, because it would otherwise run before the
latency is set. Each clock pin counts with the mean of its WC and BC arrival, since one
latency serves both corners. The CTS log gives the value, and ``syn/pnr_report.py`` prints
it with the unit's results.

Against the ideal edge, every input that reaches a register or a macro through one buffer
failed hold by about the insertion delay. In the front end this was the 576 write-data
and strobe inputs, which drive the ``wdata_in`` pins of the ``fakeregfile_32x46`` macros
of ``u_wdb`` directly. The macro Liberty asks for 50 ps of hold on these pins, and the
clock reached them 131 ps (BC) to 188 ps (WC) after the source, so the repair ran out of
buffers (RSZ-0060) after 1,464 of them with -95.1 ps left. The same offset left the
asynchronous reset pins up to 109 ps short of their removal time. With the port clock at the
unit's latency (144.6 ps), the repair after clock tree synthesis needed 12 hold buffers.

Hold is repaired to a margin of 20 ps (``HOLD_SLACK_MARGIN``). Without it, a flop-to-port
path of the front end passed after global routing and ended at -3.0 ps at BC with the
routed parasitics. With the margin, the front end took 494 hold buffers after clock tree
synthesis and 72 after global routing, and the far scheduler 715 and 821. The repair after
global routing of the far scheduler ran for 45 minutes.

Note that one latency is pessimistic at both corners. At BC the unit's own registers are
clocked earlier than the mean, so a register that drives an output port through a
buffer or two loses about half the WC to BC spread of the tree from its hold slack. In
the front end the clock reached such a register 82.0 ps after the source at BC, against a
port clock of 144.6 ps, and the routed path from ``pipe_req_o[46]`` to its port ended at
+0.6 ps, so the routed wires took about 19 ps of the margin. In the far scheduler
every endpoint that the log of the repair after global routing shows is an output port
(``m_far_wdata_o``, ``m_far_awaddr_o``, ``b_idx_o``), with -38.0 ps at the start.

Because every unit is timed against the port delays of the SDC (20% of the cycle on each
side), a path that crosses units is checked only by ``make synth``. The worst path of that run,
from the tag pipeline into the predictor, is not seen here.

Three units ran to completion in ``make pnr``, and all three meet every criterion.

.. list-table::
   :header-rows: 1

   * - Unit
     - Size
     - Cells
     - Macros
     - Standard cell area (µm²)
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - DRC
     - Unrouted nets
   * - Set chain
     - 64 sets
     - 4,694
     - 0
     - 531.4
     - +1,525.8
     - +9.3
     - +2,004.8
     - +24.6
     - 0
     - 0
   * - CSR
     - 64 sets
     - 12,556
     - 0
     - 1,446.6
     - +1,383.0
     - +13.0
     - +1,620.9
     - +17.7
     - 0
     - 0
   * - Front end
     - 64 sets
     - 7,852
     - 13
     - 751.0
     - +1,170.8
     - +38.7
     - +1,522.8
     - +0.6
     - 0
     - 0


The cells after layout include the tap cells and the clock, hold and repair buffers that
the flow adds.

The front end took 2 h 44 min on the shared machine, 1 h 26 min of it in detailed routing,
which peaked at 5.2 GB. Its port clock latency was 144.6 ps, and that of the far
scheduler 305.1 ps. The far scheduler was still in detailed routing after 3 h 10 min and
has no routed figures yet. The hold queue, the predictor and the seven units past 40,000
cells were not run, so they have no layout figures.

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

