[gold]
read_slang gold/rtl/mar_pkg.sv gold/rtl/mar_seq_pkg.sv gold/rtl/mar_fifo.sv gold/rtl/mar_seq_loop.sv gold/rtl/mar_seq_queue.sv gold/rtl/mar_seq_track.sv gold/rtl/mar_seq_load.sv gold/rtl/mar_seq_walk.sv gold/rtl/mar_seq_inflight.sv gold/rtl/mar_seq_issue.sv gold/rtl/mar_seq_out.sv gold/rtl/mar_seq_setup.sv gold/rtl/mar_seq.sv gold/rtl/mar_seq_dual.sv \
  --blackboxed-module mar_seq --top mar_seq_dual
prep -top mar_seq_dual
memory_map
opt_clean

[gate]
read_slang gate/rtl/mar_pkg.sv gate/rtl/mar_seq_pkg.sv gate/rtl/mar_fifo.sv gate/rtl/mar_seq_loop.sv gate/rtl/mar_seq_queue.sv gate/rtl/mar_seq_track.sv gate/rtl/mar_seq_load.sv gate/rtl/mar_seq_walk.sv gate/rtl/mar_seq_inflight.sv gate/rtl/mar_seq_issue.sv gate/rtl/mar_seq_out.sv gate/rtl/mar_seq_setup.sv gate/rtl/mar_seq.sv gate/rtl/mar_seq_dual.sv \
  --blackboxed-module mar_seq --top mar_seq_dual
prep -top mar_seq_dual
memory_map
opt_clean

[strategy sat]
use sat
depth 5
