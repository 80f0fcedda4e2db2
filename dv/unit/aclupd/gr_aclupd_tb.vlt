`verilator_config

// The shared package and interfaces carry fields of other units
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/gr_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/gr_ram_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/gr_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/gr_ram_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gr_csr_if.sv"

// The scoreboard updates in order within one clock event
lint_off -rule BLKSEQ -file "*dv/unit/aclupd/*"
lint_off -rule BLKSEQ -file "*formal/gr_cuckoo_sva.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/aclupd/*"
lint_off -rule UNUSEDPARAM -file "*dv/unit/aclupd/*"
