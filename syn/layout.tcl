# Layout figures of a routed run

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

# Report the worst setup and hold slack of each corner
if { ![info exists ::env(CORNERS)] } {
  puts $report "corners missing"
} else {
  foreach corner $::env(CORNERS) {
    foreach {check name} {max setup min hold} {
      set ends [find_timing_paths -path_delay $check -corner $corner \
        -group_path_count 1 -sort_by_slack]
      if { [llength $ends] == 0 } {
        puts $report "$name $corner no constrained path"
        continue
      }
      puts $report [format "%s %s %.1f" $name $corner \
        [get_property [lindex $ends 0] slack]]
    }
  }
}

close $report
puts "layout: figures in $report_file"
