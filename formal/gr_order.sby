[tasks]
lane0 prove
lane1 prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 32

[engines]
smtbmc yices

[script]
plugin -i slang
lane0: read_slang -DGR_FORMAL_CFG -DGR_FORMAL_LAT -f rtl/gr_fib_route.f gr_lookup_path.sv gr_order_harness.sv --top gr_order_harness -G LANE=0
lane1: read_slang -DGR_FORMAL_CFG -DGR_FORMAL_LAT -f rtl/gr_fib_route.f gr_lookup_path.sv gr_order_harness.sv --top gr_order_harness -G LANE=1
cover: read_slang -DGR_FORMAL_CFG -DGR_FORMAL_LAT -DGR_COVER -f rtl/gr_fib_route.f gr_lookup_path.sv gr_order_harness.sv --top gr_order_harness -G LANE=0
prep -top gr_order_harness
flatten
opt -full
setundef -anyseq
opt_clean

[files]
rtl rtl
gr_lookup_path.sv formal/gr_lookup_path.sv
gr_order_harness.sv formal/gr_order_harness.sv
