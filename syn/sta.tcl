# Post-synthesis timing

set reports $::env(STA_REPORTS)
set corners $::env(STA_CORNERS)

# Load the netlist
puts "sta: reading libraries of $corners"
define_corners {*}$corners
foreach corner $corners {
  foreach lib $::env(STA_${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}
puts "sta: reading $::env(STA_NETLIST)"
read_verilog $::env(STA_NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

# Budget the reset tree
# The reset net is not buffered until placement, so everything that the synchronizer's
# release register reaches through buffers and inverters is timed as the tree it will get.
# Each pin at the end of the tree sees the release 20 to 1,500 ps after the register's
# output with a slew of 200 ps, and the register drives one tree buffer (0.58 to 2.6 fF).
# The clocks are ideal, so the 20 ps are what is left of the shortest tree delay after
# the clock skew between the synchronizer and a control flop.
set reset_delay_min 20.0
set reset_delay_max 1500.0
set reset_slew 200.0
set reset_load_min 0.58
set reset_load_max 2.6

proc names {objects} {
  set result {}
  foreach object $objects {
    lappend result [get_full_name $object]
  }
  return $result
}

set reset_file [open $reports/sta_reset.txt w]
if {[llength [get_cells -quiet u_reset_sync*]] == 0} {
  if {$::env(DESIGN_NAME) eq "plc_slice"} {
    error "no reset synchronizer u_reset_sync in plc_slice"
  }
  puts "sta: no reset synchronizer, recovery and removal not checked"
  puts $reset_file "reset none"
  set sta_recovery_removal_checks_enabled 0
} else {
  # Find the release register
  set release_net [get_nets -quiet rst_n]
  if {$release_net eq ""} {
    error "no net rst_n from the reset synchronizer"
  }
  set release {}
  foreach pin [get_fanin -to $release_net -flat -startpoints_only] {
    if {[llength [get_ports -quiet [get_full_name $pin]]] > 0} {
      error "rst_n is reached from port [get_full_name $pin]"
    }
    lappend release [get_full_name [get_cells -of_objects $pin]]
  }
  set release [lsort -unique $release]
  if {[llength $release] != 1 || ![string match u_reset_sync* [lindex $release 0]]} {
    error "rst_n is not driven by one register of the synchronizer: $release"
  }
  set release [lindex $release 0]
  set sources {}
  foreach pin [get_fanin -to $release_net -flat] {
    if {[get_full_name [get_cells -of_objects $pin]] eq $release
        && [get_property $pin direction] eq "output"} {
      lappend sources $pin
    }
  }

  # Collect the tree through buffers and inverters
  set drivers $sources
  set tree_edges {}
  set sink_edges {}
  set tree_pins $sources
  set sinks {}
  for {set index 0} {$index < [llength $drivers]} {incr index} {
    set driver [lindex $drivers $index]
    foreach edge [get_timing_edges -from $driver] {
      set load [get_property $edge to_pin]
      set cell [get_cells -of_objects $load]
      set lib_cell [get_lib_cells -quiet -of_objects $cell]
      if {$lib_cell ne "" && ([get_property $lib_cell is_buffer]
                              || [get_property $lib_cell is_inverter])} {
        set output [get_pins -of_objects $cell -filter "direction==output"]
        lappend drivers $output
        lappend tree_edges $edge {*}[get_timing_edges -from $load -to $output]
        lappend tree_pins $load $output
      } else {
        lappend sink_edges $edge
        lappend sinks $load
        lappend tree_pins $load
      }
    }
  }
  puts "sta: reset tree from $release, [expr {[llength $drivers] - [llength $sources]}]\
    buffers and inverters, [llength $sinks] pins at its ends"

  # Replace the tree's delays by the budget
  # The arcs are set edge by edge, because set_assigned_delay searches all edges of the
  # driver for every load, which grows with the square of the fanout.
  proc assign_delay {edge scene min_max delay} {
    foreach arc [$edge timing_arcs] {
      sta::set_arc_delay $edge $arc $scene $min_max [sta::time_ui_sta $delay]
    }
  }
  foreach corner $corners {
    set scene [sta::find_scene $corner]
    foreach edge $tree_edges {
      assign_delay $edge $scene min_max 0
    }
    foreach edge $sink_edges {
      assign_delay $edge $scene min $reset_delay_min
      assign_delay $edge $scene max $reset_delay_max
    }
    set_assigned_transition -scene $corner $reset_slew $tree_pins
  }
  foreach net [lsort -unique [names [get_nets -of_objects $sources]]] {
    set_load -min -subtract_pin_load $reset_load_min [get_nets $net]
    set_load -max -subtract_pin_load $reset_load_max [get_nets $net]
  }

  # Leave the synchronizer's own input untimed
  # rst_ni is asserted and released asynchronously, and the two register stages take the
  # release into the clock domain.
  foreach port [get_ports -quiet rst_ni] {
    foreach pin [get_fanout -from $port -flat -endpoints_only] {
      if {![string match u_reset_sync* [get_full_name $pin]]} {
        error "rst_ni reaches [get_full_name $pin] outside the synchronizer"
      }
    }
    set_false_path -from $port
  }

  set sta_recovery_removal_checks_enabled 1
  puts $reset_file "reset source [join [names $sources]]"
  puts $reset_file "reset tree [expr {[llength $drivers] - [llength $sources]}] sinks [llength $sinks]"
  puts $reset_file [format "reset budget %.1f %.1f slew %.1f" $reset_delay_min $reset_delay_max \
                      $reset_slew]
}

# Check constraints
puts "sta: checking constraints"
check_setup -verbose > $reports/sta_check.txt

# Report setup timing
puts "sta: reporting setup paths"
report_worst_slack -max -digits 1 > $reports/sta_summary.txt
report_tns -max -digits 1 >> $reports/sta_summary.txt
report_checks -path_delay max -group_path_count 200 -digits 1 -no_line_splits \
  > $reports/sta_paths.txt
report_checks -path_delay max -group_path_count 100000 -slack_max 0 -format end -digits 1 \
  > $reports/sta_endpoints.txt

# Report recovery and removal of the reset tree
if {$sta_recovery_removal_checks_enabled} {
  puts "sta: reporting recovery and removal"
  report_checks -path_group asynchronous -path_delay max -digits 1 -no_line_splits \
    > $reports/sta_reset_paths.txt
  report_checks -path_group asynchronous -path_delay min -digits 1 -no_line_splits \
    >> $reports/sta_reset_paths.txt
  set checked [find_timing_paths -path_group asynchronous -path_delay max \
                 -group_path_count 10000000 -endpoint_path_count 1]
  puts $reset_file "reset pins checked [llength $checked]"
  foreach corner $corners {
    foreach {check min_max} {recovery max removal min} {
      set path [find_timing_paths -path_group asynchronous -path_delay $min_max -scenes $corner \
                  -group_path_count 1 -endpoint_path_count 1]
      if {[llength $path] == 0} {
        puts $reset_file "$check $corner none"
        continue
      }
      puts $reset_file [format "%s %s %.1f %s %s" $check $corner [get_property $path slack] \
                          [get_full_name [get_property $path startpoint]] \
                          [get_full_name [get_property $path endpoint]]]
    }
  }
}
close $reset_file

# Report the worst path into each module instance with failing endpoints
puts "sta: reporting the worst path of each failing module"
set worst [dict create]
foreach path [find_timing_paths -path_delay max -group_path_count 1000000 -endpoint_path_count 1 \
                -slack_max 0] {
  set pin [get_property $path endpoint]
  set slack [get_property $path slack]
  set owner [join [lrange [split [get_full_name $pin] /] 0 end-2] /]
  if {![dict exists $worst $owner] || $slack < [lindex [dict get $worst $owner] 1]} {
    dict set worst $owner [list $pin $slack]
  }
}
close [open $reports/sta_modules.txt w]
dict for {owner entry} $worst {
  report_checks -path_delay max -to [lindex $entry 0] -digits 1 -no_line_splits \
    >> $reports/sta_modules.txt
}

# Summarize each unit
# A unit is the first level of the hierarchy, whether kept as a module or flattened into
# the top with dotted names. Cells and endpoints outside every unit count as top.
puts "sta: summarizing units"
proc unit_of {name} {
  set parts [split $name /.]
  if {[llength $parts] > 1} {
    return [lindex $parts 0]
  }
  return top
}

set file [open $reports/sta_hierarchy.txt w]
foreach cell [get_cells *] {
  if {[get_property $cell is_hierarchical]} {
    puts $file [get_full_name $cell]
  }
}
close $file

set cells [dict create top 0]
set flops [dict create]
set macros [dict create]
set slacks [dict create]
foreach cell [get_cells -hierarchical *] {
  if {![get_property $cell is_hierarchical]} {
    dict incr cells [unit_of [get_full_name $cell]]
  }
}
foreach cell [all_registers -cells] {
  set unit [unit_of [get_full_name $cell]]
  if {[string match fake* [get_property $cell ref_name]]} {
    dict incr macros $unit
  } else {
    dict incr flops $unit
  }
}

# Keep the worst setup slack of the endpoints in each unit
# An endpoint with no constrained path reports a slack of about 1e30 and is left out.
foreach pin [concat [all_registers -data_pins] [all_outputs]] {
  set slack [get_property $pin slack_max]
  if {$slack > 1e20} {
    continue
  }
  set unit [unit_of [get_full_name $pin]]
  if {![dict exists $slacks $unit] || $slack < [dict get $slacks $unit]} {
    dict set slacks $unit $slack
  }
}

set file [open $reports/sta_units.txt w]
dict for {unit count} $cells {
  set flop_count [expr {[dict exists $flops $unit] ? [dict get $flops $unit] : 0}]
  set macro_count [expr {[dict exists $macros $unit] ? [dict get $macros $unit] : 0}]
  if {[dict exists $slacks $unit]} {
    set slack [format %.1f [dict get $slacks $unit]]
  } else {
    set slack none
  }
  puts $file "$unit cells $count flops $flop_count macros $macro_count slack $slack"
}
close $file
puts "sta: done"
