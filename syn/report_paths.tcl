# Timing report lines shared by the unit and block reports

proc note { report line } {
  puts $line
  puts $report $line
}

# Give the slack, depth and ends of one path
proc path_figures { path_end } {
  set depth 0
  foreach point [lrange [get_property $path_end points] 1 end] {
    set pin [get_property $point pin]
    if { ![get_property $pin is_port] && [get_property $pin direction] == "output" } {
      incr depth
    }
  }
  return [format "slack %8.1f ps depth %2d from %s to %s" \
    [get_property $path_end slack] $depth \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]]
}

# Report the worst paths from one table's tiles into the next table
proc report_table_path { report name starts ends } {
  if { [llength $starts] == 0 || [llength $ends] == 0 } {
    note $report "path $name none"
    return
  }
  foreach {check corner} {max WC min BC} {
    set path_ends [find_timing_paths -path_delay $check -corner $corner \
      -from $starts -to $ends -group_path_count 1 -sort_by_slack]
    if { [llength $path_ends] == 0 } {
      note $report "path $name $check $corner none"
    } else {
      note $report [format "path %s %s %s %s" $name $check $corner \
        [path_figures [lindex $path_ends 0]]]
    }
  }
}

# Report the three paths between tables
# The caller's cells_matching finds the registers and tiles by name.
# Hierarchical synthesis flattens a module below its keep size into its
# parent, so an instance path is joined by "/" or by "." and the patterns
# accept both. In the block timing a tile group is one cell with a timing
# model, so a group stands for its tiles and registers.
proc report_table_paths { report sequential } {
  report_table_path $report bucket_to_next_hop \
    [cells_matching $sequential {(^|[./])u_bkt_ram[./].*(u_tile|u_group)$}] \
    [cells_matching $sequential {(^|[./])u_nh_ram[./](.*[./])?u_group([./]|$)} 1]
  report_table_path $report next_hop_to_queue \
    [cells_matching $sequential {(^|[./])u_nh_ram[./].*(u_tile|u_group)$}] \
    [cells_matching $sequential {(^|[./])u_resq[./]}]
  report_table_path $report run_to_node \
    [cells_matching $sequential {(^|[./])u_pool[./](.*[./])?g_run_pair.*(u_tile|u_group)$}] \
    [cells_matching $sequential {(^|[./])u_pool[./](.*[./])?g_node_lane.*u_group([./]|$)} 1]
}

# Give the largest load of a net driven by a register or a given cell
# The connected pins of a net reach across the kept hierarchy, so the count
# is that of the leaf cell inputs and top-level outputs of the whole net.
proc largest_register_load { drivers } {
  set most_loads -1
  foreach inst $drivers {
    foreach pin [get_pins -of_objects $inst -filter "direction == output"] {
      set net [get_nets -quiet -of_objects $pin]
      if { $net eq "" } {
        continue
      }
      set loads 0
      set pins [$net connected_pin_iterator]
      while { [$pins has_next] } {
        set load [$pins next]
        if { [$load is_top_level_port] } {
          if { [get_property $load direction] eq "output" } {
            incr loads
          }
        } elseif { ![$load is_hierarchical] && [get_property $load direction] eq "input" } {
          incr loads
        }
      }
      $pins finish
      if { $loads > $most_loads } {
        set most_loads $loads
        set most [list [get_full_name $net] [get_full_name $pin]]
      }
    }
  }
  if { $most_loads < 0 } {
    return "none"
  }
  return [format "loads %d net %s driver %s" $most_loads {*}$most]
}
