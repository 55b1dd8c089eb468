# typical libraries
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach lib [lsort [glob $lib_dir/asap7sc7p5t_*_RVT_TT_nldm_2*.lib*]] {
  read_liberty $lib
}
foreach netlist $::env(POWER_NETLIST) {
  read_verilog $netlist
}
link_design $::env(POWER_TOP)
read_sdc $::env(POWER_SDC)

read_vcd -scope $::env(POWER_SCOPE) $::env(POWER_VCD)
report_activity_annotation
report_power -digits 4

set array [get_cells u_array]
set cells [get_cells -quiet u_array/*u_cell]
report_power -instances [concat $array $cells] -digits 4 -format json > $::env(POWER_JSON)
exit
