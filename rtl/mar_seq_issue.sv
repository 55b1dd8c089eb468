module mar_seq_issue
  import mar_pkg::*;
  import mar_seq_pkg::*;
#(
    parameter int unsigned FEED_DEPTH = 4,
    parameter int unsigned POST_DEPTH = 4,
    parameter mar_seq_inst_t INST = '0
) (
    input logic clk,
    input logic rst_n,

    input logic enter,
    input logic start,
    input logic halt,
    input logic stop,
    // a standby job sends no tile, but passes over the finished tiles of its first visit
    input logic hold,
    input logic withdraw,
    input logic finish,

    // job and its constants
    /* verilator lint_off UNUSEDSIGNAL */
    input mar_gemm_t      job,
    input mar_seq_const_t constants,
    /* verilator lint_on UNUSEDSIGNAL */
    input mar_seq_start_t first,

    // strip state
    input  logic [DIM_W-1:0] a_loaded,
    input  logic [DIM_W-1:0] b_loaded,
    output logic [DIM_W-1:0] a_released,
    output logic [DIM_W-1:0] b_released,
    input  logic [QUADS-1:0] quad_on,

    // tile to mar_feed
    output logic                            tile_valid,
    input  logic                            tile_ready,
    output mar_tile_cmd_t                   tile,
    input  logic                            feed_done_valid,
    input  logic          [      TAG_W-1:0] feed_done_tag,
    input  logic                            feed_start_valid,
    input  logic          [      TAG_W-1:0] feed_start_tag,
    input  logic                            flush_done,
    input  logic          [FLUSH_CNT_W-1:0] flush_dropped,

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

    // output block for the store queue
    output logic              store_push,
    input  logic              store_space,
    output logic [ADDR_W-1:0] store_c_row,
    output logic [ADDR_W-1:0] store_c_col,
    output logic [ DIM_W-1:0] store_rows,
    output logic [ DIM_W-1:0] store_row_bytes,
    output logic              store_half,

    // first tile that has not started
    output logic        finished,
    output logic        quiet,
    output logic        tile_held,
    output logic        all_started,
    output logic        unstarted,
    output mar_resume_t resume,
    output logic        skipping
);

  // walk position
  logic                             walk_valid;
  mar_seq_point_t                   walk_point;
  logic                             opens_block;
  logic                             a_ready;
  logic                             b_ready;
  logic           [SPAD_LINE_W-1:0] walk_a_line;
  logic           [SPAD_LINE_W-1:0] walk_b_line;
  logic           [      DIM_W-1:0] walk_k_len;
  mar_seq_feed_t                    walk_feed;
  mar_seq_post_t                    walk_post;
  logic                             quad_ok;
  logic                             dispatch;
  logic                             skip;
  logic                             advance;

  // tile register
  logic                             tile_valid_q;
  logic           [SPAD_LINE_W-1:0] a_line_q;
  logic           [SPAD_LINE_W-1:0] b_line_q;
  logic           [      DIM_W-1:0] k_len_q;
  mar_seq_feed_t                    feed_q;
  mar_seq_post_t                    post_q;
  mar_seq_point_t                   point_q;
  logic                             accept;
  logic                             withdrawn_q;

  // tiles in flight
  logic                             feed_push_ready;
  logic                             post_push_ready;
  logic                             flight_empty;
  logic                             dropped;
  mar_seq_point_t                   drop_point;
  mar_seq_point_t                   pos;
  mar_resume_t                      resume_q;

  mar_seq_walk #(
      .INST(INST)
  ) u_walk (
      .clk            (clk),
      .rst_n          (rst_n),
      .enter          (enter),
      .start          (start),
      .halt           (halt),
      .advance        (advance),
      .dispatch       (dispatch),
      .skip           (skip),
      .retag          (withdraw && tile_valid_q),
      .retag_count    (feed_q.tag[SEQ_INST_LSB-1:0]),
      .m              (job.m),
      .mb             (job.mb),
      .nb             (job.nb),
      .k              (job.k),
      .c_addr         (job.c_addr),
      .lane_en        (job.bias_en || job.scale_en),
      .win_base       (job.win_base),
      .constants      (constants),
      .first          (first),
      .a_loaded       (a_loaded),
      .b_loaded       (b_loaded),
      .a_ready        (a_ready),
      .b_ready        (b_ready),
      .valid          (walk_valid),
      .point          (walk_point),
      .opens_block    (opens_block),
      .skipping       (skipping),
      .a_line         (walk_a_line),
      .b_line         (walk_b_line),
      .k_len          (walk_k_len),
      .feed           (walk_feed),
      .post           (walk_post),
      .store_push     (store_push),
      .store_c_row    (store_c_row),
      .store_c_col    (store_c_col),
      .store_rows     (store_rows),
      .store_row_bytes(store_row_bytes),
      .store_half     (store_half)
  );

  // strips present, quadrants on, room downstream
  assign quad_ok = ((quad_on & constants.quad_need) == constants.quad_need);
  assign dispatch = !halt && !stop && !hold && !skipping && walk_valid && !tile_valid_q && a_ready
      && b_ready && quad_ok && feed_push_ready && post_push_ready && (!opens_block || store_space);
  assign skip = !halt && !stop && skipping && walk_valid && a_ready && b_ready
      && (!opens_block || store_space);
  assign advance = dispatch || skip;

  // tile register; a stop takes back a tile that the feed has not accepted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_valid_q <= 1'b0;
      withdrawn_q  <= 1'b0;
    end else if (start) begin
      tile_valid_q <= 1'b0;
      withdrawn_q  <= 1'b0;
    end else if (dispatch) begin
      tile_valid_q <= 1'b1;
    end else if (accept) begin
      tile_valid_q <= 1'b0;
    end else if (withdraw && tile_valid_q) begin
      tile_valid_q <= 1'b0;
      withdrawn_q  <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (dispatch) begin
      a_line_q <= walk_a_line;
      b_line_q <= walk_b_line;
      k_len_q  <= walk_k_len;
      feed_q   <= walk_feed;
      point_q  <= walk_point;
      post_q   <= walk_post;
    end
  end

  assign accept = tile_valid && tile_ready;
  assign tile_valid = tile_valid_q && !withdraw;

  // tile command
  always_comb begin
    tile.a_base.half = 1'b0;
    tile.a_base.line = a_line_q;
    tile.a_kmajor = !job.trans_a;
    tile.a_row_lines = job.trans_a ? SPAD_LINE_W'(1) : constants.kc_lines;
    tile.b_base.half = 1'b1;
    tile.b_base.line = b_line_q;
    tile.b_kmajor = job.trans_b;
    tile.b_row_lines = job.trans_b ? constants.kc_lines : SPAD_LINE_W'(job.nb);
    tile.k_len = k_len_q;
    tile.m_valid = post_q.m_valid;
    tile.n_valid = post_q.n_valid;
    tile.mode = constants.mode;
    tile.fmt_a = job.fmt_a;
    tile.fmt_b = job.fmt_b;
    tile.shape = job.shape;
    tile.a_release = feed_q.a_release;
    tile.b_release = feed_q.b_release;
    tile.tag = feed_q.tag;
  end

  // accepted tiles until their post command is done
  mar_seq_inflight #(
      .FEED_DEPTH(FEED_DEPTH),
      .POST_DEPTH(POST_DEPTH)
  ) u_flight (
      .clk                  (clk),
      .rst_n                (rst_n),
      .start                (start),
      .job                  (job),
      .constants            (constants),
      .accept               (accept),
      .feed                 (feed_q),
      .point                (point_q),
      .post                 (post_q),
      .feed_push_ready      (feed_push_ready),
      .post_push_ready      (post_push_ready),
      .feed_done_valid      (feed_done_valid),
      .feed_done_tag        (feed_done_tag),
      .feed_start_valid     (feed_start_valid),
      .feed_start_tag       (feed_start_tag),
      .flush_done           (flush_done),
      .flush_dropped        (flush_dropped),
      .skip_a_release       (skip && walk_feed.a_release),
      .skip_b_release       (skip && walk_feed.b_release),
      .a_released           (a_released),
      .b_released           (b_released),
      .post_valid           (post_valid),
      .post_ready           (post_ready),
      .post_cmd             (post_cmd),
      .post_done_valid      (post_done_valid),
      .post_done_tag        (post_done_tag),
      .post_head_block_first(post_head_block_first),
      .post_head_nblk_first (post_head_nblk_first),
      .post_head_half       (post_head_half),
      .post_gate            (post_gate),
      .block_first_sent     (block_first_sent),
      .nblk_first_sent      (nblk_first_sent),
      .block_posted         (block_posted),
      .nblk_posted          (nblk_posted),
      .empty                (flight_empty),
      .all_started          (all_started),
      .dropped              (dropped),
      .drop_point           (drop_point)
  );

  assign finished = !walk_valid;
  assign quiet = !tile_valid_q && flight_empty;
  assign tile_held = tile_valid_q;
  assign unstarted = dropped || withdrawn_q;

  // a dropped tile is older than a withdrawn one
  always_comb begin
    if (dropped) pos = drop_point;
    else if (withdrawn_q) pos = point_q;
    else pos = walk_point;
  end

  // resume record: tiles started so far and the position of the next one
  always_ff @(posedge clk) begin
    if (finish) begin
      resume_q.valid <= 1'b1;
      resume_q.desc_idx <= job.desc_idx;
      resume_q.tile <= pos.tiles;
      // a job stopped before it passed its saved tile keeps that tile
      resume_q.n_block <= skipping ? first.nblk : pos.nblk;
      resume_q.m_block <= skipping ? first.mblk : pos.mblk;
      resume_q.k_chunk <= skipping ? first.kc : pos.kc;
      resume_q.m_tile <= skipping ? first.mt : pos.mt;
      resume_q.n_tile <= skipping ? first.nt : pos.nt;
    end
  end

  assign resume = resume_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      tile_valid && !tile_ready && !withdraw |=> (tile_valid || withdraw) && $stable(
      tile
  ));
  assert property (@(posedge clk) disable iff (!rst_n) withdraw |-> !tile_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
      tile_valid && !tile_ready && !withdraw |=> (tile_valid || withdraw) && $stable(
      a_line_q
  ) && $stable(
      b_line_q
  ) && $stable(
      feed_q
  ) && $stable(
      post_q
  ));
  assert property (@(posedge clk) disable iff (!rst_n) !(dispatch && skip));
  assert property (@(posedge clk) disable iff (!rst_n) tile_valid && !tile_ready |=> $stable(
      k_len_q
  ));
  assert property (@(posedge clk) disable iff (!rst_n) withdraw |-> !dispatch && !skip);
`endif

endmodule
