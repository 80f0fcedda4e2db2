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

// The abort signal name is fixed by the shared interface, and Verilator
// renames it in the generated C++ anyway.
lint_off -rule SYMRSVDWORD -file "*rtl/if/gr_alloc_if.sv" -match "*abort*"
