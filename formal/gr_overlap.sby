[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 32
cover: mode cover
cover: depth 32

[engines]
smtbmc yices

[script]
plugin -i slang
prove: read_slang -DGR_FORMAL_CFG -DGR_FORMAL_LAT -f rtl/gr_fib_route.f gr_lookup_path.sv gr_overlap_harness.sv --top gr_overlap_harness
cover: read_slang -DGR_FORMAL_CFG -DGR_FORMAL_LAT -DGR_COVER -f rtl/gr_fib_route.f gr_lookup_path.sv gr_overlap_harness.sv --top gr_overlap_harness
prep -top gr_overlap_harness
flatten
opt -full
setundef -anyseq
opt_clean

[files]
rtl rtl
gr_lookup_path.sv formal/gr_lookup_path.sv
gr_overlap_harness.sv formal/gr_overlap_harness.sv
