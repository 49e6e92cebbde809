# Port clock latency and timing repair after clock tree synthesis

# Measure the insertion delay
# Each clock pin counts with the mean of its slow and fast corner arrival, because one
# latency serves both corners.
set clock_pins [all_registers -clock_pins]
if { [llength $clock_pins] == 0 } {
  error "no register clock pins found"
}
set total 0.0
foreach pin $clock_pins {
  set early [get_property $pin arrival_min_rise]
  set late [get_property $pin arrival_max_rise]
  set total [expr { $total + ($early + $late) / 2.0 }]
}
set latency [format %.1f [expr { $total / [llength $clock_pins] }]]

# Give the port clock the tree's latency
puts "pnr: clk_io latency $latency ps, the mean insertion delay of [llength $clock_pins] clock pins"
set_clock_latency $latency [get_clocks clk_io]

# Repair setup and hold as the stock flow does
repair_timing_helper
detailed_placement
check_placement -verbose
