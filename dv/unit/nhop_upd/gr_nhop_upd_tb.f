rtl/pkg/gr_ram_pkg.sv
rtl/pkg/gr_pkg.sv
rtl/if/gr_cmd_if.sv
rtl/if/gr_nhop_wr_if.sv
rtl/if/gr_csr_if.sv
rtl/prim/gr_ram_or_tree.sv
rtl/prim/gr_ram_rf_group.sv
rtl/prim/gr_ram_sp_group.sv
rtl/prim/gr_ram_1r1w.sv
rtl/prim/gr_ram_sp.sv
rtl/nhop/gr_nhop_upd_members.sv
rtl/nhop/gr_nhop_upd.sv
dv/chk/gr_nhop_upd_chk.sv
dv/unit/nhop_upd/gr_nhop_upd_model_pkg.sv
dv/unit/nhop_upd/gr_nhop_upd_tables.sv
dv/unit/nhop_upd/gr_nhop_upd_tb.sv
