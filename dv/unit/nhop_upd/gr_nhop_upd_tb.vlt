`verilator_config

// The shared package and wrappers serve every unit, so this testbench uses a subset
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/gr_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/gr_ram_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/prim/*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/gr_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/gr_ram_pkg.sv"

// Only the next-hop unit of the register interface exists here
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gr_csr_if.sv"

// The scoreboard updates in order within one clock event
lint_off -rule BLKSEQ -file "*dv/unit/nhop_upd/gr_nhop_upd_tb.sv"

// Model and testbench functions take whole commands and integer indices
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/nhop_upd/*"

// The model class lives in its own package file
lint_off -rule DECLFILENAME -file "*dv/unit/nhop_upd/gr_nhop_upd_model_pkg.sv"
