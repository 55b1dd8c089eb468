[gold]
read_slang gold/rtl/mar_pkg.sv gold/rtl/mar_feed_fetch.sv --top mar_feed_fetch
prep -top mar_feed_fetch

[gate]
read_slang gate/rtl/mar_pkg.sv gate/rtl/mar_feed_fetch.sv --top mar_feed_fetch
prep -top mar_feed_fetch

[strategy sat]
use sat
depth 5
