module mar_cmd
  import mar_pkg::*;
  import mar_cmd_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    localparam int unsigned NumCtx = CFG.NUM_CTX,
    localparam int unsigned NumSem = CFG.NUM_SEM
) (
    input logic clk,
    input logic rst_n,

    // context table and rings
    input  mar_ctx_cfg_t                  ctx_cfg        [NumCtx],
    input  logic         [RING_IDX_W-1:0] prod_idx       [NumCtx],
    output logic         [RING_IDX_W-1:0] cons_idx       [NumCtx],
    // pending work is compared against the producer index itself
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                          doorbell_valid,
    input  logic         [  CTX_ID_W-1:0] doorbell_ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    output mar_status_e                   ctx_last_status[NumCtx],

    // scheduler
    output logic [    NumCtx-1:0] ctx_pending,
    output logic [    NumCtx-1:0] ctx_queued,
    output logic [    NumCtx-1:0] ctx_head_ready,
    output logic [    NumCtx-1:0] ctx_blocked,
    // a descriptor is pending behind the one at the issue index
    output logic [    NumCtx-1:0] ctx_follow,
    input  logic                  dispatch_valid,
    output logic                  dispatch_ready,
    input  logic [  CTX_ID_W-1:0] dispatch_ctx,
    input  logic [    NumCtx-1:0] deadline_passed,
    input  logic [    NumCtx-1:0] ctx_release_ok,
    output logic [    NumCtx-1:0] ctx_issue_eoj,
    // time at which the descriptor after the issue index became pending
    output logic [    NumCtx-1:0] ctx_pend_valid,
    output logic [MAX_TIME_W-1:0] ctx_pend_time    [NumCtx],
    // suspended GEMMs retired without a final done of the pool
    output logic [    NumCtx-1:0] ctx_susp_retire,
    output logic                  retire_valid,
    output logic [  CTX_ID_W-1:0] retire_ctx,
    output logic                  retire_end_of_job,

    // resume points and aborts with mar_regs
    input  mar_resume_t                ctx_resume      [NumCtx],
    input  logic                       abort_valid,
    input  logic        [CTX_ID_W-1:0] abort_ctx,
    output logic                       resume_clr_valid,
    output logic        [CTX_ID_W-1:0] resume_clr_ctx,
    output logic                       dma_abort_valid,
    output logic        [CTX_ID_W-1:0] dma_abort_ctx,

    // budget overruns of contexts with OVERRUN_ABORT, and the contexts that owe one
    input  logic                overrun_valid,
    input  logic [CTX_ID_W-1:0] overrun_ctx,
    output logic [  NumCtx-1:0] ctx_overrun_owed,

    // standby job for the sequencer's prefetch
    input  logic                     standby_valid,
    input  logic      [CTX_ID_W-1:0] standby_ctx,
    output logic                     pre_valid,
    input  logic                     pre_ready,
    output mar_gemm_t                pre_job,

    // sequencer
    // per context, a pool instance holds its job, its standby or the loads of a dropped standby
    input  logic          [NumCtx-1:0] pool_ctx_busy,
    output logic                       job_valid,
    input  logic                       job_ready,
    output mar_gemm_t                  job,
    input  logic                       done_valid,
    input  mar_job_done_t              done,

    // DMA, high-priority port
    output logic           dma_cmd_valid,
    input  logic           dma_cmd_ready,
    output mar_dma_cmd_t   dma_cmd,
    input  logic           dma_done_valid,
    input  mar_dma_done_t  dma_done,
    input  logic           desc_beat_valid,
    input  mar_desc_beat_t desc_beat,

    // semaphores
    input  logic                sem_wr_valid,
    input  logic [SEM_ID_W-1:0] sem_wr_idx,
    input  logic [        31:0] sem_wr_value,
    output logic [        31:0] sem_value   [NumSem],

    // status
    input  logic [MAX_TIME_W-1:0] time_now,
    output logic                  irq_set_valid,
    output logic [  CTX_ID_W-1:0] irq_set_ctx,
    output logic [ERR_CAUSES-1:0] err_set,
    output logic                  idle
);

  localparam int unsigned CtxW = (NumCtx > 1) ? $clog2(NumCtx) : 1;
  localparam int unsigned TimeW = CFG.TIME_W;
  localparam int unsigned CntW = $clog2(DESC_SLOTS + 1);
  localparam logic [CntW-1:0] SlotsFull = CntW'(DESC_SLOTS);

  // ring state
  logic           [RING_IDX_W-1:0] fetch_idx_q        [NumCtx];
  logic           [RING_IDX_W-1:0] issue_idx_q        [NumCtx];
  logic           [RING_IDX_W-1:0] cons_idx_q         [NumCtx];
  logic           [      CntW-1:0] fetch_cnt_q        [NumCtx];
  logic           [      CntW-1:0] compl_cnt_q        [NumCtx];
  logic           [DESC_SLOTS-1:0] slot_full_q        [NumCtx];
  logic           [DESC_SLOTS-1:0] slot_err_q         [NumCtx];
  logic           [    NumCtx-1:0] fetch_ok_q;
  logic           [    NumCtx-1:0] fetch_left_q;
  logic           [    NumCtx-1:0] fetch_more_q;
  logic           [    NumCtx-1:0] fetch_took_q;

  // head descriptor
  mar_cmd_head_t                   head_q             [NumCtx];
  logic           [    NumCtx-1:0] head_valid_q;
  logic           [    NumCtx-1:0] dec_busy_q;
  logic           [    NumCtx-1:0] head_lock_q;
  logic           [    NumCtx-1:0] head_taken_q;
  logic           [    NumCtx-1:0] wait_armed_q;
  logic           [    NumCtx-1:0] skip_q;
  logic           [    NumCtx-1:0] gemm_busy_q;
  logic           [    NumCtx-1:0] eoj_hold_q;
  logic           [    NumCtx-1:0] eoj_hold2_q;

  // completion
  mar_cmd_entry_t                  entry_q            [NumCtx] [DESC_SLOTS];
  logic           [    NumCtx-1:0] rec_busy_q;
  mar_status_e                     last_status_q      [NumCtx];

  // per-context requests
  logic           [    NumCtx-1:0] fence_ok;
  logic           [    NumCtx-1:0] room;
  logic           [    NumCtx-1:0] head_go;
  logic           [    NumCtx-1:0] local_head;
  logic           [    NumCtx-1:0] disp_ok;
  logic           [    NumCtx-1:0] fetch_req;
  logic           [    NumCtx-1:0] dec_req;
  logic           [    NumCtx-1:0] head_req;
  logic           [    NumCtx-1:0] rec_req;
  logic           [    NumCtx-1:0] entry_any;
  logic           [    NumCtx-1:0] entry_eoj;
  mar_cmd_entry_t                  rec_entry          [NumCtx];
  logic           [    NumCtx-1:0] pre_ok;

  // per-context events
  logic           [    NumCtx-1:0] issue_here;
  logic           [    NumCtx-1:0] issue_drop;
  logic           [    NumCtx-1:0] issue_take;
  logic           [    NumCtx-1:0] disp_here;
  logic           [    NumCtx-1:0] issue_now;
  logic           [    NumCtx-1:0] rec_done_here;
  logic           [    NumCtx-1:0] job_done_here;
  logic           [    NumCtx-1:0] fin_here;
  logic           [    NumCtx-1:0] fetch_here;
  logic           [      CntW-1:0] fetch_cnt_next     [NumCtx];

  // aborts
  logic           [    NumCtx-1:0] abort_arm_q;
  logic           [    NumCtx-1:0] abort_run_q;
  logic           [    NumCtx-1:0] abort_here;
  logic           [    NumCtx-1:0] run_now;
  logic           [    NumCtx-1:0] run_set;
  logic           [    NumCtx-1:0] arm_set;
  logic           [    NumCtx-1:0] arm_clr;
  logic                            dma_abort_valid_q;
  logic           [  CTX_ID_W-1:0] dma_abort_ctx_q;

  // budget overruns
  logic           [    NumCtx-1:0] overrun_here;
  logic           [    NumCtx-1:0] owed_q;
  logic           [    NumCtx-1:0] owed_set;
  logic           [    NumCtx-1:0] owed_clr;
  logic           [    NumCtx-1:0] susp_q;
  logic           [    NumCtx-1:0] budget_arm;

  // resume points
  logic           [    NumCtx-1:0] head_resume;
  mar_resume_t                     disp_resume;
  mar_resume_t                     pre_resume;
  logic           [    NumCtx-1:0] clr_owed_q;
  logic           [    NumCtx-1:0] clr_set;
  logic                            clr_gv;
  logic           [    NumCtx-1:0] clr_grant;
  logic           [      CtxW-1:0] clr_gidx;
  logic                            resume_clr_valid_q;
  logic           [  CTX_ID_W-1:0] resume_clr_ctx_q;

  // standby
  logic           [      CtxW-1:0] stby_ctx;
  logic                            stby_in_range;
  logic                            pre_req_valid;
  logic                            pre_req_ready;
  logic                            pre_sent_q;
  logic           [      CtxW-1:0] pre_sent_ctx_q;

  // arbiters
  logic           [    NumCtx-1:0] fetch_grant;
  logic           [    NumCtx-1:0] rec_grant;
  logic           [      CtxW-1:0] rec_gidx;
  logic                            dec_gv;
  logic           [    NumCtx-1:0] dec_grant;
  logic           [      CtxW-1:0] dec_gidx;
  logic                            head_gv;
  logic           [    NumCtx-1:0] head_grant;

  // high port
  logic                            rec_take;
  logic                            fetch_take;
  logic                            port_idle;

  // decode
  logic                            dec_ready;
  logic                            dec_accept;
  logic                            res_valid;
  logic           [  CTX_ID_W-1:0] res_ctx;
  mar_cmd_head_t                   res_head;
  logic                            disp_busy;
  logic                            dec_idle;
  logic                            disp_acc;

  // local issue
  logic                            issue_valid;
  logic                            issue_go;
  logic                            issue_abort;
  logic                            issue_budget;
  logic           [      CtxW-1:0] issue_ctx;
  mar_cmd_entry_t                  issue_entry;
  logic                            issue_busy;

  // semaphores
  logic           [          31:0] sem_q              [NumSem];
  logic                            sem_changed;
  logic                            sem_changed_q;
  logic                            poll_rearm;
  logic                            sem_inc_apply;
  logic           [  SEM_ID_W-1:0] sem_inc_idx;
  logic           [    NumCtx-1:0] wait_reached;

  // responses
  logic                            done_record;
  logic                            done_fetch;
  logic           [      CtxW-1:0] done_ctx;
  logic                            done_slot;
  logic                            done_eoj;
  logic                            done_irq;
  logic           [      CtxW-1:0] job_ctx;
  logic           [      CtxW-1:0] gemm_ctx;
  logic                            done_fin;
  mar_status_e                     fin_status;
  logic                            retire_valid_q;
  logic           [  CTX_ID_W-1:0] retire_ctx_q;
  logic                            retire_eoj_q;
  logic                            irq_set_valid_q;
  logic           [ERR_CAUSES-1:0] err_set_q;

  // per-context requests
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      fence_ok[c] = !head_q[c].fence || (compl_cnt_q[c] == '0);
      room[c] = (compl_cnt_q[c] != SlotsFull);
      head_go[c] = head_valid_q[c] && !gemm_busy_q[c] && fence_ok[c] && room[c];
      local_head[c] = (head_q[c].kind != HEAD_GEMM) || skip_q[c] || abort_arm_q[c] || owed_q[c];
      disp_ok[c] = head_go[c] && (head_q[c].kind == HEAD_GEMM) && !skip_q[c];
      // A dispatch already offered for this head keeps it from the local path. An armed GEMM
      // waits for the pool to let go of its context, because the loads of a standby dropped at
      // the ABORT or overrun still run, and its record frees their operands.
      head_req[c]   = ctx_cfg[c].enable && ctx_release_ok[c] && !eoj_hold_q[c] && !eoj_hold2_q[c]
          && head_go[c] && local_head[c] && !head_lock_q[c]
          && !((abort_arm_q[c] || owed_q[c]) && (head_q[c].kind == HEAD_GEMM) && pool_ctx_busy[c])
          && !(dispatch_valid && (dispatch_ctx == CTX_ID_W'(c)))
          && ((head_q[c].kind != HEAD_WAIT) || skip_q[c] || abort_arm_q[c] || wait_armed_q[c]);
      fetch_req[c] = fetch_ok_q[c] && (fetch_took_q[c] ? fetch_more_q[c] : fetch_left_q[c]);
      dec_req[c]    = !head_valid_q[c] && !dec_busy_q[c]
          && (slot_full_q[c][issue_idx_q[c][0]] || slot_err_q[c][issue_idx_q[c][0]]);
      rec_entry[c] = entry_q[c][cons_idx_q[c][0]];
      rec_req[c] = !rec_busy_q[c] && rec_entry[c].valid;
      entry_any[c] = entry_q[c][0].valid || entry_q[c][1].valid;
      entry_eoj[c]  = (entry_q[c][0].valid && entry_q[c][0].end_of_job)
          || (entry_q[c][1].valid && entry_q[c][1].end_of_job);
      pre_ok[c] = ctx_cfg[c].enable && head_valid_q[c] && (head_q[c].kind == HEAD_GEMM)
          && !skip_q[c] && !abort_arm_q[c] && !owed_q[c] && !gemm_busy_q[c] && room[c]
          && !(dispatch_valid && (dispatch_ctx == CTX_ID_W'(c)));
      head_resume[c] = ctx_resume[c].valid && (ctx_resume[c].desc_idx == issue_idx_q[c]);
    end
  end

  // scheduler view
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_follow <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) ctx_follow[c] <= (issue_idx_q[c] + 1'b1) != prod_idx[c];
    end
  end

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      ctx_pending[c] = prod_idx[c] != cons_idx_q[c];
      ctx_queued[c] = prod_idx[c] != issue_idx_q[c];
      ctx_head_ready[c] = ctx_cfg[c].enable && disp_ok[c] && !abort_arm_q[c] && !owed_q[c];
      ctx_blocked[c]    = head_valid_q[c] && (head_q[c].kind == HEAD_WAIT) && !skip_q[c]
          && !wait_reached[c];
    end
  end

  // reached bit of every head, registered from the next head and the next counters
  mar_cmd_wait #(
      .CFG(CFG)
  ) u_wait (
      .clk          (clk),
      .rst_n        (rst_n),
      .load_valid   (res_valid),
      .load_ctx     (res_ctx),
      .load_head    (res_head),
      .head         (head_q),
      .sem_value    (sem_q),
      .sem_wr_valid (sem_wr_valid),
      .sem_wr_idx   (sem_wr_idx),
      .sem_wr_value (sem_wr_value),
      .sem_inc_valid(sem_inc_apply),
      .sem_inc_idx  (sem_inc_idx),
      .reached      (wait_reached)
  );

  // fetch and record commands
  mar_cmd_port #(
      .CFG(CFG)
  ) u_port (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctx_cfg        (ctx_cfg),
      .fetch_req      (fetch_req),
      .fetch_idx      (fetch_idx_q),
      .fetch_take     (fetch_take),
      .fetch_grant    (fetch_grant),
      .rec_req        (rec_req),
      .cons_idx       (cons_idx_q),
      .entry          (entry_q),
      .deadline_passed(deadline_passed),
      .time_low       (time_now[31:0]),
      .rec_take       (rec_take),
      .rec_grant      (rec_grant),
      .rec_gidx       (rec_gidx),
      .dma_cmd_valid  (dma_cmd_valid),
      .dma_cmd_ready  (dma_cmd_ready),
      .dma_cmd        (dma_cmd),
      .dma_done_valid (dma_done_valid),
      .idle           (port_idle)
  );

  // decoder arbiter
  mar_cmd_arbiter #(
      .N(NumCtx)
  ) u_dec_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (dec_req),
      .accept     (dec_ready),
      .grant_valid(dec_gv),
      .grant      (dec_grant),
      .grant_idx  (dec_gidx)
  );

  // decode and job hand-off
  assign dec_accept = dec_gv && dec_ready;
  assign disp_acc = dispatch_valid && dispatch_ready;
  assign job_ctx = dispatch_ctx[CtxW-1:0];
  assign dispatch_ready = !disp_busy && disp_ok[job_ctx];
  assign disp_resume = head_resume[job_ctx] ? ctx_resume[job_ctx] : '0;

  // standby read of a head that could be dispatched but for its fence
  assign stby_ctx = standby_ctx[CtxW-1:0];
  assign stby_in_range = (32'(standby_ctx) < NumCtx);
  assign pre_req_valid = standby_valid && stby_in_range && pre_ok[stby_ctx]
      && !(pre_sent_q && (pre_sent_ctx_q == stby_ctx));
  assign pre_resume = head_resume[stby_ctx] ? ctx_resume[stby_ctx] : '0;

  mar_cmd_decode #(
      .CFG(CFG)
  ) u_decode (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctx_cfg       (ctx_cfg),
      .beat_valid    (desc_beat_valid),
      .beat          (desc_beat),
      .req_valid     (dec_gv),
      .req_ready     (dec_ready),
      .req_ctx       (CTX_ID_W'(dec_gidx)),
      .req_slot      (issue_idx_q[dec_gidx][0]),
      .req_fetch_err (slot_err_q[dec_gidx][issue_idx_q[dec_gidx][0]]),
      .res_valid     (res_valid),
      .res_ctx       (res_ctx),
      .res_head      (res_head),
      .disp_valid    (disp_acc),
      .disp_ctx      (dispatch_ctx),
      .disp_slot     (issue_idx_q[job_ctx][0]),
      .disp_idx      (issue_idx_q[job_ctx]),
      .disp_resume   (disp_resume),
      .disp_busy     (disp_busy),
      .pre_req_valid (pre_req_valid),
      .pre_req_ready (pre_req_ready),
      .pre_req_ctx   (CTX_ID_W'(stby_ctx)),
      .pre_req_slot  (issue_idx_q[stby_ctx][0]),
      .pre_req_idx   (issue_idx_q[stby_ctx]),
      .pre_req_resume(pre_resume),
      .abort_valid   (abort_valid),
      .abort_ctx     (abort_ctx),
      .job_valid     (job_valid),
      .job_ready     (job_ready),
      .job           (job),
      .pre_valid     (pre_valid),
      .pre_ready     (pre_ready),
      .pre_job       (pre_job),
      .idle          (dec_idle)
  );

  // local issue: select, read head, compare semaphore, issue
  mar_cmd_issue #(
      .CFG(CFG)
  ) u_issue (
      .clk         (clk),
      .rst_n       (rst_n),
      .req         (head_req),
      .head        (head_q),
      .skip        (skip_q),
      .abort_arm   (abort_arm_q),
      .budget_arm  (budget_arm),
      .sel_valid   (head_gv),
      .sel_grant   (head_grant),
      .sem_value   (sem_q),
      .issue_valid (issue_valid),
      .issue_go    (issue_go),
      .issue_abort (issue_abort),
      .issue_budget(issue_budget),
      .issue_ctx   (issue_ctx),
      .issue_entry (issue_entry),
      .busy        (issue_busy)
  );

  // responses on the high port
  assign done_record = dma_done_valid && dma_done.tag[TAG_RECORD_BIT];
  assign done_fetch  = dma_done_valid && !dma_done.tag[TAG_RECORD_BIT];
  assign done_ctx    = dma_done.tag[TAG_CTX_LSB+:CtxW];
  assign done_slot   = dma_done.tag[TAG_SLOT_BIT];
  assign done_eoj    = rec_entry[done_ctx].end_of_job;
  assign done_irq    = rec_entry[done_ctx].irq;

  // A suspended GEMM stays the head and is issued only when it completes, so its slot, its
  // END_OF_JOB issue and the consumer index wait for the last done.
  assign gemm_ctx = done.ctx[CtxW-1:0];
  assign done_fin = done_valid && (!done.suspended || abort_run_q[gemm_ctx]);

  // An ABORT wins over the status of the done, also over a BUDGET_ABORT and over a done that
  // came before the sequencer saw the ABORT.
  assign fin_status = abort_run_q[gemm_ctx] ? ST_SW_ABORT : done.status;

  // per-context events
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      issue_here[c] = issue_valid && (issue_ctx == CtxW'(c));
      // the context's own disp_ok, so that dispatch_ready drives the port and the decoder only
      disp_here[c] = dispatch_valid && (job_ctx == CtxW'(c)) && !disp_busy && disp_ok[c];
      // An armed GEMM can be offered by the scheduler after the local pipeline took it, because
      // the scheduler decides from a registered ctx_head_ready. The dispatch keeps the head, and
      // the local issue is dropped, so the descriptor issues once, at its done.
      issue_drop[c] = issue_here[c]
          && (head_taken_q[c] || (dispatch_valid && (dispatch_ctx == CTX_ID_W'(c))));
      issue_take[c] = issue_here[c] && issue_go && !issue_drop[c];
      job_done_here[c] = done_valid && (gemm_ctx == CtxW'(c));
      // per-context abort bit, as for ctx_susp_retire, to keep the select off ctx_issue_eoj
      fin_here[c] = job_done_here[c] && (!done.suspended || abort_run_q[c]);
      issue_now[c] = issue_take[c] || fin_here[c];
      ctx_issue_eoj[c] = (issue_take[c] && issue_entry.end_of_job)
          || (fin_here[c] && head_q[c].end_of_job);
      // per-context abort bit, to keep the done's context select off this output
      ctx_susp_retire[c] = (issue_take[c] && susp_q[c])
          || (job_done_here[c] && done.suspended && abort_run_q[c]);
      rec_done_here[c] = done_record && (done_ctx == CtxW'(c));
      fetch_here[c] = fetch_take && fetch_grant[c];
    end
  end

  // An abort hits a GEMM dispatched in its cycle or earlier, also one of the next job running
  // behind a record with END_OF_JOB. Otherwise it arms the head, which then issues as SW_ABORT,
  // unless the job's END_OF_JOB has already issued, because an issued descriptor keeps its status.
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      abort_here[c] = abort_valid && (abort_ctx == CTX_ID_W'(c));
      run_now[c] = (gemm_busy_q[c] && !job_done_here[c]) || disp_here[c];
      run_set[c] = (abort_here[c] && run_now[c] && !abort_run_q[c])
          || (disp_here[c] && abort_arm_q[c]);
      arm_set[c] = 1'b0;
      if (abort_here[c] && !run_now[c] && !abort_run_q[c] && !entry_eoj[c]) begin
        if (fin_here[c]) begin
          arm_set[c] = !head_q[c].end_of_job && (issue_idx_q[c] + 1'b1 != prod_idx[c]);
        end else if (issue_take[c]) begin
          arm_set[c] = !issue_abort && !issue_entry.end_of_job
              && (issue_idx_q[c] + 1'b1 != prod_idx[c]);
        end else begin
          arm_set[c] = (issue_idx_q[c] != prod_idx[c]);
        end
      end
      arm_clr[c] = (issue_take[c] && (issue_abort || issue_entry.end_of_job))
          || (disp_here[c] && abort_arm_q[c]);

      // a resume point is dropped when its descriptor is retired
      clr_set[c] = (fin_here[c] && (ctx_resume[c].valid || done.suspended))
          || (issue_take[c] && (issue_abort || issue_budget) && ctx_resume[c].valid);
    end
  end

  // An overrun is owed by a GEMM that is in the sequencer, dispatched in the overrun's cycle or
  // suspended, until its final done or its retirement. A suspended GEMM that owes one is armed
  // and issues locally as BUDGET_ABORT. mar_top stops a GEMM in the sequencer, and one that a
  // lagging decision dispatches onto the armed head.
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      overrun_here[c] = overrun_valid && (overrun_ctx == CTX_ID_W'(c));
      owed_set[c] = overrun_here[c] && (gemm_busy_q[c] || disp_here[c] || susp_q[c]);
      owed_clr[c] = fin_here[c] || issue_take[c];
      budget_arm[c] = owed_q[c] && !gemm_busy_q[c];
    end
  end

  // next fetch count
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      fetch_cnt_next[c] = fetch_cnt_q[c] + CntW'(fetch_here[c]) - CntW'(issue_now[c]);
    end
  end

  // The fetch request is built from registers only, so that neither ctx_cfg nor prod_idx reaches
  // the fetch arbiter and no compare follows a grant. The producer index is compared against the
  // fetch index and the one after it, and a grant in the cycle before picks the second. ENABLE
  // and a new producer index are seen a cycle late, which is safe because the producer index
  // only moves forward.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_ok_q   <= '0;
      fetch_left_q <= '0;
      fetch_more_q <= '0;
      fetch_took_q <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        fetch_ok_q[c]   <= ctx_cfg[c].enable && (fetch_cnt_next[c] != SlotsFull);
        fetch_left_q[c] <= prod_idx[c] != fetch_idx_q[c];
        fetch_more_q[c] <= prod_idx[c] != fetch_idx_q[c] + 1'b1;
      end
      fetch_took_q <= fetch_here;
    end
  end

  // per-context state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NumCtx; c++) begin
        fetch_idx_q[c]   <= '0;
        issue_idx_q[c]   <= '0;
        cons_idx_q[c]    <= '0;
        fetch_cnt_q[c]   <= '0;
        compl_cnt_q[c]   <= '0;
        slot_full_q[c]   <= '0;
        slot_err_q[c]    <= '0;
        head_q[c]        <= '0;
        last_status_q[c] <= ST_OK;
        for (int s = 0; s < DESC_SLOTS; s++) entry_q[c][s] <= '0;
      end
      head_valid_q   <= '0;
      dec_busy_q     <= '0;
      head_lock_q    <= '0;
      head_taken_q   <= '0;
      wait_armed_q   <= '0;
      skip_q         <= '0;
      gemm_busy_q    <= '0;
      abort_arm_q    <= '0;
      abort_run_q    <= '0;
      owed_q         <= '0;
      susp_q         <= '0;
      clr_owed_q     <= '0;
      pre_sent_q     <= 1'b0;
      pre_sent_ctx_q <= '0;
      rec_busy_q     <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin

        // indices and counts
        if (fetch_here[c]) fetch_idx_q[c] <= fetch_idx_q[c] + 1'b1;
        if (issue_now[c]) issue_idx_q[c] <= issue_idx_q[c] + 1'b1;
        if (rec_done_here[c]) cons_idx_q[c] <= cons_idx_q[c] + 1'b1;
        fetch_cnt_q[c] <= fetch_cnt_next[c];
        compl_cnt_q[c] <= compl_cnt_q[c] + CntW'(issue_now[c]) - CntW'(rec_done_here[c]);

        // descriptor slots
        if (done_fetch && (done_ctx == CtxW'(c))) begin
          slot_full_q[c][done_slot] <= !dma_done.error;
          slot_err_q[c][done_slot]  <= dma_done.error;
        end
        if (issue_now[c]) begin
          slot_full_q[c][issue_idx_q[c][0]] <= 1'b0;
          slot_err_q[c][issue_idx_q[c][0]]  <= 1'b0;
        end

        // head
        if (dec_accept && dec_grant[c]) dec_busy_q[c] <= 1'b1;
        if (res_valid && (res_ctx == CTX_ID_W'(c))) begin
          head_q[c]       <= res_head;
          head_valid_q[c] <= 1'b1;
          dec_busy_q[c]   <= 1'b0;
        end
        if (issue_now[c]) head_valid_q[c] <= 1'b0;
        if (head_gv && head_grant[c]) head_lock_q[c] <= 1'b1;
        if (issue_here[c]) head_lock_q[c] <= 1'b0;
        if (issue_here[c]) head_taken_q[c] <= 1'b0;
        else if (disp_here[c] && head_lock_q[c]) head_taken_q[c] <= 1'b1;

        // wait polls
        if (res_valid && (res_ctx == CTX_ID_W'(c))) wait_armed_q[c] <= 1'b1;
        else if (issue_here[c] && !issue_go) wait_armed_q[c] <= poll_rearm;
        else if (sem_changed) wait_armed_q[c] <= 1'b1;

        // job failure state
        if (issue_take[c]) begin
          skip_q[c] <= (issue_entry.status != ST_OK) && !issue_entry.end_of_job;
        end
        if (disp_here[c]) gemm_busy_q[c] <= 1'b1;
        if (job_done_here[c]) gemm_busy_q[c] <= 1'b0;
        if (fin_here[c]) skip_q[c] <= (fin_status != ST_OK) && !head_q[c].end_of_job;

        // aborts
        if (arm_clr[c]) abort_arm_q[c] <= 1'b0;
        if (arm_set[c]) abort_arm_q[c] <= 1'b1;
        if (job_done_here[c]) abort_run_q[c] <= 1'b0;
        if (run_set[c]) abort_run_q[c] <= 1'b1;

        // overruns, where a final done or a retirement in the overrun's cycle wins
        owed_q[c] <= (owed_q[c] || owed_set[c]) && !owed_clr[c];
        if (job_done_here[c] && !fin_here[c]) susp_q[c] <= 1'b1;
        else if (disp_here[c] || issue_now[c]) susp_q[c] <= 1'b0;

        // a new resume point replaces a clear still owed for the old one
        if (clr_set[c]) clr_owed_q[c] <= 1'b1;
        else if (clr_gv && clr_grant[c]) clr_owed_q[c] <= 1'b0;
        else if (job_done_here[c] && !done_fin) clr_owed_q[c] <= 1'b0;

        // completion entries
        if (rec_take && rec_grant[c]) rec_busy_q[c] <= 1'b1;
        // a record write that fails is not repeated, and STATUS reports it instead
        if (rec_done_here[c]) begin
          rec_busy_q[c]                      <= 1'b0;
          last_status_q[c]                   <= dma_done.error ? ST_DMA_ERROR : rec_entry[c].status;
          entry_q[c][cons_idx_q[c][0]].valid <= 1'b0;
        end
        if (issue_take[c]) begin
          entry_q[c][issue_idx_q[c][0]] <= issue_entry;
        end
        if (fin_here[c]) begin
          entry_q[c][issue_idx_q[c][0]].valid      <= 1'b1;
          entry_q[c][issue_idx_q[c][0]].status     <= fin_status;
          entry_q[c][issue_idx_q[c][0]].end_of_job <= head_q[c].end_of_job;
          entry_q[c][issue_idx_q[c][0]].irq        <= head_q[c].irq;
          entry_q[c][issue_idx_q[c][0]].signal     <= 1'b0;
          entry_q[c][issue_idx_q[c][0]].sem        <= '0;
        end
      end

      // a standby head is offered once while it stays the head and standby stays on it
      if (pre_req_valid && pre_req_ready) begin
        pre_sent_q     <= 1'b1;
        pre_sent_ctx_q <= stby_ctx;
      end else if (!standby_valid || (stby_ctx != pre_sent_ctx_q) || issue_now[pre_sent_ctx_q]) begin
        pre_sent_q <= 1'b0;
      end
    end
  end

  // resume clears and DMA aborts
  mar_cmd_arbiter #(
      .N(NumCtx)
  ) u_clr_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (clr_owed_q),
      .accept     (1'b1),
      .grant_valid(clr_gv),
      .grant      (clr_grant),
      .grant_idx  (clr_gidx)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resume_clr_valid_q <= 1'b0;
      resume_clr_ctx_q   <= '0;
      dma_abort_valid_q  <= 1'b0;
      dma_abort_ctx_q    <= '0;
    end else begin
      resume_clr_valid_q <= clr_gv;
      if (clr_gv) resume_clr_ctx_q <= CTX_ID_W'(clr_gidx);
      dma_abort_valid_q <= (run_set != '0);
      for (int c = 0; c < NumCtx; c++) begin
        if (run_set[c]) dma_abort_ctx_q <= CTX_ID_W'(c);
      end
    end
  end

  // The scheduler clears a periodic context's release two cycles after the job's last descriptor
  // issues, so local descriptors of the next job wait that long.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eoj_hold_q  <= '0;
      eoj_hold2_q <= '0;
    end else begin
      eoj_hold_q  <= ctx_issue_eoj;
      eoj_hold2_q <= eoj_hold_q;
    end
  end

  // pending times of the next descriptors
  logic [TimeW-1:0] mark_time[NumCtx];

  mar_cmd_mark #(
      .CFG(CFG)
  ) u_mark (
      .clk       (clk),
      .rst_n     (rst_n),
      .time_now  (time_now[TimeW-1:0]),
      .prod_idx  (prod_idx),
      .issue_idx (issue_idx_q),
      .issue_now (issue_now),
      .pend_valid(ctx_pend_valid),
      .pend_time (mark_time)
  );

  always_comb begin
    for (int c = 0; c < NumCtx; c++) ctx_pend_time[c] = MAX_TIME_W'(mark_time[c]);
  end

  // semaphores
  mar_cmd_sem #(
      .CFG(CFG)
  ) u_sem (
      .clk          (clk),
      .rst_n        (rst_n),
      .inc_valid    (rec_take && rec_entry[rec_gidx].signal),
      .inc_idx      (rec_entry[rec_gidx].sem),
      .sem_wr_valid (sem_wr_valid),
      .sem_wr_idx   (sem_wr_idx),
      .sem_wr_value (sem_wr_value),
      .value        (sem_q),
      .inc_apply    (sem_inc_apply),
      .inc_apply_idx(sem_inc_idx),
      .changed      (sem_changed),
      .changed_prev (sem_changed_q)
  );

  assign sem_value  = sem_q;

  // A semaphore that changes in the compare or issue stage of a missed poll is not seen by it,
  // so the wait polls again.
  assign poll_rearm = sem_changed || sem_changed_q;

  // retirement and status events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_valid_q  <= 1'b0;
      retire_ctx_q    <= '0;
      retire_eoj_q    <= 1'b0;
      irq_set_valid_q <= 1'b0;
      err_set_q       <= '0;
    end else begin
      retire_valid_q  <= done_record;
      irq_set_valid_q <= done_record && done_irq;
      if (done_record) begin
        retire_ctx_q <= CTX_ID_W'(done_ctx);
        retire_eoj_q <= done_eoj;
      end
      err_set_q <= '0;
      err_set_q[ERR_DMA]       <= (dma_done_valid && dma_done.error)
          || (done_fin && (fin_status == ST_DMA_ERROR));
      err_set_q[ERR_DECODE] <= issue_valid && issue_go && (issue_entry.status == ST_DECODE_ERROR);
    end
  end

  assign cons_idx = cons_idx_q;
  assign ctx_last_status = last_status_q;
  assign retire_valid = retire_valid_q;
  assign retire_ctx = retire_ctx_q;
  assign retire_end_of_job = retire_eoj_q;
  assign irq_set_valid = irq_set_valid_q;
  assign irq_set_ctx = retire_ctx_q;
  assign err_set = err_set_q;
  assign idle = port_idle && (entry_any == '0) && dec_idle && !issue_busy && (clr_owed_q == '0);
  assign resume_clr_valid = resume_clr_valid_q;
  assign resume_clr_ctx = resume_clr_ctx_q;
  assign dma_abort_valid = dma_abort_valid_q;
  assign dma_abort_ctx = dma_abort_ctx_q;
  assign ctx_overrun_owed = owed_q;

`ifndef SYNTHESIS
  // the checks read one field of the record
  /* verilator lint_off UNUSEDSIGNAL */
  mar_record_t cmd_record;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cmd_record = mar_record_t'(dma_cmd.imm);

  // inputs keep their protocols
  assert property (@(posedge clk) disable iff (!rst_n) dispatch_valid && !dispatch_ready
                   |=> dispatch_valid && $stable(
      dispatch_ctx
  ));
  assert property (@(posedge clk) disable iff (!rst_n) dispatch_valid |-> disp_ok[job_ctx]);
  assert property (@(posedge clk) disable iff (!rst_n) done_valid
                   |-> gemm_busy_q[done.ctx[CtxW-1:0]]);
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(run_set));
  assert property (@(posedge clk) disable iff (!rst_n) (abort_arm_q & (gemm_busy_q | abort_run_q)) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) pre_valid && !pre_ready
                   |=> pre_valid && $stable(
      pre_job
  ));
  assert property (@(posedge clk) disable iff (!rst_n) done_record |-> rec_busy_q[done_ctx]);
  assert property (@(posedge clk) disable iff (!rst_n) done_fetch
                   |-> !slot_full_q[done_ctx][done_slot] && !slot_err_q[done_ctx][done_slot]);

  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx_checks
    // ring indices stay ordered: consumer, issue, fetch, producer
    assert property (@(posedge clk) disable iff (!rst_n)
                     issue_idx_q[c] - cons_idx_q[c] == RING_IDX_W'(compl_cnt_q[c]));
    assert property (@(posedge clk) disable iff (!rst_n)
                     fetch_idx_q[c] - issue_idx_q[c] == RING_IDX_W'(fetch_cnt_q[c]));
    assert property (@(posedge clk) disable iff (!rst_n)
                     compl_cnt_q[c] <= SlotsFull && fetch_cnt_q[c] <= SlotsFull);
    assert property (@(posedge clk) disable iff (!rst_n)
                     fetch_idx_q[c] - cons_idx_q[c] <= prod_idx[c] - cons_idx_q[c]);

    // one record response moves the consumer index by exactly one
    logic [RING_IDX_W-1:0] cons_prev_q;
    logic                  rec_done_prev_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cons_prev_q     <= '0;
        rec_done_prev_q <= 1'b0;
      end else begin
        cons_prev_q     <= cons_idx_q[c];
        rec_done_prev_q <= done_record && (done_ctx == CtxW'(c));
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
                     cons_idx_q[c] == cons_prev_q + RING_IDX_W'(rec_done_prev_q));
    assert property (@(posedge clk) disable iff (!rst_n)
                     (retire_valid && (retire_ctx == CTX_ID_W'(c))) == rec_done_prev_q);

    // records leave in ring order, one at a time per context
    assert property (@(posedge clk) disable iff (!rst_n)
                     dma_cmd_valid && (dma_cmd.op == DMA_RECORD) && (dma_cmd.ctx == CTX_ID_W'(c))
                     |-> rec_busy_q[c] && (cmd_record.desc_idx == cons_idx_q[c])
                     && (compl_cnt_q[c] != '0));

    // a fetch never passes the producer
    assert property (@(posedge clk) disable iff (!rst_n)
                     fetch_take && fetch_grant[c] |-> fetch_idx_q[c] != prod_idx[c]);

    // every descriptor issues once, through the local pipeline or at the done of its dispatch
    logic [RING_IDX_W-1:0] disp_idx_q;
    logic [RING_IDX_W-1:0] lock_idx_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        disp_idx_q <= '0;
        lock_idx_q <= '0;
      end else begin
        if (disp_here[c]) disp_idx_q <= issue_idx_q[c];
        if (head_gv && head_grant[c]) lock_idx_q <= issue_idx_q[c];
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) !(issue_take[c] && fin_here[c]));
    assert property (@(posedge clk) disable iff (!rst_n)
                     fin_here[c] |-> issue_idx_q[c] == disp_idx_q);
    assert property (@(posedge clk) disable iff (!rst_n)
                     issue_take[c] |-> !gemm_busy_q[c] && (issue_idx_q[c] == lock_idx_q));
    assert property (@(posedge clk) disable iff (!rst_n) head_taken_q[c] |-> head_lock_q[c]);

    // an armed abort always has a pending descriptor to land on
    assert property (@(posedge clk) disable iff (!rst_n)
                     abort_arm_q[c] |-> issue_idx_q[c] != prod_idx[c]);

    // an owed overrun belongs to the head GEMM, in the sequencer or suspended
    assert property (@(posedge clk) disable iff (!rst_n) owed_q[c] |-> gemm_busy_q[c] || susp_q[c]);
    assert property (@(posedge clk) disable iff (!rst_n)
                     susp_q[c] |-> head_valid_q[c] && (head_q[c].kind == HEAD_GEMM)
                     && !gemm_busy_q[c]);
    assert property (@(posedge clk) disable iff (!rst_n)
                     issue_take[c] && issue_budget |-> susp_q[c] && owed_q[c]);

    // a dispatched GEMM is the head, with its fence met
    assert property (@(posedge clk) disable iff (!rst_n)
                     disp_acc && (job_ctx == CtxW'(c))
                     |-> head_valid_q[c] && (head_q[c].kind == HEAD_GEMM) && !skip_q[c]
                     && (!head_q[c].fence || (compl_cnt_q[c] == '0)));

    // completion entries match the count
    assert property (@(posedge clk) disable iff (!rst_n)
                     32'(entry_q[c][0].valid) + 32'(entry_q[c][1].valid) == 32'(compl_cnt_q[c]));

    // A suspended retirement is the local issue of a suspended head GEMM or a done with
    // suspended set, never a final done. Its descriptor issues in that cycle as an abort.
    assert property (@(posedge clk) disable iff (!rst_n)
                     ctx_susp_retire[c]
                     |-> (susp_q[c] && head_valid_q[c] && (head_q[c].kind == HEAD_GEMM))
                     || (job_done_here[c] && done.suspended));
    assert property (@(posedge clk) disable iff (!rst_n)
                     ctx_susp_retire[c] |-> !(job_done_here[c] && !done.suspended));
    assert property (@(posedge clk) disable iff (!rst_n) ctx_susp_retire[c] |-> issue_now[c]);
    assert property (@(posedge clk) disable iff (!rst_n)
                     ctx_susp_retire[c] && issue_take[c]
                     |-> (issue_entry.status == ST_SW_ABORT) || (issue_entry.status == ST_BUDGET_ABORT));
    assert property (@(posedge clk) disable iff (!rst_n)
                     ctx_susp_retire[c] && fin_here[c] |-> fin_status == ST_SW_ABORT);
    assert property (@(posedge clk) disable iff (!rst_n)
                     ctx_susp_retire[c] && !job_done_here[c]
                     |-> !(dispatch_valid && (dispatch_ctx == CTX_ID_W'(c))));
  end
`endif

endmodule
