`verilator_config
// the idle check dumps the array and post-processing only
tracing_off -scope "*"
tracing_on -scope "mar_tb_top.u_dut.u_array*"
tracing_on -scope "mar_tb_top.u_dut.u_post*"
