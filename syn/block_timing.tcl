# Block timing of the synthesized netlist and its shapes

source [file join [file dirname [info script]] report_paths.tcl]

# Read the cells, the macros and the netlists
define_corners WC BC
foreach lib $::env(WC_LIB_FILES) {
  read_liberty -corner WC $lib
}
foreach lib $::env(BC_LIB_FILES) {
  read_liberty -corner BC $lib
}
# Read the timing model and abstract of every shape
# A group is timed through its model, which holds the paths to and from its
# ports. The paths inside a group are reported by its own model run. Read
# with their netlists, the groups of two adjacent levels took more than 15 GB.
set shape_cells [dict create]
foreach shape $::env(BLOCK_SHAPES) {
  read_liberty -corner WC [file join $::env(SHAPE_DIR) $shape.WC.lib]
  read_liberty -corner BC [file join $::env(SHAPE_DIR) $shape.BC.lib]
  set counts [open [file join $::env(SHAPE_DIR) $shape.WC.rpt]]
  if { ![regexp {cells (\d+) macros (\d+)} [gets $counts] -> cells macros] } {
    error "block: no cell count for shape $shape"
  }
  close $counts
  dict set shape_cells $shape [list $cells $macros]
}
foreach lef [list $::env(TECH_LEF) $::env(SC_LEF) {*}$::env(ADDITIONAL_LEFS)] {
  read_lef $lef
}
foreach shape $::env(BLOCK_SHAPES) {
  read_lef [file join $::env(SHAPE_DIR) $shape.lef]
}
foreach netlist $::env(BLOCK_NETLISTS) {
  read_verilog $netlist
}
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)
source $::env(PLATFORM_DIR)/setRC.tcl

# Buffer the ports and build the buffer trees before timing
# The nets that cross the kept hierarchy (a write enable of one bank reaches
# every group of both lane copies) are left unbuffered by synthesis, which
# maps each module on its own. The pre-placement repair builds a buffer
# tree on each of them. Wires are not modeled until placement.
set_wire_rc -signal -resistance 0 -capacitance 0
set_wire_rc -clock -resistance 0 -capacitance 0
buffer_ports -inputs -outputs
set_max_fanout 24 [current_design]
repair_design -pre_placement

set report [open $::env(BLOCK_REPORT) w]
# Count the cells and macros
set cells 0
set macros 0
set unit_pattern {^(u_\w+|g_level\[\d+\]\.u_\w+|g_stage\[\d+\]\.u_\w+|g_lane\[\d+\]\.u_\w+|g_acl\.u_\w+)[./]}
set unit_counts [dict create]
foreach inst [get_cells -hierarchical *] {
  if { [get_property $inst is_hierarchical] } {
    continue
  }
  set ref [get_property $inst ref_name]
  if { [dict exists $shape_cells $ref] } {
    lassign [dict get $shape_cells $ref] inst_cells inst_macros
  } else {
    set inst_cells 1
    set inst_macros [string match "fake*" $ref]
  }
  incr cells $inst_cells
  incr macros $inst_macros
  if { [regexp $unit_pattern [get_full_name $inst] -> unit] } {
    dict incr unit_counts "$unit cells" $inst_cells
    dict incr unit_counts "$unit macros" $inst_macros
  }
}
note $report "unit $::env(DESIGN_NAME) cells $cells macros $macros"

# Report the worst path inside any shape
foreach {check corner} {max WC min BC} {
  set worst ""
  foreach shape $::env(BLOCK_SHAPES) {
    set lines [open [file join $::env(SHAPE_DIR) $shape.$corner.rpt]]
    while { [gets $lines line] >= 0 } {
      if { [regexp "^shape \\S+ internal $check $corner slack +(\\S+)" $line -> slack] } {
        if { $worst eq "" || $slack < [lindex $worst 0] } {
          set worst [list $slack $line]
        }
      }
    }
    close $lines
  }
  if { $worst ne "" } {
    note $report [lindex $worst 1]
  } elseif { [llength $::env(BLOCK_SHAPES)] > 0 } {
    error "block: no internal $check path of any shape"
  }
}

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
  if { [regexp $unit_pattern $name -> unit] } {
    dict lappend unit_cells $unit $inst
  }
}
foreach unit [lsort -dictionary [dict keys $unit_cells]] {
  set line [format "inst %s cells %d macros %d" $unit \
    [dict get $unit_counts "$unit cells"] [dict get $unit_counts "$unit macros"]]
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
