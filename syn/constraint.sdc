# Unit constraints at 384 MHz

set clk_period 2604
set io_budget 0.3
set logic_input_min 40
set ram_clock_to_output 220
set ram_setup 50
set ram_hold 50

# Create the clock
create_clock -name clk -period $clk_period [get_ports clk]

# Time the ports from a virtual clock
# The register at the far end of a port sits on the unit's own clock tree.
# The clock is ideal until clock tree synthesis, and the routed runs then give
# port_clk the insertion delay of that tree (syn/port_clock.tcl).
create_clock -name port_clk -period $clk_period

# Collect the port groups
proc ports_of { variable_name } {
  if { ![info exists ::env($variable_name)] } {
    return {}
  }
  set ports {}
  foreach pattern $::env($variable_name) {
    foreach port [get_ports -quiet $pattern] {
      lappend ports $port
    }
  }
  return $ports
}

set ram_inputs [ports_of RAM_INPUTS]
set ram_outputs [ports_of RAM_OUTPUTS]
set logic_inputs {}
foreach port [all_inputs -no_clocks] {
  if { [lsearch -exact $ram_inputs $port] < 0 } {
    lappend logic_inputs $port
  }
}
set logic_outputs {}
foreach port [all_outputs] {
  if { [lsearch -exact $ram_outputs $port] < 0 } {
    lappend logic_outputs $port
  }
}

# Budget ports between units
# A neighboring unit is given 30% of the cycle on each side of a port.
# The earliest input is a register clock-to-output at the fast corner.
set io_delay [expr { $clk_period * $io_budget }]
if { [llength $logic_inputs] > 0 } {
  set_input_delay -max $io_delay -clock port_clk $logic_inputs
  set_input_delay -min $logic_input_min -clock port_clk $logic_inputs
}
if { [llength $logic_outputs] > 0 } {
  set_output_delay -max $io_delay -clock port_clk $logic_outputs
  set_output_delay -min 0 -clock port_clk $logic_outputs
}

# Model the RAM pins behind the ports
# The macro models give one clock-to-output and one setup and hold time
# at every corner, so the minimum and maximum values are those figures.
if { [llength $ram_inputs] > 0 } {
  set_input_delay -max $ram_clock_to_output -clock port_clk $ram_inputs
  set_input_delay -min $ram_clock_to_output -clock port_clk $ram_inputs
}
if { [llength $ram_outputs] > 0 } {
  set_output_delay -max $ram_setup -clock port_clk $ram_outputs
  set_output_delay -min [expr { -$ram_hold }] -clock port_clk $ram_outputs
}

# Drive the inputs like a unit output
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
