# Hold repair buffer limit

# Allow hold repair as many buffers as the design has cells
# Without PORT_CLOCK_LATENCY the port delays are taken from the ideal clock
# while the registers see the propagated clock, so every register fed straight
# from an input port needs about the insertion delay of the clock tree in hold
# buffers. In gr_lkfe that is every key bit, which exceeds the default limit of
# 20% of the cells.
if { [info commands repair_timing_default] == "" } {
  rename repair_timing repair_timing_default
  proc repair_timing { args } {
    repair_timing_default -max_buffer_percent 100 {*}$args
  }
}
