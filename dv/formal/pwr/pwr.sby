[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS mar_pkg.sv mar_regs_pkg.sv mar_pwr.sv mar_pwr_formal.sv --top mar_pwr_formal
prep -top mar_pwr_formal

[files]
rtl/mar_pkg.sv
rtl/mar_regs_pkg.sv
rtl/mar_pwr.sv
dv/formal/pwr/mar_pwr_formal.sv
