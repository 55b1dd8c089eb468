[tasks]
prove
bounded

[options]
prove: mode prove
bounded: mode bmc
bounded: depth 24

[engines]
prove: abc pdr
bounded: smtbmc yices

[script]
prove: read_slang -D SYNTHESIS mar_pkg.sv mar_cmd_pkg.sv mar_fifo.sv mar_ram_1r1w.sv mar_cmd_arbiter.sv mar_cmd_dma.sv mar_cmd_decode.sv mar_cmd_issue.sv mar_cmd_port.sv mar_cmd_sem.sv mar_cmd_wait.sv mar_cmd_mark.sv mar_cmd.sv mar_cmd_formal.sv --top mar_cmd_formal
bounded: read_slang -D SYNTHESIS -D MAR_CMD_BOUNDED mar_pkg.sv mar_cmd_pkg.sv mar_fifo.sv mar_ram_1r1w.sv mar_cmd_arbiter.sv mar_cmd_dma.sv mar_cmd_decode.sv mar_cmd_issue.sv mar_cmd_port.sv mar_cmd_sem.sv mar_cmd_wait.sv mar_cmd_mark.sv mar_cmd.sv mar_cmd_formal.sv --top mar_cmd_formal
prep -top mar_cmd_formal
setundef -undriven -anyseq
opt_clean

[files]
rtl/mar_pkg.sv
rtl/mar_cmd_pkg.sv
rtl/mar_fifo.sv
dv/formal/cmd/mar_ram_1r1w.sv
rtl/mar_cmd_arbiter.sv
rtl/mar_cmd_dma.sv
rtl/mar_cmd_decode.sv
rtl/mar_cmd_issue.sv
rtl/mar_cmd_port.sv
rtl/mar_cmd_sem.sv
rtl/mar_cmd_wait.sv
rtl/mar_cmd_mark.sv
rtl/mar_cmd.sv
dv/formal/cmd/mar_cmd_formal.sv
