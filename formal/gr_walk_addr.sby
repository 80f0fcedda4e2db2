[tasks]
level0 prove
level1 prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
plugin -i slang
level0: read_slang -DGR_FORMAL_CFG -DGR_FORMAL_LAT gr_ram_pkg.sv gr_pkg.sv gr_lookup_if.sv gr_pool_rd_if.sv gr_walk.sv gr_walk_addr_harness.sv --top gr_walk_addr_harness -G LEVEL=0
level1: read_slang -DGR_FORMAL_CFG -DGR_FORMAL_LAT gr_ram_pkg.sv gr_pkg.sv gr_lookup_if.sv gr_pool_rd_if.sv gr_walk.sv gr_walk_addr_harness.sv --top gr_walk_addr_harness -G LEVEL=1
cover: read_slang -DGR_FORMAL_CFG -DGR_FORMAL_LAT -DGR_COVER gr_ram_pkg.sv gr_pkg.sv gr_lookup_if.sv gr_pool_rd_if.sv gr_walk.sv gr_walk_addr_harness.sv --top gr_walk_addr_harness -G LEVEL=0
prep -top gr_walk_addr_harness
flatten
opt -full
setundef -anyseq
opt_clean

[files]
gr_ram_pkg.sv rtl/pkg/gr_ram_pkg.sv
gr_pkg.sv rtl/pkg/gr_pkg.sv
gr_lookup_if.sv rtl/if/gr_lookup_if.sv
gr_pool_rd_if.sv rtl/if/gr_pool_rd_if.sv
gr_walk.sv rtl/walk/gr_walk.sv
gr_walk_addr_harness.sv formal/gr_walk_addr_harness.sv
