module mar_seq_inflight
  import mar_pkg::*;
  import mar_seq_pkg::*;
#(
    parameter int unsigned FEED_DEPTH = 4,
    parameter int unsigned POST_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic start,

    // the post command takes its format, clamp and vector enables from the job
    /* verilator lint_off UNUSEDSIGNAL */
    input mar_gemm_t      job,
    input mar_seq_const_t constants,
    /* verilator lint_on UNUSEDSIGNAL */

    // tile accepted by the feed
    input  logic           accept,
    input  mar_seq_feed_t  feed,
    input  mar_seq_point_t point,
    input  mar_seq_post_t  post,
    output logic           feed_push_ready,
    output logic           post_push_ready,

    // feed progress and flush
    input logic                   feed_done_valid,
    input logic [      TAG_W-1:0] feed_done_tag,
    input logic                   feed_start_valid,
    input logic [      TAG_W-1:0] feed_start_tag,
    input logic                   flush_done,
    input logic [FLUSH_CNT_W-1:0] flush_dropped,

    // strip releases, also by the tiles passed over
    input  logic             skip_a_release,
    input  logic             skip_b_release,
    output logic [DIM_W-1:0] a_released,
    output logic [DIM_W-1:0] b_released,

    // post command to mar_post
    output logic                      post_valid,
    input  logic                      post_ready,
    output mar_post_cmd_t             post_cmd,
    input  logic                      post_done_valid,
    input  logic          [TAG_W-1:0] post_done_tag,

    // post order against output buffers and vectors
    output logic post_head_block_first,
    output logic post_head_nblk_first,
    output logic post_head_half,
    input  logic post_gate,
    output logic block_first_sent,
    output logic nblk_first_sent,
    output logic block_posted,
    output logic nblk_posted,

    // tiles in flight
    output logic           empty,
    output logic           all_started,
    output logic           dropped,
    output mar_seq_point_t drop_point
);

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    mar_seq_point_t   point;
  } start_entry_t;

  typedef struct packed {
    logic             block_last;
    logic             nblk_last;
    logic [TAG_W-1:0] tag;
  } post_track_t;

  localparam int unsigned FeedCountW = $clog2(FEED_DEPTH + 1);
  localparam int unsigned PostCountW = $clog2(POST_DEPTH + 1);

  logic                            feed_pop_valid;
  mar_seq_feed_t                   feed_head;
  logic           [FeedCountW-1:0] feed_count;
  start_entry_t                    start_next;
  // only the head's tag is read, by an assertion, and only the dropped entry's point
  /* verilator lint_off UNUSEDSIGNAL */
  start_entry_t                    start_head;
  start_entry_t                    start_dropped;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            start_pop_valid;
  logic           [FeedCountW-1:0] start_count;
  logic                            dropped_q;
  mar_seq_point_t                  drop_point_q;
  logic           [     DIM_W-1:0] a_released_q;
  logic           [     DIM_W-1:0] b_released_q;
  logic                            post_pop_valid;
  mar_seq_post_t                   post_head;
  logic           [PostCountW-1:0] post_count;
  logic           [PostCountW-1:0] post_open_q;
  logic                            post_send;
  logic                            track_push_ready;
  logic                            track_pop_valid;
  post_track_t                     track_next;
  post_track_t                     track_head;
  logic           [PostCountW-1:0] track_count;

  // tiles in the feed; a flush drops the youngest, which have not started
  /* verilator lint_off PINCONNECTEMPTY */
  mar_seq_queue #(
      .data_t(mar_seq_feed_t),
      .DEPTH (FEED_DEPTH)
  ) u_feed_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(accept),
      .push_ready(feed_push_ready),
      .push_data (feed),
      .pop_valid (feed_pop_valid),
      .pop_ready (feed_done_valid),
      .pop_data  (feed_head),
      .count     (feed_count),
      .trim_valid(flush_done),
      .trim_count(FeedCountW'(flush_dropped)),
      .trim_data ()
  );

  // positions of the tiles accepted and not started
  assign start_next.tag   = feed.tag;
  assign start_next.point = point;

  mar_seq_queue #(
      .data_t(start_entry_t),
      .DEPTH (FEED_DEPTH)
  ) u_start_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(accept),
      .push_ready(),
      .push_data (start_next),
      .pop_valid (start_pop_valid),
      .pop_ready (feed_start_valid),
      .pop_data  (start_head),
      .count     (start_count),
      .trim_valid(flush_done),
      .trim_count(FeedCountW'(flush_dropped)),
      .trim_data (start_dropped)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // first dropped tile
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_q <= 1'b0;
    end else if (start) begin
      dropped_q <= 1'b0;
    end else if (flush_done && (flush_dropped != '0)) begin
      dropped_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (flush_done) drop_point_q <= start_dropped.point;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_released_q <= '0;
      b_released_q <= '0;
    end else if (start) begin
      a_released_q <= '0;
      b_released_q <= '0;
    end else begin
      a_released_q <= a_released_q + DIM_W'(feed_done_valid && feed_head.a_release)
          + DIM_W'(skip_a_release);
      b_released_q <= b_released_q + DIM_W'(feed_done_valid && feed_head.b_release)
          + DIM_W'(skip_b_release);
    end
  end

  assign a_released = a_released_q;
  assign b_released = b_released_q;

  // post commands waiting for their buffers
  /* verilator lint_off PINCONNECTEMPTY */
  mar_seq_queue #(
      .data_t(mar_seq_post_t),
      .DEPTH (POST_DEPTH)
  ) u_post_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(accept),
      .push_ready(post_push_ready),
      .push_data (post),
      .pop_valid (post_pop_valid),
      .pop_ready (post_send),
      .pop_data  (post_head),
      .count     (post_count),
      .trim_valid(flush_done),
      .trim_count(PostCountW'(flush_dropped)),
      .trim_data ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // a flush can drop a tile until its first k-step issues, so its post command waits for that
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) post_open_q <= '0;
    else post_open_q <= post_open_q + PostCountW'(feed_start_valid) - PostCountW'(post_send);
  end

  assign post_head_block_first = post_head.block_first;
  assign post_head_nblk_first = post_head.nblk_first;
  assign post_head_half = post_head.out_half;

  assign post_valid = post_pop_valid && (post_open_q != '0) && post_gate && track_push_ready;
  assign post_send = post_valid && post_ready;

  assign block_first_sent = post_send && post_head.block_first;
  assign nblk_first_sent = post_send && post_head.nblk_first;

  // tiles in mar_post
  assign track_next.block_last = post_head.block_last;
  assign track_next.nblk_last = post_head.nblk_last;
  assign track_next.tag = post_head.tag;

  mar_fifo #(
      .data_t(post_track_t),
      .DEPTH (POST_DEPTH)
  ) u_track_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(post_send),
      .push_ready(track_push_ready),
      .push_data (track_next),
      .pop_valid (track_pop_valid),
      .pop_ready (post_done_valid),
      .pop_data  (track_head),
      .count     (track_count)
  );

  assign block_posted = post_done_valid && track_head.block_last;
  assign nblk_posted  = post_done_valid && track_head.nblk_last;

  // post command
  always_comb begin
    post_cmd.out_base.half = 1'b0;
    post_cmd.out_base.line = post_head.out_line;
    post_cmd.out_row_lines = constants.out_row_lines;
    post_cmd.m_valid = post_head.m_valid;
    post_cmd.n_valid = post_head.n_valid;
    post_cmd.fmt_out = job.fmt_out;
    post_cmd.acc_fp = constants.mode == MODE_FP8;
    post_cmd.out_line_offset = post_head.out_offset;
    post_cmd.psum_in = post_head.psum_in;
    post_cmd.psum_out = post_head.psum_out;
    post_cmd.psum_base.half = 1'b0;
    post_cmd.psum_base.line = post_head.psum_line;
    post_cmd.psum_row_lines = constants.psum_row_lines;
    post_cmd.vec_line_offset = post_head.vec_offset;
    post_cmd.relu = job.relu;
    post_cmd.clamp_en = job.clamp_en;
    post_cmd.clamp_min = job.clamp_min;
    post_cmd.clamp_max = job.clamp_max;
    // partial-sum tiles take no vectors, so they never read the lanes
    post_cmd.bias_en = job.bias_en && !post_head.psum_out;
    post_cmd.scale_en = job.scale_en && !post_head.psum_out;
    post_cmd.lane_load = post_head.lane_load;
    post_cmd.bias_base.half = 1'b0;
    post_cmd.bias_base.line = post_head.bias_line;
    post_cmd.scale_base.half = 1'b0;
    post_cmd.scale_base.line = post_head.scale_line;
    post_cmd.tag = post_head.tag;
  end

  assign empty = (feed_count == '0) && (post_count == '0) && (track_count == '0);
  // a start in this cycle counts, so that front falls in the cycle after the last start pulse
  assign all_started = (start_count == '0) || ((start_count == FeedCountW'(1)) && feed_start_valid);
  assign dropped = dropped_q;
  assign drop_point = drop_point_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      post_valid && !post_ready |=> post_valid && $stable(
      post_cmd
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      post_valid && !post_ready |=> post_valid && $stable(
      post_head
  ));
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> feed_push_ready && post_push_ready);
  assert property (@(posedge clk) disable iff (!rst_n)
      feed_done_valid |-> feed_pop_valid && feed_head.tag == feed_done_tag);
  assert property (@(posedge clk) disable iff (!rst_n)
      post_done_valid |-> track_pop_valid && track_head.tag == post_done_tag);
  assert property (@(posedge clk) disable iff (!rst_n)
      feed_start_valid |-> start_pop_valid && start_head.tag == feed_start_tag);
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> 32'(start_count) < FEED_DEPTH);
  // a tile is done only after it has started
  assert property (@(posedge clk) disable iff (!rst_n) 32'(start_count) <= 32'(feed_count));
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_done |-> 32'(flush_dropped) + 32'(feed_start_valid) == 32'(start_count));
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_done |-> 32'(flush_dropped) <= 32'(post_count) - 32'(post_open_q));
  assert property (@(posedge clk) disable iff (!rst_n) post_send |-> post_open_q != '0);
  assert property (@(posedge clk) disable iff (!rst_n) 32'(post_open_q) <= 32'(post_count));
`endif

endmodule
