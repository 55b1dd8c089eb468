module mar_seq_dual
  import mar_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    localparam int unsigned NumCtx = CFG.NUM_CTX
) (
    input logic clk,
    input logic rst_n,

    // jobs from mar_cmd
    input  logic          job_valid,
    output logic          job_ready,
    input  mar_gemm_t     job,
    output logic          done_valid,
    output mar_job_done_t done,
    // both instances idle, with no standby job held
    output logic          idle,
    // no job holds the tile channel and an instance can take the next job
    output logic          free,
    // the job that held the tile channel left it and starts no further tile
    output logic          stop_valid,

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

    // standby loads of a would-be preemptor
    input  logic                   pre_valid,
    output logic                   pre_ready,
    input  mar_gemm_t              pre_job,
    output logic      [NumCtx-1:0] ctx_preloaded,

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

  localparam int unsigned Insts = 2;
  localparam int unsigned OrderDepth = 8;
  localparam int unsigned OrderCountW = $clog2(OrderDepth + 1);

  // instance outputs
  logic          [      Insts-1:0] seq_idle;
  logic          [      Insts-1:0] seq_front;
  logic          [      Insts-1:0] seq_job_ready;
  logic          [      Insts-1:0] seq_done_valid;
  mar_job_done_t                   seq_done            [Insts];
  logic          [      Insts-1:0] seq_tile_boundary;
  logic          [      Insts-1:0] seq_resume_valid;
  logic          [   CTX_ID_W-1:0] seq_resume_ctx      [Insts];
  mar_resume_t                     seq_resume          [Insts];
  logic          [      Insts-1:0] seq_pre_ready;
  logic          [      Insts-1:0] seq_pre_held;
  logic          [   CTX_ID_W-1:0] seq_pre_ctx         [Insts];
  logic          [      Insts-1:0] seq_pre_loaded;
  logic          [      Insts-1:0] seq_flush_req;
  logic          [      Insts-1:0] seq_dma_valid;
  mar_dma_cmd_t                    seq_dma_cmd         [Insts];
  logic          [      Insts-1:0] seq_tile_valid;
  mar_tile_cmd_t                   seq_tile            [Insts];
  logic          [      Insts-1:0] seq_post_valid;
  mar_post_cmd_t                   seq_post_cmd        [Insts];
  logic          [      QUADS-1:0] seq_quad_want       [Insts];

  // instance inputs
  logic          [      Insts-1:0] seq_job_valid;
  logic          [      Insts-1:0] seq_pre_valid;
  logic          [      Insts-1:0] seq_pre_drop;
  logic          [      Insts-1:0] seq_preempt;
  logic          [      Insts-1:0] seq_abort;
  mar_status_e                     seq_abort_status    [Insts];
  logic          [      Insts-1:0] seq_flush_done;
  logic          [      Insts-1:0] seq_start_valid;
  logic          [      Insts-1:0] seq_dma_ready;
  logic          [      Insts-1:0] seq_dma_done_valid;
  logic          [      Insts-1:0] seq_tile_ready;
  logic          [      Insts-1:0] seq_feed_done_valid;
  logic          [      Insts-1:0] seq_post_ready;
  logic          [      Insts-1:0] seq_post_done_valid;

  // dispatched jobs and standby claims
  logic          [      Insts-1:0] busy_q;
  logic          [   CTX_ID_W-1:0] busy_ctx_q          [Insts];
  logic          [      Insts-1:0] dropping_q;
  logic          [   CTX_ID_W-1:0] drop_ctx_q          [Insts];
  logic          [      Insts-1:0] claim;
  logic          [   CTX_ID_W-1:0] claim_ctx           [Insts];
  logic          [      Insts-1:0] open;
  logic          [      Insts-1:0] drop_set;

  // job routing
  logic          [      Insts-1:0] job_hit;
  logic          [      Insts-1:0] job_hold;
  logic                            job_target_valid;
  logic                            job_target;
  logic          [      Insts-1:0] job_take;
  logic          [      Insts-1:0] mismatch_drop;
  logic          [      Insts-1:0] evict_drop;
  logic          [      Insts-1:0] abort_drop;
  logic                            evict;
  logic                            evict_target;

  // standby routing
  logic                            pre_discard;
  logic                            pre_wait;
  logic          [      Insts-1:0] pre_open;
  logic                            pre_target_valid;
  logic                            pre_target;

  // post order, DMA port and done merge
  logic                            order_ready;
  logic                            order_valid;
  logic                            order_head;
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [OrderCountW-1:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [      Insts-1:0] front_q;
  logic          [      Insts-1:0] dma_standby;
  logic          [      Insts-1:0] dma_defer;
  logic          [      Insts-1:0] dma_req;
  logic                            dma_pick;
  logic                            dma_grant;
  logic                            dma_lock_q;
  logic                            dma_grant_q;
  logic                            dma_last_q;
  logic                            tile_sel;
  logic                            hold_valid_q;
  mar_job_done_t                   hold_done_q;
  logic                            hold_resume_valid_q;
  logic          [   CTX_ID_W-1:0] hold_resume_ctx_q;
  mar_resume_t                     hold_resume_q;
  logic                            done_sel;

  for (genvar i = 0; i < Insts; i++) begin : g_inst
    mar_seq #(
        .CFG (CFG),
        .INST(1'(i))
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
        .pre_valid         (seq_pre_valid[i]),
        .pre_ready         (seq_pre_ready[i]),
        .pre_job           (pre_job),
        .pre_drop          (seq_pre_drop[i]),
        .pre_held          (seq_pre_held[i]),
        .pre_ctx           (seq_pre_ctx[i]),
        .pre_loaded        (seq_pre_loaded[i]),
        .feed_flush_req    (seq_flush_req[i]),
        .feed_flush_done   (seq_flush_done[i]),
        .feed_flush_dropped(feed_flush_dropped),
        .feed_start_valid  (seq_start_valid[i]),
        .feed_start_tag    (feed_start_tag),
        .dma_cmd_valid     (seq_dma_valid[i]),
        .dma_cmd_ready     (seq_dma_ready[i]),
        .dma_cmd           (seq_dma_cmd[i]),
        .dma_done_valid    (seq_dma_done_valid[i]),
        .dma_done          (dma_done),
        .tile_valid        (seq_tile_valid[i]),
        .tile_ready        (seq_tile_ready[i]),
        .tile              (seq_tile[i]),
        .feed_done_valid   (seq_feed_done_valid[i]),
        .feed_done_tag     (feed_done_tag),
        .post_valid        (seq_post_valid[i]),
        .post_ready        (seq_post_ready[i]),
        .post_cmd          (seq_post_cmd[i]),
        .post_done_valid   (seq_post_done_valid[i]),
        .post_done_tag     (post_done_tag),
        .quad_want         (seq_quad_want[i]),
        .quad_on           (quad_on)
    );

    // a standby being dropped keeps its context until the instance is idle, so that no other
    // instance loads that window while late fills of the dropped loads can still land
    assign claim[i] = seq_pre_held[i] || dropping_q[i];
    assign claim_ctx[i] = dropping_q[i] ? drop_ctx_q[i] : seq_pre_ctx[i];
    assign open[i] = seq_idle[i] && !claim[i];

    // routed events
    assign seq_start_valid[i] = feed_start_valid && (feed_start_tag[SEQ_INST_BIT] == 1'(i));
    assign seq_feed_done_valid[i] = feed_done_valid && (feed_done_tag[SEQ_INST_BIT] == 1'(i));
    assign seq_post_done_valid[i] = post_done_valid && (post_done_tag[SEQ_INST_BIT] == 1'(i));
    assign seq_dma_done_valid[i] = dma_done_valid && (dma_done.tag[SEQ_INST_BIT] == 1'(i));
    assign seq_flush_done[i] = feed_flush_done && seq_flush_req[i];

    // preemption and abort
    assign seq_preempt[i] = preempt_req && seq_front[i];
    assign seq_abort[i] = busy_q[i] && |(abort_pend & (NumCtx'(1) << busy_ctx_q[i]));
    assign seq_abort_status[i] = |(abort_budget & (NumCtx'(1) << busy_ctx_q[i])) ?
        ST_BUDGET_ABORT : ST_SW_ABORT;
    assign seq_pre_drop[i] = dropping_q[i] && seq_pre_held[i];
  end

  // job routing
  for (genvar i = 0; i < Insts; i++) begin : g_job_hit
    assign job_hit[i] = claim[i] && (claim_ctx[i] == job.ctx);
  end

  assign job_target_valid = |job_hit || |open;
  assign job_target = (|job_hit) ? job_hit[1] : !open[0];
  assign job_hold = {Insts{job_valid && job_target_valid}} & (Insts'(1) << job_target);
  assign seq_job_valid = job_hold & ~dropping_q;
  assign job_take = seq_job_valid & seq_job_ready;
  assign job_ready = |job_take;

  // drops: a held standby that the job does not match, the standby of an aborted context, and
  // a standby in the way of a job of another context once no other job is in flight. While
  // one drains, the job waits for it instead, so the standby survives a back-to-back dispatch.
  assign mismatch_drop = seq_job_valid & ~seq_job_ready & seq_pre_held & job_hit;
  assign evict = job_valid && !job_target_valid && !(|dropping_q) && |seq_pre_held && !(|busy_q);
  assign evict_target = !seq_pre_held[0];
  assign evict_drop = {Insts{evict}} & (Insts'(1) << evict_target);
  for (genvar i = 0; i < Insts; i++) begin : g_abort_drop
    assign abort_drop[i] = ctx_abort_valid && seq_pre_held[i] && !dropping_q[i]
        && (seq_pre_ctx[i] == ctx_abort_ctx) && !job_take[i];
  end
  assign drop_set = mismatch_drop | evict_drop | abort_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
      dropping_q <= '0;
      for (int i = 0; i < Insts; i++) begin
        busy_ctx_q[i] <= '0;
        drop_ctx_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < Insts; i++) begin
        if (job_take[i]) begin
          busy_q[i] <= 1'b1;
          busy_ctx_q[i] <= job.ctx;
        end else if (seq_done_valid[i]) begin
          busy_q[i] <= 1'b0;
        end
        if (drop_set[i]) begin
          dropping_q[i] <= 1'b1;
          drop_ctx_q[i] <= seq_pre_ctx[i];
        end else if (seq_idle[i] && !seq_pre_held[i]) begin
          dropping_q[i] <= 1'b0;
        end
      end
    end
  end

  // standby taking: a context already held or dispatched is taken and discarded, and one whose
  // dropped standby is still loading waits
  always_comb begin
    pre_discard = job_valid && (job.ctx == pre_job.ctx);
    pre_wait = 1'b0;
    for (int i = 0; i < Insts; i++) begin
      if (claim[i] && (claim_ctx[i] == pre_job.ctx)) begin
        if (dropping_q[i]) pre_wait = 1'b1;
        else pre_discard = 1'b1;
      end
      if (busy_q[i] && (busy_ctx_q[i] == pre_job.ctx)) pre_discard = 1'b1;
    end
  end

  assign pre_open = open & ~job_hold;
  assign pre_target_valid = |pre_open && !pre_discard && !pre_wait;
  assign pre_target = !pre_open[0];
  assign seq_pre_valid = {Insts{pre_valid && pre_target_valid}} & (Insts'(1) << pre_target);
  assign pre_ready = (pre_discard && !pre_wait) || |(seq_pre_valid & seq_pre_ready);

  always_comb begin
    ctx_preloaded = '0;
    for (int i = 0; i < Insts; i++) begin
      if (seq_pre_held[i] && seq_pre_loaded[i] && !dropping_q[i]) begin
        ctx_preloaded = ctx_preloaded | (NumCtx'(1) << seq_pre_ctx[i]);
      end
    end
  end

  // job state towards the scheduler
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) front_q <= '0;
    else front_q <= seq_front;
  end

  assign free = !(|seq_front) && (|open || |(seq_pre_held & ~dropping_q));
  assign stop_valid = |(front_q & ~seq_front);
  assign idle = &seq_idle && !(|claim) && !hold_valid_q;
  assign quad_want = seq_quad_want[0] | seq_quad_want[1];

  // tile channel, held by the front instance
  assign tile_sel = seq_tile_valid[1];
  assign tile_valid = |seq_tile_valid;
  assign tile = seq_tile[tile_sel];
  assign seq_tile_ready = {Insts{tile_ready}};
  assign tile_boundary = |seq_tile_boundary;

  assign feed_flush_req = |seq_flush_req;

  // post commands in tile start order
  mar_fifo #(
      .data_t(logic),
      .DEPTH (OrderDepth)
  ) u_post_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(feed_start_valid),
      .push_ready(order_ready),
      .push_data (feed_start_tag[SEQ_INST_BIT]),
      .pop_valid (order_valid),
      .pop_ready (post_valid && post_ready),
      .pop_data  (order_head),
      .count     (order_count)
  );

  assign post_valid = order_valid && seq_post_valid[order_head];
  assign post_cmd = seq_post_cmd[order_head];
  assign seq_post_ready = {Insts{post_ready && order_valid}} & (Insts'(1) << order_head);

  // DMA low port: standby loads first, then round robin, held until the transfer
  // Loads of the other instance wait while a standby job still loads. mar_dma splits one low
  // read at a time, so a load already presented would hold the standby loads for a whole strip.
  for (genvar i = 0; i < Insts; i++) begin : g_dma_req
    assign dma_defer[i] = seq_pre_held[1-i] && !seq_pre_loaded[1-i] && !dropping_q[1-i]
        && !seq_pre_held[i] && (seq_dma_cmd[i].op == DMA_LOAD);
  end

  assign dma_req = seq_dma_valid & ~dma_defer;
  assign dma_standby = dma_req & seq_pre_held;
  always_comb begin
    if (|dma_standby) dma_pick = !dma_standby[0];
    else if (&dma_req) dma_pick = !dma_last_q;
    else dma_pick = !dma_req[0];
  end

  assign dma_grant = dma_lock_q ? dma_grant_q : dma_pick;
  assign dma_cmd_valid = dma_lock_q ? seq_dma_valid[dma_grant_q] : dma_req[dma_pick];
  assign dma_cmd = seq_dma_cmd[dma_grant];
  assign seq_dma_ready = {Insts{dma_cmd_ready && dma_cmd_valid}} & (Insts'(1) << dma_grant);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_lock_q  <= 1'b0;
      dma_grant_q <= 1'b0;
      dma_last_q  <= 1'b1;
    end else begin
      dma_lock_q  <= dma_cmd_valid && !dma_cmd_ready;
      dma_grant_q <= dma_grant;
      if (dma_cmd_valid && dma_cmd_ready) dma_last_q <= dma_grant;
    end
  end

  // done merge: instance 0 passes first and instance 1 waits one cycle in the hold register
  assign done_sel = !seq_done_valid[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) hold_valid_q <= 1'b0;
    else hold_valid_q <= &seq_done_valid;
  end

  always_ff @(posedge clk) begin
    if (&seq_done_valid) begin
      hold_done_q <= seq_done[1];
      hold_resume_valid_q <= seq_resume_valid[1];
      hold_resume_ctx_q <= seq_resume_ctx[1];
      hold_resume_q <= seq_resume[1];
    end
  end

  assign done_valid = hold_valid_q || |seq_done_valid;
  assign done = hold_valid_q ? hold_done_q : seq_done[done_sel];
  assign resume_wr_valid = hold_valid_q ? hold_resume_valid_q : seq_resume_valid[done_sel];
  assign resume_wr_ctx = hold_valid_q ? hold_resume_ctx_q : seq_resume_ctx[done_sel];
  assign resume_wr = hold_valid_q ? hold_resume_q : seq_resume[done_sel];

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(seq_front));
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(seq_tile_valid));
  assert property (@(posedge clk) disable iff (!rst_n) (seq_tile_valid & ~seq_front) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) (seq_flush_req & ~seq_front) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) feed_start_valid |-> order_ready);
  assert property (@(posedge clk) disable iff (!rst_n) feed_flush_done |-> feed_flush_req);

  // The feed drops every unstarted tile at a flush, whichever instance sent it. An instance
  // leaves the tile channel only once its tiles have started, so none of them can be dropped.
  logic [FLUSH_CNT_W:0] held_q[Insts];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < Insts; i++) held_q[i] <= '0;
    end else begin
      for (int i = 0; i < Insts; i++) begin
        held_q[i] <= held_q[i] + (FLUSH_CNT_W + 1)'(seq_tile_boundary[i])
            - (FLUSH_CNT_W + 1)'(seq_start_valid[i])
            - (seq_flush_done[i] ? (FLUSH_CNT_W + 1)'(feed_flush_dropped) : '0);
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !(seq_front[0] && held_q[1] != '0));
  assert property (@(posedge clk) disable iff (!rst_n) !(seq_front[1] && held_q[0] != '0));
  assert property (@(posedge clk) disable iff (!rst_n)
      feed_flush_done |-> held_q[seq_flush_req[1]] >= (FLUSH_CNT_W + 1)'(feed_flush_dropped));
  assert property (@(posedge clk) disable iff (!rst_n) hold_valid_q |-> seq_done_valid == '0);
  assert property (@(posedge clk) disable iff (!rst_n) (seq_done_valid & ~busy_q) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) (seq_start_valid & ~busy_q) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) (seq_feed_done_valid & ~busy_q) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) (seq_post_done_valid & ~busy_q) == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      (seq_dma_done_valid & ~(busy_q | claim)) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) (seq_resume_valid & ~seq_done_valid) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) (job_take & busy_q & ~seq_done_valid) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) (seq_pre_valid & seq_pre_ready & claim) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) &busy_q |-> busy_ctx_q[0] != busy_ctx_q[1]);
  assert property (@(posedge clk) disable iff (!rst_n)
      &seq_pre_held |-> seq_pre_ctx[0] != seq_pre_ctx[1]);
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_cmd_valid && !dma_cmd_ready |=> dma_cmd_valid && $stable(
      dma_cmd
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      post_valid && !post_ready |=> post_valid && $stable(
      post_cmd
  ));
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && !job_ready |=> job_valid);
`endif

endmodule
