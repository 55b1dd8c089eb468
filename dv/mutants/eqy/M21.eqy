[gold]
read_slang --keep-hierarchy gold/rtl/mar_pkg.sv gold/rtl/mar_ram_sp.sv gold/rtl/mar_spad.sv --top mar_spad
blackbox mar_ram_sp*
prep -top mar_spad

[gate]
read_slang --keep-hierarchy gate/rtl/mar_pkg.sv gate/rtl/mar_ram_sp.sv gate/rtl/mar_spad.sv --top mar_spad
blackbox mar_ram_sp*
prep -top mar_spad

[strategy sat]
use sat
depth 5
