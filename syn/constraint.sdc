set clk_name clk
set clk_period 1876
set io_max [expr {0.30 * $clk_period}]
set io_min [expr {0.02 * $clk_period}]

create_clock -name $clk_name -period $clk_period [get_ports clk]

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock $clk_name -max $io_max $data_inputs
set_input_delay -clock $clk_name -min $io_min $data_inputs
set_output_delay -clock $clk_name -max $io_max [all_outputs]
set_output_delay -clock $clk_name -min $io_min [all_outputs]

# qreq_n and pwr_ack are asynchronous and land on two-flop synchronizers
foreach port {qreq_n pwr_ack*} {
  set async_ports [get_ports -quiet $port]
  if {[llength $async_ports] > 0} {
    set_false_path -from $async_ports
  }
}
