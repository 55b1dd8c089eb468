module mar_seq_issue
  import mar_pkg::*;
#(
    parameter int unsigned FEED_DEPTH = 4,
    parameter int unsigned POST_DEPTH = 4,
    parameter logic INST = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic halt,
    input logic stop,
    // a standby job sends no tile, but passes over the finished tiles of its first visit
    input logic hold,
    input logic withdraw,

    // job constants
    input logic [      DIM_W-1:0] m,
    input logic [    BLOCK_W-1:0] mb,
    input logic [    BLOCK_W-1:0] nb,
    input logic [ TILE_CNT_W-1:0] tile_rows,
    input logic [ TILE_CNT_W-1:0] tile_cols,
    input logic [      DIM_W-1:0] mb_rows,
    input logic [      DIM_W-1:0] nb_cols,
    input logic [      DIM_W-1:0] k,
    input logic [      DIM_W-1:0] kc_eff,
    input logic [      QUADS-1:0] quad_need,
    input logic                   lane_en,
    input logic [            1:0] out_shift,
    input logic [     ADDR_W-1:0] c_addr,
    input logic [     ADDR_W-1:0] c_step,
    input logic [     ADDR_W-1:0] c_col_step,
    input logic [SPAD_LINE_W-1:0] a_strip_lines,
    input logic [SPAD_LINE_W-1:0] b_strip_lines,
    input logic [SPAD_LINE_W-1:0] out_m_step,
    input logic [            7:0] out_n_bytes,
    input logic [SPAD_LINE_W-1:0] psum_m_step,
    input logic [            7:0] vec_n_bytes,
    input logic [SPAD_LINE_W-1:0] a0_line,
    input logic [SPAD_LINE_W-1:0] a1_line,
    input logic [SPAD_LINE_W-1:0] b_line,
    input logic [SPAD_LINE_W-1:0] out0_line,
    input logic [SPAD_LINE_W-1:0] out1_line,
    input logic [SPAD_LINE_W-1:0] bias_line,
    input logic [SPAD_LINE_W-1:0] scale_line,
    input logic [SPAD_LINE_W-1:0] psum_line,

    // first visit; a resumed job passes over the tiles of the visit that had run
    input logic [  DIM_W-1:0] start_nblk,
    input logic [  DIM_W-1:0] start_mblk,
    input logic [  DIM_W-1:0] start_kc,
    input logic [  DIM_W-1:0] start_k_first,
    input logic [  DIM_W-1:0] start_m_rem,
    input logic [  DIM_W-1:0] start_n_rem,
    input logic               start_out_half,
    input logic [ ADDR_W-1:0] start_c_row,
    input logic [ ADDR_W-1:0] start_c_col,
    input logic [  DIM_W-1:0] start_tiles,
    input logic               start_skip,
    input logic [BLOCK_W-1:0] start_mt,
    input logic [BLOCK_W-1:0] start_nt,

    // strip state
    input  logic [DIM_W-1:0] a_loaded,
    input  logic [DIM_W-1:0] b_loaded,
    output logic [DIM_W-1:0] a_released,
    output logic [DIM_W-1:0] b_released,
    input  logic [QUADS-1:0] quad_on,

    // tile to mar_feed
    output logic                   tile_valid,
    input  logic                   tile_ready,
    output logic [SPAD_LINE_W-1:0] tile_a_line,
    output logic [SPAD_LINE_W-1:0] tile_b_line,
    output logic [ TILE_CNT_W-1:0] tile_m_valid,
    output logic [ TILE_CNT_W-1:0] tile_n_valid,
    output logic [      DIM_W-1:0] tile_k_len,
    output logic                   tile_a_release,
    output logic                   tile_b_release,
    output logic [      TAG_W-1:0] tile_tag,
    input  logic                   feed_done_valid,
    input  logic [      TAG_W-1:0] feed_done_tag,
    input  logic                   feed_start_valid,
    input  logic [      TAG_W-1:0] feed_start_tag,
    input  logic                   flush_done,
    input  logic [FLUSH_CNT_W-1:0] flush_dropped,

    // post command to mar_post
    output logic                   post_valid,
    input  logic                   post_ready,
    output logic [SPAD_LINE_W-1:0] post_out_line,
    output logic [            4:0] post_out_offset,
    output logic                   post_psum_in,
    output logic                   post_psum_out,
    output logic [SPAD_LINE_W-1:0] post_psum_line,
    output logic [            4:0] post_vec_offset,
    output logic [ TILE_CNT_W-1:0] post_m_valid,
    output logic [ TILE_CNT_W-1:0] post_n_valid,
    output logic                   post_lane_load,
    output logic [SPAD_LINE_W-1:0] post_bias_line,
    output logic [SPAD_LINE_W-1:0] post_scale_line,
    output logic [      TAG_W-1:0] post_tag,
    input  logic                   post_done_valid,
    input  logic [      TAG_W-1:0] post_done_tag,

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
    output logic               finished,
    output logic               quiet,
    output logic               tile_held,
    output logic               all_started,
    output logic               unstarted,
    output logic [  DIM_W-1:0] pos_tiles,
    output logic [  DIM_W-1:0] pos_nblk,
    output logic [  DIM_W-1:0] pos_mblk,
    output logic [  DIM_W-1:0] pos_kc,
    output logic [BLOCK_W-1:0] pos_mt,
    output logic [BLOCK_W-1:0] pos_nt,
    output logic               skipping
);

  typedef struct packed {
    logic [DIM_W-1:0]   tiles;
    logic [DIM_W-1:0]   nblk;
    logic [DIM_W-1:0]   mblk;
    logic [DIM_W-1:0]   kc;
    logic [BLOCK_W-1:0] mt;
    logic [BLOCK_W-1:0] nt;
  } tile_point_t;

  typedef struct packed {
    logic             a_release;
    logic             b_release;
    logic [TAG_W-1:0] tag;
  } feed_entry_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    tile_point_t      point;
  } start_entry_t;

  localparam int unsigned OutPosW = SPAD_LINE_W + 5;

  typedef struct packed {
    logic [SPAD_LINE_W-1:0] out_line;
    logic [4:0]             out_offset;
    logic                   psum_in;
    logic                   psum_out;
    logic [SPAD_LINE_W-1:0] psum_line;
    logic [4:0]             vec_offset;
    logic [TILE_CNT_W-1:0]  m_valid;
    logic [TILE_CNT_W-1:0]  n_valid;
    logic                   lane_load;
    logic [SPAD_LINE_W-1:0] bias_line;
    logic [SPAD_LINE_W-1:0] scale_line;
    logic [TAG_W-1:0]       tag;
    logic                   block_first;
    logic                   block_last;
    logic                   nblk_first;
    logic                   nblk_last;
    logic                   out_half;
  } post_entry_t;

  typedef struct packed {
    logic             block_last;
    logic             nblk_last;
    logic [TAG_W-1:0] tag;
  } post_track_t;

  localparam int unsigned FeedCountW = $clog2(FEED_DEPTH + 1);
  localparam int unsigned TagCountW = SEQ_INST_BIT;
  localparam int unsigned PostCountW = $clog2(POST_DEPTH + 1);

  // tile walker
  logic                           pos_valid;
  logic         [      DIM_W-1:0] k_len;
  logic                           first_kc;
  logic                           last_kc;
  logic                           single_kc;
  logic         [    BLOCK_W-1:0] mt;
  logic         [    BLOCK_W-1:0] nt;
  logic         [ TILE_CNT_W-1:0] m_valid;
  logic         [ TILE_CNT_W-1:0] n_valid;
  logic         [      DIM_W-1:0] m_rem_blk;
  logic         [      DIM_W-1:0] n_rem_blk;
  logic                           first_mblk;
  logic                           first_nblk;
  logic                           last_mt;
  logic                           last_nt;
  logic                           last_mblk;
  logic                           last_nblk;
  logic                           single_mblk;
  logic                           a_half;
  logic                           out_half;
  logic                           block_first;
  logic                           block_last;
  logic                           out_first;
  logic                           out_first_eff;
  logic                           nblk_first_eff;
  logic                           resident_a;
  logic         [      DIM_W-1:0] nblk;
  logic         [      DIM_W-1:0] mblk;
  logic         [      DIM_W-1:0] kc;
  logic                           skip_q;
  logic                           skip;
  logic                           advance;
  logic                           walk_first_q;
  logic                           out_fresh_q;
  logic                           a_release_next;
  logic                           b_release_next;

  // strips and buffers of the walker position
  logic         [      DIM_W-1:0] a_cur_q;
  logic         [      DIM_W-1:0] b_cur_q;
  logic         [      DIM_W-1:0] b_blk_q;
  logic         [SPAD_LINE_W-1:0] a_off_q;
  logic         [SPAD_LINE_W-1:0] b_off_q;
  logic         [SPAD_LINE_W-1:0] out_row_q;
  logic         [    OutPosW-1:0] out_pos_q;
  logic         [SPAD_LINE_W-1:0] out_row_next;
  logic         [SPAD_LINE_W-1:0] psum_row_q;
  logic         [    OutPosW-1:0] psum_pos_q;
  logic         [SPAD_LINE_W-1:0] psum_row_next;
  logic         [    OutPosW-1:0] vec_pos_q;
  logic         [     ADDR_W-1:0] c_row_q;
  logic         [     ADDR_W-1:0] c_col_q;
  logic         [      DIM_W-1:0] a_gap;
  logic         [      DIM_W-1:0] b_gap;
  logic                           a_ready;
  logic                           b_ready;
  logic                           quad_ok;
  logic                           dispatch;
  logic         [  TagCountW-1:0] tag_count_q;
  logic         [      TAG_W-1:0] tag_next;
  logic         [      DIM_W-1:0] tiles_q;

  // tile register
  logic                           tile_valid_q;
  logic         [SPAD_LINE_W-1:0] a_line_q;
  logic         [SPAD_LINE_W-1:0] b_line_q;
  logic         [      DIM_W-1:0] k_len_q;
  feed_entry_t                    feed_q;
  post_entry_t                    post_q;
  post_entry_t                    post_next;
  logic                           accept;
  tile_point_t                    point_next;
  tile_point_t                    point_q;
  logic                           withdrawn_q;
  logic                           dropped_q;
  tile_point_t                    drop_point_q;

  // in-flight queues
  logic                           feed_push_ready;
  logic                           feed_pop_valid;
  feed_entry_t                    feed_head;
  logic         [ FeedCountW-1:0] feed_count;
  start_entry_t                   start_next;
  // only the head's tag is read, by an assertion, and only the dropped entry's point
  /* verilator lint_off UNUSEDSIGNAL */
  start_entry_t                   start_head;
  start_entry_t                   start_dropped;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           start_pop_valid;
  logic         [ FeedCountW-1:0] start_count;
  logic                           post_push_ready;
  logic                           post_pop_valid;
  post_entry_t                    post_head;
  logic         [ PostCountW-1:0] post_count;
  logic         [ PostCountW-1:0] post_open_q;
  logic                           track_push_ready;
  logic                           track_pop_valid;
  post_track_t                    track_next;
  post_track_t                    track_head;
  logic         [ PostCountW-1:0] track_count;
  logic                           post_send;
  logic         [      DIM_W-1:0] a_released_q;
  logic         [      DIM_W-1:0] b_released_q;

  // the tile walk needs no first element
  /* verilator lint_off PINCONNECTEMPTY */
  mar_seq_loop u_loop (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (start),
      .stop          (halt),
      .advance       (advance),
      .m             (m),
      .mb            (mb),
      .nb            (nb),
      .tile_rows     (tile_rows),
      .tile_cols     (tile_cols),
      .mb_rows       (mb_rows),
      .nb_cols       (nb_cols),
      .k             (k),
      .kc_eff        (kc_eff),
      .start_nblk    (start_nblk),
      .start_mblk    (start_mblk),
      .start_kc      (start_kc),
      .start_k_first (start_k_first),
      .start_m_rem   (start_m_rem),
      .start_n_rem   (start_n_rem),
      .start_out_half(start_out_half),
      .valid         (pos_valid),
      .nblk          (nblk),
      .mblk          (mblk),
      .kc            (kc),
      .k_first       (),
      .k_len         (k_len),
      .first_kc      (first_kc),
      .last_kc       (last_kc),
      .single_kc     (single_kc),
      .mt            (mt),
      .nt            (nt),
      .m_valid       (m_valid),
      .n_valid       (n_valid),
      .m_rem_blk     (m_rem_blk),
      .n_rem_blk     (n_rem_blk),
      .first_mblk    (first_mblk),
      .first_nblk    (first_nblk),
      .last_mt       (last_mt),
      .last_nt       (last_nt),
      .last_mblk     (last_mblk),
      .last_nblk     (last_nblk),
      .single_mblk   (single_mblk),
      .a_half        (a_half),
      .out_half      (out_half)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // the block's first tile, its last, and the first tile that writes its OUT half
  assign block_first = (mt == '0) && (nt == '0) && first_kc;
  assign block_last = last_mt && last_nt && last_kc;
  assign out_first = (mt == '0) && (nt == '0) && last_kc;
  assign resident_a = single_mblk && single_kc;

  // after a resume the first final-chunk tile sent opens its OUT half and loads the lanes
  assign out_first_eff = out_first || (out_fresh_q && last_kc);
  assign nblk_first_eff = (first_mblk && out_first) || (out_fresh_q && last_kc);

  assign a_release_next = last_nt && (!resident_a || last_nblk);
  assign b_release_next = last_mt && (last_mblk || !single_kc);

  // strips present, quadrants on, room downstream
  assign a_gap = a_loaded - a_cur_q;
  assign b_gap = b_loaded - b_cur_q;
  assign a_ready = (a_gap != '0) && !a_gap[DIM_W-1];
  assign b_ready = (b_gap != '0) && !b_gap[DIM_W-1];
  assign quad_ok = ((quad_on & quad_need) == quad_need);
  assign dispatch = !halt && !stop && !hold && !skip_q && pos_valid && !tile_valid_q && a_ready && b_ready
      && quad_ok && feed_push_ready && post_push_ready
      && (!(block_first || walk_first_q) || store_space);
  assign skip = !halt && !stop && skip_q && pos_valid && a_ready && b_ready
      && (!(block_first || walk_first_q) || store_space);
  assign advance = dispatch || skip;

  assign point_next.tiles = tiles_q;
  assign point_next.nblk = nblk;
  assign point_next.mblk = mblk;
  assign point_next.kc = kc;
  assign point_next.mt = mt;
  assign point_next.nt = nt;

  // tiles count in the low tag bits, under the instance bit
  assign tag_next = {INST, tag_count_q};

  assign out_row_next = out_row_q + out_m_step;
  assign psum_row_next = psum_row_q + psum_m_step;

  always_comb begin
    post_next.out_line = (out_half ? out1_line : out0_line) + out_pos_q[OutPosW-1:5];
    post_next.out_offset = out_pos_q[4:0];
    post_next.psum_in = !first_kc;
    post_next.psum_out = !last_kc;
    post_next.psum_line = psum_line + psum_pos_q[OutPosW-1:5];
    post_next.vec_offset = vec_pos_q[4:0];
    post_next.m_valid = m_valid;
    post_next.n_valid = n_valid;
    // lanes stay loaded while consecutive final-chunk tiles share their N tile
    post_next.lane_load = lane_en && last_kc && (!(nt == '0 && last_nt) || nblk_first_eff);
    post_next.bias_line = bias_line + vec_pos_q[OutPosW-1:5];
    post_next.scale_line = scale_line + vec_pos_q[OutPosW-1:5];
    post_next.tag = tag_next;
    post_next.block_first = out_first_eff;
    post_next.block_last = block_last;
    post_next.nblk_first = nblk_first_eff;
    post_next.nblk_last = last_mblk && block_last;
    post_next.out_half = out_half;
  end

  // walker bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_cur_q <= '0;
      b_cur_q <= '0;
      b_blk_q <= '0;
      a_off_q <= '0;
      b_off_q <= '0;
      out_row_q <= '0;
      out_pos_q <= '0;
      psum_row_q <= '0;
      psum_pos_q <= '0;
      vec_pos_q <= '0;
      c_row_q <= '0;
      c_col_q <= '0;
      tag_count_q <= '0;
      tiles_q <= '0;
    end else if (start) begin
      a_cur_q <= '0;
      b_cur_q <= '0;
      b_blk_q <= '0;
      a_off_q <= '0;
      b_off_q <= '0;
      out_row_q <= '0;
      out_pos_q <= '0;
      psum_row_q <= '0;
      psum_pos_q <= '0;
      vec_pos_q <= '0;
      c_row_q <= start_c_row;
      c_col_q <= start_c_col;
      tiles_q <= start_tiles;
    end else if (withdraw && tile_valid_q) begin
      // the tag of a tile the feed never took is handed out again
      tag_count_q <= feed_q.tag[TagCountW-1:0];
    end else if (advance) begin
      if (dispatch) begin
        tag_count_q <= tag_count_q + 1'b1;
        tiles_q <= tiles_q + 1'b1;
      end
      if (!last_nt) begin
        b_cur_q <= b_cur_q + 1'b1;
        b_off_q <= b_off_q + b_strip_lines;
        out_pos_q <= out_pos_q + OutPosW'(out_n_bytes);
        psum_pos_q <= psum_pos_q + OutPosW'(vec_n_bytes);
        vec_pos_q <= vec_pos_q + OutPosW'(vec_n_bytes);
      end else begin
        b_off_q   <= '0;
        vec_pos_q <= '0;
        if (!last_mt) begin
          a_cur_q <= a_cur_q + 1'b1;
          a_off_q <= a_off_q + a_strip_lines;
          out_row_q <= out_row_next;
          out_pos_q <= {out_row_next, 5'd0};
          psum_row_q <= psum_row_next;
          psum_pos_q <= {psum_row_next, 5'd0};
          if (last_kc) c_row_q <= c_row_q + c_step;
          b_cur_q <= b_blk_q;
        end else begin
          a_off_q <= '0;
          out_row_q <= '0;
          out_pos_q <= '0;
          psum_row_q <= '0;
          psum_pos_q <= '0;
          if (!last_kc) begin
            a_cur_q <= a_cur_q + 1'b1;
            b_cur_q <= b_cur_q + 1'b1;
            b_blk_q <= b_cur_q + 1'b1;
          end else begin
            a_cur_q <= resident_a ? '0 : a_cur_q + 1'b1;
            if (!last_mblk) begin
              c_row_q <= c_row_q + c_step;
              if (!single_kc) begin
                b_cur_q <= b_cur_q + 1'b1;
                b_blk_q <= b_cur_q + 1'b1;
              end else begin
                b_cur_q <= b_blk_q;
              end
            end else begin
              c_row_q <= c_addr;
              c_col_q <= c_col_q + c_col_step;
              b_cur_q <= b_cur_q + 1'b1;
              b_blk_q <= b_cur_q + 1'b1;
            end
          end
        end
      end
    end
  end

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
      a_line_q <= (a_half ? a1_line : a0_line) + a_off_q;
      b_line_q <= b_line + b_off_q;
      k_len_q <= k_len;
      feed_q.a_release <= a_release_next;
      feed_q.b_release <= b_release_next;
      feed_q.tag <= tag_next;
      point_q <= point_next;
      post_q <= post_next;
    end
  end

  assign accept = tile_valid && tile_ready;

  assign tile_valid = tile_valid_q && !withdraw;
  assign tile_a_line = a_line_q;
  assign tile_b_line = b_line_q;
  assign tile_m_valid = post_q.m_valid;
  assign tile_n_valid = post_q.n_valid;
  assign tile_k_len = k_len_q;
  assign tile_a_release = feed_q.a_release;
  assign tile_b_release = feed_q.b_release;
  assign tile_tag = feed_q.tag;

  // first tile after a start, passed-over tiles, and the first final-chunk tile sent
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_first_q <= 1'b0;
      skip_q <= 1'b0;
      out_fresh_q <= 1'b0;
    end else if (start) begin
      walk_first_q <= 1'b1;
      skip_q <= start_skip;
      out_fresh_q <= 1'b1;
    end else begin
      if (advance) walk_first_q <= 1'b0;
      if (skip && (mt == start_mt) && ((nt + 1'b1) == start_nt)) skip_q <= 1'b0;
      else if (skip && last_nt && ((mt + 1'b1) == start_mt) && (start_nt == '0)) skip_q <= 1'b0;
      if (dispatch && last_kc) out_fresh_q <= 1'b0;
    end
  end

  // store queue entry at the first tile of a block, or of the walk
  assign store_push = advance && (block_first || walk_first_q);
  assign store_c_row = c_row_q;
  assign store_c_col = c_col_q;
  assign store_rows = (m_rem_blk >= mb_rows) ? mb_rows : m_rem_blk;
  assign store_row_bytes = ((n_rem_blk >= nb_cols) ? nb_cols : n_rem_blk) << out_shift;
  assign store_half = out_half;

  // tiles in the feed; a flush drops the youngest, which have not started
  /* verilator lint_off PINCONNECTEMPTY */
  mar_seq_queue #(
      .data_t(feed_entry_t),
      .DEPTH (FEED_DEPTH)
  ) u_feed_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(accept),
      .push_ready(feed_push_ready),
      .push_data (feed_q),
      .pop_valid (feed_pop_valid),
      .pop_ready (feed_done_valid),
      .pop_data  (feed_head),
      .count     (feed_count),
      .trim_valid(flush_done),
      .trim_count(FeedCountW'(flush_dropped)),
      .trim_data ()
  );

  // positions of the tiles accepted and not started
  assign start_next.tag   = feed_q.tag;
  assign start_next.point = point_q;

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
          + DIM_W'(skip && a_release_next);
      b_released_q <= b_released_q + DIM_W'(feed_done_valid && feed_head.b_release)
          + DIM_W'(skip && b_release_next);
    end
  end

  assign a_released = a_released_q;
  assign b_released = b_released_q;

  // post commands waiting for their buffers
  /* verilator lint_off PINCONNECTEMPTY */
  mar_seq_queue #(
      .data_t(post_entry_t),
      .DEPTH (POST_DEPTH)
  ) u_post_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(accept),
      .push_ready(post_push_ready),
      .push_data (post_q),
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
  assign post_out_line = post_head.out_line;
  assign post_out_offset = post_head.out_offset;
  assign post_psum_in = post_head.psum_in;
  assign post_psum_out = post_head.psum_out;
  assign post_psum_line = post_head.psum_line;
  assign post_vec_offset = post_head.vec_offset;
  assign post_m_valid = post_head.m_valid;
  assign post_n_valid = post_head.n_valid;
  assign post_lane_load = post_head.lane_load;
  assign post_bias_line = post_head.bias_line;
  assign post_scale_line = post_head.scale_line;
  assign post_tag = post_head.tag;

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
  assign nblk_posted = post_done_valid && track_head.nblk_last;

  assign finished = !pos_valid;
  assign quiet = !tile_valid_q && (feed_count == '0) && (post_count == '0) && (track_count == '0);
  assign tile_held = tile_valid_q;
  assign all_started = (start_count == '0);
  assign unstarted = dropped_q || withdrawn_q;

  // a dropped tile is older than a withdrawn one
  always_comb begin
    if (dropped_q) begin
      pos_tiles = drop_point_q.tiles;
      pos_nblk = drop_point_q.nblk;
      pos_mblk = drop_point_q.mblk;
      pos_kc = drop_point_q.kc;
      pos_mt = drop_point_q.mt;
      pos_nt = drop_point_q.nt;
    end else if (withdrawn_q) begin
      pos_tiles = point_q.tiles;
      pos_nblk = point_q.nblk;
      pos_mblk = point_q.mblk;
      pos_kc = point_q.kc;
      pos_mt = point_q.mt;
      pos_nt = point_q.nt;
    end else begin
      pos_tiles = tiles_q;
      pos_nblk = nblk;
      pos_mblk = mblk;
      pos_kc = kc;
      pos_mt = mt;
      pos_nt = nt;
    end
  end

  assign skipping = skip_q;

`ifndef SYNTHESIS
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
  assert property (@(posedge clk) disable iff (!rst_n)
      post_valid && !post_ready |=> post_valid && $stable(
      post_head
  ));
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> feed_push_ready && post_push_ready);
  assert property (@(posedge clk) disable iff (!rst_n)
      feed_done_valid |-> feed_pop_valid && feed_head.tag == feed_done_tag);
  assert property (@(posedge clk) disable iff (!rst_n)
      post_done_valid |-> track_pop_valid && track_head.tag == post_done_tag);
  assert property (@(posedge clk) disable iff (!rst_n) dispatch |-> m_valid <= tile_rows);
  assert property (@(posedge clk) disable iff (!rst_n)
      dispatch && first_nblk && first_mblk && out_first |-> post_next.lane_load == lane_en);
  // lanes may hold another job's vectors after any start or resumption
  assert property (@(posedge clk) disable iff (!rst_n)
      dispatch && out_fresh_q && last_kc |-> post_next.lane_load == lane_en);
  assert property (@(posedge clk) disable iff (!rst_n) dispatch && !last_kc |-> !post_next.lane_load);
  assert property (@(posedge clk) disable iff (!rst_n) !(dispatch && skip));
  assert property (@(posedge clk) disable iff (!rst_n)
      skip_q |-> nblk == start_nblk && mblk == start_mblk && kc == start_kc);
  assert property (@(posedge clk) disable iff (!rst_n) tile_valid && !tile_ready |=> $stable(
      k_len_q
  ));
  assert property (@(posedge clk) disable iff (!rst_n) withdraw |-> !dispatch && !skip);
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
