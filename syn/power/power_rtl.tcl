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

# A net named in the RTL run annotates the leaf pins and input ports that drive it. Nets that
# synthesis renamed or created get their activity by propagation.
proc activity {path toggles duty} {
  set port [get_ports -quiet $path]
  if {$port != ""} {
    if {[get_property $port direction] == "input" && $path != "clk"} {
      set_power_activity -input_ports $port -activity $toggles -duty $duty
    }
    return
  }
  set net [get_nets -quiet $path]
  if {$net == ""} {
    return
  }
  foreach pin [get_pins -quiet -of_objects $net -filter "direction == output"] {
    if {![get_property $pin is_hierarchical]} {
      set_power_activity -pins $pin -activity $toggles -duty $duty
    }
  }
}

source $::env(POWER_ACTIVITY)
report_activity_annotation
report_power -digits 4

set array [get_cells u_array]
set cells [get_cells -quiet u_array/*u_cell]
report_power -instances [concat $array $cells] -digits 4 -format json > $::env(POWER_JSON)
exit
