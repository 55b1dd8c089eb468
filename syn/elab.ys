read_slang -f rtl/mar.f --top mar_top
hierarchy -check -top mar_top
proc
opt_clean
check -assert
# the only latches allowed hold the clock gate enables
select -set latches t:$dlatch t:$adlatch t:$dlatchsr %u %u
select -set gate_latches w:*u_clock_gate.en_latch %ci1 @latches %i
select -set stray_latches @latches @gate_latches %d
select -assert-none @stray_latches
