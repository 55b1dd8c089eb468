module mar_seq
  import mar_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    // instance number, carried in tag[SEQ_INST_BIT] of every tile and DMA command
    parameter logic INST = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // jobs from mar_cmd
    input  logic          job_valid,
    output logic          job_ready,
    input  mar_gemm_t     job,
    output logic          done_valid,
    output mar_job_done_t done,
    output logic          idle,
    // a dispatched job holds the tile channel: from its acceptance until it will present no
    // further tile command and its flush, if any, is done
    output logic          front,

    // preemption and abort
    input  logic                       preempt_req,
    input  logic                       abort_req,
    input  mar_status_e                abort_status,
    output logic                       tile_boundary,
    output logic                       resume_wr_valid,
    output logic        [CTX_ID_W-1:0] resume_wr_ctx,
    output mar_resume_t                resume_wr,

    // standby loads of a would-be preemptor: taken when idle, held until a matching job_valid
    // (accepted at once) or pre_drop (the loads in flight complete, then idle)
    input  logic                     pre_valid,
    output logic                     pre_ready,
    input  mar_gemm_t                pre_job,
    input  logic                     pre_drop,
    output logic                     pre_held,
    output logic      [CTX_ID_W-1:0] pre_ctx,
    output logic                     pre_loaded,

    // tiles that the feed holds are dropped at a preemption
    output logic                   feed_flush_req,
    input  logic                   feed_flush_done,
    input  logic [FLUSH_CNT_W-1:0] feed_flush_dropped,
    input  logic                   feed_start_valid,
    input  logic [      TAG_W-1:0] feed_start_tag,

    // DMA, low-priority port
    output logic          dma_cmd_valid,
    input  logic          dma_cmd_ready,
    output mar_dma_cmd_t  dma_cmd,
    input  logic          dma_done_valid,
    input  mar_dma_done_t dma_done,

    // operand feed
    output logic                      tile_valid,
    input  logic                      tile_ready,
    output mar_tile_cmd_t             tile,
    input  logic                      feed_done_valid,
    input  logic          [TAG_W-1:0] feed_done_tag,

    // post-processing
    output logic                      post_valid,
    input  logic                      post_ready,
    output mar_post_cmd_t             post_cmd,
    input  logic                      post_done_valid,
    input  logic          [TAG_W-1:0] post_done_tag,

    // quadrant power
    output logic [QUADS-1:0] quad_want,
    input  logic [QUADS-1:0] quad_on
);

  localparam int unsigned Dim = CFG.ARRAY_DIM;
  localparam int unsigned DimLog2 = $clog2(Dim);
  localparam int unsigned LineLog2 = $clog2(LINE_BYTES);
  localparam int unsigned ShiftW = $clog2(DimLog2 + 1);
  // setup: constants, then two rounds of serial multiplies, the second only for a resume
  localparam int unsigned MulLoad1 = 3;
  localparam int unsigned MulLoad2 = MulLoad1 + DIM_W + 1;
  localparam int unsigned SetupCycles = MulLoad2;
  localparam int unsigned ResumeCycles = MulLoad2 + DIM_W + 1;
  localparam int unsigned SetupW = $clog2(ResumeCycles + 1);
  localparam int unsigned DivW = BLOCK_W + 1;
  localparam int unsigned Muls = 5;
  localparam int unsigned OutstandingW = 8;
  localparam int unsigned TrackDepth = 32;
  localparam int unsigned TrackIndexW = $clog2(TrackDepth);

  // tag stream codes, under the instance bit
  localparam logic [1:0] StreamA = 2'd0;
  localparam logic [1:0] StreamB = 2'd1;
  localparam logic [1:0] StreamVec = 2'd2;
  localparam logic [1:0] StreamStore = 2'd3;

  typedef enum logic [1:0] {
    SEQ_IDLE,
    SEQ_SETUP,
    SEQ_RUN
  } seq_state_e;

  seq_state_e                       state_q;
  logic          [      SetupW-1:0] setup_count_q;
  logic                             start;
  logic                             finish;
  logic                             error_q;
  logic                             halt;
  logic                             done_valid_q;
  mar_job_done_t                    done_q;
  logic          [       QUADS-1:0] quad_want_q;
  logic                             take_fresh;
  logic                             take_match;
  logic                             take_pre;
  logic                             job_match;
  logic                             front_q;
  logic                             front_end;

  // standby job
  logic                             standby_q;
  logic                             drop_q;
  logic                             drop_req;
  logic                             pre_loaded_q;
  logic                             pre_done;
  logic                             load_reached;
  logic                             load_counted;
  logic                             vec_first_done;

  // job constants
  mar_gemm_t                        job_q;
  // window totals are checked by mar_cmd before the job arrives
  /* verilator lint_off UNUSEDSIGNAL */
  mar_layout_t                      layout_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [      ShiftW-1:0] row_shift_q;
  logic          [      ShiftW-1:0] col_shift_q;
  logic          [  TILE_CNT_W-1:0] tile_rows_q;
  logic          [  TILE_CNT_W-1:0] tile_cols_q;
  logic          [             1:0] out_shift_q;
  logic          [       QUADS-1:0] quad_need_q;
  mar_mode_e                        mode_q;
  logic          [       DIM_W-1:0] mb_rows_q;
  logic          [       DIM_W-1:0] nb_cols_q;
  logic          [ SPAD_LINE_W-1:0] kc_lines;
  logic          [ SPAD_LINE_W-1:0] out_row_lines;
  logic          [ SPAD_LINE_W-1:0] a_strip_q;
  logic          [ SPAD_LINE_W-1:0] b_strip_q;
  logic          [ SPAD_LINE_W-1:0] out_m_step_q;
  logic          [             7:0] out_n_bytes_q;
  logic          [ SPAD_LINE_W-1:0] psum_row_lines;
  logic          [ SPAD_LINE_W-1:0] psum_m_step_q;
  logic                             a_int4_q;
  logic                             b_int4_q;
  logic          [      ADDR_W-1:0] a_kstride;
  logic          [      ADDR_W-1:0] b_kstride;
  logic                             mul_clear;
  logic                             mul_load1;
  logic                             mul_step1;
  logic                             mul_load2;
  logic                             mul_step2;
  logic          [       DIM_W-1:0] m_tiles_q;
  logic          [       DIM_W-1:0] mul1_a                [Muls];
  logic          [      ADDR_W-1:0] mul1_b                [Muls];
  logic          [       DIM_W-1:0] mul1_shift_q          [Muls];
  logic          [      ADDR_W-1:0] mul1_q                [Muls];
  logic          [       DIM_W-1:0] mul2_a                [Muls];
  logic          [      ADDR_W-1:0] mul2_b                [Muls];
  logic          [       DIM_W-1:0] mul2_shift_q          [Muls];
  logic          [      ADDR_W-1:0] mul2_q                [Muls];

  // resume point and the offsets it implies
  logic                             resuming;
  logic          [       DIM_W-1:0] rs_nblk;
  logic          [       DIM_W-1:0] rs_mblk;
  logic          [       DIM_W-1:0] rs_kc;
  logic          [     BLOCK_W-1:0] rs_mt;
  logic          [     BLOCK_W-1:0] rs_nt;
  logic          [       DIM_W-1:0] rs_tiles;
  logic          [       DIM_W-1:0] m0;
  logic          [       DIM_W-1:0] n0;
  logic          [       DIM_W-1:0] k0;
  logic          [      ADDR_W-1:0] a_row_off;
  logic          [      ADDR_W-1:0] b_row_off;
  logic          [      ADDR_W-1:0] c_row_off;
  logic          [      ADDR_W-1:0] a_k_off;
  logic          [      ADDR_W-1:0] b_k_off;
  logic          [     BLOCK_W-1:0] div_rem_q;
  logic          [       DIM_W-1:0] div_dividend_q;
  logic                             div_trial;
  logic          [        DivW-1:0] div_shifted;
  logic                             mblocks_odd_q;
  logic          [       DIM_W-1:0] start_m_rem;
  logic          [       DIM_W-1:0] start_n_rem;
  logic                             start_out_half;
  logic          [      ADDR_W-1:0] start_a_ext;
  logic          [      ADDR_W-1:0] start_b_ext;
  logic          [      ADDR_W-1:0] start_c_row;
  logic          [      ADDR_W-1:0] start_c_col;
  logic          [      ADDR_W-1:0] start_bias;
  logic          [      ADDR_W-1:0] start_scale;
  logic                             start_skip;

  // preemption and abort
  logic                             stop_q;
  logic                             abort_q;
  mar_status_e                      abort_status_q;
  logic                             halt_load;
  logic                             withdraw;
  logic                             flushed_q;
  logic                             flush_pending;
  logic                             unstarted;
  logic          [       DIM_W-1:0] pos_tiles;
  logic                             suspend;
  logic                             resume_wr_valid_q;
  mar_resume_t                      resume_wr_q;
  logic          [       DIM_W-1:0] pos_nblk;
  logic          [       DIM_W-1:0] pos_mblk;
  logic          [       DIM_W-1:0] pos_kc;
  logic          [     BLOCK_W-1:0] pos_mt;
  logic          [     BLOCK_W-1:0] pos_nt;
  logic                             skipping;
  logic          [             7:0] vec_n_bytes_q;
  logic          [      ADDR_W-1:0] a_step_q;
  logic          [      ADDR_W-1:0] b_step_q;
  logic          [      ADDR_W-1:0] c_step_q;
  logic          [      ADDR_W-1:0] c_col_step_q;
  logic          [      ADDR_W-1:0] vec_ext_step_q;
  logic          [ SPAD_LINE_W-1:0] a1_line_q;
  logic          [ SPAD_LINE_W-1:0] out0_line_q;
  logic          [ SPAD_LINE_W-1:0] out1_line_q;
  logic          [ SPAD_LINE_W-1:0] bias_line_q;
  logic          [ SPAD_LINE_W-1:0] scale_line_q;
  logic          [ SPAD_LINE_W-1:0] psum_line_q;

  // strip loads
  logic                             load_valid;
  logic                             load_ready;
  mar_dma_cmd_t                     load_cmd;
  logic          [       DIM_W-1:0] a_loaded;
  logic          [       DIM_W-1:0] b_loaded;
  logic          [       DIM_W-1:0] a_released;
  logic          [       DIM_W-1:0] b_released;

  // tiles
  logic          [ SPAD_LINE_W-1:0] tile_a_line;
  logic          [ SPAD_LINE_W-1:0] tile_b_line;
  logic          [  TILE_CNT_W-1:0] tile_m_valid;
  logic          [  TILE_CNT_W-1:0] tile_n_valid;
  logic          [       DIM_W-1:0] tile_k_len;
  logic                             tile_a_release;
  logic                             tile_b_release;
  logic          [       TAG_W-1:0] tile_tag;
  logic          [ SPAD_LINE_W-1:0] post_out_line;
  logic          [             4:0] post_out_offset;
  logic                             post_psum_in;
  logic                             post_psum_out;
  logic          [ SPAD_LINE_W-1:0] post_psum_line;
  logic          [             4:0] post_vec_offset;
  logic          [  TILE_CNT_W-1:0] post_m_valid;
  logic          [  TILE_CNT_W-1:0] post_n_valid;
  logic                             post_lane_load;
  logic          [ SPAD_LINE_W-1:0] post_bias_line;
  logic          [ SPAD_LINE_W-1:0] post_scale_line;
  logic          [       TAG_W-1:0] post_tag;
  logic                             post_head_block_first;
  logic                             post_head_nblk_first;
  logic                             post_head_half;
  logic                             post_gate;
  logic                             block_first_sent;
  logic                             nblk_first_sent;
  logic                             block_posted;
  logic                             nblk_posted;
  logic                             tiles_finished;
  logic                             issue_quiet;
  logic                             tile_held;
  logic                             all_started;

  // output blocks and vectors
  logic                             store_push;
  logic                             store_space;
  logic          [      ADDR_W-1:0] store_c_row;
  logic          [      ADDR_W-1:0] store_c_col;
  logic          [       DIM_W-1:0] store_rows;
  logic          [       DIM_W-1:0] store_row_bytes;
  logic                             store_half;
  logic                             store_valid;
  logic                             store_ready;
  mar_dma_cmd_t                     store_cmd;
  logic                             vec_valid;
  logic                             vec_ready;
  mar_dma_cmd_t                     vec_cmd;
  logic                             out_quiet;

  // DMA port
  logic                             dma_cmd_valid_q;
  mar_dma_cmd_t                     dma_cmd_q;
  logic          [OutstandingW-1:0] outstanding_q;
  logic                             dma_quiet;
  logic          [             1:0] done_stream;
  logic                             a_done;
  logic                             b_done;
  logic                             vec_done;
  logic                             store_done;

  // job control
  assign resuming = job_q.resume.valid;
  assign start = (state_q == SEQ_SETUP)
      && (setup_count_q == (resuming ? SetupW'(ResumeCycles) : SetupW'(SetupCycles)));
  assign halt = error_q || abort_q || drop_q || (state_q != SEQ_RUN);
  assign halt_load = halt || stop_q;
  assign withdraw = stop_q || abort_q;
  assign dma_quiet = (outstanding_q == '0) && !dma_cmd_valid_q;

  // fresh and standby jobs are taken when idle, and a held job continues on a match
  assign job_match = standby_q && !drop_q && (job == job_q);
  assign job_ready = (state_q == SEQ_IDLE) || job_match;
  assign pre_ready = (state_q == SEQ_IDLE) && !job_valid;
  assign take_fresh = job_valid && (state_q == SEQ_IDLE);
  assign take_match = job_valid && job_match;
  assign take_pre = pre_valid && pre_ready;
  // a drop in the cycle of a match is ignored, since the job is no longer a standby
  assign drop_req = standby_q && pre_drop && !take_match;

  // feed flush, once per job and only while it holds the tile channel
  assign feed_flush_req = front_q && (state_q == SEQ_RUN) && !flushed_q
      && (preempt_req || abort_req || stop_q || abort_q);
  assign flush_pending = feed_flush_req;

  // the tile channel is free once no tile will follow and every tile handed over has started,
  // so that a flush of the next job cannot drop one of ours
  assign front_end = front_q && (state_q == SEQ_RUN) && !flush_pending && !tile_held
      && all_started && (error_q || abort_q || stop_q || tiles_finished);

  assign finish = (state_q == SEQ_RUN) && !standby_q && !flush_pending && issue_quiet && dma_quiet
      && out_quiet && (error_q || abort_q || stop_q || (tiles_finished && !load_valid));

  // standby loads are complete, or one of them failed and the rest have landed
  assign pre_done = standby_q && !drop_q && (state_q == SEQ_RUN) && dma_quiet
      && (error_q || (load_reached && load_counted && !load_valid && vec_first_done && !skipping));
  // a request once every tile has started finds no further tile, so the job completes
  assign suspend = stop_q && (!tiles_finished || unstarted) && !error_q && !abort_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SEQ_IDLE;
      setup_count_q <= '0;
      error_q <= 1'b0;
      done_valid_q <= 1'b0;
      done_q <= '0;
      quad_want_q <= '0;
      front_q <= 1'b0;
      standby_q <= 1'b0;
      drop_q <= 1'b0;
      pre_loaded_q <= 1'b0;
      stop_q <= 1'b0;
      abort_q <= 1'b0;
      abort_status_q <= ST_OK;
      resume_wr_valid_q <= 1'b0;
      flushed_q <= 1'b0;
    end else begin
      if (feed_flush_done) flushed_q <= 1'b1;
      done_valid_q <= 1'b0;
      resume_wr_valid_q <= 1'b0;
      if (front_q && preempt_req) stop_q <= 1'b1;
      if ((state_q != SEQ_IDLE) && !standby_q && abort_req && !abort_q) begin
        abort_q <= 1'b1;
        abort_status_q <= abort_status;
      end
      if (take_fresh || take_match) front_q <= 1'b1;
      else if (front_end) front_q <= 1'b0;
      if (take_match) standby_q <= 1'b0;
      if (drop_req) drop_q <= 1'b1;
      if (take_match || drop_req || drop_q) pre_loaded_q <= 1'b0;
      else if (pre_done) pre_loaded_q <= 1'b1;
      case (state_q)
        SEQ_IDLE: begin
          if (take_fresh || take_pre) begin
            state_q <= SEQ_SETUP;
            setup_count_q <= '0;
            error_q <= 1'b0;
            stop_q <= 1'b0;
            abort_q <= 1'b0;
            flushed_q <= 1'b0;
            standby_q <= take_pre;
            drop_q <= 1'b0;
            pre_loaded_q <= 1'b0;
          end
        end
        SEQ_SETUP: begin
          setup_count_q <= setup_count_q + 1'b1;
          // nothing is in flight before the walks start
          if (drop_q || drop_req) begin
            state_q   <= SEQ_IDLE;
            standby_q <= 1'b0;
            drop_q    <= 1'b0;
          end else if (start) begin
            state_q <= SEQ_RUN;
            quad_want_q <= quad_need_q;
          end
        end
        SEQ_RUN: begin
          if (dma_done_valid && dma_done.error) error_q <= 1'b1;
          if (drop_q && dma_quiet) begin
            state_q <= SEQ_IDLE;
            quad_want_q <= '0;
            standby_q <= 1'b0;
            drop_q <= 1'b0;
          end else if (finish) begin
            state_q <= SEQ_IDLE;
            quad_want_q <= '0;
            done_valid_q <= 1'b1;
            done_q.ctx <= job_q.ctx;
            if (abort_q) done_q.status <= abort_status_q;
            else if (error_q) done_q.status <= ST_DMA_ERROR;
            else done_q.status <= ST_OK;
            done_q.suspended  <= suspend;
            resume_wr_valid_q <= suspend;
          end
        end
        default: state_q <= SEQ_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (take_fresh) job_q <= job;
    else if (take_pre) job_q <= pre_job;
  end

  assign idle = (state_q == SEQ_IDLE);
  assign front = front_q;
  assign pre_held = standby_q;
  assign pre_ctx = job_q.ctx;
  assign pre_loaded = pre_loaded_q;
  assign done_valid = done_valid_q;
  assign done = done_q;
  assign quad_want = quad_want_q;

  // job constants settle over the setup cycles
  always_ff @(posedge clk) begin
    if (state_q == SEQ_SETUP) begin
      layout_q <= mar_gemm_layout(job_q, Dim);
      row_shift_q <= (job_q.shape == SHAPE_FULL) ? ShiftW'(DimLog2) : ShiftW'(DimLog2 - 1);
      col_shift_q <= (job_q.shape == SHAPE_QUARTER) ? ShiftW'(DimLog2 - 1) : ShiftW'(DimLog2);
      out_shift_q <= 2'(out_bytes_log2(job_q.fmt_out));
      case (job_q.shape)
        SHAPE_HALF: quad_need_q <= 4'b0011;
        SHAPE_QUARTER: quad_need_q <= 4'b0001;
        default: quad_need_q <= 4'b1111;
      endcase
      case ({
        job_q.fmt_a, job_q.fmt_b
      })
        {FMT_INT8, FMT_INT8} : mode_q <= MODE_I8I8;
        {FMT_INT8, FMT_INT4} : mode_q <= MODE_I8I4;
        {FMT_INT4, FMT_INT4} : mode_q <= MODE_I4I4;
        default: mode_q <= MODE_FP8;
      endcase

      m_tiles_q <= (job_q.m + DIM_W'(tile_rows_q) - 1'b1) >> row_shift_q;
      a_int4_q <= (job_q.fmt_a == FMT_INT4);
      b_int4_q <= (job_q.fmt_b == FMT_INT4);

      tile_rows_q <= TILE_CNT_W'(1) << row_shift_q;
      tile_cols_q <= TILE_CNT_W'(1) << col_shift_q;
      mb_rows_q <= DIM_W'(job_q.mb) << row_shift_q;
      nb_cols_q <= DIM_W'(job_q.nb) << col_shift_q;
      // a strip stored one row per k takes a line per k, whatever the tile width
      a_strip_q <= job_q.trans_a ? kc_lines << LineLog2 : kc_lines << row_shift_q;
      b_strip_q <= job_q.trans_b ? kc_lines << col_shift_q : kc_lines << LineLog2;
      out_m_step_q <= out_row_lines << row_shift_q;
      out_n_bytes_q <= 8'(DIM_W'(tile_cols_q) << out_shift_q);
      vec_n_bytes_q <= 8'(DIM_W'(tile_cols_q) << 2);
      psum_m_step_q <= psum_row_lines << row_shift_q;
      a_step_q <= job_q.trans_a ? ADDR_W'(tile_rows_q) >> a_int4_q
                                : ADDR_W'(job_q.a_stride) << row_shift_q;
      b_step_q <= job_q.trans_b ? ADDR_W'(job_q.b_stride) << col_shift_q
                                : ADDR_W'(tile_cols_q) >> b_int4_q;
      c_step_q <= ADDR_W'(job_q.c_stride) << row_shift_q;
      c_col_step_q <= ADDR_W'(nb_cols_q) << out_shift_q;
      vec_ext_step_q <= ADDR_W'(nb_cols_q) << 2;

      // window regions in layout order
      a1_line_q <= job_q.win_base + SPAD_LINE_W'(layout_q.a_half_lines);
      out0_line_q <= a1_line_q + SPAD_LINE_W'(layout_q.a_half_lines);
      out1_line_q <= out0_line_q + SPAD_LINE_W'(layout_q.out_half_lines);
      bias_line_q <= out1_line_q + SPAD_LINE_W'(layout_q.out_half_lines);
      scale_line_q <= bias_line_q + SPAD_LINE_W'(layout_q.vec_lines);
      psum_line_q <= scale_line_q + SPAD_LINE_W'(layout_q.vec_lines);
    end
  end

  // resume point, zero for a fresh job
  assign rs_nblk = resuming ? job_q.resume.n_block : '0;
  assign rs_mblk = resuming ? job_q.resume.m_block : '0;
  assign rs_kc = resuming ? job_q.resume.k_chunk : '0;
  assign rs_mt = resuming ? job_q.resume.m_tile : '0;
  assign rs_nt = resuming ? job_q.resume.n_tile : '0;
  assign rs_tiles = resuming ? job_q.resume.tile : '0;

  // two banks of multiplies, one bit of the first operand per setup cycle
  assign mul_clear = (state_q == SEQ_IDLE);
  assign mul_load1 = (state_q == SEQ_SETUP) && (setup_count_q == SetupW'(MulLoad1));
  assign mul_step1 = (state_q == SEQ_SETUP) && (setup_count_q > SetupW'(MulLoad1))
      && (setup_count_q < SetupW'(MulLoad2));
  assign mul_load2 = (state_q == SEQ_SETUP) && (setup_count_q == SetupW'(MulLoad2));
  assign mul_step2 = (state_q == SEQ_SETUP) && (setup_count_q > SetupW'(MulLoad2));

  always_comb begin
    mul1_a[0] = layout_q.kc_eff;
    mul1_b[0] = ADDR_W'(job_q.a_stride);
    mul1_a[1] = layout_q.kc_eff;
    mul1_b[1] = ADDR_W'(job_q.b_stride);
    mul1_a[2] = rs_mblk;
    mul1_b[2] = ADDR_W'(mb_rows_q);
    mul1_a[3] = rs_nblk;
    mul1_b[3] = ADDR_W'(nb_cols_q);
    mul1_a[4] = rs_kc;
    mul1_b[4] = ADDR_W'(layout_q.kc_eff);

    mul2_a[0] = m0;
    mul2_b[0] = ADDR_W'(job_q.a_stride);
    mul2_a[1] = n0;
    mul2_b[1] = ADDR_W'(job_q.b_stride);
    mul2_a[2] = m0;
    mul2_b[2] = ADDR_W'(job_q.c_stride);
    mul2_a[3] = job_q.trans_a ? k0 : '0;
    mul2_b[3] = ADDR_W'(job_q.a_stride);
    mul2_a[4] = job_q.trans_b ? '0 : k0;
    mul2_b[4] = ADDR_W'(job_q.b_stride);
  end

  // shift and add, products wrap at the address width
  always_ff @(posedge clk) begin
    for (int i = 0; i < Muls; i++) begin
      if (mul_clear || mul_load1) begin
        mul1_shift_q[i] <= mul1_a[i];
        mul1_q[i] <= '0;
      end else if (mul_step1) begin
        mul1_shift_q[i] <= mul1_shift_q[i] << 1;
        mul1_q[i] <= (mul1_q[i] << 1) + (mul1_shift_q[i][DIM_W-1] ? mul1_b[i] : '0);
      end
      if (mul_clear || mul_load2) begin
        mul2_shift_q[i] <= mul2_a[i];
        mul2_q[i] <= '0;
      end else if (mul_step2) begin
        mul2_shift_q[i] <= mul2_shift_q[i] << 1;
        mul2_q[i] <= (mul2_q[i] << 1) + (mul2_shift_q[i][DIM_W-1] ? mul2_b[i] : '0);
      end
    end
  end

  assign a_kstride = mul1_q[0];
  assign b_kstride = mul1_q[1];
  assign m0 = DIM_W'(mul1_q[2]);
  assign n0 = DIM_W'(mul1_q[3]);
  assign k0 = DIM_W'(mul1_q[4]);
  assign a_row_off = mul2_q[0];
  assign b_row_off = mul2_q[1];
  assign c_row_off = mul2_q[2];
  assign a_k_off = mul2_q[3];
  assign b_k_off = mul2_q[4];

  // parity of the number of M blocks, ceil(M tiles / Mb), by restoring division
  assign div_shifted = {div_rem_q, div_dividend_q[DIM_W-1]};
  assign div_trial = (div_shifted >= DivW'(job_q.mb));

  always_ff @(posedge clk) begin
    if (mul_load1) begin
      div_rem_q <= '0;
      div_dividend_q <= m_tiles_q + DIM_W'(job_q.mb) - 1'b1;
      mblocks_odd_q <= 1'b0;
    end else if (mul_step1) begin
      div_rem_q <= BLOCK_W'(div_trial ? div_shifted - DivW'(job_q.mb) : div_shifted);
      div_dividend_q <= div_dividend_q << 1;
      mblocks_odd_q <= div_trial;
    end
  end

  // first visit of the walks
  assign start_m_rem = job_q.m - m0;
  assign start_n_rem = job_q.n - n0;
  assign start_out_half = rs_mblk[0] ^ (rs_nblk[0] & mblocks_odd_q);
  assign start_a_ext = job_q.a_addr + (job_q.trans_a ? ADDR_W'(m0) >> a_int4_q : a_row_off);
  assign start_b_ext = job_q.b_addr + (job_q.trans_b ? b_row_off : ADDR_W'(n0) >> b_int4_q);
  assign start_c_row = job_q.c_addr + c_row_off;
  assign start_c_col = ADDR_W'(n0) << out_shift_q;
  assign start_bias = job_q.bias_addr + (ADDR_W'(n0) << 2);
  assign start_scale = job_q.scale_addr + (ADDR_W'(n0) << 2);
  assign start_skip = (rs_mt != '0) || (rs_nt != '0);

  assign kc_lines = layout_q.kc_lines;
  assign out_row_lines = SPAD_LINE_W'(layout_q.out_row_lines);
  assign psum_row_lines = SPAD_LINE_W'(layout_q.psum_row_lines);

  // completions by tag stream
  assign done_stream = dma_done.tag[SEQ_INST_BIT-1-:2];
  assign a_done = dma_done_valid && (done_stream == StreamA);
  assign b_done = dma_done_valid && (done_stream == StreamB);
  assign vec_done = dma_done_valid && (done_stream == StreamVec);
  assign store_done = dma_done_valid && (done_stream == StreamStore);

  // strip loads in tile order
  mar_seq_load #(
      .TRACK_DEPTH(TrackDepth),
      .STREAM_A   (StreamA),
      .STREAM_B   (StreamB),
      .INST       (INST)
  ) u_load (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .halt         (halt_load),
      .limit        (standby_q),
      .limit_mt     (rs_mt),
      .limit_nt     (rs_nt),
      .reached      (load_reached),
      .counted      (load_counted),
      .ctx          (job_q.ctx),
      .m            (job_q.m),
      .mb           (job_q.mb),
      .nb           (job_q.nb),
      .tile_rows    (tile_rows_q),
      .tile_cols    (tile_cols_q),
      .mb_rows      (mb_rows_q),
      .nb_cols      (nb_cols_q),
      .trans_a      (job_q.trans_a),
      .trans_b      (job_q.trans_b),
      .a_int4       (a_int4_q),
      .b_int4       (b_int4_q),
      .k            (job_q.k),
      .kc_eff       (layout_q.kc_eff),
      .kc_lines     (kc_lines),
      .a_addr       (job_q.a_addr),
      .a_stride     (job_q.a_stride),
      .a_step       (a_step_q),
      .a_kstride    (a_kstride),
      .b_stride     (job_q.b_stride),
      .b_step       (b_step_q),
      .b_kstride    (b_kstride),
      .a_strip_lines(a_strip_q),
      .b_strip_lines(b_strip_q),
      .a0_line      (job_q.win_base),
      .a1_line      (a1_line_q),
      .b_line       (job_q.win_base),
      .start_nblk   (rs_nblk),
      .start_mblk   (rs_mblk),
      .start_kc     (rs_kc),
      .start_k_first(k0),
      .start_m_rem  (start_m_rem),
      .start_n_rem  (start_n_rem),
      .start_a_ext  (start_a_ext),
      .start_a_kaddr(a_k_off),
      .start_b_ext  (start_b_ext),
      .start_b_kaddr(b_k_off),
      .a_released   (a_released),
      .b_released   (b_released),
      .a_done       (a_done),
      .b_done       (b_done),
      .done_index   (dma_done.tag[TrackIndexW-1:0]),
      .a_loaded     (a_loaded),
      .b_loaded     (b_loaded),
      .cmd_valid    (load_valid),
      .cmd_ready    (load_ready),
      .cmd          (load_cmd)
  );

  // tile and post commands
  mar_seq_issue #(
      .INST(INST)
  ) u_issue (
      .clk                  (clk),
      .rst_n                (rst_n),
      .start                (start),
      .halt                 (halt),
      .stop                 (stop_q),
      .hold                 (standby_q),
      .withdraw             (withdraw),
      .m                    (job_q.m),
      .mb                   (job_q.mb),
      .nb                   (job_q.nb),
      .tile_rows            (tile_rows_q),
      .tile_cols            (tile_cols_q),
      .mb_rows              (mb_rows_q),
      .nb_cols              (nb_cols_q),
      .k                    (job_q.k),
      .kc_eff               (layout_q.kc_eff),
      .quad_need            (quad_need_q),
      .lane_en              (job_q.bias_en || job_q.scale_en),
      .out_shift            (out_shift_q),
      .c_addr               (job_q.c_addr),
      .c_step               (c_step_q),
      .c_col_step           (c_col_step_q),
      .a_strip_lines        (a_strip_q),
      .b_strip_lines        (b_strip_q),
      .out_m_step           (out_m_step_q),
      .out_n_bytes          (out_n_bytes_q),
      .psum_m_step          (psum_m_step_q),
      .vec_n_bytes          (vec_n_bytes_q),
      .a0_line              (job_q.win_base),
      .a1_line              (a1_line_q),
      .b_line               (job_q.win_base),
      .out0_line            (out0_line_q),
      .out1_line            (out1_line_q),
      .bias_line            (bias_line_q),
      .scale_line           (scale_line_q),
      .psum_line            (psum_line_q),
      .start_nblk           (rs_nblk),
      .start_mblk           (rs_mblk),
      .start_kc             (rs_kc),
      .start_k_first        (k0),
      .start_m_rem          (start_m_rem),
      .start_n_rem          (start_n_rem),
      .start_out_half       (start_out_half),
      .start_c_row          (start_c_row),
      .start_c_col          (start_c_col),
      .start_tiles          (rs_tiles),
      .start_skip           (start_skip),
      .start_mt             (rs_mt),
      .start_nt             (rs_nt),
      .a_loaded             (a_loaded),
      .b_loaded             (b_loaded),
      .a_released           (a_released),
      .b_released           (b_released),
      .quad_on              (quad_on),
      .tile_valid           (tile_valid),
      .tile_ready           (tile_ready),
      .tile_a_line          (tile_a_line),
      .tile_b_line          (tile_b_line),
      .tile_m_valid         (tile_m_valid),
      .tile_n_valid         (tile_n_valid),
      .tile_k_len           (tile_k_len),
      .tile_a_release       (tile_a_release),
      .tile_b_release       (tile_b_release),
      .tile_tag             (tile_tag),
      .feed_done_valid      (feed_done_valid),
      .feed_done_tag        (feed_done_tag),
      .feed_start_valid     (feed_start_valid),
      .feed_start_tag       (feed_start_tag),
      .flush_done           (feed_flush_done),
      .flush_dropped        (feed_flush_dropped),
      .post_valid           (post_valid),
      .post_ready           (post_ready),
      .post_out_line        (post_out_line),
      .post_out_offset      (post_out_offset),
      .post_psum_in         (post_psum_in),
      .post_psum_out        (post_psum_out),
      .post_psum_line       (post_psum_line),
      .post_vec_offset      (post_vec_offset),
      .post_m_valid         (post_m_valid),
      .post_n_valid         (post_n_valid),
      .post_lane_load       (post_lane_load),
      .post_bias_line       (post_bias_line),
      .post_scale_line      (post_scale_line),
      .post_tag             (post_tag),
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
      .store_push           (store_push),
      .store_space          (store_space),
      .store_c_row          (store_c_row),
      .store_c_col          (store_c_col),
      .store_rows           (store_rows),
      .store_row_bytes      (store_row_bytes),
      .store_half           (store_half),
      .finished             (tiles_finished),
      .quiet                (issue_quiet),
      .tile_held            (tile_held),
      .all_started          (all_started),
      .unstarted            (unstarted),
      .pos_tiles            (pos_tiles),
      .pos_nblk             (pos_nblk),
      .pos_mblk             (pos_mblk),
      .pos_kc               (pos_kc),
      .pos_mt               (pos_mt),
      .pos_nt               (pos_nt),
      .skipping             (skipping)
  );

  // output block stores, bias and scale loads
  mar_seq_out #(
      .STREAM_VEC  (StreamVec),
      .STREAM_STORE(StreamStore),
      .INST        (INST)
  ) u_out (
      .clk                  (clk),
      .rst_n                (rst_n),
      .start                (start),
      .halt                 (halt),
      .stop_quiet           (stop_q && flushed_q && issue_quiet),
      .ctx                  (job_q.ctx),
      .n                    (start_n_rem),
      .nb_cols              (nb_cols_q),
      .bias_en              (job_q.bias_en),
      .scale_en             (job_q.scale_en),
      .bias_addr            (start_bias),
      .scale_addr           (start_scale),
      .vec_ext_step         (vec_ext_step_q),
      .c_stride             (job_q.c_stride),
      .out_row_lines        (out_row_lines),
      .out0_line            (out0_line_q),
      .out1_line            (out1_line_q),
      .bias_line            (bias_line_q),
      .scale_line           (scale_line_q),
      .dma_quiet            (dma_quiet),
      .store_push           (store_push),
      .store_space          (store_space),
      .store_c_row          (store_c_row),
      .store_c_col          (store_c_col),
      .store_rows           (store_rows),
      .store_row_bytes      (store_row_bytes),
      .store_half           (store_half),
      .post_head_block_first(post_head_block_first),
      .post_head_nblk_first (post_head_nblk_first),
      .post_head_half       (post_head_half),
      .post_gate            (post_gate),
      .block_first_sent     (block_first_sent),
      .nblk_first_sent      (nblk_first_sent),
      .block_posted         (block_posted),
      .nblk_posted          (nblk_posted),
      .vec_done             (vec_done),
      .store_done           (store_done),
      .done_half            (dma_done.tag[0]),
      .store_valid          (store_valid),
      .store_ready          (store_ready),
      .store_cmd            (store_cmd),
      .vec_valid            (vec_valid),
      .vec_ready            (vec_ready),
      .vec_cmd              (vec_cmd),
      .vec_first_done       (vec_first_done),
      .quiet                (out_quiet)
  );

  // DMA command register, stores first
  assign store_ready = !dma_cmd_valid_q && !halt && store_valid;
  assign vec_ready   = !dma_cmd_valid_q && !halt && !store_valid && vec_valid;
  assign load_ready  = !dma_cmd_valid_q && !halt && !store_valid && !vec_valid && load_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_cmd_valid_q <= 1'b0;
      outstanding_q   <= '0;
    end else begin
      if (store_ready || vec_ready || load_ready) dma_cmd_valid_q <= 1'b1;
      else if (dma_cmd_ready) dma_cmd_valid_q <= 1'b0;
      outstanding_q <= outstanding_q + OutstandingW'(dma_cmd_valid_q && dma_cmd_ready) -
          OutstandingW'(dma_done_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (store_ready) dma_cmd_q <= store_cmd;
    else if (vec_ready) dma_cmd_q <= vec_cmd;
    else if (load_ready) dma_cmd_q <= load_cmd;
  end

  assign dma_cmd_valid = dma_cmd_valid_q;
  assign dma_cmd = dma_cmd_q;

  // tile command
  always_comb begin
    tile.a_base.half = 1'b0;
    tile.a_base.line = tile_a_line;
    tile.a_kmajor = !job_q.trans_a;
    tile.a_row_lines = job_q.trans_a ? SPAD_LINE_W'(1) : kc_lines;
    tile.b_base.half = 1'b1;
    tile.b_base.line = tile_b_line;
    tile.b_kmajor = job_q.trans_b;
    tile.b_row_lines = job_q.trans_b ? kc_lines : SPAD_LINE_W'(1);
    tile.k_len = tile_k_len;
    tile.m_valid = tile_m_valid;
    tile.n_valid = tile_n_valid;
    tile.mode = mode_q;
    tile.fmt_a = job_q.fmt_a;
    tile.fmt_b = job_q.fmt_b;
    tile.shape = job_q.shape;
    tile.a_release = tile_a_release;
    tile.b_release = tile_b_release;
    tile.tag = tile_tag;
  end

  assign tile_boundary = tile_valid && tile_ready;

  // post command
  always_comb begin
    post_cmd.out_base.half = 1'b0;
    post_cmd.out_base.line = post_out_line;
    post_cmd.out_row_lines = out_row_lines;
    post_cmd.m_valid = post_m_valid;
    post_cmd.n_valid = post_n_valid;
    post_cmd.fmt_out = job_q.fmt_out;
    post_cmd.acc_fp = mode_q == MODE_FP8;
    post_cmd.out_line_offset = post_out_offset;
    post_cmd.psum_in = post_psum_in;
    post_cmd.psum_out = post_psum_out;
    post_cmd.psum_base.half = 1'b0;
    post_cmd.psum_base.line = post_psum_line;
    post_cmd.psum_row_lines = psum_row_lines;
    post_cmd.vec_line_offset = post_vec_offset;
    post_cmd.relu = job_q.relu;
    post_cmd.clamp_en = job_q.clamp_en;
    post_cmd.clamp_min = job_q.clamp_min;
    post_cmd.clamp_max = job_q.clamp_max;
    // partial-sum tiles take no vectors, so they never read the lanes
    post_cmd.bias_en = job_q.bias_en && !post_psum_out;
    post_cmd.scale_en = job_q.scale_en && !post_psum_out;
    post_cmd.lane_load = post_lane_load;
    post_cmd.bias_base.half = 1'b0;
    post_cmd.bias_base.line = post_bias_line;
    post_cmd.scale_base.half = 1'b0;
    post_cmd.scale_base.line = post_scale_line;
    post_cmd.tag = post_tag;
  end

  // resume record: tiles started so far and the position of the next one
  always_ff @(posedge clk) begin
    if (finish) begin
      resume_wr_q.valid <= 1'b1;
      resume_wr_q.desc_idx <= job_q.desc_idx;
      resume_wr_q.tile <= pos_tiles;
      // a job stopped before it passed its saved tile keeps that tile
      resume_wr_q.n_block <= skipping ? rs_nblk : pos_nblk;
      resume_wr_q.m_block <= skipping ? rs_mblk : pos_mblk;
      resume_wr_q.k_chunk <= skipping ? rs_kc : pos_kc;
      resume_wr_q.m_tile <= skipping ? rs_mt : pos_mt;
      resume_wr_q.n_tile <= skipping ? rs_nt : pos_nt;
    end
  end

  assign resume_wr_valid = resume_wr_valid_q;
  assign resume_wr_ctx   = done_q.ctx;
  assign resume_wr       = resume_wr_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_cmd_valid && !dma_cmd_ready |=> dma_cmd_valid && $stable(
      dma_cmd
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      tile_valid && !tile_ready && !withdraw |=> (tile_valid || withdraw) && $stable(
      tile
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      post_valid && !post_ready |=> post_valid && $stable(
      post_cmd
  ));
  assert property (@(posedge clk) disable iff (!rst_n) dma_done_valid |-> outstanding_q != '0);
  assert property (@(posedge clk) disable iff (!rst_n) job_ready |-> idle || standby_q);
  assert property (@(posedge clk) disable iff (!rst_n) !(take_pre && (take_fresh || take_match)));

  // the tile channel
  assert property (@(posedge clk) disable iff (!rst_n) tile_valid |-> front);
  assert property (@(posedge clk) disable iff (!rst_n) feed_flush_req |-> front);
  assert property (@(posedge clk) disable iff (!rst_n) (idle || standby_q) |-> !front);
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      front
  ) |-> $past(
      job_valid && job_ready
  ));
  assert property (@(posedge clk) disable iff (!rst_n) $fell(front) |-> $past(front_end));
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> !front);

  // standby
  assert property (@(posedge clk) disable iff (!rst_n) standby_q |-> !tile_valid && !post_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
      standby_q && dma_cmd_valid |-> dma_cmd.op == DMA_LOAD);
  assert property (@(posedge clk) disable iff (!rst_n) pre_loaded |-> pre_held && !drop_q);
  assert property (@(posedge clk) disable iff (!rst_n) drop_q |-> standby_q && !done_valid);
  assert property (@(posedge clk) disable iff (!rst_n) drop_q |=> !load_valid && !vec_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
      (tile_valid || post_valid || dma_cmd_valid) |-> state_q == SEQ_RUN);
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> quad_want == '0);
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> outstanding_q == '0);
  assert property (@(posedge clk) disable iff (!rst_n) state_q == SEQ_RUN |-> layout_q.fits);
  assert property (@(posedge clk) disable iff (!rst_n)
      halt |=> !(store_valid || vec_valid || load_valid));
  assert property (@(posedge clk) disable iff (!rst_n) resume_wr_valid |-> done_valid);
  assert property (@(posedge clk) disable iff (!rst_n) stop_q && !halt |=> !load_valid);
  assert property (@(posedge clk) disable iff (!rst_n) feed_flush_done |-> feed_flush_req);
  assert property (@(posedge clk) disable iff (!rst_n)
      feed_flush_req && !feed_flush_done |=> feed_flush_req);
  assert property (@(posedge clk) disable iff (!rst_n) withdraw |-> !tile_valid);
  // a tile dispatched in the cycle the request arrives is still presented
  assert property (@(posedge clk) disable iff (!rst_n) state_q == SEQ_RUN && $past(
      stop_q
  ) |-> !(tile_valid && !$past(
      tile_valid
  )));
`endif

endmodule
