[gold]
read_slang gold/rtl/mar_cmd_arbiter.sv --top mar_cmd_arbiter
prep -top mar_cmd_arbiter

[gate]
read_slang gate/rtl/mar_cmd_arbiter.sv --top mar_cmd_arbiter
prep -top mar_cmd_arbiter

[strategy sat]
use sat
depth 5
