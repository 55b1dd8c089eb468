[gold]
read_slang --keep-hierarchy gold/rtl/mar_pkg.sv gold/rtl/mar_fifo.sv gold/rtl/mar_feed_fetch.sv gold/rtl/mar_feed_transpose.sv gold/rtl/mar_feed_decode.sv gold/rtl/mar_feed_skew.sv gold/rtl/mar_feed.sv --top mar_feed
blackbox mar_feed_fetch* mar_feed_transpose* mar_feed_decode* mar_feed_skew*
prep -top mar_feed

[gate]
read_slang --keep-hierarchy gate/rtl/mar_pkg.sv gate/rtl/mar_fifo.sv gate/rtl/mar_feed_fetch.sv gate/rtl/mar_feed_transpose.sv gate/rtl/mar_feed_decode.sv gate/rtl/mar_feed_skew.sv gate/rtl/mar_feed.sv --top mar_feed
blackbox mar_feed_fetch* mar_feed_transpose* mar_feed_decode* mar_feed_skew*
prep -top mar_feed

[strategy sat]
use sat
depth 5
