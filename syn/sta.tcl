# Post-synthesis timing

set reports $::env(STA_REPORTS)

# Load the netlist
puts "sta: reading libraries"
foreach lib $::env(STA_LIB_FILES) {
  read_liberty $lib
}
puts "sta: reading $::env(STA_NETLIST)"
read_verilog $::env(STA_NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

# Time data pins only
# Recovery and removal checks are left out because the reset tree is not buffered until
# placement.
set sta_recovery_removal_checks_enabled 0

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
