`verilator_config

// The shared package and interfaces serve every unit, so this testbench uses a subset
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/gr_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/gr_ram_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/acl/gr_acl_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/gr_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/gr_ram_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gr_csr_if.sv"

// The testbench follows the tables with blocking updates in clock order
lint_off -rule BLKSEQ -file "*dv/unit/aclupd_smoke/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/aclupd_smoke/*"
