# Timing model of one shape at one corner

source [file join [file dirname [info script]] report_paths.tcl]

foreach lib $::env(SHAPE_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SHAPE_NETLIST)
link_design $::env(SHAPE)
create_clock -name clk -period $::env(CLOCK_PERIOD) [get_ports clk]

# Count the cells and tiles
# A kept module can hold hierarchy of its own, so only leaf cells count.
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

# Report the paths inside the shape
# The ports carry no delay here, so these are the paths between the group's
# own registers and tiles. The model below holds only the paths to and from
# its ports, so the block timing cannot see these.
set report [open $::env(SHAPE_REPORT) w]
note $report "shape $::env(SHAPE) corner $::env(SHAPE_CORNER) cells $cells macros $macros"
set check [expr { $::env(SHAPE_CORNER) eq "WC" ? "max" : "min" }]
set ends [find_timing_paths -path_delay $check -group_path_count 1 -sort_by_slack \
  -from [all_registers -clock_pins] -to [all_registers -data_pins]]
if { [llength $ends] == 0 } {
  note $report "shape $::env(SHAPE) internal $check $::env(SHAPE_CORNER) none"
} else {
  note $report "shape $::env(SHAPE) internal $check $::env(SHAPE_CORNER) [path_figures [lindex $ends 0]]"
}
close $report

write_timing_model -library_name $::env(SHAPE)_$::env(SHAPE_CORNER) -cell_name $::env(SHAPE) \
  $::env(SHAPE_MODEL)
