module mar_seq_walk
  import mar_pkg::*;
  import mar_seq_pkg::*;
#(
    parameter mar_seq_inst_t INST = '0
) (
    input logic clk,
    input logic rst_n,

    // a new job enters its setup
    input logic                    enter,
    input logic                    start,
    input logic                    halt,
    input logic                    advance,
    input logic                    dispatch,
    input logic                    skip,
    // a tile that the feed never took hands its tag out again
    input logic                    retag,
    input logic [SEQ_INST_LSB-1:0] retag_count,

    // job
    input logic           [      DIM_W-1:0] m,
    input logic           [    BLOCK_W-1:0] mb,
    input logic           [    BLOCK_W-1:0] nb,
    input logic           [      DIM_W-1:0] k,
    input logic           [     ADDR_W-1:0] c_addr,
    input logic                             lane_en,
    input logic           [SPAD_LINE_W-1:0] win_base,
    // the walk reads the tile geometry and the window regions only
    /* verilator lint_off UNUSEDSIGNAL */
    input mar_seq_const_t                   constants,
    input mar_seq_start_t                   first,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic [DIM_W-1:0] a_loaded,
    input  logic [DIM_W-1:0] b_loaded,
    output logic             a_ready,
    output logic             b_ready,

    // position and the tile it names
    output logic                             valid,
    output mar_seq_point_t                   point,
    output logic                             opens_block,
    output logic                             skipping,
    output logic           [SPAD_LINE_W-1:0] a_line,
    output logic           [SPAD_LINE_W-1:0] b_line,
    output logic           [      DIM_W-1:0] k_len,
    output mar_seq_feed_t                    feed,
    output mar_seq_post_t                    post,

    // output block for the store queue
    output logic              store_push,
    output logic [ADDR_W-1:0] store_c_row,
    output logic [ADDR_W-1:0] store_c_col,
    output logic [ DIM_W-1:0] store_rows,
    output logic [ DIM_W-1:0] store_row_bytes,
    output logic              store_half
);

  localparam int unsigned OutPosW = SPAD_LINE_W + 5;
  localparam int unsigned TagCountW = SEQ_INST_LSB;

  // loop position
  logic                   first_kc;
  logic                   last_kc;
  logic                   single_kc;
  logic [    BLOCK_W-1:0] mt;
  logic [    BLOCK_W-1:0] nt;
  logic [ TILE_CNT_W-1:0] m_valid;
  logic [ TILE_CNT_W-1:0] n_valid;
  logic [      DIM_W-1:0] m_rem_blk;
  logic [      DIM_W-1:0] n_rem_blk;
  logic                   first_mblk;
  logic                   first_nblk;
  logic                   last_mt;
  logic                   last_nt;
  logic                   last_mblk;
  logic                   last_nblk;
  logic                   single_mblk;
  logic                   a_half;
  logic                   out_half;
  logic [      DIM_W-1:0] nblk;
  logic [      DIM_W-1:0] mblk;
  logic [      DIM_W-1:0] kc;

  // tile flags
  logic                   block_first;
  logic                   block_last;
  logic                   out_first;
  logic                   out_first_eff;
  logic                   nblk_first_eff;
  logic                   resident_a;
  logic                   skip_q;
  logic                   walk_first_q;
  logic                   out_fresh_q;
  logic                   a_release_next;
  logic                   b_release_next;

  // strips and buffers of the position
  logic [      DIM_W-1:0] a_cur_q;
  logic [      DIM_W-1:0] b_cur_q;
  logic [      DIM_W-1:0] b_blk_q;
  logic [SPAD_LINE_W-1:0] a_off_q;
  logic [SPAD_LINE_W-1:0] b_off_q;
  logic [SPAD_LINE_W-1:0] out_row_q;
  logic [    OutPosW-1:0] out_pos_q;
  logic [SPAD_LINE_W-1:0] out_row_next;
  logic [SPAD_LINE_W-1:0] psum_row_q;
  logic [    OutPosW-1:0] psum_pos_q;
  logic [SPAD_LINE_W-1:0] psum_row_next;
  logic [    OutPosW-1:0] vec_pos_q;
  logic [     ADDR_W-1:0] c_row_q;
  logic [     ADDR_W-1:0] c_col_q;
  logic [      DIM_W-1:0] a_gap;
  logic [      DIM_W-1:0] b_gap;
  logic [  TagCountW-1:0] tag_count_q;
  logic [      TAG_W-1:0] tag_next;
  logic [      DIM_W-1:0] tiles_q;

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
      .tile_rows     (constants.tile_rows),
      .tile_cols     (constants.tile_cols),
      .mb_rows       (constants.mb_rows),
      .nb_cols       (constants.nb_cols),
      .k             (k),
      .kc_eff        (constants.kc_eff),
      .start_nblk    (first.nblk),
      .start_mblk    (first.mblk),
      .start_kc      (first.kc),
      .start_k_first (first.k_first),
      .start_m_rem   (first.m_rem),
      .start_n_rem   (first.n_rem),
      .start_out_half(first.out_half),
      .valid         (valid),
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
      .n_rem         (),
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

  // strips present
  assign a_gap = a_loaded - a_cur_q;
  assign b_gap = b_loaded - b_cur_q;
  assign a_ready = (a_gap != '0) && !a_gap[DIM_W-1];
  assign b_ready = (b_gap != '0) && !b_gap[DIM_W-1];

  assign point.tiles = tiles_q;
  assign point.nblk = nblk;
  assign point.mblk = mblk;
  assign point.kc = kc;
  assign point.mt = mt;
  assign point.nt = nt;

  // tiles count in the low tag bits, under the instance bit
  assign tag_next = {INST, tag_count_q};

  assign out_row_next = out_row_q + constants.out_m_step;
  assign psum_row_next = psum_row_q + constants.psum_m_step;

  always_comb begin
    post.out_line = (out_half ? constants.out1_line : constants.out0_line) + out_pos_q[OutPosW-1:5];
    post.out_offset = out_pos_q[4:0];
    post.psum_in = !first_kc;
    post.psum_out = !last_kc;
    post.psum_line = constants.psum_line + psum_pos_q[OutPosW-1:5];
    post.vec_offset = vec_pos_q[4:0];
    post.m_valid = m_valid;
    post.n_valid = n_valid;
    // lanes stay loaded while consecutive final-chunk tiles share their N tile
    post.lane_load = lane_en && last_kc && (!(nt == '0 && last_nt) || nblk_first_eff);
    post.bias_line = constants.bias_line + vec_pos_q[OutPosW-1:5];
    post.scale_line = constants.scale_line + vec_pos_q[OutPosW-1:5];
    post.tag = tag_next;
    post.block_first = out_first_eff;
    post.block_last = block_last;
    post.nblk_first = nblk_first_eff;
    post.nblk_last = last_mblk && block_last;
    post.out_half = out_half;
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
      c_row_q <= first.c_row;
      c_col_q <= first.c_col;
      tiles_q <= first.tiles;
    end else if (retag) begin
      // the tag of a tile the feed never took is handed out again
      tag_count_q <= retag_count;
    end else if (advance) begin
      if (dispatch) begin
        tag_count_q <= tag_count_q + 1'b1;
        tiles_q <= tiles_q + 1'b1;
      end
      if (!last_nt) begin
        b_cur_q <= b_cur_q + 1'b1;
        b_off_q <= b_off_q + constants.b_strip_lines;
        out_pos_q <= out_pos_q + OutPosW'(constants.out_n_bytes);
        psum_pos_q <= psum_pos_q + OutPosW'(constants.vec_n_bytes);
        vec_pos_q <= vec_pos_q + OutPosW'(constants.vec_n_bytes);
      end else begin
        b_off_q   <= '0;
        vec_pos_q <= '0;
        if (!last_mt) begin
          a_cur_q <= a_cur_q + 1'b1;
          a_off_q <= a_off_q + constants.a_strip_lines;
          out_row_q <= out_row_next;
          out_pos_q <= {out_row_next, 5'd0};
          psum_row_q <= psum_row_next;
          psum_pos_q <= {psum_row_next, 5'd0};
          if (last_kc) c_row_q <= c_row_q + constants.c_step;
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
              c_row_q <= c_row_q + constants.c_step;
              if (!single_kc) begin
                b_cur_q <= b_cur_q + 1'b1;
                b_blk_q <= b_cur_q + 1'b1;
              end else begin
                b_cur_q <= b_blk_q;
              end
            end else begin
              c_row_q <= c_addr;
              c_col_q <= c_col_q + constants.c_col_step;
              b_cur_q <= b_cur_q + 1'b1;
              b_blk_q <= b_cur_q + 1'b1;
            end
          end
        end
      end
    end
  end

  // first tile after a start, passed-over tiles, and the first final-chunk tile sent
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_first_q <= 1'b0;
      skip_q <= 1'b0;
      out_fresh_q <= 1'b0;
    end else if (enter) begin
      // a job stopped before it passed its saved tile leaves the pass-over flag set
      skip_q <= 1'b0;
    end else if (start) begin
      walk_first_q <= 1'b1;
      skip_q <= first.skip;
      out_fresh_q <= 1'b1;
    end else begin
      if (advance) walk_first_q <= 1'b0;
      if (skip && (mt == first.mt) && ((nt + 1'b1) == first.nt)) skip_q <= 1'b0;
      else if (skip && last_nt && ((mt + 1'b1) == first.mt) && (first.nt == '0)) skip_q <= 1'b0;
      if (dispatch && last_kc) out_fresh_q <= 1'b0;
    end
  end

  // store queue entry at the first tile of a block, or of the walk
  assign opens_block = block_first || walk_first_q;
  assign store_push = advance && opens_block;
  assign store_c_row = c_row_q;
  assign store_c_col = c_col_q;
  assign store_rows = (m_rem_blk >= constants.mb_rows) ? constants.mb_rows : m_rem_blk;
  assign store_row_bytes = ((n_rem_blk >= constants.nb_cols) ? constants.nb_cols : n_rem_blk)
      << constants.out_shift;
  assign store_half = out_half;

  // next tile
  assign a_line = (a_half ? constants.a1_line : win_base) + a_off_q;
  assign b_line = win_base + b_off_q;
  assign feed.a_release = a_release_next;
  assign feed.b_release = b_release_next;
  assign feed.tag = tag_next;
  assign skipping = skip_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) dispatch |-> m_valid <= constants.tile_rows);
  assert property (@(posedge clk) disable iff (!rst_n)
      dispatch && first_nblk && first_mblk && out_first |-> post.lane_load == lane_en);
  // lanes may hold another job's vectors after any start or resumption
  assert property (@(posedge clk) disable iff (!rst_n)
      dispatch && out_fresh_q && last_kc |-> post.lane_load == lane_en);
  assert property (@(posedge clk) disable iff (!rst_n) dispatch && !last_kc |-> !post.lane_load);
  assert property (@(posedge clk) disable iff (!rst_n) enter |-> !start);
  assert property (@(posedge clk) disable iff (!rst_n)
      skip_q |-> nblk == first.nblk && mblk == first.mblk && kc == first.kc);
`endif

endmodule
