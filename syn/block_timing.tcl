# Block timing of the synthesized netlist and its group shapes

source [file join [file dirname [info script]] report_paths.tcl]

# Read the cells, the macros and the netlists
define_corners WC BC
foreach lib $::env(WC_LIB_FILES) {
  read_liberty -corner WC $lib
}
foreach lib $::env(BC_LIB_FILES) {
  read_liberty -corner BC $lib
}
foreach lef [list $::env(TECH_LEF) $::env(SC_LEF) {*}$::env(ADDITIONAL_LEFS)] {
  read_lef $lef
}
foreach netlist $::env(BLOCK_NETLISTS) {
  read_verilog $netlist
}
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)
source $::env(PLATFORM_DIR)/setRC.tcl

# Leave the reset port out of the timing before placement
# The synchronous reset reaches every control register of the block from one
# port, and its buffer tree is built in placement. Before that the unbuffered
# net would hide every other path.
set_false_path -from [get_ports rst]

# Buffer the ports and size the drivers before timing
# This is the repair of the unit runs. With no placement it builds no
# buffer tree, so a net that reaches thousands of pins keeps its full load.
set_wire_rc -signal -resistance 0 -capacitance 0
set_wire_rc -clock -resistance 0 -capacitance 0
buffer_ports -inputs -outputs
set_max_fanout 24 [current_design]
repair_design

set report [open $::env(BLOCK_REPORT) w]
# Count the cells and macros
set cells 0
set macros 0
foreach inst [get_cells -hierarchical *] {
  if { [get_property $inst is_hierarchical] } {
    continue
  }
  incr cells
  if { [string match "fake*" [get_property $inst ref_name]] } {
    incr macros
  }
}
note $report "unit $::env(DESIGN_NAME) cells $cells macros $macros"

proc report_worst { report label check corner args } {
  set ends [find_timing_paths -path_delay $check -corner $corner -group_path_count 1 \
    -sort_by_slack {*}$args]
  if { [llength $ends] == 0 } {
    note $report "$label $check $corner none"
  } else {
    note $report "$label $check $corner [path_figures [lindex $ends 0]]"
  }
}

# Report the whole block
report_worst $report block max WC
report_worst $report block min BC

# Collect the registers and tiles by name
set sequential {}
foreach inst [all_registers -cells] {
  lappend sequential [get_full_name $inst] $inst [string match "fake*" [get_property $inst ref_name]]
}

proc cells_matching { sequential pattern { skip_macros 0 } } {
  set cells {}
  foreach {name inst macro} $sequential {
    if { !($skip_macros && $macro) && [regexp $pattern $name] } {
      lappend cells $inst
    }
  }
  return $cells
}

report_table_paths $report $sequential

# Report each unit of the block
# A unit's figures are those of the worst path that ends in it.
set unit_cells [dict create]
foreach {name inst macro} $sequential {
  if { [regexp {^(u_\w+|g_level\[\d+\]\.u_\w+|g_lane\[\d+\]\.u_\w+|g_acl\.u_\w+)[./]} $name -> unit] } {
    dict lappend unit_cells $unit $inst
  }
}
foreach unit [lsort -dictionary [dict keys $unit_cells]] {
  set line "inst $unit"
  foreach {check corner} {max WC min BC} {
    set ends [find_timing_paths -path_delay $check -corner $corner \
      -to [dict get $unit_cells $unit] -group_path_count 1 -sort_by_slack]
    if { [llength $ends] == 0 } {
      append line " $check $corner none"
    } else {
      append line [format " %s %s slack %8.1f ps" $check $corner [get_property [lindex $ends 0] slack]]
    }
  }
  note $report $line
}

close $report
report_checks -path_delay max -corner WC -group_path_count 3 >> $::env(BLOCK_REPORT)
report_checks -path_delay min -corner BC -group_path_count 3 >> $::env(BLOCK_REPORT)
