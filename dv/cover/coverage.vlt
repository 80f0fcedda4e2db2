`verilator_config

// Count only the RTL
// The testbench model and the checkers run on every cycle, and counting their
// lines slows a coverage run several times over for no figure that is reported.
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/chk/*"
coverage_off -file "*dv/tests/*"
coverage_off -file "*formal/*"
