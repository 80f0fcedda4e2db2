dv/unit/cnt/gr_cnt_tb.vlt
rtl/pkg/gr_ram_pkg.sv
rtl/pkg/gr_pkg.sv
rtl/if/gr_cmd_if.sv
rtl/if/gr_cnt_if.sv
rtl/if/gr_csr_if.sv
rtl/prim/gr_ram_or_tree.sv
rtl/prim/gr_ram_rf_group.sv
rtl/prim/gr_ram_sp_group.sv
rtl/prim/gr_ram_1r1w.sv
rtl/prim/gr_ram_sp.sv
rtl/cnt/gr_cnt.sv
dv/chk/gr_cnt_chk.sv
dv/unit/cnt/gr_cnt_tb.sv
