`verilator_config
// The shared package holds definitions for every unit, most of which this testbench leaves unused
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/gr_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/gr_ram_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/gr_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/gr_ram_pkg.sv"
// Model functions take 32-bit indices and wide random words and use only their low bits
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/walk/tb_walk_pkg.sv"
