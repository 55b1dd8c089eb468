module mar_seq_dual
  import mar_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    localparam int unsigned NumCtx = CFG.NUM_CTX
) (
    input logic clk,
    input logic rst_n,

    // jobs from mar_cmd
    input  logic                         job_valid,
    output logic                         job_ready,
    input  mar_gemm_t                    job,
    output logic                         done_valid,
    output mar_job_done_t                done,
    // every instance idle, with no standby job held and no done owed
    output logic                         idle,
    // no job holds the tile channel and an instance can take the next job
    output logic                         free,
    // per context, an instance holds its job, its standby or the loads of a dropped standby
    output logic          [NumCtx-1:0]   ctx_busy,
    // the job that held the tile channel left it and starts no further tile
    output logic                         stop_valid,
    // first tile start of a job
    output logic                         start_valid,
    output logic          [CTX_ID_W-1:0] start_ctx,

    // preemption of the job that holds the tile channel
    input  logic                       preempt_req,
    // per context: abort its dispatched job, with BUDGET_ABORT where abort_budget is set, else
    // SW_ABORT; held from the request until the job's done
    input  logic        [  NumCtx-1:0] abort_pend,
    input  logic        [  NumCtx-1:0] abort_budget,
    // a register ABORT of any context, which drops a standby job of that context
    input  logic                       ctx_abort_valid,
    input  logic        [CTX_ID_W-1:0] ctx_abort_ctx,
    output logic                       tile_boundary,
    output logic                       resume_wr_valid,
    output logic        [CTX_ID_W-1:0] resume_wr_ctx,
    output mar_resume_t                resume_wr,

    // the scheduler's standby context, and whether it would preempt the running job
    input logic                standby_valid,
    input logic [CTX_ID_W-1:0] standby_ctx,
    input logic                standby_preempt,
    // ENABLE of every context, since a standby of a disabled context is dropped
    input logic [  NumCtx-1:0] ctx_enable,

    // standby job, whose first tile is loaded ahead
    input  logic      pre_valid,
    output logic      pre_ready,
    input  mar_gemm_t pre_job,

    // tiles that the feed holds are dropped at a preemption
    output logic                   feed_flush_req,
    input  logic                   feed_flush_done,
    input  logic [FLUSH_CNT_W-1:0] feed_flush_dropped,
    input  logic                   feed_start_valid,
    input  logic [      TAG_W-1:0] feed_start_tag,

    // DMA, low-priority port
    output logic                          dma_cmd_valid,
    input  logic                          dma_cmd_ready,
    output mar_dma_cmd_t                  dma_cmd,
    // per instance: its commands are cancelled, so the DMA discards the one offered and
    // reports its accepted ones that have issued no burst as done with error
    output logic          [SEQ_INSTS-1:0] dma_cancel,
    input  logic                          dma_done_valid,
    input  mar_dma_done_t                 dma_done,
    // per instance, an error response to one of its commands ahead of the command's done
    input  logic          [SEQ_INSTS-1:0] dma_error,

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
    input  logic [QUADS-1:0] quad_on,
    // quadrants whose power switch failed, which retire every job that needs one
    input  logic [QUADS-1:0] quad_failed
);

  localparam int unsigned Insts = SEQ_INSTS;
  // every instance holds at most four tiles between start and post command
  localparam int unsigned OrderDepth = 16;
  localparam int unsigned OrderCountW = $clog2(OrderDepth + 1);

  typedef logic [Insts-1:0] inst_mask_t;

  // per instance
  inst_mask_t                      seq_job_valid;
  inst_mask_t                      seq_job_ready;
  inst_mask_t                      seq_done_valid;
  mar_job_done_t                   seq_done          [Insts];
  inst_mask_t                      seq_idle;
  inst_mask_t                      seq_front;
  inst_mask_t                      seq_preempt;
  inst_mask_t                      seq_abort;
  mar_status_e                     seq_abort_status  [Insts];
  inst_mask_t                      seq_tile_boundary;
  inst_mask_t                      seq_resume_valid;
  inst_mask_t                      seq_stop_resume;
  logic          [   CTX_ID_W-1:0] seq_resume_ctx    [Insts];
  mar_resume_t                     seq_resume        [Insts];
  inst_mask_t                      seq_pre_valid;
  inst_mask_t                      seq_pre_ready;
  inst_mask_t                      seq_pre_drop;
  inst_mask_t                      seq_pre_held;
  logic          [   CTX_ID_W-1:0] seq_ctx           [Insts];
  inst_mask_t                      seq_pre_loaded;
  inst_mask_t                      seq_flush_req;
  inst_mask_t                      seq_flush_done;
  inst_mask_t                      seq_start_valid;
  inst_mask_t                      seq_dma_valid;
  inst_mask_t                      seq_dma_ready;
  inst_mask_t                      seq_dma_cancel;
  mar_dma_cmd_t                    seq_dma_cmd       [Insts];
  inst_mask_t                      seq_dma_done;
  inst_mask_t                      seq_tile_valid;
  inst_mask_t                      seq_tile_ready;
  mar_tile_cmd_t                   seq_tile          [Insts];
  inst_mask_t                      seq_feed_done;
  inst_mask_t                      seq_post_valid;
  inst_mask_t                      seq_post_ready;
  mar_post_cmd_t                   seq_post_cmd      [Insts];
  inst_mask_t                      seq_post_done;
  logic          [      QUADS-1:0] seq_quad_want     [Insts];

  // roles
  inst_mask_t                      front_q;
  inst_mask_t                      first_q;
  inst_mask_t                      dropping_q;
  inst_mask_t                      urgent_q;
  inst_mask_t                      held;
  inst_mask_t                      match;
  inst_mask_t                      job_ctx_busy;
  inst_mask_t                      pre_ctx_busy;
  inst_mask_t                      ctx_off;
  inst_mask_t                      job_pick;
  inst_mask_t                      pre_pick;
  inst_mask_t                      drop;
  logic                            any_idle;
  logic                            any_match;
  logic                            pre_stale;
  logic                            pre_open;
  logic                            pre_room;
  logic                            job_wait_q;

  // instance numbers of tags
  mar_seq_inst_t                   start_inst;
  mar_seq_inst_t                   feed_done_inst;
  mar_seq_inst_t                   post_done_inst;
  mar_seq_inst_t                   dma_done_inst;

  // post order
  logic                            order_push_ready;
  logic                            order_valid;
  mar_seq_inst_t                   order_head;
  logic          [OrderCountW-1:0] order_count;
  logic                            post_send;

  // DMA arbitration
  inst_mask_t                      dma_urgent;
  inst_mask_t                      dma_running;
  inst_mask_t                      dma_plain;
  inst_mask_t                      dma_pick;
  inst_mask_t                      dma_grant;
  inst_mask_t                      dma_grant_q;
  inst_mask_t                      dma_last_q;
  logic                            dma_lock_q;
  logic                            dma_keep;
  logic                            dma_urgent_bit;
  logic                            dma_urgent_q;

  // dones
  inst_mask_t                      owed_q;
  mar_job_done_t                   owed_done_q       [Insts];
  inst_mask_t                      owed_pick;

  assign start_inst     = feed_start_tag[SEQ_INST_LSB+:SEQ_INST_W];
  assign feed_done_inst = feed_done_tag[SEQ_INST_LSB+:SEQ_INST_W];
  assign post_done_inst = post_done_tag[SEQ_INST_LSB+:SEQ_INST_W];
  assign dma_done_inst  = dma_done.tag[SEQ_INST_LSB+:SEQ_INST_W];

  // The vector is widened to every context number and indexed, so synthesis builds a balanced
  // mux tree. The abort and standby port paths run through it.
  function automatic logic ctx_bit(logic [NumCtx-1:0] vector, logic [CTX_ID_W-1:0] ctx);
    logic [(1 << CTX_ID_W)-1:0] wide;
    wide = (1 << CTX_ID_W)'(vector);
    return wide[ctx];
  endfunction

  function automatic inst_mask_t lowest(inst_mask_t mask);
    return mask & ~(mask - 1'b1);
  endfunction

  // standby and job placement
  always_comb begin
    any_idle  = |seq_idle;
    held      = seq_pre_held & ~dropping_q;
    // A held standby matches from the cycle after the job is first presented, and the job waits
    // for that cycle since a standby of its context counts as busy.
    match     = held & seq_job_ready & {Insts{job_wait_q}};
    any_match = |match;
    for (int i = 0; i < Insts; i++) begin
      job_ctx_busy[i] = (!seq_idle[i] && !match[i] && (seq_ctx[i] == job.ctx))
          || (seq_done_valid[i] && (seq_done[i].ctx == job.ctx))
          || (owed_q[i] && !owed_pick[i] && (owed_done_q[i].ctx == job.ctx));
      pre_ctx_busy[i] = !seq_idle[i] && (seq_ctx[i] == pre_job.ctx);
      ctx_off[i] = !ctx_bit(ctx_enable, seq_ctx[i]);
    end
    // Within a context the next job waits until the previous one has its store responses,
    // and a standby of the context that does not match is dropped first, because both load
    // into the same window. It also waits until the cycle in which the previous done is sent,
    // because abort_pend of the context is held until that done and would abort the new job.
    if (any_match) job_pick = match;
    else if (|job_ctx_busy) job_pick = '0;
    else job_pick = lowest(seq_idle);
    seq_job_valid = {Insts{job_valid}} & job_pick;

    // The scheduler names the next standby as soon as it dispatches a job, which reaches the
    // pool some cycles later. No instance is front in between, so a standby change drops a held
    // job only while one is, and a dispatched standby is not lost to the next one.
    for (int i = 0; i < Insts; i++) begin
      drop[i] = held[i] && ((standby_valid && (standby_ctx != seq_ctx[i]) && (seq_front != '0))
          || (ctx_abort_valid && (ctx_abort_ctx == seq_ctx[i]))
          || (job_valid && job_wait_q && !any_match && (job.ctx == seq_ctx[i]))
          || (job_valid && (job_wait_q || (job.ctx != seq_ctx[i])) && !any_match && !any_idle
              && !urgent_q[i])
          || ctx_off[i]);
    end
    seq_pre_drop = drop;

    // An offer that is no longer the standby, or whose context has a job here, is taken and
    // discarded, so that mar_cmd offers the head again once it is the standby. An offer whose
    // context is still being dropped waits, since its loads and the dropped ones share a window.
    pre_stale = (standby_valid && (standby_ctx != pre_job.ctx))
        || (|(pre_ctx_busy & ~dropping_q))
        || (job_valid && (job.ctx == pre_job.ctx))
        || (ctx_abort_valid && (ctx_abort_ctx == pre_job.ctx))
        || (!ctx_bit(ctx_enable, pre_job.ctx));
    // A job that waits keeps the idle instances. A new offer also waits while another standby
    // is held and not yet dropped, which happens between a dispatch and its acceptance, when a
    // standby change does not drop the held job.
    if (pre_stale || (|(pre_ctx_busy & dropping_q)) || (|held)
        || (job_valid && !(|(seq_job_valid & seq_job_ready)))) begin
      pre_pick = '0;
    end else begin
      pre_pick = lowest(seq_idle & ~job_pick);
    end
    seq_pre_valid = {Insts{pre_valid}} & pre_pick;

    // The take of an offer is formed again without job_ready, because the path from job through
    // the placement and job_ready does not fit between the port delays. With no standby held,
    // the lowest idle instance is kept for job unless its context is busy, and then an offer
    // needs a second idle instance. Otherwise it needs one and no job presented.
    pre_open = !pre_stale && !(|(pre_ctx_busy & dropping_q)) && !(|held);
    if (|job_ctx_busy) pre_room = !job_valid && any_idle;
    else pre_room = (seq_idle & ~lowest(seq_idle)) != '0;
  end

  assign job_ready = |(seq_job_valid & seq_job_ready);
  assign pre_ready = pre_valid && (pre_stale || (pre_open && pre_room));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_q    <= '0;
      first_q    <= '0;
      dropping_q <= '0;
      urgent_q   <= '0;
      job_wait_q <= 1'b0;
    end else begin
      front_q <= seq_front;
      job_wait_q <= job_valid && !job_ready;
      for (int i = 0; i < Insts; i++) begin
        if (seq_job_valid[i] && seq_job_ready[i]) first_q[i] <= 1'b1;
        else if (seq_start_valid[i] || seq_idle[i]) first_q[i] <= 1'b0;
        if (seq_idle[i]) dropping_q[i] <= 1'b0;
        else if (drop[i]) dropping_q[i] <= 1'b1;
        // the would-be-preemptor flag follows the scheduler while it names the context
        if (seq_pre_valid[i] && seq_pre_ready[i]) begin
          urgent_q[i] <= standby_valid && standby_preempt && (standby_ctx == pre_job.ctx);
        end else if (!seq_pre_held[i]) begin
          urgent_q[i] <= 1'b0;
        end else if (standby_valid && (standby_ctx == seq_ctx[i])) begin
          urgent_q[i] <= standby_preempt;
        end
      end
    end
  end

  // pool state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_busy <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        ctx_busy[c] <= 1'b0;
        for (int i = 0; i < Insts; i++) begin
          if (!seq_idle[i] && (seq_ctx[i] == CTX_ID_W'(c))) ctx_busy[c] <= 1'b1;
        end
      end
    end
  end

  assign idle = (&seq_idle) && (owed_q == '0) && (seq_done_valid == '0);
  assign free = (seq_front == '0) && (front_q == '0) && (any_idle || (held != '0));
  assign stop_valid = |(front_q & ~seq_front);
  assign tile_boundary = |seq_tile_boundary;

  always_comb begin
    quad_want = '0;
    for (int i = 0; i < Insts; i++) quad_want = quad_want | seq_quad_want[i];
  end

  // first tile start of each job
  assign start_valid = feed_start_valid && first_q[start_inst];
  assign start_ctx   = seq_ctx[start_inst];

  // aborts go to the instance holding the context's job, and an overrun only to a job that
  // still has a tile to start. A job that needs a failed quadrant is retired as SW_ABORT.
  always_comb begin
    for (int i = 0; i < Insts; i++) begin
      logic pend;
      logic budget;
      pend = ctx_bit(abort_pend, seq_ctx[i]);
      budget = ctx_bit(abort_budget, seq_ctx[i]);
      seq_preempt[i] = preempt_req && seq_front[i];
      seq_abort[i] = !seq_idle[i] && ((pend && (!budget || seq_front[i]))
          || (|(seq_quad_want[i] & quad_failed)));
      seq_abort_status[i] = (seq_front[i] && pend && budget) ? ST_BUDGET_ABORT : ST_SW_ABORT;
    end
  end

  // tile channel and feed progress
  always_comb begin
    tile_valid = 1'b0;
    tile = seq_tile[0];
    feed_flush_req = 1'b0;
    for (int i = 0; i < Insts; i++) begin
      if (seq_front[i]) begin
        tile_valid = seq_tile_valid[i];
        tile = seq_tile[i];
      end
      feed_flush_req = feed_flush_req || seq_flush_req[i];
      seq_tile_ready[i] = tile_ready && seq_front[i];
      seq_flush_done[i] = feed_flush_done && seq_flush_req[i];
      seq_start_valid[i] = feed_start_valid && (start_inst == mar_seq_inst_t'(i));
      seq_feed_done[i] = feed_done_valid && (feed_done_inst == mar_seq_inst_t'(i));
      seq_post_done[i] = post_done_valid && (post_done_inst == mar_seq_inst_t'(i));
      seq_dma_done[i] = dma_done_valid && (dma_done_inst == mar_seq_inst_t'(i));
    end
  end

  // post commands in tile start order across instances
  mar_fifo #(
      .data_t(mar_seq_inst_t),
      .DEPTH (OrderDepth)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(feed_start_valid),
      .push_ready(order_push_ready),
      .push_data (start_inst),
      .pop_valid (order_valid),
      .pop_ready (post_send),
      .pop_data  (order_head),
      .count     (order_count)
  );

  always_comb begin
    post_valid = 1'b0;
    post_cmd   = seq_post_cmd[0];
    for (int i = 0; i < Insts; i++) begin
      if (order_head == mar_seq_inst_t'(i)) begin
        post_valid = order_valid && seq_post_valid[i];
        post_cmd   = seq_post_cmd[i];
      end
      seq_post_ready[i] = post_ready && order_valid && (order_head == mar_seq_inst_t'(i));
    end
  end

  assign post_send = post_valid && post_ready;

  // DMA low port: loads of a would-be preemptor first, then the dispatched jobs in turn, and a
  // plain standby only when no dispatched job has a command waiting. A granted command is held
  // until the DMA takes it, unless it is plain and an urgent load is waiting, which the DMA lets
  // take its place. A cancelled instance is never granted, and its command is discarded here,
  // or by the DMA if it was granted before the cancel.
  always_comb begin
    dma_urgent  = seq_dma_valid & held & urgent_q & ~seq_dma_cancel;
    dma_plain   = seq_dma_valid & seq_pre_held & ~dma_urgent & ~seq_dma_cancel;
    dma_running = seq_dma_valid & ~seq_pre_held & ~seq_dma_cancel;
    if (dma_urgent != '0) begin
      dma_pick = lowest(dma_urgent);
    end else if (dma_running != '0) begin
      // turn by turn, starting above the last grant
      dma_pick = lowest(dma_running & ~((dma_last_q << 1) - 1'b1));
      if (dma_pick == '0) dma_pick = lowest(dma_running);
    end else if ((seq_front & first_q) == '0) begin
      dma_pick = lowest(dma_plain);
    end else begin
      dma_pick = '0;
    end
    dma_keep = dma_lock_q && (dma_urgent_q || (dma_urgent == '0));
    dma_grant = dma_keep ? dma_grant_q : dma_pick;
    dma_cmd_valid = |(dma_grant & seq_dma_valid);
    dma_cmd = seq_dma_cmd[0];
    dma_urgent_bit = 1'b0;
    for (int i = 0; i < Insts; i++) begin
      if (dma_grant[i]) begin
        dma_cmd = seq_dma_cmd[i];
        dma_urgent_bit = dma_urgent[i] && (seq_dma_cmd[i].op == DMA_LOAD);
      end
    end
    // the flag of a waiting command stays as granted, although the standby can be dispatched
    dma_cmd.urgent = dma_keep ? dma_urgent_q : dma_urgent_bit;
  end

  // Kept out of the block above, because dma_cmd_ready depends on dma_cmd inside mar_dma, and
  // a simulator that orders the block as a whole would see a combinational loop.
  assign seq_dma_ready = (dma_grant & {Insts{dma_cmd_ready}}) | (seq_dma_cancel & ~dma_grant);
  assign dma_cancel = seq_dma_cancel;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_lock_q   <= 1'b0;
      dma_grant_q  <= '0;
      dma_last_q   <= '0;
      dma_urgent_q <= 1'b0;
    end else begin
      dma_lock_q   <= dma_cmd_valid && !dma_cmd_ready;
      dma_grant_q  <= dma_grant;
      dma_urgent_q <= dma_cmd.urgent;
      if (dma_cmd_valid && dma_cmd_ready && ((dma_grant & ~seq_pre_held) != '0)) begin
        dma_last_q <= dma_grant;
      end
    end
  end

  // dones leave one per cycle, since mar_cmd takes one a cycle without a ready
  always_comb begin
    owed_pick = lowest(owed_q);
    done_valid = (owed_q != '0);
    done = owed_done_q[0];
    for (int i = 0; i < Insts; i++) begin
      if (owed_pick[i]) done = owed_done_q[i];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) owed_q <= '0;
    else owed_q <= (owed_q & ~owed_pick) | seq_done_valid;
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < Insts; i++) begin
      if (seq_done_valid[i]) owed_done_q[i] <= seq_done[i];
    end
  end

  // the resume point is written when the preempted job leaves the tile channel
  always_comb begin
    resume_wr_valid = |seq_stop_resume;
    resume_wr_ctx = seq_ctx[0];
    resume_wr = seq_resume[0];
    for (int i = 0; i < Insts; i++) begin
      if (seq_stop_resume[i]) begin
        resume_wr_ctx = seq_ctx[i];
        resume_wr = seq_resume[i];
      end
    end
  end

  for (genvar i = 0; i < Insts; i++) begin : g_seq
    // the resume point is written at the stop rather than at the done
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_outputs;
    assign unused_outputs = seq_pre_loaded[i] || seq_resume_valid[i] || (|seq_resume_ctx[i]);
    /* verilator lint_on UNUSEDSIGNAL */

    mar_seq #(
        .CFG (CFG),
        .INST(mar_seq_inst_t'(i))
    ) u_seq (
        .clk               (clk),
        .rst_n             (rst_n),
        .job_valid         (seq_job_valid[i]),
        .job_ready         (seq_job_ready[i]),
        .job               (job),
        .done_valid        (seq_done_valid[i]),
        .done              (seq_done[i]),
        .idle              (seq_idle[i]),
        .front             (seq_front[i]),
        .preempt_req       (seq_preempt[i]),
        .abort_req         (seq_abort[i]),
        .abort_status      (seq_abort_status[i]),
        .tile_boundary     (seq_tile_boundary[i]),
        .resume_wr_valid   (seq_resume_valid[i]),
        .resume_wr_ctx     (seq_resume_ctx[i]),
        .resume_wr         (seq_resume[i]),
        .stop_resume_valid (seq_stop_resume[i]),
        .pre_valid         (seq_pre_valid[i]),
        .pre_ready         (seq_pre_ready[i]),
        .pre_job           (pre_job),
        .pre_drop          (seq_pre_drop[i]),
        .pre_held          (seq_pre_held[i]),
        .pre_ctx           (seq_ctx[i]),
        .pre_loaded        (seq_pre_loaded[i]),
        .feed_flush_req    (seq_flush_req[i]),
        .feed_flush_done   (seq_flush_done[i]),
        .feed_flush_dropped(feed_flush_dropped),
        .feed_start_valid  (seq_start_valid[i]),
        .feed_start_tag    (feed_start_tag),
        .dma_cmd_valid     (seq_dma_valid[i]),
        .dma_cmd_ready     (seq_dma_ready[i]),
        .dma_cmd           (seq_dma_cmd[i]),
        .dma_cancel        (seq_dma_cancel[i]),
        .dma_done_valid    (seq_dma_done[i]),
        .dma_done          (dma_done),
        .dma_error         (dma_error[i]),
        .tile_valid        (seq_tile_valid[i]),
        .tile_ready        (seq_tile_ready[i]),
        .tile              (seq_tile[i]),
        .feed_done_valid   (seq_feed_done[i]),
        .feed_done_tag     (feed_done_tag),
        .post_valid        (seq_post_valid[i]),
        .post_ready        (seq_post_ready[i]),
        .post_cmd          (seq_post_cmd[i]),
        .post_done_valid   (seq_post_done[i]),
        .post_done_tag     (post_done_tag),
        .quad_want         (seq_quad_want[i]),
        .quad_on           (quad_on)
    );
  end

`ifndef SYNTHESIS
  // roles
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(seq_front));
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(seq_flush_req));
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(held));
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(seq_job_valid & seq_job_ready));
  assert property (@(posedge clk) disable iff (!rst_n) !(|(seq_job_valid & seq_pre_valid)));
  // the offer is taken exactly when the picked instance takes it
  assert property (@(posedge clk) disable iff (!rst_n)
      pre_valid && !pre_stale |-> pre_ready == (|(seq_pre_valid & seq_pre_ready)));
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_pre_ready == (seq_idle & ~seq_job_valid));
  assert property (@(posedge clk) disable iff (!rst_n) (seq_idle & ~seq_job_ready) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) (seq_tile_valid & ~seq_front) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) (seq_flush_req & ~seq_front) == '0);
  // a job never shares its context with another instance
  for (genvar i = 0; i < Insts; i++) begin : g_ctx_check
    for (genvar j = i + 1; j < Insts; j++) begin : g_pair
      assert property (@(posedge clk) disable iff (!rst_n)
          !seq_idle[i] && !seq_idle[j] && !dropping_q[i] && !dropping_q[j]
          |-> seq_ctx[i] != seq_ctx[j]);
    end
  end

  // feed and post traffic belongs to an instance that has a job
  assert property (@(posedge clk) disable iff (!rst_n)
      feed_start_valid |-> 32'(start_inst) < Insts && !seq_idle[start_inst]);
  assert property (@(posedge clk) disable iff (!rst_n)
      post_done_valid |-> 32'(post_done_inst) < Insts);
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_done_valid |-> 32'(dma_done_inst) < Insts && !seq_idle[dma_done_inst]);
  assert property (@(posedge clk) disable iff (!rst_n) feed_start_valid |-> order_push_ready);
  assert property (@(posedge clk) disable iff (!rst_n) 32'(order_count) <= 4 * Insts);

  // handshakes, where only an urgent load may replace a waiting plain command
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_cmd_valid && !dma_cmd_ready |=> dma_cmd_valid && ($stable(
      dma_cmd
  ) || (dma_cmd.urgent && !$past(
      dma_cmd.urgent
  ))));
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(dma_grant));
  // the DMA discards a command of a cancelled instance at once
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_cmd_valid && ((dma_grant & seq_dma_cancel) != '0) |-> dma_cmd_ready);
  assert property (@(posedge clk) disable iff (!rst_n)
      post_valid && !post_ready |=> post_valid && $stable(
      post_cmd
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !job_ready |=> job_valid && $stable(
      job
  ));

  // an instance owes at most one done
  assert property (@(posedge clk) disable iff (!rst_n) (owed_q & seq_done_valid) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) stop_valid |-> !free);
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(seq_stop_resume));
`endif

endmodule
