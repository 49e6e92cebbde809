# Unit layout sign-off figures

set summary_file $::env(REPORTS_DIR)/6_plc_summary.rpt
set paths_file $::env(REPORTS_DIR)/6_plc_paths.rpt
set summary [open $summary_file w]
file delete $paths_file

# Record worst slack and worst path per corner
foreach name $::env(CORNERS) {
  set scene [lindex [sta::find_scenes $name] 0]
  if { $scene eq "" } {
    error "corner $name is not defined"
  }
  foreach {check min_max} {setup max hold min} {
    set slack [sta::time_sta_ui [sta::worst_slack_scene $scene $min_max]]
    puts $summary [format "slack %s %s %.1f" $name $check $slack]
    report_checks -corner $name -path_delay $min_max -format full >> $paths_file
  }
}

# Count signal nets without wires
set block [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} || [$net isSpecial] } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $summary "unrouted nets $unrouted"

# List every port bit with its direction
foreach bterm [$block getBTerms] {
  if { [$bterm getSigType] in {POWER GROUND} } {
    continue
  }
  puts $summary "port [string tolower [$bterm getIoType]] [$bterm getName]"
}
close $summary

# Keep the constraints the corners were timed with
write_sdc -no_timestamp $::env(REPORTS_DIR)/6_plc_constraints.sdc
