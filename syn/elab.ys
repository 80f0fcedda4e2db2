# Whole-design elaboration check
read_slang -f rtl/gr_fib_route.f --top gr_fib
hierarchy -check -top gr_fib
proc
flatten
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert
