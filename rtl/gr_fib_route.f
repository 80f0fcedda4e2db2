rtl/pkg/gr_ram_pkg.sv
rtl/pkg/gr_pkg.sv
rtl/build/gr_build_pkg.sv
rtl/if/gr_acl_res_if.sv
rtl/if/gr_acl_key_if.sv
rtl/if/gr_alloc_if.sv
rtl/if/gr_cmd_if.sv
rtl/if/gr_credit_if.sv
rtl/if/gr_csr_if.sv
rtl/if/gr_epoch_if.sv
rtl/if/gr_lookup_if.sv
rtl/if/gr_nhop_wr_if.sv
rtl/if/gr_pool_ctl_if.sv
rtl/if/gr_pool_rd_if.sv
rtl/if/gr_reg_if.sv
rtl/prim/gr_fifo.sv
rtl/prim/gr_ram_or_tree.sv
rtl/prim/gr_ram_rf_group.sv
rtl/prim/gr_ram_sp_group.sv
rtl/prim/gr_ram_1r1w.sv
rtl/prim/gr_ram_1r1w_pack.sv
rtl/prim/gr_ram_sp.sv
rtl/prim/gr_skid.sv
rtl/lkfe/gr_crc32.sv
rtl/lkfe/gr_lkfe.sv
rtl/walk/gr_walk.sv
rtl/pool/gr_pool.sv
rtl/nhop/gr_nhop.sv
rtl/nhop/gr_nhop_lane.sv
rtl/nhop/gr_nhop_upd.sv
rtl/nhop/gr_nhop_upd_members.sv
rtl/nhop/gr_resq.sv
rtl/cmd/gr_axil.sv
rtl/cmd/gr_cmd.sv
rtl/cmd/gr_cmd_decode.sv
rtl/cmd/gr_cmd_drain.sv
rtl/cmd/gr_csr.sv
rtl/build/gr_build.sv
rtl/build/gr_build_ctrl.sv
rtl/build/gr_build_walk.sv
rtl/build/gr_build_stream.sv
rtl/build/gr_build_shadow.sv
rtl/build/gr_build_cover.sv
rtl/build/gr_build_port.sv
rtl/build/gr_build_collect.sv
rtl/build/gr_build_lanes.sv
rtl/build/gr_build_fetch.sv
rtl/build/gr_build_index.sv
rtl/build/gr_build_runbuf.sv
rtl/alloc/gr_alloc.sv
rtl/alloc/gr_alloc_buddy.sv
rtl/alloc/gr_alloc_epoch.sv
rtl/alloc/gr_alloc_limbo.sv
rtl/alloc/gr_alloc_node.sv
rtl/alloc/gr_alloc_pending.sv
rtl/top/gr_fib.sv
