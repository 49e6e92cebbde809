# Port clock latency and timing repair after clock tree synthesis

# Measure the insertion delay per corner
# The earliest arrival at a clock pin over both corners is its fast corner arrival, and the
# latest is its slow corner arrival, because every cell of the tree is faster at BC.
set clock_pins [all_registers -clock_pins]
if { [llength $clock_pins] == 0 } {
  error "no register clock pins found"
}
set early_total 0.0
set late_total 0.0
foreach pin $clock_pins {
  set early_total [expr { $early_total + [get_property $pin arrival_min_rise] }]
  set late_total [expr { $late_total + [get_property $pin arrival_max_rise] }]
}
set count [llength $clock_pins]
set early [format %.1f [expr { $early_total / $count }]]
set late [format %.1f [expr { $late_total / $count }]]
set middle [format %.1f [expr { ($early + $late) / 2.0 }]]
if { $early > $late } {
  error "fast corner insertion delay $early ps exceeds slow corner $late ps"
}

# Give the port clocks the tree's latency
# Outputs keep the mid latency. It is pessimistic for output hold at BC and output setup at
# WC, and the optimistic output hold at WC and setup at BC are covered by them, because the
# same path is slower at WC against the same port delay.
puts "pnr: clk_in latency $early ps early, $late ps late, clk_out latency $middle ps,\
  over $count clock pins"
set_clock_latency -min $early [get_clocks clk_in]
set_clock_latency -max $late [get_clocks clk_in]
set_clock_latency $middle [get_clocks clk_out]

# Repair setup and hold as the stock flow does
repair_timing_helper
detailed_placement
check_placement -verbose
