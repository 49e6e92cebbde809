# Slice clock and port timing

set clk_period 3000
create_clock -name clk -period $clk_period [get_ports clk_i]

# Port clocks
# Inputs are timed against clk_in and outputs against clk_out, virtual copies of clk. The
# register on the far side of a port sits on the same clock tree, so after clock tree
# synthesis syn/pnr_cts.tcl gives both the insertion delay of the unit. clk_in takes the fast
# corner mean as its early latency and the slow corner mean as its late one, because the
# driving register launches at those times in the hold and setup checks. With ideal clocks
# both latencies stay at 0 and the ports are timed as against clk.
create_clock -name clk_in -period $clk_period
create_clock -name clk_out -period $clk_period

# Port delays
# Logic outside the slice takes 20% of the cycle on each side at the slow corner. The
# minimum input delay is the fastest clock-to-output of an ASAP7 flip-flop, CLK to QN
# falling of DFFHQNx1_ASAP7_75t_R in the fast corner library (32.2 ps at 5 ps slew and
# 0.72 fF).
set inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$clk_period * 0.2}] -clock clk_in $inputs
set_input_delay -min 32 -clock clk_in $inputs
set_output_delay -max [expr {$clk_period * 0.2}] -clock clk_out [all_outputs]
set_output_delay -min 0 -clock clk_out [all_outputs]
