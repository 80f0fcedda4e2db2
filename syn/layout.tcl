# Layout figures of a routed run

source [file join [file dirname [info script]] port_clock.tcl]

set report_file $::env(REPORTS_DIR)/6_layout.rpt
set report [open $report_file w]

# Count the cells and their area, leaving out fill and tap cells
set block [ord::get_db_block]
set units [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if { [$master isFiller] || $type == "CORE_SPACER" || $type == "CORE_WELLTAP" } {
    continue
  }
  if { $type == "BLOCK" } {
    incr macros
  } else {
    incr cells
  }
  set area [expr { $area + double([$master getWidth]) * [$master getHeight] / $units / $units }]
}
set die [$block getDieArea]
set die_area [expr { double([$die dx]) * [$die dy] / $units / $units }]
puts $report [format "cells %d macros %d area %.1f die %.1f" $cells $macros $area $die_area]

# Count the signal nets that have wires
# A net with fewer than two pins needs no route.
set nets 0
set routed 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [lsearch -exact {POWER GROUND} [$net getSigType]] >= 0 } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] != "NULL" } {
    incr routed
  }
}
puts $report "nets $nets routed $routed"

# Time the ports from the routed tree
# The SDC carries the port clock latency of the last repair, which the
# summary checks. The slack below is taken with the routed tree's own.
lassign [set_port_clock_from_tree] early late corners
foreach {corner corner_early corner_late} $corners {
  puts $report [format "clock %s sinks %.1f %.1f" $corner $corner_early $corner_late]
}
puts $report [format "port_clk early %.1f late %.1f" $early $late]

# Report the worst setup and hold slack of each corner
# The port lines give the worst hold slack from an input and to an output.
proc worst_slack { check corner args } {
  set ends [find_timing_paths -path_delay $check -corner $corner \
    -group_path_count 1 -sort_by_slack {*}$args]
  if { [llength $ends] == 0 } {
    return "no constrained path"
  }
  return [format "%.1f" [get_property [lindex $ends 0] slack]]
}
foreach corner $::env(CORNERS) {
  puts $report "setup $corner [worst_slack max $corner]"
  puts $report "hold $corner [worst_slack min $corner]"
  puts $report "hold $corner inputs [worst_slack min $corner -from [all_inputs -no_clocks]]"
  puts $report "hold $corner outputs [worst_slack min $corner -to [all_outputs]]"
}

close $report
puts "layout: figures in $report_file"
