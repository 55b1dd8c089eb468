# The array cell is read as a black box and checked alone in elab_cell.ys, because its 1,024
# copies would otherwise make up most of the flattened design.
read_slang -f rtl/mar.f --top mar_top --blackboxed-module mar_cell
hierarchy -check -top mar_top
proc
opt_clean
check -assert

# the only latches allowed hold the clock gate enables
select -set latches t:$dlatch t:$adlatch t:$dlatchsr %u %u
select -set gate_latches w:*u_clock_gate.en_latch %ci1 @latches %i
select -set stray_latches @latches @gate_latches %d
select -assert-none @stray_latches

# A black box hides its own paths from check. The cell has one, from drain_slot to drain_out,
# so no drain_out may reach a drain_slot without a flop. Wires are followed whole, which can
# only report too much.
select -assert-count 1024 t:mar_cell
select -set slot_in t:mar_cell %ci:+mar_cell[drain_slot] w:* %i
select -set drain_out t:mar_cell %co:+mar_cell[drain_out] w:* %i
select -assert-min 1 @slot_in
select -assert-min 1 @drain_out
select -set slot_loops @drain_out %co*:-$dff,$dffe,$adff,$adffe,$sdff,$sdffe,$sdffce,$aldff,$aldffe,$dffsr,$dffsre,mar_cell @slot_in %i
select -assert-none @slot_loops
