`verilator_config
// A unit testbench instantiates whole interfaces and its unit uses part of them
lint_off -rule UNUSEDSIGNAL -file "*/rtl/if/*.sv"
lint_off -rule UNDRIVEN -file "*/rtl/if/*.sv"

// Testbench models take whole tokens and integer indexes and read part of them
lint_off -rule UNUSEDSIGNAL -file "*/dv/unit/lookup/tb_*.sv"
