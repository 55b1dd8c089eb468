[gold]
read_slang --keep-hierarchy gold/rtl/mar_pkg.sv gold/rtl/mar_fifo.sv gold/rtl/mar_post_lane.sv gold/rtl/mar_post.sv --top mar_post
blackbox mar_post_lane*
prep -top mar_post

[gate]
read_slang --keep-hierarchy gate/rtl/mar_pkg.sv gate/rtl/mar_fifo.sv gate/rtl/mar_post_lane.sv gate/rtl/mar_post.sv --top mar_post
blackbox mar_post_lane*
prep -top mar_post

# the two registers differ only in reset value, so they are proved together as one sequential cone
[match post]
gold-nomatch out_write_q
gate-nomatch out_write_q
gold-nomatch out_valid_q
gate-nomatch out_valid_q

[strategy sby]
use sby
depth 8
engine smtbmc yices
