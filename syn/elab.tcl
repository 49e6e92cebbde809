# Elaboration checks of the slice

proc fail {message} {
  error "elab: $message"
}

if {![info exists ::env(BUILD)] || $::env(BUILD) eq ""} {
  fail "BUILD is not set; run this script through make elab"
}
set folder $::env(BUILD)/elab

# Check one elaborated view
proc check_view {view} {
  global folder

  # Check hierarchy, latches, loops and drivers
  yosys hierarchy -check -top plc_slice
  yosys proc
  yosys check -assert
  yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

  # Find variables that nothing drives
  # slang ties such a variable to x through a buffer, so check counts it as driven.
  set file $folder/${view}_buffers.il
  yosys select t:\$buf
  yosys write_rtlil -selected $file
  yosys select -clear
  set input [open $file]
  set module ""
  set tied {}
  set undriven {}
  foreach line [split [read $input] "\n"] {
    if {[regexp {^module (\S+)} $line -> name]} {
      set module $name
    } elseif {[regexp {^\s+cell } $line]} {
      set tied {}
    } elseif {[regexp {^\s+connect \\A .*\m\d+'x+\M} $line]} {
      set tied $line
    } elseif {$tied ne "" && [regexp {^\s+connect \\Y (.*)$} $line -> signal]} {
      lappend undriven "$module $signal"
      set tied {}
    }
  }
  close $input
  if {[llength $undriven] > 0} {
    foreach name $undriven {
      puts "elab: $view view never drives $name"
    }
    fail "[llength $undriven] undriven signals in the $view view"
  }
}

# Read the macro list the flow uses
set config [open syn/config.mk]
set text [string map [list "\\\n" " "] [read $config]]
close $config
if {![regexp -line {^PLC_MACROS\s*=\s*(.*)$} $text -> macros] || [llength $macros] == 0} {
  fail "no PLC_MACROS list in syn/config.mk"
}

# Find the macro libraries
if {![info exists ::env(FLOW_HOME)] || $::env(FLOW_HOME) eq ""} {
  fail "FLOW_HOME is not set, so the RAM macro libraries can't be read"
}
set lib_folder $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set libs {}
set blackboxes {}
foreach macro $macros {
  set lib $lib_folder/$macro.lib
  if {![file readable $lib]} {
    fail "macro library $lib is missing"
  }
  lappend libs $lib
  lappend blackboxes --blackboxed-module $macro
}

# Check the simulation view
puts "elab: simulation view"
yosys read_slang --no-synthesis-define --ignore-assertions -f rtl/plc_slice.f --top plc_slice
check_view simulation
yosys design -reset

# Check the synthesis view
# The macros are read as liberty blackboxes and the RTL with the flow's options.
puts "elab: synthesis view"
yosys read_liberty -lib {*}$libs
yosys read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions \
  -f rtl/plc_slice.f --top plc_slice {*}$blackboxes
yosys setattr -unset init
check_view synthesis

# Count the macros
set cells [yosys tee -q -s result.string select -list {*}[lmap macro $macros {string cat t:$macro}]]
set count [llength [regexp -all -inline {\S+} $cells]]
if {$count == 0} {
  fail "no RAM macro in the synthesis view"
}
puts "elab: synthesis view has $count RAM macros"
