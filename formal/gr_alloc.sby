[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 34
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc bitwuzla --abstraction=false
cover: smtbmc yices

[script]
plugin -i slang
prove: read_slang -DGR_FORMAL_CFG -f rtl/gr_fib_route.f gr_alloc_harness.sv --top gr_alloc_harness
cover: read_slang -DGR_FORMAL_CFG -DGR_COVER -f rtl/gr_fib_route.f gr_alloc_harness.sv --top gr_alloc_harness
prep -top gr_alloc_harness
flatten
opt -full
setundef -anyseq
opt_clean

[files]
rtl rtl
gr_alloc_harness.sv formal/gr_alloc_harness.sv
