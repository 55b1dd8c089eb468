rtl/mar_pkg.sv
rtl/mar_cmd_pkg.sv
rtl/mar_regs_pkg.sv
rtl/mar_seq_pkg.sv
rtl/mar_ram_sp.sv
rtl/mar_ram_1r1w.sv
rtl/mar_clock_gate.sv
rtl/mar_sync.sv
rtl/mar_reset_sync.sv
rtl/mar_fifo.sv
rtl/mar_regs_stat.sv
rtl/mar_regs.sv
rtl/mar_sched_queue.sv
rtl/mar_sched_release.sv
rtl/mar_sched_first.sv
rtl/mar_sched_order.sv
rtl/mar_sched_decide.sv
rtl/mar_sched_budget.sv
rtl/mar_sched.sv
rtl/mar_cmd_arbiter.sv
rtl/mar_cmd_decode.sv
rtl/mar_cmd_dma.sv
rtl/mar_cmd_issue.sv
rtl/mar_cmd_port.sv
rtl/mar_cmd_sem.sv
rtl/mar_cmd_wait.sv
rtl/mar_cmd_mark.sv
rtl/mar_cmd.sv
rtl/mar_seq_loop.sv
rtl/mar_seq_queue.sv
rtl/mar_seq_track.sv
rtl/mar_seq_load.sv
rtl/mar_seq_walk.sv
rtl/mar_seq_inflight.sv
rtl/mar_seq_issue.sv
rtl/mar_seq_out.sv
rtl/mar_seq_setup.sv
rtl/mar_seq.sv
rtl/mar_seq_dual.sv
rtl/mar_dma_rd.sv
rtl/mar_dma_wr.sv
rtl/mar_dma.sv
rtl/mar_spad.sv
rtl/mar_feed_decode.sv
rtl/mar_feed_fetch.sv
rtl/mar_feed_transpose.sv
rtl/mar_feed_skew.sv
rtl/mar_feed.sv
rtl/mar_fp8_mul.sv
rtl/mar_cell_fp_add.sv
rtl/mar_cell.sv
rtl/mar_array.sv
rtl/mar_post_lane.sv
rtl/mar_fp32_add.sv
rtl/mar_fp32_mul.sv
rtl/mar_fp32_cvt.sv
rtl/mar_post_fp_lane.sv
rtl/mar_post_psum.sv
rtl/mar_post_read.sv
rtl/mar_post_line_buf.sv
rtl/mar_post_write.sv
rtl/mar_post_load.sv
rtl/mar_post_intake.sv
rtl/mar_post.sv
rtl/mar_pwr.sv
rtl/mar_top.sv
