`verilator_config

// The shared package and interfaces carry fields of other units that this
// testbench leaves idle.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/gr_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/gr_ram_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/gr_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/gr_ram_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gr_csr_if.sv"

// The test reads the error registers only, so the other outputs stay unread
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/csr/gr_csr_tb.sv" -match "*resp_error*"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/csr/gr_csr_tb.sv" -match "*init_done*"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/csr/gr_csr_tb.sv" -match "*irq*"

// The testbench starts its variables from declared values
lint_off -rule PROCASSINIT -file "*dv/unit/csr/gr_csr_tb.sv"
