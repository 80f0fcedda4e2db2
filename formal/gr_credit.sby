[tasks]
lane0
lane1
ready

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
plugin -i slang
lane0: read_slang -DGR_FORMAL_CFG -DGR_FORMAL_LAT -f rtl/gr_fib_route.f gr_lookup_path.sv gr_credit_harness.sv --top gr_credit_harness -G LANE=0
lane1: read_slang -DGR_FORMAL_CFG -DGR_FORMAL_LAT -f rtl/gr_fib_route.f gr_lookup_path.sv gr_credit_harness.sv --top gr_credit_harness -G LANE=1
ready: read_slang -DGR_FORMAL_CFG -DGR_FORMAL_LAT -DGR_KEY_READY_CHECK -f rtl/gr_fib_route.f gr_lookup_path.sv gr_credit_harness.sv --top gr_credit_harness -G LANE=0
prep -top gr_credit_harness
flatten
opt -full
ready: techmap
ready: opt -fast
ready: memory_map -formal
ready: opt -fast
setundef -anyseq
opt_clean

[files]
rtl rtl
gr_lookup_path.sv formal/gr_lookup_path.sv
gr_credit_harness.sv formal/gr_credit_harness.sv
