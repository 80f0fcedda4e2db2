# Port clock latency

# Read the earliest and latest rising clock arrival at the sinks of one corner
proc clock_tree_latency { corner } {
  with_output_to_variable text [list report_clock_latency -clocks clk -scenes $corner -digits 2]
  set edge ""
  foreach line [split $text "\n"] {
    if { [regexp {^\s*(rise|fall) -> } $line -> edge] } {
      continue
    }
    if { $edge eq "rise"
         && [regexp {^\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+latency\s*$} $line -> early late] } {
      return [list $early $late]
    }
  }
  error "port clock: no rising latency of clk at $corner"
}

# Give port_clk the insertion delay of the unit's own tree
# One SDC serves both corners, so the early latency is the earliest sink of
# any corner and the late latency the latest sink of any corner. An output's
# hold check then captures no earlier, and an input's hold check launches no
# later, than the register at the far end of the port at either corner. It is
# a source latency, because OpenROAD drops the network latency of a virtual
# clock after clock tree synthesis.
proc set_port_clock_from_tree {} {
  if { ![get_property [get_clocks clk] is_propagated] } {
    error "port clock: clk is not propagated"
  }
  set early ""
  set late ""
  set corners {}
  foreach corner $::env(CORNERS) {
    lassign [clock_tree_latency $corner] corner_early corner_late
    puts [format "port clock: clk sinks at %s from %.1f to %.1f ps" \
      $corner $corner_early $corner_late]
    lappend corners $corner $corner_early $corner_late
    if { $early eq "" || $corner_early < $early } {
      set early $corner_early
    }
    if { $late eq "" || $corner_late > $late } {
      set late $corner_late
    }
  }
  set_clock_latency -source -early $early [get_clocks port_clk]
  set_clock_latency -source -late $late [get_clocks port_clk]
  puts [format "port clock: port_clk early %.1f late %.1f ps" $early $late]
  return [list $early $late $corners]
}
