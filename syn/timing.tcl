# Unit timing report

source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [info script]] report_paths.tcl]

# Load the synthesized or the placed netlist
set stage 1_synth
if { [info exists ::env(TIMING_STAGE)] } {
  set stage $::env(TIMING_STAGE)
}
load_design $stage.odb $stage.sdc

# Count the cells
set block [ord::get_db_block]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  incr cells
  if { [[$inst getMaster] getType] == "BLOCK" } {
    incr macros
  }
}

if { $stage == "1_synth" } {
  # Buffer the ports and size the drivers before timing
  # Without placement repair_design resizes a driver that breaks the slew,
  # capacitance or fan-out limit but builds no buffer tree, so a net that
  # reaches thousands of pins still shows its full load.
  set_wire_rc -signal -resistance 0 -capacitance 0
  set_wire_rc -clock -resistance 0 -capacitance 0
  buffer_ports -inputs -outputs
  set_max_fanout 24 [current_design]
  repair_design
} else {
  estimate_parasitics -placement
}
set buffers [expr { [llength [$block getInsts]] - $cells }]

set report_file $::env(REPORTS_DIR)/${stage}_timing.rpt
set report [open $report_file w]

# Split the paths by kind
set registers [all_registers]
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
group_path -name reg2reg -from $registers -to $registers
group_path -name in2reg -from $inputs -to $registers
group_path -name reg2out -from $registers -to $outputs
group_path -name in2out -from $inputs -to $outputs

# Describe the worst path of each group
proc report_worst { report check corner } {
  set ends [find_timing_paths -path_delay $check -corner $corner \
    -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
  if { [llength $ends] == 0 } {
    note $report "$check $corner no constrained path"
    return
  }
  foreach path_end $ends {
    set start [get_property $path_end startpoint]
    set end [get_property $path_end endpoint]
    set kind [expr { [get_property $start is_port] ? "in" : "reg" }]2
    append kind [expr { [get_property $end is_port] ? "out" : "reg" }]
    note $report [format "%s %s %-7s %s" $check $corner $kind [path_figures $path_end]]
  }
}

note $report "unit $::env(DESIGN_NICKNAME) top $::env(DESIGN_NAME) stage $stage"
note $report "cells $cells macros $macros buffers $buffers"

# Report setup at the slow corner and hold at the fast corner
report_worst $report max WC
report_worst $report min BC

# Report setup per kind of RAM tile pin
proc report_tile_pins { report } {
  foreach {kind pattern} {
    raddr "*/raddr_in*" ren "*/ren_in" waddr "*/waddr_in*" wen "*/wen_in"
    wmask "*/wmask_in*" wdata "*/wdata_in*" addr "*/addr_in*" ce "*/ce_in"
    we "*/we_in" wd "*/wd_in*"
  } {
    set pins [get_pins -quiet -hierarchical $pattern]
    if { [llength $pins] == 0 } {
      continue
    }
    set ends [find_timing_paths -path_delay max -corner WC -to $pins -group_path_count 1]
    if { [llength $ends] == 0 } {
      continue
    }
    set path_end [lindex $ends 0]
    note $report [format "tile %-5s %6d pins slack %8.1f ps from %s to %s" $kind \
      [llength $pins] [get_property $path_end slack] \
      [get_full_name [get_property $path_end startpoint]] \
      [get_full_name [get_property $path_end endpoint]]]
  }
}

if { $macros > 0 } {
  report_tile_pins $report
}

# Collect the registers and tiles by name
set sequential {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isSequential] } {
    lappend sequential [string map {\\ {}} [$inst getName]] [$inst getName] \
      [expr { [$master getType] == "BLOCK" }]
  }
}

proc cells_matching { sequential pattern { skip_macros 0 } } {
  set cells {}
  foreach {name db_name macro} $sequential {
    if { !($skip_macros && $macro) && [regexp $pattern $name] } {
      lappend cells [get_cells $db_name]
    }
  }
  return $cells
}

report_table_paths $report $sequential

# Report each unit of the whole block
# A unit's figures are those of the worst path that ends in it.
if { $::env(DESIGN_NAME) == "gr_fib" } {
  set unit_cells [dict create]
  set levels 0
  foreach {name db_name macro} $sequential {
    if { [regexp {^(u_\w+|g_level\[(\d+)\]\.u_\w+|g_acl\.u_\w+)[./]} $name -> unit level] } {
      dict lappend unit_cells $unit [get_cells $db_name]
      if { $level != "" && $level >= $levels } {
        set levels [expr { $level + 1 }]
      }
    }
  }

  set units {u_lkfe}
  for { set level 0 } { $level < $levels } { incr level } {
    lappend units "g_level\[$level\].u_walk0" "g_level\[$level\].u_walk1" "g_level\[$level\].u_pool"
  }
  lappend units u_nhop u_cmd u_build u_alloc
  if { [info exists ::env(VERILOG_TOP_PARAMS)] && [string match "*ACL_EN 1*" $::env(VERILOG_TOP_PARAMS)] } {
    lappend units g_acl.u_acl g_acl.u_aclupd g_acl.u_cnt
  }

  foreach unit $units {
    if { ![dict exists $unit_cells $unit] } {
      note $report "inst $unit none"
      continue
    }
    set line "inst $unit"
    foreach {check corner} {max WC min BC} {
      set path_ends [find_timing_paths -path_delay $check -corner $corner \
        -to [dict get $unit_cells $unit] -group_path_count 1 -sort_by_slack]
      if { [llength $path_ends] == 0 } {
        append line " $check $corner none"
      } else {
        append line [format " %s %s slack %8.1f ps" $check $corner \
          [get_property [lindex $path_ends 0] slack]]
      }
    }
    note $report $line
  }
}

close $report

report_checks -path_delay max -corner WC -group_path_count 2 -fields {fanout cap slew} \
  >> $report_file
report_checks -path_delay min -corner BC -group_path_count 3 >> $report_file
puts "timing: report in $report_file"
