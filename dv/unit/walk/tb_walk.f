dv/unit/walk/tb_walk.vlt
rtl/pkg/gr_ram_pkg.sv
rtl/pkg/gr_pkg.sv
rtl/if/gr_lookup_if.sv
rtl/if/gr_pool_rd_if.sv
rtl/walk/gr_walk.sv
dv/chk/gr_walk_chk.sv
dv/unit/walk/tb_walk_pkg.sv
dv/unit/walk/tb_walk_pool.sv
dv/unit/walk/tb_walk.sv
