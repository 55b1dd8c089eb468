module mar_cmd_formal
  import mar_pkg::*;
  import mar_cmd_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_SMALL,
    localparam int unsigned NumCtx = CFG.NUM_CTX,
    localparam int unsigned NumSem = CFG.NUM_SEM,
    localparam int unsigned CtxW = $clog2(NumCtx)
) (
    input logic clk,
    input logic rst_n,

    // software
    input mar_ctx_cfg_t [    NumCtx-1:0] cfg_in,
    input logic         [    NumCtx-1:0] ring_step,
    input logic                          sem_wr_valid,
    input logic         [  SEM_ID_W-1:0] sem_wr_idx,
    input logic         [          31:0] sem_wr_value,
    input logic         [    NumCtx-1:0] deadline_passed,
    input logic         [MAX_TIME_W-1:0] time_now,

    // scheduler and sequencer
    input logic            dispatch_start,
    input logic [CtxW-1:0] dispatch_pick,
    input logic            job_ready,
    input logic            seq_done,
    input logic [CtxW-1:0] seq_done_pick,
    input logic            seq_error,
    input logic            seq_budget,
    input logic            seq_suspend,
    input logic [NumCtx-1:0] pool_busy,

    // aborts, resume points and standby
    input logic                     abort_req,
    input logic        [  CtxW-1:0] abort_pick,
    input mar_resume_t [NumCtx-1:0] resume_in,
    input logic                     standby_req,
    input logic        [  CtxW-1:0] standby_pick,
    input logic                     pre_take,
    input logic                     overrun_req,
    input logic        [  CtxW-1:0] overrun_pick,

    // DMA
    input logic            dma_cmd_ready,
    input logic            dma_done_req,
    input logic            dma_done_record,
    input logic [CtxW-1:0] dma_done_ctx,
    input logic            dma_done_slot,
    input logic            dma_done_error,
    input logic            beat_req,
    input logic [CtxW-1:0] beat_ctx,
    input logic            beat_slot,
    input logic [     1:0] beat_idx
);

  // software keeps at most half the index space pending
  localparam logic [RING_IDX_W-1:0] PendingLimit = RING_IDX_W'(1 << (RING_IDX_W - 1));

  mar_ctx_cfg_t                    ctx_cfg           [    NumCtx];
  logic           [RING_IDX_W-1:0] prod_idx          [    NumCtx];
  logic           [RING_IDX_W-1:0] cons_idx          [    NumCtx];
  mar_status_e                     ctx_last_status   [    NumCtx];
  logic           [    NumCtx-1:0] ctx_pending;
  logic           [    NumCtx-1:0] ctx_head_ready;
  logic           [    NumCtx-1:0] ctx_blocked;
  logic           [    NumCtx-1:0] ctx_susp_retire;
  logic                            doorbell_valid;
  logic           [  CTX_ID_W-1:0] doorbell_ctx;
  logic                            dispatch_valid;
  logic                            dispatch_ready;
  logic           [  CTX_ID_W-1:0] dispatch_ctx;
  logic                            retire_valid;
  logic           [  CTX_ID_W-1:0] retire_ctx;
  logic                            retire_end_of_job;
  logic                            job_valid;
  mar_gemm_t                       job;
  logic                            done_valid;
  mar_job_done_t                   done;
  logic                            dma_cmd_valid;
  mar_dma_cmd_t                    dma_cmd;
  logic                            dma_done_valid;
  mar_dma_done_t                   dma_done;
  logic                            desc_beat_valid;
  mar_desc_beat_t                  desc_beat;
  logic           [          31:0] sem_value         [    NumSem];
  logic                            irq_set_valid;
  logic           [  CTX_ID_W-1:0] irq_set_ctx;
  logic           [ERR_CAUSES-1:0] err_set;
  logic                            idle;
  mar_resume_t                     ctx_resume        [    NumCtx];
  logic                            abort_valid;
  logic           [  CTX_ID_W-1:0] abort_ctx;
  logic                            resume_clr_valid;
  logic           [  CTX_ID_W-1:0] resume_clr_ctx;
  logic                            dma_abort_valid;
  logic           [  CTX_ID_W-1:0] dma_abort_ctx;
  logic                            overrun_valid;
  logic           [  CTX_ID_W-1:0] overrun_ctx;
  logic                            standby_valid;
  logic           [  CTX_ID_W-1:0] standby_ctx;
  logic                            pre_valid;
  mar_gemm_t                       pre_job;

  // environment state
  logic                            live_q;
  logic           [RING_IDX_W-1:0] prod_q            [    NumCtx];
  logic                            disp_pend_q;
  logic           [      CtxW-1:0] disp_ctx_q;
  logic           [    NumCtx-1:0] seq_open_q;
  logic           [    NumCtx-1:0] seq_job_q;
  logic                            seq_room;
  logic           [    NumCtx-1:0] out_rec_q;
  logic           [    NumCtx-1:0] out_fetch_q       [DESC_SLOTS];
  logic           [RING_IDX_W-1:0] cons_prev_q       [    NumCtx];
  logic           [    NumCtx-1:0] rec_done_prev_q;
  logic                            disp_start;
  logic           [    NumCtx-1:0] head_ready_q;
  logic           [    NumCtx-1:0] head_ready_q2;
  logic           [    NumCtx-1:0] susp_held_q;
  logic           [    NumCtx-1:0] done_here;
  logic           [    NumCtx-1:0] disp_offer;
  logic                            cmd_take;
  logic                            cmd_record;
  logic           [      CtxW-1:0] cmd_ctx;
  logic                            cmd_slot;
  mar_record_t                     cmd_rec;

  // software and scheduler
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      ctx_cfg[c]    = cfg_in[c];
      prod_idx[c]   = prod_q[c];
      ctx_resume[c] = resume_in[c];
    end
  end

  assign doorbell_valid = (ring_step != '0);
  assign doorbell_ctx = '0;
  // the sequencer holds up to two jobs of different contexts
  assign seq_room = ($countones(seq_open_q) < 2);
  // mar_sched decides from ctx_head_ready registered twice, so it may offer a head that has
  // since been armed by an abort
  assign disp_start = dispatch_start && !disp_pend_q && seq_room && !seq_open_q[dispatch_pick]
      && (ctx_head_ready[dispatch_pick] || head_ready_q2[dispatch_pick]);
  assign dispatch_valid = disp_pend_q || disp_start;
  assign dispatch_ctx = CTX_ID_W'(disp_pend_q ? disp_ctx_q : dispatch_pick);

  // sequencer reports either job, finished or suspended, one per cycle
  assign done_valid = seq_done && seq_job_q[seq_done_pick];
  assign done.ctx = CTX_ID_W'(seq_done_pick);
  assign done.status = seq_error ? ST_DMA_ERROR : seq_budget ? ST_BUDGET_ABORT : ST_OK;
  assign done.suspended = seq_suspend && !seq_error;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      done_here[c]  = done_valid && (seq_done_pick == CtxW'(c));
      disp_offer[c] = dispatch_valid && (dispatch_ctx == CTX_ID_W'(c));
    end
  end

  // aborts, overruns and standby name existing contexts
  assign abort_valid = abort_req;
  assign abort_ctx = CTX_ID_W'(abort_pick);
  assign overrun_valid = overrun_req;
  assign overrun_ctx = CTX_ID_W'(overrun_pick);
  assign standby_valid = standby_req;
  assign standby_ctx = CTX_ID_W'(standby_pick);

  // DMA answers only what it was given
  assign cmd_take = dma_cmd_valid && dma_cmd_ready;
  assign cmd_record = dma_cmd.tag[TAG_RECORD_BIT];
  assign cmd_ctx = dma_cmd.tag[TAG_CTX_LSB+:CtxW];
  assign cmd_slot = dma_cmd.tag[TAG_SLOT_BIT];
  assign cmd_rec = mar_record_t'(dma_cmd.imm);
  assign dma_done_valid = dma_done_req && (dma_done_record ? out_rec_q[dma_done_ctx]
      : out_fetch_q[dma_done_slot][dma_done_ctx]);
  assign dma_done.tag = cmd_tag(dma_done_record, CTX_ID_W'(dma_done_ctx), dma_done_slot);
  assign dma_done.error = dma_done_error;
  assign desc_beat_valid = beat_req && out_fetch_q[beat_slot][beat_ctx];
  assign desc_beat.tag = cmd_tag(1'b0, CTX_ID_W'(beat_ctx), beat_slot);
  assign desc_beat.beat = beat_idx;
  assign desc_beat.data = '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q          <= 1'b0;
      head_ready_q    <= '0;
      head_ready_q2   <= '0;
      susp_held_q     <= '0;
      disp_pend_q     <= 1'b0;
      disp_ctx_q      <= '0;
      seq_open_q      <= '0;
      seq_job_q       <= '0;
      out_rec_q       <= '0;
      rec_done_prev_q <= '0;
      for (int s = 0; s < DESC_SLOTS; s++) out_fetch_q[s] <= '0;
      for (int c = 0; c < NumCtx; c++) begin
        prod_q[c]      <= '0;
        cons_prev_q[c] <= '0;
      end
    end else begin
      live_q <= 1'b1;
      head_ready_q <= ctx_head_ready;
      head_ready_q2 <= head_ready_q;
      for (int c = 0; c < NumCtx; c++) begin
        if (ring_step[c] && (prod_q[c] - cons_idx[c] < PendingLimit)) prod_q[c] <= prod_q[c] + 1'b1;
        cons_prev_q[c] <= cons_idx[c];
      end

      // a GEMM stays held at the head from a suspended done that does not retire it until it is
      // dispatched again or retired
      for (int c = 0; c < NumCtx; c++) begin
        if (done_here[c] && done.suspended && !ctx_susp_retire[c]) susp_held_q[c] <= 1'b1;
        else if (ctx_susp_retire[c] || (disp_offer[c] && dispatch_ready)) susp_held_q[c] <= 1'b0;
      end

      if (disp_start) begin
        disp_pend_q <= 1'b1;
        disp_ctx_q  <= dispatch_pick;
      end
      if (dispatch_valid && dispatch_ready) begin
        disp_pend_q                        <= 1'b0;
        seq_open_q[dispatch_ctx[CtxW-1:0]] <= 1'b1;
      end
      if (job_valid && job_ready) seq_job_q[job.ctx[CtxW-1:0]] <= 1'b1;
      if (done_valid) begin
        seq_job_q[seq_done_pick]  <= 1'b0;
        seq_open_q[seq_done_pick] <= 1'b0;
      end

      rec_done_prev_q <= '0;
      if (dma_done_valid && dma_done_record) begin
        out_rec_q[dma_done_ctx]       <= 1'b0;
        rec_done_prev_q[dma_done_ctx] <= 1'b1;
      end
      if (dma_done_valid && !dma_done_record) out_fetch_q[dma_done_slot][dma_done_ctx] <= 1'b0;
      if (cmd_take && cmd_record) out_rec_q[cmd_ctx] <= 1'b1;
      if (cmd_take && !cmd_record) out_fetch_q[cmd_slot][cmd_ctx] <= 1'b1;
    end
  end

  // release chains are the scheduler's, so every head is released here
  logic [    NumCtx-1:0] ctx_issue_eoj;
  logic [    NumCtx-1:0] ctx_pend_valid;
  logic [MAX_TIME_W-1:0] ctx_pend_time  [NumCtx];

  mar_cmd #(
      .CFG(CFG)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctx_cfg          (ctx_cfg),
      .prod_idx         (prod_idx),
      .cons_idx         (cons_idx),
      .doorbell_valid   (doorbell_valid),
      .doorbell_ctx     (doorbell_ctx),
      .ctx_last_status  (ctx_last_status),
      .ctx_pending      (ctx_pending),
      .ctx_queued       (),
      .ctx_head_ready   (ctx_head_ready),
      .ctx_blocked      (ctx_blocked),
      .ctx_follow       (),
      .dispatch_valid   (dispatch_valid),
      .dispatch_ready   (dispatch_ready),
      .dispatch_ctx     (dispatch_ctx),
      .deadline_passed  (deadline_passed),
      .ctx_release_ok   ('1),
      .ctx_issue_eoj    (ctx_issue_eoj),
      .ctx_pend_valid   (ctx_pend_valid),
      .ctx_pend_time    (ctx_pend_time),
      .ctx_susp_retire  (ctx_susp_retire),
      .retire_valid     (retire_valid),
      .retire_ctx       (retire_ctx),
      .retire_end_of_job(retire_end_of_job),
      .ctx_resume       (ctx_resume),
      .abort_valid      (abort_valid),
      .abort_ctx        (abort_ctx),
      .resume_clr_valid (resume_clr_valid),
      .resume_clr_ctx   (resume_clr_ctx),
      .dma_abort_valid  (dma_abort_valid),
      .dma_abort_ctx    (dma_abort_ctx),
      .overrun_valid    (overrun_valid),
      .overrun_ctx      (overrun_ctx),
      .ctx_overrun_owed (),
      .standby_valid    (standby_valid),
      .standby_ctx      (standby_ctx),
      .pre_valid        (pre_valid),
      .pre_ready        (pre_take),
      .pre_job          (pre_job),
      .pool_ctx_busy    (pool_busy),
      .job_valid        (job_valid),
      .job_ready        (job_ready),
      .job              (job),
      .done_valid       (done_valid),
      .done             (done),
      .dma_cmd_valid    (dma_cmd_valid),
      .dma_cmd_ready    (dma_cmd_ready),
      .dma_cmd          (dma_cmd),
      .dma_done_valid   (dma_done_valid),
      .dma_done         (dma_done),
      .desc_beat_valid  (desc_beat_valid),
      .desc_beat        (desc_beat),
      .sem_wr_valid     (sem_wr_valid),
      .sem_wr_idx       (sem_wr_idx),
      .sem_wr_value     (sem_wr_value),
      .sem_value        (sem_value),
      .time_now         (time_now),
      .irq_set_valid    (irq_set_valid),
      .irq_set_ctx      (irq_set_ctx),
      .err_set          (err_set),
      .idle             (idle)
  );

  // properties, checked once reset has been released for a cycle
  always_ff @(posedge clk) begin
    if (rst_n && live_q) begin
      for (int c = 0; c < NumCtx; c++) begin
        // the consumer index moves by one per record response and at no other time
        assert (cons_idx[c] == cons_prev_q[c] + RING_IDX_W'(rec_done_prev_q[c]));
        assert ((retire_valid && (retire_ctx == CTX_ID_W'(c))) == rec_done_prev_q[c]);

        // a record names the consumer index, with no other record of the context in flight
        if (dma_cmd_valid && cmd_record && (cmd_ctx == CtxW'(c))) begin
          assert (cmd_rec.desc_idx == cons_idx[c]);
          assert (!out_rec_q[c]);
        end

`ifndef MAR_CMD_BOUNDED
        // A suspended retirement comes with a suspended done, never a final one, or else retires
        // a held GEMM, which rules out a second one for the same suspension. A local retirement
        // never meets a dispatch offer of its context. Both are proved, so the bounded task
        // leaves them out, which halves its time.
        if (ctx_susp_retire[c]) begin
          assert (done_here[c] ? done.suspended : susp_held_q[c]);
          assert (done_here[c] || !disp_offer[c]);
        end
`endif

`ifdef MAR_CMD_BOUNDED
        // the consumer index never passes the producer index
        assert (prod_q[c] - cons_idx[c] <= PendingLimit);

        // records and jobs name submitted descriptors only
        if (dma_cmd_valid && cmd_record && (cmd_ctx == CtxW'(c))) assert (prod_q[c] != cons_idx[c]);
        if (job_valid && (job.ctx == CTX_ID_W'(c))) begin
          assert (job.desc_idx - cons_idx[c] < prod_q[c] - cons_idx[c]);
        end
`endif
      end
    end
  end

  // the first cycle is in reset
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
    if (init_q) assume (!rst_n);
  end

endmodule
