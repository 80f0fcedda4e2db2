`verilator_config

// Package constants and helpers serve every unit, and each unit uses a subset
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/gr_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/gr_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/gr_ram_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/gr_ram_pkg.sv"

// Only the root table has an initialization sweep, the other levels tie init_done high
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/gr_fib.sv" -match "*pool_init_done*"

// The allocator port's abort signal clashes only with a C++ name, which Verilator renames
lint_off -rule SYMRSVDWORD -file "*rtl/if/gr_alloc_if.sv" -match "*abort*"
