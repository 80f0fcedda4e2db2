[tasks]
one_copy
per_cluster
one_copy_late
per_cluster_late
cover

[options]
~cover: mode prove
~cover: depth 10
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
plugin -i slang
one_copy: read_slang -DGR_ASAP7_MACROS -DGR_RAM_GROUP_TILES=1 -DGR_RAM_CLUSTER_GROUPS=2 gr_ram_pkg.sv gr_ram_or_tree.sv gr_ram_rf_group.sv gr_ram_1r1w.sv fakeregfile_128x64.sv gr_ram_tree_harness.sv --top gr_ram_tree_harness -G PER_CLUSTER=0 -G LARGER=0
per_cluster: read_slang -DGR_ASAP7_MACROS -DGR_RAM_GROUP_TILES=1 -DGR_RAM_CLUSTER_GROUPS=2 gr_ram_pkg.sv gr_ram_or_tree.sv gr_ram_rf_group.sv gr_ram_1r1w.sv fakeregfile_128x64.sv gr_ram_tree_harness.sv --top gr_ram_tree_harness -G PER_CLUSTER=1 -G LARGER=0
one_copy_late: read_slang -DGR_ASAP7_MACROS -DGR_RAM_GROUP_TILES=1 -DGR_RAM_CLUSTER_GROUPS=2 gr_ram_pkg.sv gr_ram_or_tree.sv gr_ram_rf_group.sv gr_ram_1r1w.sv fakeregfile_128x64.sv gr_ram_tree_harness.sv --top gr_ram_tree_harness -G PER_CLUSTER=0 -G LARGER=1
per_cluster_late: read_slang -DGR_ASAP7_MACROS -DGR_RAM_GROUP_TILES=1 -DGR_RAM_CLUSTER_GROUPS=2 gr_ram_pkg.sv gr_ram_or_tree.sv gr_ram_rf_group.sv gr_ram_1r1w.sv fakeregfile_128x64.sv gr_ram_tree_harness.sv --top gr_ram_tree_harness -G PER_CLUSTER=1 -G LARGER=1
cover: read_slang -DGR_ASAP7_MACROS -DGR_COVER -DGR_RAM_GROUP_TILES=1 -DGR_RAM_CLUSTER_GROUPS=2 gr_ram_pkg.sv gr_ram_or_tree.sv gr_ram_rf_group.sv gr_ram_1r1w.sv fakeregfile_128x64.sv gr_ram_tree_harness.sv --top gr_ram_tree_harness -G PER_CLUSTER=0 -G LARGER=0
prep -top gr_ram_tree_harness
flatten
opt -full
setundef -anyseq
opt_clean

[files]
gr_ram_pkg.sv rtl/pkg/gr_ram_pkg.sv
gr_ram_or_tree.sv rtl/prim/gr_ram_or_tree.sv
gr_ram_rf_group.sv rtl/prim/gr_ram_rf_group.sv
gr_ram_1r1w.sv rtl/prim/gr_ram_1r1w.sv
fakeregfile_128x64.sv dv/unit/ram/fakeregfile_128x64.sv
gr_ram_tree_harness.sv formal/gr_ram_tree_harness.sv
