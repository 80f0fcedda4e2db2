dv/unit/alloc/gr_alloc_tb.vlt
rtl/pkg/gr_ram_pkg.sv
rtl/pkg/gr_pkg.sv
rtl/if/gr_alloc_if.sv
rtl/if/gr_epoch_if.sv
rtl/if/gr_csr_if.sv
rtl/prim/gr_ram_or_tree.sv
rtl/prim/gr_ram_rf_group.sv
rtl/prim/gr_ram_sp_group.sv
rtl/prim/gr_ram_1r1w.sv
rtl/prim/gr_fifo.sv
rtl/alloc/gr_alloc_node.sv
rtl/alloc/gr_alloc_buddy.sv
rtl/alloc/gr_alloc_epoch.sv
rtl/alloc/gr_alloc_limbo.sv
rtl/alloc/gr_alloc_pending.sv
rtl/alloc/gr_alloc.sv
dv/chk/gr_alloc_chk.sv
dv/unit/alloc/gr_alloc_tb.sv
