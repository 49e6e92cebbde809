# Slice clock and port timing

set clk_period 3000
create_clock -name clk -period $clk_period [get_ports clk_i]

# Port clock
# Port delays are taken against clk_io, a virtual copy of clk. The register on the far side
# of a port sits on the same clock tree, so after clock tree synthesis the layout flow sets
# the latency of clk_io to the mean insertion delay of the unit (syn/pnr_cts.tcl). With ideal
# clocks it stays at 0 and the timing is the same as against clk.
create_clock -name clk_io -period $clk_period

# Port delays
# Logic outside the slice takes 20% of the cycle on each side at the slow corner.
# The minimum input delay stands for the shortest clock-to-output of the driving register.
set inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$clk_period * 0.2}] -clock clk_io $inputs
set_input_delay -min 50 -clock clk_io $inputs
set_output_delay -max [expr {$clk_period * 0.2}] -clock clk_io [all_outputs]
set_output_delay -min 0 -clock clk_io [all_outputs]
