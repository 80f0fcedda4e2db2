dv/unit/acl/gr_acl_tb.vlt
rtl/pkg/gr_ram_pkg.sv
rtl/pkg/gr_pkg.sv
rtl/acl/gr_acl_pkg.sv
rtl/if/gr_acl_key_if.sv
rtl/if/gr_acl_tbl_if.sv
rtl/if/gr_acl_res_if.sv
rtl/if/gr_cnt_if.sv
rtl/prim/gr_ram_or_tree.sv
rtl/prim/gr_ram_rf_group.sv
rtl/prim/gr_ram_sp_group.sv
rtl/prim/gr_ram_1r1w.sv
rtl/lkfe/gr_crc32.sv
rtl/acl/gr_acl_reduce.sv
rtl/acl/gr_acl_stash.sv
rtl/acl/gr_acl_stash_bank.sv
rtl/acl/gr_acl_hash.sv
rtl/acl/gr_acl_table.sv
rtl/acl/gr_acl_lane.sv
rtl/acl/gr_acl.sv
dv/chk/gr_acl_chk.sv
dv/unit/acl/gr_acl_tb.sv
