[tasks]
one_copy
per_cluster
one_copy_late
per_cluster_late
cover reach
pack_one_copy
pack_per_cluster
pack_one_copy_late
pack_per_cluster_late
pack_cover reach
sp
sp_late
sp_cover reach

[options]
~reach: mode prove
~reach: depth 10
reach: mode cover
reach: depth 16

[engines]
smtbmc yices

[script]
plugin -i slang
one_copy: read_slang -DGR_ASAP7_MACROS -DGR_RAM_GROUP_TILES=1 -DGR_RAM_CLUSTER_GROUPS=2 gr_ram_pkg.sv gr_ram_or_tree.sv gr_ram_rf_group.sv gr_ram_sp_group.sv gr_ram_1r1w.sv gr_ram_1r1w_pack.sv gr_ram_sp.sv fakeregfile_128x64.sv fakeram7_2048x39.sv gr_ram_tree_harness.sv --top gr_ram_tree_harness -G PER_CLUSTER=0 -G LARGER=0
per_cluster: read_slang -DGR_ASAP7_MACROS -DGR_RAM_GROUP_TILES=1 -DGR_RAM_CLUSTER_GROUPS=2 gr_ram_pkg.sv gr_ram_or_tree.sv gr_ram_rf_group.sv gr_ram_sp_group.sv gr_ram_1r1w.sv gr_ram_1r1w_pack.sv gr_ram_sp.sv fakeregfile_128x64.sv fakeram7_2048x39.sv gr_ram_tree_harness.sv --top gr_ram_tree_harness -G PER_CLUSTER=1 -G LARGER=0
one_copy_late: read_slang -DGR_ASAP7_MACROS -DGR_RAM_GROUP_TILES=1 -DGR_RAM_CLUSTER_GROUPS=2 gr_ram_pkg.sv gr_ram_or_tree.sv gr_ram_rf_group.sv gr_ram_sp_group.sv gr_ram_1r1w.sv gr_ram_1r1w_pack.sv gr_ram_sp.sv fakeregfile_128x64.sv fakeram7_2048x39.sv gr_ram_tree_harness.sv --top gr_ram_tree_harness -G PER_CLUSTER=0 -G LARGER=1
per_cluster_late: read_slang -DGR_ASAP7_MACROS -DGR_RAM_GROUP_TILES=1 -DGR_RAM_CLUSTER_GROUPS=2 gr_ram_pkg.sv gr_ram_or_tree.sv gr_ram_rf_group.sv gr_ram_sp_group.sv gr_ram_1r1w.sv gr_ram_1r1w_pack.sv gr_ram_sp.sv fakeregfile_128x64.sv fakeram7_2048x39.sv gr_ram_tree_harness.sv --top gr_ram_tree_harness -G PER_CLUSTER=1 -G LARGER=1
cover: read_slang -DGR_ASAP7_MACROS -DGR_RAM_GROUP_TILES=1 -DGR_RAM_CLUSTER_GROUPS=2 -DGR_COVER gr_ram_pkg.sv gr_ram_or_tree.sv gr_ram_rf_group.sv gr_ram_sp_group.sv gr_ram_1r1w.sv gr_ram_1r1w_pack.sv gr_ram_sp.sv fakeregfile_128x64.sv fakeram7_2048x39.sv gr_ram_tree_harness.sv --top gr_ram_tree_harness -G PER_CLUSTER=0 -G LARGER=0
pack_one_copy: read_slang -DGR_ASAP7_MACROS -DGR_RAM_GROUP_TILES=1 -DGR_RAM_CLUSTER_GROUPS=2 gr_ram_pkg.sv gr_ram_or_tree.sv gr_ram_rf_group.sv gr_ram_sp_group.sv gr_ram_1r1w.sv gr_ram_1r1w_pack.sv gr_ram_sp.sv fakeregfile_128x64.sv fakeram7_2048x39.sv gr_ram_tree_harness.sv --top gr_ram_tree_harness -G PACKED=1 -G WIDTH=9 -G BANKS=2 -G PER_CLUSTER=0 -G LARGER=0
pack_per_cluster: read_slang -DGR_ASAP7_MACROS -DGR_RAM_GROUP_TILES=1 -DGR_RAM_CLUSTER_GROUPS=2 gr_ram_pkg.sv gr_ram_or_tree.sv gr_ram_rf_group.sv gr_ram_sp_group.sv gr_ram_1r1w.sv gr_ram_1r1w_pack.sv gr_ram_sp.sv fakeregfile_128x64.sv fakeram7_2048x39.sv gr_ram_tree_harness.sv --top gr_ram_tree_harness -G PACKED=1 -G WIDTH=9 -G BANKS=2 -G PER_CLUSTER=1 -G LARGER=0
pack_one_copy_late: read_slang -DGR_ASAP7_MACROS -DGR_RAM_GROUP_TILES=1 -DGR_RAM_CLUSTER_GROUPS=2 gr_ram_pkg.sv gr_ram_or_tree.sv gr_ram_rf_group.sv gr_ram_sp_group.sv gr_ram_1r1w.sv gr_ram_1r1w_pack.sv gr_ram_sp.sv fakeregfile_128x64.sv fakeram7_2048x39.sv gr_ram_tree_harness.sv --top gr_ram_tree_harness -G PACKED=1 -G WIDTH=9 -G BANKS=2 -G PER_CLUSTER=0 -G LARGER=1
pack_per_cluster_late: read_slang -DGR_ASAP7_MACROS -DGR_RAM_GROUP_TILES=1 -DGR_RAM_CLUSTER_GROUPS=2 gr_ram_pkg.sv gr_ram_or_tree.sv gr_ram_rf_group.sv gr_ram_sp_group.sv gr_ram_1r1w.sv gr_ram_1r1w_pack.sv gr_ram_sp.sv fakeregfile_128x64.sv fakeram7_2048x39.sv gr_ram_tree_harness.sv --top gr_ram_tree_harness -G PACKED=1 -G WIDTH=9 -G BANKS=2 -G PER_CLUSTER=1 -G LARGER=1
pack_cover: read_slang -DGR_ASAP7_MACROS -DGR_RAM_GROUP_TILES=1 -DGR_RAM_CLUSTER_GROUPS=2 -DGR_COVER gr_ram_pkg.sv gr_ram_or_tree.sv gr_ram_rf_group.sv gr_ram_sp_group.sv gr_ram_1r1w.sv gr_ram_1r1w_pack.sv gr_ram_sp.sv fakeregfile_128x64.sv fakeram7_2048x39.sv gr_ram_tree_harness.sv --top gr_ram_tree_harness -G PACKED=1 -G WIDTH=9 -G BANKS=2 -G PER_CLUSTER=0 -G LARGER=0
sp: read_slang -DGR_ASAP7_MACROS -DGR_RAM_GROUP_TILES=1 -DGR_RAM_CLUSTER_GROUPS=2 gr_ram_pkg.sv gr_ram_or_tree.sv gr_ram_rf_group.sv gr_ram_sp_group.sv gr_ram_1r1w.sv gr_ram_1r1w_pack.sv gr_ram_sp.sv fakeregfile_128x64.sv fakeram7_2048x39.sv gr_ram_tree_harness.sv --top gr_ram_tree_harness -G SINGLE=1 -G WIDTH=8 -G DEPTH=8192 -G LARGER=0
sp_late: read_slang -DGR_ASAP7_MACROS -DGR_RAM_GROUP_TILES=1 -DGR_RAM_CLUSTER_GROUPS=2 gr_ram_pkg.sv gr_ram_or_tree.sv gr_ram_rf_group.sv gr_ram_sp_group.sv gr_ram_1r1w.sv gr_ram_1r1w_pack.sv gr_ram_sp.sv fakeregfile_128x64.sv fakeram7_2048x39.sv gr_ram_tree_harness.sv --top gr_ram_tree_harness -G SINGLE=1 -G WIDTH=8 -G DEPTH=8192 -G LARGER=1
sp_cover: read_slang -DGR_ASAP7_MACROS -DGR_RAM_GROUP_TILES=1 -DGR_RAM_CLUSTER_GROUPS=2 -DGR_COVER gr_ram_pkg.sv gr_ram_or_tree.sv gr_ram_rf_group.sv gr_ram_sp_group.sv gr_ram_1r1w.sv gr_ram_1r1w_pack.sv gr_ram_sp.sv fakeregfile_128x64.sv fakeram7_2048x39.sv gr_ram_tree_harness.sv --top gr_ram_tree_harness -G SINGLE=1 -G WIDTH=8 -G DEPTH=8192 -G LARGER=0
prep -top gr_ram_tree_harness
flatten
opt -full
setundef -anyseq
opt_clean

[files]
gr_ram_pkg.sv rtl/pkg/gr_ram_pkg.sv
gr_ram_or_tree.sv rtl/prim/gr_ram_or_tree.sv
gr_ram_rf_group.sv rtl/prim/gr_ram_rf_group.sv
gr_ram_sp_group.sv rtl/prim/gr_ram_sp_group.sv
gr_ram_1r1w.sv rtl/prim/gr_ram_1r1w.sv
gr_ram_1r1w_pack.sv rtl/prim/gr_ram_1r1w_pack.sv
gr_ram_sp.sv rtl/prim/gr_ram_sp.sv
fakeregfile_128x64.sv dv/unit/ram/fakeregfile_128x64.sv
fakeram7_2048x39.sv dv/unit/ram/fakeram7_2048x39.sv
gr_ram_tree_harness.sv formal/gr_ram_tree_harness.sv
