set clk_name clk
set clk_period 1876
set io_max [expr {0.30 * $clk_period}]
set io_min [expr {0.02 * $clk_period}]

create_clock -name $clk_name -period $clk_period [get_ports clk]

# Unit inputs are launched and unit outputs captured by flops of the engine on the same clock
# tree, so port delays are taken from the clock pin of one register of the unit. After clock-tree
# synthesis they then include the insertion delay that the engine's flop sees as well, where the
# bare clock port would make every input early by that delay and hold repair would pad paths that
# meet hold in the engine. Before the tree is built the pin has the ideal clock.
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set reference_pins [all_registers -edge_triggered -clock_pins]
set reference [list]
if {[llength $reference_pins] > 0} {
  set names [lsort [lmap pin $reference_pins {get_full_name $pin}]]
  set reference [list -reference_pin [get_pins [lindex $names 0]]]
}
set_input_delay -clock $clk_name -max $io_max {*}$reference $data_inputs
set_input_delay -clock $clk_name -min $io_min {*}$reference $data_inputs
set_output_delay -clock $clk_name -max $io_max {*}$reference [all_outputs]
set_output_delay -clock $clk_name -min $io_min {*}$reference [all_outputs]

# qreq_n and pwr_ack are asynchronous and land on two-flop synchronizers
foreach port {qreq_n pwr_ack*} {
  set async_ports [get_ports -quiet $port]
  if {[llength $async_ports] > 0} {
    set_false_path -from $async_ports
  }
}
