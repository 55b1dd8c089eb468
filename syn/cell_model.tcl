# slow-corner timing model of the synthesized array cell, with ideal clocks
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach lib [lsort [glob $lib_dir/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*]] {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)

# The model keeps the arcs from the cell's registers to its ports and from its ports to its
# registers, so the port delays of the unit constraints are left out of it.
unset_input_delay [delete_from_list [all_inputs] [get_ports clk]]
unset_output_delay [all_outputs]
set_false_path -to [all_registers -async_pins]
write_timing_model -library_name mar_cell_ss -cell_name mar_cell $::env(STA_MODEL)
report_worst_slack -max
exit
