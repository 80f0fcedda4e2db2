[tasks]
prove
moves
cover

[options]
prove: mode bmc
prove: depth 20
moves: mode bmc
moves: depth 160
cover: mode cover
cover: depth 150

[engines]
smtbmc yices

[script]
plugin -i slang
prove: read_slang -DGR_FORMAL_CFG -DGR_FORMAL_LAT rtl/pkg/gr_ram_pkg.sv rtl/pkg/gr_pkg.sv rtl/if/gr_cmd_if.sv rtl/if/gr_acl_tbl_if.sv rtl/if/gr_csr_if.sv rtl/prim/gr_ram_or_tree.sv rtl/prim/gr_ram_rf_group.sv rtl/prim/gr_ram_sp_group.sv rtl/prim/gr_ram_sp.sv rtl/prim/gr_ram_1r1w.sv rtl/lkfe/gr_crc32.sv rtl/acl/gr_acl_pkg.sv rtl/acl/gr_aclupd_pkg.sv rtl/if/gr_aclupd_req_if.sv rtl/acl/gr_aclupd_ctl.sv rtl/acl/gr_aclupd_dir.sv rtl/acl/gr_aclupd_hash.sv rtl/acl/gr_aclupd_path.sv rtl/acl/gr_aclupd_stage.sv rtl/acl/gr_aclupd_stash.sv rtl/acl/gr_acl_reduce.sv rtl/acl/gr_acl_stash.sv rtl/acl/gr_acl_stash_bank.sv rtl/acl/gr_aclupd_insert.sv rtl/acl/gr_aclupd_norm.sv rtl/acl/gr_aclupd.sv gr_cuckoo_harness.sv --top gr_cuckoo_harness
moves: read_slang -DGR_FORMAL_CFG -DGR_FORMAL_LAT rtl/pkg/gr_ram_pkg.sv rtl/pkg/gr_pkg.sv rtl/if/gr_cmd_if.sv rtl/if/gr_acl_tbl_if.sv rtl/if/gr_csr_if.sv rtl/prim/gr_ram_or_tree.sv rtl/prim/gr_ram_rf_group.sv rtl/prim/gr_ram_sp_group.sv rtl/prim/gr_ram_sp.sv rtl/prim/gr_ram_1r1w.sv rtl/lkfe/gr_crc32.sv rtl/acl/gr_acl_pkg.sv rtl/acl/gr_aclupd_pkg.sv rtl/if/gr_aclupd_req_if.sv rtl/acl/gr_aclupd_ctl.sv rtl/acl/gr_aclupd_dir.sv rtl/acl/gr_aclupd_hash.sv rtl/acl/gr_aclupd_path.sv rtl/acl/gr_aclupd_stage.sv rtl/acl/gr_aclupd_stash.sv rtl/acl/gr_acl_reduce.sv rtl/acl/gr_acl_stash.sv rtl/acl/gr_acl_stash_bank.sv rtl/acl/gr_aclupd_insert.sv rtl/acl/gr_aclupd_norm.sv rtl/acl/gr_aclupd.sv gr_cuckoo_harness.sv --top gr_cuckoo_harness -G PRELOAD=1
cover: read_slang -DGR_FORMAL_CFG -DGR_FORMAL_LAT -DGR_COVER rtl/pkg/gr_ram_pkg.sv rtl/pkg/gr_pkg.sv rtl/if/gr_cmd_if.sv rtl/if/gr_acl_tbl_if.sv rtl/if/gr_csr_if.sv rtl/prim/gr_ram_or_tree.sv rtl/prim/gr_ram_rf_group.sv rtl/prim/gr_ram_sp_group.sv rtl/prim/gr_ram_sp.sv rtl/prim/gr_ram_1r1w.sv rtl/lkfe/gr_crc32.sv rtl/acl/gr_acl_pkg.sv rtl/acl/gr_aclupd_pkg.sv rtl/if/gr_aclupd_req_if.sv rtl/acl/gr_aclupd_ctl.sv rtl/acl/gr_aclupd_dir.sv rtl/acl/gr_aclupd_hash.sv rtl/acl/gr_aclupd_path.sv rtl/acl/gr_aclupd_stage.sv rtl/acl/gr_aclupd_stash.sv rtl/acl/gr_acl_reduce.sv rtl/acl/gr_acl_stash.sv rtl/acl/gr_acl_stash_bank.sv rtl/acl/gr_aclupd_insert.sv rtl/acl/gr_aclupd_norm.sv rtl/acl/gr_aclupd.sv gr_cuckoo_harness.sv --top gr_cuckoo_harness -G PRELOAD=1
prep -top gr_cuckoo_harness
moves: memory_map
moves: opt_clean
moves: setundef -zero -init
cover: memory_map
cover: opt_clean
cover: setundef -zero -init
flatten
opt -full
setundef -anyseq
opt_clean

[files]
rtl rtl
gr_cuckoo_harness.sv formal/gr_cuckoo_harness.sv
