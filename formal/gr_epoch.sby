[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
plugin -i slang
read_slang -DGR_FORMAL_CFG -DGR_FORMAL_LAT -f rtl/gr_fib_route.f gr_lookup_path.sv gr_epoch_harness.sv --top gr_epoch_harness
prep -top gr_epoch_harness
flatten
opt -full
setundef -anyseq
opt_clean

[files]
rtl rtl
gr_lookup_path.sv formal/gr_lookup_path.sv
gr_epoch_harness.sv formal/gr_epoch_harness.sv
