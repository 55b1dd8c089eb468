read_slang rtl/mar_pkg.sv rtl/mar_fp8_mul.sv rtl/mar_cell_fp_add.sv rtl/mar_cell.sv --top mar_cell
hierarchy -check -top mar_cell
proc
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr

# The top-level check sees the cell as a black box, so its only path from an input to an
# output without a flop, drain_slot to drain_out, is checked for loops there. Any other such
# path fails here.
select -set other_paths i:* w:drain_slot %d %co*:-$dff,$dffe,$adff,$adffe,$sdff,$sdffe,$sdffce,$aldff,$aldffe,$dffsr,$dffsre o:* %i
select -assert-none @other_paths
select -set slot_paths w:drain_slot %co*:-$dff,$dffe,$adff,$adffe,$sdff,$sdffe,$sdffce,$aldff,$aldffe,$dffsr,$dffsre o:* %i w:drain_out %d
select -assert-none @slot_paths
