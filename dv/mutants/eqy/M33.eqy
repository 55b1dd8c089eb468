[gold]
read_slang gold/rtl/mar_pkg.sv gold/rtl/mar_post_lane.sv --top mar_post_lane
prep -top mar_post_lane

[gate]
read_slang gate/rtl/mar_pkg.sv gate/rtl/mar_post_lane.sv --top mar_post_lane
prep -top mar_post_lane

[strategy sat]
use sat
depth 5
