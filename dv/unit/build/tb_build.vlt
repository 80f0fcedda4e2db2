`verilator_config

// The shared package and interfaces carry fields of other units that this
// testbench leaves idle.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/gr_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/gr_ram_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/gr_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/gr_ram_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*.sv"
lint_off -rule UNDRIVEN -file "*rtl/if/gr_csr_if.sv"

// The macro threshold is only used in the ASAP7 build
lint_off -rule UNUSEDPARAM -file "*rtl/prim/*.sv" -match "*MACRO_MIN_BITS*"

// The abort signal name is fixed by the shared interface
lint_off -rule SYMRSVDWORD -file "*rtl/if/gr_alloc_if.sv" -match "*abort*"

// The models keep their state in associative arrays and queues, which take
// blocking writes, and do their arithmetic in int and longint.
lint_off -rule BLKSEQ -file "*dv/unit/build/*"
lint_off -rule WIDTHEXPAND -file "*dv/unit/build/*"
lint_off -rule WIDTHTRUNC -file "*dv/unit/build/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/build/*"
lint_off -rule WIDTHEXPAND -file "*dv/chk/gr_build_chk.sv"

// The allocator checker keeps a failure count for its own testbench
lint_off -rule UNUSEDSIGNAL -file "*dv/chk/gr_alloc_chk.sv" -match "*failures*"
