read_slang -f rtl/mar.f --top mar_top
hierarchy -check -top mar_top
proc
opt_clean
check -assert -mapped
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr %% m:mar_clock_gate %d
