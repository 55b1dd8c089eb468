# slow-corner timing of the synthesized top level, before placement, with ideal clocks
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach lib [lsort [glob $lib_dir/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*]] {
  read_liberty $lib
}
foreach lib $::env(STA_EXTRA_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(STA_NETLIST) {
  read_verilog $netlist
}
link_design mar_top
read_sdc $::env(STA_SDC)

# The reset tree is only buffered in placement, so recovery and removal are left to layout.
set_false_path -to [all_registers -async_pins]

# one path group per unit, by the endpoints inside it
set units {u_regs u_sched u_cmd u_seq u_dma u_spad u_feed u_array u_post u_pwr}
set unit_ends [dict create]
foreach unit $units {
  dict set unit_ends $unit {}
}
foreach pin [concat [all_registers -data_pins] [all_registers -level_sensitive -data_pins]] {
  set name [get_full_name $pin]
  set unit [lindex [split $name /] 0]
  if {[dict exists $unit_ends $unit]} {
    dict lappend unit_ends $unit $pin
  }
}
foreach unit $units {
  set pins [dict get $unit_ends $unit]
  if {[llength $pins] > 0} {
    group_path -name $unit -to $pins
  }
}

report_worst_slack -max
report_tns
report_checks -path_delay max -group_path_count 1 -format end
foreach unit $units {
  if {[llength [dict get $unit_ends $unit]] > 0} {
    puts "unit $unit"
    report_checks -path_delay max -path_group $unit -group_path_count 3 -format full
  }
}
# paths that enter and leave each unit, and the array cells at the array edge
foreach unit $units {
  set inputs [get_pins -quiet $unit/* -filter "direction == input"]
  set outputs [get_pins -quiet $unit/* -filter "direction == output"]
  if {[llength $inputs] > 0} {
    puts "into $unit"
    report_checks -path_delay max -through $inputs -format full
  }
  if {[llength $outputs] > 0} {
    puts "out of $unit"
    report_checks -path_delay max -through $outputs -format full
  }
}
set cells [get_cells -quiet -filter "ref_name == mar_cell" u_array/*]
if {[llength $cells] > 0} {
  puts "into the array cells"
  report_checks -path_delay max -to $cells -format full
  puts "out of the array cells"
  report_checks -path_delay max -from $cells -format full
}
report_checks -path_delay min -group_path_count 1 -format end
exit
