`verilator_config

// The shared package and interfaces carry fields of other units that this
// testbench leaves idle.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/gr_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/gr_ram_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/gr_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/gr_ram_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gr_csr_if.sv"

// The macro threshold is only used in the ASAP7 build
lint_off -rule UNUSEDPARAM -file "*rtl/prim/gr_ram_1r1w.sv" -match "*MACRO_MIN_BITS*"
lint_off -rule UNUSEDPARAM -file "*rtl/prim/gr_ram_sp.sv" -match "*MACRO_MIN_BITS*"

// The testbench starts its variables from declared values
lint_off -rule PROCASSINIT -file "*dv/unit/cnt/gr_cnt_tb.sv"

// The reference model updates its records in order within one clock edge
lint_off -rule BLKSEQ -file "*dv/unit/cnt/gr_cnt_tb.sv"
