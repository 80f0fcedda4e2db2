dv/unit/csr/gr_csr_tb.vlt
rtl/pkg/gr_ram_pkg.sv
rtl/pkg/gr_pkg.sv
rtl/if/gr_reg_if.sv
rtl/if/gr_csr_if.sv
rtl/if/gr_epoch_if.sv
rtl/cmd/gr_csr.sv
dv/unit/csr/gr_csr_tb.sv
