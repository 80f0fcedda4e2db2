# Timing repair after clock tree synthesis

source [file join [file dirname [info script]] port_clock.tcl]

# Time the ports from the tree before each repair
# Once the clock is propagated, port_clk takes the insertion delay of the
# tree as it stands, and the SDC that the stage writes carries it on to the
# later stages.
#
# Allow hold repair as many buffers as the design has cells, because the one
# port clock of both corners leaves every input that reaches a register with
# the difference between the corners' trees to make up in hold buffers at WC.
if { [info commands repair_timing_default] == "" } {
  rename repair_timing repair_timing_default
  proc repair_timing { args } {
    if { [get_property [get_clocks clk] is_propagated] } {
      set_port_clock_from_tree
    }
    repair_timing_default -max_buffer_percent 100 {*}$args
  }
}
