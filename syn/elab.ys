read_slang -f rtl/pv_top.f --top pv_top --unroll-limit=20000
hierarchy -check -top pv_top
proc
flatten
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert -noinit
stat -top pv_top
