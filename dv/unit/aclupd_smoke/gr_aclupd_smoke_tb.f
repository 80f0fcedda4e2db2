dv/unit/aclupd_smoke/gr_aclupd_smoke_tb.vlt
rtl/pkg/gr_ram_pkg.sv
rtl/pkg/gr_pkg.sv
rtl/if/gr_cmd_if.sv
rtl/if/gr_acl_tbl_if.sv
rtl/if/gr_csr_if.sv
rtl/prim/gr_ram_or_tree.sv
rtl/prim/gr_ram_rf_group.sv
rtl/prim/gr_ram_sp_group.sv
rtl/prim/gr_ram_sp.sv
rtl/lkfe/gr_crc32.sv
rtl/acl/gr_aclupd_pkg.sv
rtl/if/gr_aclupd_req_if.sv
rtl/acl/gr_aclupd_hash.sv
rtl/acl/gr_aclupd_ctl.sv
rtl/acl/gr_aclupd_dir.sv
rtl/acl/gr_aclupd_stage.sv
rtl/acl/gr_aclupd_path.sv
rtl/acl/gr_aclupd_stash.sv
rtl/acl/gr_acl_pkg.sv
rtl/acl/gr_acl_reduce.sv
rtl/acl/gr_acl_stash.sv
rtl/acl/gr_acl_stash_bank.sv
rtl/acl/gr_aclupd_insert.sv
rtl/acl/gr_aclupd_norm.sv
rtl/acl/gr_aclupd.sv
dv/chk/gr_aclupd_chk.sv
dv/unit/aclupd_smoke/gr_aclupd_smoke_tb.sv
