module mar_seq
  import mar_pkg::*;
  import mar_seq_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    // instance number, carried in tag[SEQ_INST_LSB] of every tile and DMA command
    parameter mar_seq_inst_t INST = '0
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
    // the resume point of a preempted job, once it has left the tile channel
    output logic                       stop_resume_valid,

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
    // the job's commands are cancelled: one taken now is discarded and gets no done, and the
    // DMA reports its accepted ones that have issued no burst as done with error
    output logic          dma_cancel,
    input  logic          dma_done_valid,
    input  mar_dma_done_t dma_done,
    // an error response to one of the job's commands, ahead of that command's done
    input  logic          dma_error,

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

  seq_state_e                        state_q;
  logic                              start;
  logic                              finish;
  logic                              error_q;
  logic                              halt;
  logic                              done_valid_q;
  mar_job_done_t                     done_q;
  logic           [       QUADS-1:0] quad_want_q;
  logic                              take_fresh;
  logic                              take_match;
  logic                              take_pre;
  logic                              job_match;
  logic                              job_same_q;
  logic                              front_q;
  logic                              front_end;

  // standby job
  logic                              standby_q;
  logic                              drop_q;
  logic                              drop_req;
  logic                              pre_loaded_q;
  logic                              pre_done;
  logic                              load_reached;
  logic                              load_counted;
  logic                              vec_first_done;

  // job and its constants
  mar_gemm_t                         job_q;
  mar_seq_const_t                    constants;
  mar_seq_start_t                    first;

  // preemption and abort
  logic                              stop_q;
  logic                              abort_q;
  mar_status_e                       abort_status_q;
  logic                              halt_load;
  logic                              withdraw;
  logic                              flushed_q;
  logic                              flush_pending;
  logic                              unstarted;
  logic                              suspend;
  logic                              resume_wr_valid_q;
  logic                              stop_resume_q;
  logic                              resume_capture;
  logic                              skipping;

  // strip loads
  logic                              load_valid;
  logic                              load_ready;
  mar_dma_cmd_t                      load_cmd;
  logic           [       DIM_W-1:0] a_loaded;
  logic           [       DIM_W-1:0] b_loaded;
  logic           [       DIM_W-1:0] a_released;
  logic           [       DIM_W-1:0] b_released;

  // tiles
  logic                              post_head_block_first;
  logic                              post_head_nblk_first;
  logic                              post_head_half;
  logic                              post_gate;
  logic                              block_first_sent;
  logic                              nblk_first_sent;
  logic                              block_posted;
  logic                              nblk_posted;
  logic                              tiles_finished;
  logic                              issue_quiet;
  logic                              tile_held;
  logic                              all_started;

  // output blocks and vectors
  logic                              store_push;
  logic                              store_space;
  logic           [      ADDR_W-1:0] store_c_row;
  logic           [      ADDR_W-1:0] store_c_col;
  logic           [       DIM_W-1:0] store_rows;
  logic           [       DIM_W-1:0] store_row_bytes;
  logic                              store_half;
  logic                              store_valid;
  logic                              store_ready;
  mar_dma_cmd_t                      store_cmd;
  logic                              vec_valid;
  logic                              vec_ready;
  mar_dma_cmd_t                      vec_cmd;
  logic                              out_quiet;

  // DMA port
  logic                              dma_cmd_valid_q;
  mar_dma_cmd_t                      dma_cmd_q;
  logic           [OutstandingW-1:0] outstanding_q;
  logic                              dma_quiet;
  logic           [             1:0] done_stream;
  logic                              a_done;
  logic                              b_done;
  logic                              vec_done;
  logic                              store_done;

  // job control
  assign halt = error_q || abort_q || drop_q || (state_q != SEQ_RUN);
  assign halt_load = halt || stop_q;
  assign withdraw = stop_q || abort_q || error_q;
  assign dma_quiet = (outstanding_q == '0) && !dma_cmd_valid_q;
  // A budget overrun lets the job's transfers finish, so only a drop and a software abort cancel.
  assign dma_cancel = (state_q == SEQ_RUN)
      && (drop_q || (abort_q && (abort_status_q == ST_SW_ABORT)));

  // Fresh and standby jobs are taken when idle, and a held job continues on a match. The match
  // is registered off the wide compare, so it holds for a job presented since the previous cycle.
  assign job_match = standby_q && !drop_q && job_same_q;
  assign job_ready = (state_q == SEQ_IDLE) || job_match;
  assign pre_ready = (state_q == SEQ_IDLE) && !job_valid;
  assign take_fresh = job_valid && (state_q == SEQ_IDLE);
  assign take_match = job_valid && job_match;
  assign take_pre = pre_valid && pre_ready;
  // a drop in the cycle of a match is ignored, since the job is no longer a standby
  assign drop_req = standby_q && pre_drop && !take_match;

  // feed flush, once per job and only while it holds the tile channel
  assign feed_flush_req = front_q && (state_q == SEQ_RUN) && !flushed_q
      && (preempt_req || abort_req || stop_q || abort_q || error_q);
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

  // The resume point of a preempted job is taken when it leaves the tile channel, because its
  // context can be chosen again long before its drain and stores end. A later abort or load
  // error ends the job with a status that clears the point.
  assign resume_capture = finish || (front_end && suspend);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SEQ_IDLE;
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
      stop_resume_q <= 1'b0;
      flushed_q <= 1'b0;
    end else begin
      stop_resume_q <= front_end && suspend;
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
          // nothing is in flight before the walks start
          if (drop_q || drop_req) begin
            state_q   <= SEQ_IDLE;
            standby_q <= 1'b0;
            drop_q    <= 1'b0;
          end else if (start) begin
            state_q <= SEQ_RUN;
            quad_want_q <= constants.quad_need;
          end
        end
        SEQ_RUN: begin
          if (dma_error || (dma_done_valid && dma_done.error)) error_q <= 1'b1;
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) job_same_q <= 1'b0;
    else job_same_q <= standby_q && (job == job_q);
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

  // job constants and the first visit, over the setup cycles
  mar_seq_setup #(
      .CFG(CFG)
  ) u_setup (
      .clk   (clk),
      .rst_n (rst_n),
      .idle  (state_q == SEQ_IDLE),
      .enter (take_fresh || take_pre),
      .active(state_q == SEQ_SETUP),
      .job   (job_q),
      .start (start),
      .constants   (constants),
      .first (first)
  );

  // completions by tag stream
  assign done_stream = dma_done.tag[SEQ_INST_LSB-1-:2];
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
      .limit_mt     (first.mt),
      .limit_nt     (first.nt),
      .reached      (load_reached),
      .counted      (load_counted),
      .ctx          (job_q.ctx),
      .m            (job_q.m),
      .mb           (job_q.mb),
      .nb           (job_q.nb),
      .tile_rows    (constants.tile_rows),
      .tile_cols    (constants.tile_cols),
      .mb_rows      (constants.mb_rows),
      .nb_cols      (constants.nb_cols),
      .trans_a      (job_q.trans_a),
      .trans_b      (job_q.trans_b),
      .a_int4       (constants.a_int4),
      .b_int4       (constants.b_int4),
      .k            (job_q.k),
      .kc_eff       (constants.kc_eff),
      .kc_lines     (constants.kc_lines),
      .a_addr       (job_q.a_addr),
      .a_stride     (job_q.a_stride),
      .a_step       (constants.a_step),
      .a_kstride    (constants.a_kstride),
      .b_stride     (job_q.b_stride),
      .b_step       (constants.b_step),
      .b_kstride    (constants.b_kstride),
      .a_strip_lines(constants.a_strip_lines),
      .b_strip_lines(constants.b_strip_lines),
      .a0_line      (job_q.win_base),
      .a1_line      (constants.a1_line),
      .b_line       (job_q.win_base),
      .start_nblk   (first.nblk),
      .start_mblk   (first.mblk),
      .start_kc     (first.kc),
      .start_k_first(first.k_first),
      .start_m_rem  (first.m_rem),
      .start_n_rem  (first.n_rem),
      .start_a_ext  (first.a_ext),
      .start_a_kaddr(first.a_kaddr),
      .start_b_ext  (first.b_ext),
      .start_b_kaddr(first.b_kaddr),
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
      .enter                (take_fresh || take_pre),
      .start                (start),
      .halt                 (halt),
      .stop                 (stop_q),
      .hold                 (standby_q),
      .withdraw             (withdraw),
      .finish               (resume_capture),
      .job                  (job_q),
      .constants            (constants),
      .first                (first),
      .a_loaded             (a_loaded),
      .b_loaded             (b_loaded),
      .a_released           (a_released),
      .b_released           (b_released),
      .quad_on              (quad_on),
      .tile_valid           (tile_valid),
      .tile_ready           (tile_ready),
      .tile                 (tile),
      .feed_done_valid      (feed_done_valid),
      .feed_done_tag        (feed_done_tag),
      .feed_start_valid     (feed_start_valid),
      .feed_start_tag       (feed_start_tag),
      .flush_done           (feed_flush_done),
      .flush_dropped        (feed_flush_dropped),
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
      .resume               (resume_wr),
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
      .n                    (first.n_rem),
      .nb_cols              (constants.nb_cols),
      .bias_en              (job_q.bias_en),
      .scale_en             (job_q.scale_en),
      .bias_addr            (first.bias),
      .scale_addr           (first.scale),
      .vec_ext_step         (constants.vec_ext_step),
      .c_stride             (job_q.c_stride),
      .out_row_lines        (constants.out_row_lines),
      .out0_line            (constants.out0_line),
      .out1_line            (constants.out1_line),
      .bias_line            (constants.bias_line),
      .scale_line           (constants.scale_line),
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
      outstanding_q <= outstanding_q
          + OutstandingW'(dma_cmd_valid_q && dma_cmd_ready && !dma_cancel)
          - OutstandingW'(dma_done_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (store_ready) dma_cmd_q <= store_cmd;
    else if (vec_ready) dma_cmd_q <= vec_cmd;
    else if (load_ready) dma_cmd_q <= load_cmd;
  end

  assign dma_cmd_valid = dma_cmd_valid_q;
  assign dma_cmd = dma_cmd_q;

  assign tile_boundary = tile_valid && tile_ready;

  assign resume_wr_valid = resume_wr_valid_q;
  assign stop_resume_valid = stop_resume_q;
  assign resume_wr_ctx = done_q.ctx;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_cmd_valid && !dma_cmd_ready |=> dma_cmd_valid && $stable(
      dma_cmd
  ));
  assert property (@(posedge clk) disable iff (!rst_n) dma_done_valid |-> outstanding_q != '0);
  // a cancelled command is taken at once and none follows
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_cancel && dma_cmd_valid |-> dma_cmd_ready);
  assert property (@(posedge clk) disable iff (!rst_n) dma_cancel |=> !dma_cmd_valid);
  assert property (@(posedge clk) disable iff (!rst_n) job_ready |-> idle || standby_q);
  assert property (@(posedge clk) disable iff (!rst_n) take_match |-> job == job_q);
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
  assert property (@(posedge clk) disable iff (!rst_n)
      halt |=> !(store_valid || vec_valid || load_valid));
  assert property (@(posedge clk) disable iff (!rst_n) resume_wr_valid |-> done_valid);
  assert property (@(posedge clk) disable iff (!rst_n) stop_resume_valid |-> !front && stop_q);
  assert property (@(posedge clk) disable iff (!rst_n) stop_q && !halt |=> !load_valid);
  assert property (@(posedge clk) disable iff (!rst_n) feed_flush_done |-> feed_flush_req);
  assert property (@(posedge clk) disable iff (!rst_n)
      feed_flush_req && !feed_flush_done |=> feed_flush_req);
  // a tile dispatched in the cycle the request arrives is still presented
  assert property (@(posedge clk) disable iff (!rst_n) state_q == SEQ_RUN && $past(
      stop_q
  ) |-> !(tile_valid && !$past(
      tile_valid
  )));
`endif

endmodule
