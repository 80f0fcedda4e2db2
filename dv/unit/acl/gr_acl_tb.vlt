`verilator_config

// The shared package carries the definitions of every unit
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/gr_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/gr_ram_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/gr_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/gr_ram_pkg.sv"

// The macro threshold is only used in the ASAP7 build
lint_off -rule UNUSEDPARAM -file "*rtl/prim/gr_ram_1r1w.sv" -match "*MACRO_MIN_BITS*"

// The monitor keeps its bookkeeping in blocking assignments, and the stash
// is cleared in one wide assignment
lint_off -rule BLKSEQ -file "*dv/unit/acl/gr_acl_tb.sv"
lint_off -rule WIDTHCONCAT -file "*dv/unit/acl/gr_acl_tb.sv"
