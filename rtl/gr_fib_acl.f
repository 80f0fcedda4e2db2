-f rtl/gr_fib_route.f
rtl/if/gr_acl_tbl_if.sv
rtl/if/gr_cnt_if.sv
rtl/acl/gr_acl_pkg.sv
rtl/acl/gr_acl_hash.sv
rtl/acl/gr_acl_table.sv
rtl/acl/gr_acl_reduce.sv
rtl/acl/gr_acl_stash.sv
rtl/acl/gr_acl_stash_bank.sv
rtl/acl/gr_acl_lane.sv
rtl/acl/gr_acl.sv
rtl/acl/gr_aclupd_pkg.sv
rtl/if/gr_aclupd_req_if.sv
rtl/acl/gr_aclupd_hash.sv
rtl/acl/gr_aclupd_dir.sv
rtl/acl/gr_aclupd_path.sv
rtl/acl/gr_aclupd_stage.sv
rtl/acl/gr_aclupd_stash.sv
rtl/acl/gr_aclupd_ctl.sv
rtl/acl/gr_aclupd_insert.sv
rtl/acl/gr_aclupd_norm.sv
rtl/acl/gr_aclupd.sv
rtl/cnt/gr_cnt.sv
