`verilator_config

// Count only the RTL
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/chk/*"
coverage_off -file "*dv/tests/*"
coverage_off -file "*formal/*"
