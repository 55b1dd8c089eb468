# slow-corner timing of a synthesized netlist, before placement, with ideal clocks
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach lib [lsort [glob $lib_dir/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*]] {
  read_liberty $lib
}
foreach lib [split [string trim [expr {[info exists ::env(STA_EXTRA_LIBS)] ? $::env(STA_EXTRA_LIBS) : ""}]]] {
  if {$lib ne ""} { read_liberty $lib }
}
read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)
report_checks -path_delay max -group_path_count 3 -format full
report_checks -path_delay min -group_path_count 1 -format full
report_worst_slack -max
report_tns
exit
