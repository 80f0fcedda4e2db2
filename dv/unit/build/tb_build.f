dv/unit/build/tb_build.vlt
rtl/pkg/gr_ram_pkg.sv
rtl/pkg/gr_pkg.sv
rtl/build/gr_build_pkg.sv
rtl/if/gr_cmd_if.sv
rtl/if/gr_pool_ctl_if.sv
rtl/if/gr_alloc_if.sv
rtl/if/gr_csr_if.sv
rtl/if/gr_epoch_if.sv
rtl/prim/gr_ram_or_tree.sv
rtl/prim/gr_ram_rf_group.sv
rtl/prim/gr_ram_sp_group.sv
rtl/prim/gr_ram_1r1w.sv
rtl/prim/gr_ram_sp.sv
rtl/prim/gr_fifo.sv
rtl/build/gr_build_index.sv
rtl/build/gr_build_fetch.sv
rtl/build/gr_build_collect.sv
rtl/build/gr_build_runbuf.sv
rtl/build/gr_build_lanes.sv
rtl/build/gr_build_ctrl.sv
rtl/build/gr_build_walk.sv
rtl/build/gr_build_stream.sv
rtl/build/gr_build_shadow.sv
rtl/build/gr_build_cover.sv
rtl/build/gr_build_port.sv
rtl/build/gr_build.sv
rtl/alloc/gr_alloc_node.sv
rtl/alloc/gr_alloc_buddy.sv
rtl/alloc/gr_alloc_epoch.sv
rtl/alloc/gr_alloc_limbo.sv
rtl/alloc/gr_alloc_pending.sv
rtl/alloc/gr_alloc.sv
dv/chk/gr_alloc_chk.sv
dv/chk/gr_build_chk.sv
dv/unit/build/tb_build_alloc.sv
dv/unit/build/tb_build_pool.sv
dv/unit/build/tb_build_epoch.sv
dv/unit/build/tb_build.sv
