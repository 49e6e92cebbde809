# Slice clock and port timing

set clk_period 3000
create_clock -name clk -period $clk_period [get_ports clk_i]

# Port delays
# Logic outside the slice takes 20% of the cycle on each side at the slow corner.
# The minimum input delay stands for the shortest clock-to-output of the driving register.
set inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$clk_period * 0.2}] -clock clk $inputs
set_input_delay -min 50 -clock clk $inputs
set_output_delay -max [expr {$clk_period * 0.2}] -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]
