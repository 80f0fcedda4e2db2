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
# Read the timing model and abstract of every shape and unit
# A group is timed through its model, which holds the paths to and from its
# ports. The paths inside a group are reported by its own model run. Read
# with their netlists, the groups of two adjacent levels took more than 15 GB.
# A unit of a hierarchical run is read the same way, and its model holds
# the models of its shapes.
set models {}
foreach shape $::env(BLOCK_SHAPES) {
  lappend models $shape [file join $::env(SHAPE_DIR) $shape]
}
set units {}
if { [info exists ::env(BLOCK_UNITS)] } {
  set units $::env(BLOCK_UNITS)
}
foreach unit $units {
  lappend models $unit [file join $::env(UNIT_DIR) $unit]
}
set shape_cells [dict create]
foreach {name path} $models {
  read_liberty -corner WC $path.WC.lib
  read_liberty -corner BC $path.BC.lib
  set counts [open $path.WC.rpt]
  if { ![regexp {cells (\d+) macros (\d+)} [gets $counts] -> cells macros] } {
    error "block: no cell count for $name"
  }
  close $counts
  dict set shape_cells $name [list $cells $macros]
}
foreach lef [list $::env(TECH_LEF) $::env(SC_LEF) {*}$::env(ADDITIONAL_LEFS)] {
  read_lef $lef
}
foreach {name path} $models {
  read_lef $path.lef
}
foreach netlist $::env(BLOCK_NETLISTS) {
  read_verilog $netlist
}
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)
source $::env(PLATFORM_DIR)/setRC.tcl

# Time the netlist as synthesized
# The request trees bound the load of every register, so no buffer tree is
# built before placement, and the report gives the largest register load to
# show it. No port is buffered, and each input is driven by the cell that
# the constraints give it. Wires are not modeled until placement.
set_wire_rc -signal -resistance 0 -capacitance 0
set_wire_rc -clock -resistance 0 -capacitance 0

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

# Report the largest load of a register output
# A unit model counts as a register, because its outputs leave the unit's
# registers or pass through it, and a shape model does not, because the
# read data of a group comes from its tiles through the read tree.
# Report the whole build
# Its worst path is the worst of the block and of the paths inside every
# shape and unit, which only their own runs time.
foreach {check corner} {max WC min BC} {
  set worst ""
  set ends [find_timing_paths -path_delay $check -corner $corner -group_path_count 1 -sort_by_slack]
  if { [llength $ends] > 0 } {
    set worst [list [get_property [lindex $ends 0] slack] [path_figures [lindex $ends 0]]]
  }
  foreach {name path} $models {
    set lines [open $path.$corner.rpt]
    while { [gets $lines line] >= 0 } {
      if { [regexp "^\\S+ \\S+ internal $check $corner (slack +(\\S+) .*)" $line -> figures slack] } {
        if { $worst eq "" || $slack < [lindex $worst 0] } {
          set worst [list $slack "$figures inside $name"]
        }
      }
    }
    close $lines
  }
  if { $worst eq "" } {
    note $report "build $check $corner none"
  } else {
    note $report "build $check $corner [lindex $worst 1]"
  }
}

set unit_insts [dict create]
foreach inst [get_cells *] {
  if { [lsearch -exact $units [get_property $inst ref_name]] >= 0 } {
    dict set unit_insts [get_full_name $inst] $inst
  }
}
note $report "fanout [largest_register_load [concat [all_registers -cells] [dict values $unit_insts]]]"

# Report the units of a hierarchical run
# The worst path inside each distinct unit comes from its model run. A
# boundary line gives the worst path that leaves any unit and ends at an
# input of one unit instance, through the logic of the top.
foreach unit $units {
  foreach corner {WC BC} {
    set lines [open [file join $::env(UNIT_DIR) $unit.$corner.rpt]]
    while { [gets $lines line] >= 0 } {
      if { [string match "module $unit internal *" $line] || [string match "module $unit fanout *" $line] } {
        note $report $line
      }
    }
    close $lines
  }
}
if { [dict size $unit_insts] > 0 } {
  set unit_outputs [get_pins -of_objects [dict values $unit_insts] -filter "direction == output"]
  foreach name [lsort -dictionary [dict keys $unit_insts]] {
    set inst [dict get $unit_insts $name]
    set inputs [get_pins -of_objects $inst -filter "direction == input"]
    foreach {check corner} {max WC min BC} {
      set ends [find_timing_paths -path_delay $check -corner $corner -through $unit_outputs \
        -to $inputs -group_path_count 1 -sort_by_slack]
      if { [llength $ends] == 0 } {
        note $report "boundary $name [get_property $inst ref_name] $check $corner none"
      } else {
        note $report "boundary $name [get_property $inst ref_name] $check $corner [path_figures [lindex $ends 0]]"
      }
    }
  }
}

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
