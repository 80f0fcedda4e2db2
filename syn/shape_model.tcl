# Timing model of one shape or unit at one corner

source [file join [file dirname [info script]] report_paths.tcl]

foreach lib $::env(SHAPE_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SHAPE_NETLIST)
link_design $::env(SHAPE)
create_clock -name clk -period $::env(CLOCK_PERIOD) [get_ports clk]

# Count the cells and tiles
# A kept module or a unit can hold hierarchy of its own, so only leaf cells
# count, and a shape inside a unit counts with the cells and tiles of its
# own run.
set label shape
if { [info exists ::env(SHAPE_LABEL)] && $::env(SHAPE_LABEL) ne "" } {
  set label $::env(SHAPE_LABEL)
}
set part_counts [dict create]
if { [info exists ::env(SHAPE_PARTS)] } {
  foreach part $::env(SHAPE_PARTS) {
    set counts [open [file join $::env(SHAPE_DIR) $part.WC.rpt]]
    if { ![regexp {cells (\d+) macros (\d+)} [gets $counts] -> part_cells part_macros] } {
      error "model: no cell count for shape $part"
    }
    close $counts
    dict set part_counts $part [list $part_cells $part_macros]
  }
}
set cells 0
set macros 0
foreach inst [get_cells -hierarchical *] {
  if { [get_property $inst is_hierarchical] } {
    continue
  }
  set ref [get_property $inst ref_name]
  if { [dict exists $part_counts $ref] } {
    lassign [dict get $part_counts $ref] part_cells part_macros
    incr cells $part_cells
    incr macros $part_macros
    continue
  }
  incr cells
  if { [string match "fake*" $ref] } {
    incr macros
  }
}

# Report the paths inside the shape or unit
# The ports carry no delay here, so every timed path runs between the
# registers, tiles and shape models inside. The model below holds only the
# paths to and from its ports, so the block timing cannot see these.
set report [open $::env(SHAPE_REPORT) w]
note $report "$label $::env(SHAPE) corner $::env(SHAPE_CORNER) cells $cells macros $macros"
set check [expr { $::env(SHAPE_CORNER) eq "WC" ? "max" : "min" }]
set ends [find_timing_paths -path_delay $check -group_path_count 1 -sort_by_slack]
if { [llength $ends] == 0 } {
  note $report "$label $::env(SHAPE) internal $check $::env(SHAPE_CORNER) none"
} else {
  note $report "$label $::env(SHAPE) internal $check $::env(SHAPE_CORNER) [path_figures [lindex $ends 0]]"
}
if { $::env(SHAPE_CORNER) eq "WC" } {
  note $report "$label $::env(SHAPE) fanout [largest_register_load [all_registers -cells]]"
}
close $report

write_timing_model -library_name $::env(SHAPE)_$::env(SHAPE_CORNER) -cell_name $::env(SHAPE) \
  $::env(SHAPE_MODEL)
