# Whole-design elaboration check of the route-ACL build
read_slang -f rtl/gr_fib_acl.f --top gr_fib -G ACL_EN=1
hierarchy -check -top gr_fib
proc
flatten
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert
