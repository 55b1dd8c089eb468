module mar_sched_formal
  import mar_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input mar_ctx_cfg_t                  ctx_cfg          [4],
    input mar_disc_e                     sched_discipline,
    input logic                          engine_enable,
    input logic                          dispatch_hold,
    input logic         [          15:0] prescaler,
    input logic                          time_wr_valid,
    input logic         [MAX_TIME_W-1:0] time_wr_value,
    input logic         [           3:0] ctx_pending,
    input logic         [           3:0] ctx_queued,
    input logic         [           3:0] ctx_head_ready,
    input logic         [           3:0] ctx_blocked,
    input logic         [           3:0] ctx_pend_valid,
    input logic         [MAX_TIME_W-1:0] ctx_pend_time    [4],
    input logic                          seq_free,
    input logic                          dispatch_ready,
    input logic                          retire_valid,
    input logic         [  CTX_ID_W-1:0] retire_ctx,
    input logic                          retire_end_of_job,
    input logic                          job_stop,
    input logic                          job_start_valid,
    input logic         [  CTX_ID_W-1:0] job_start_ctx,
    input logic                          job_done_valid,
    input logic         [  CTX_ID_W-1:0] job_done_ctx,
    input logic                          job_suspended,
    input logic         [           3:0] ctx_issue_eoj,
    input logic         [           3:0] ctx_susp_retire,
    input logic                          tile_boundary,
    input logic         [REL_TIME_W-1:0] lead_time
);

  // small configuration with a 6-bit time base, used by the proof only
  localparam mar_cfg_t ProofCfg = '{
      ARRAY_DIM: 4,
      NUM_CTX: 4,
      NUM_SEM: 4,
      SPAD_BANKS: 4,
      SPAD_BANK_LINES: 256,
      AXI_ADDR_W: 40,
      AXI_ID_W: 4,
      MAX_RD: 4,
      MAX_WR: 2,
      TIME_W: 6
  };
  localparam int unsigned NumCtx = 4;
  localparam int unsigned TimeW = 6;
  localparam int unsigned Behind = 12;
  localparam int unsigned Ahead = 4;
  localparam int unsigned MaxDeadline = 16;

  typedef logic [TimeW-1:0] time_t;
  typedef logic [CTX_ID_W-1:0] ctx_id_t;

  logic    [MAX_TIME_W-1:0] time_now;
  logic                     dispatch_valid;
  ctx_id_t                  dispatch_ctx;
  logic                     preempt_req;
  logic    [    NumCtx-1:0] deadline_passed;
  logic    [    NumCtx-1:0] ctx_running;
  logic    [    NumCtx-1:0] ctx_ready;
  logic                     release_armed;
  logic                     overrun_err;
  logic                     deadline_err;
  logic                     decision_valid;
  logic                     decision_none;
  ctx_id_t                  decision_ctx;
  logic    [    NumCtx-1:0] ctx_release_ok;
  logic                     standby_valid;
  ctx_id_t                  standby_ctx;
  logic                     standby_preempt;

  mar_sched #(
      .CFG(ProofCfg)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctx_cfg          (ctx_cfg),
      .sched_discipline (sched_discipline),
      .engine_enable    (engine_enable),
      .dispatch_hold    (dispatch_hold),
      .prescaler        (prescaler),
      .time_wr_valid    (time_wr_valid),
      .time_wr_value    (time_wr_value),
      .time_now         (time_now),
      .ctx_pending      (ctx_pending),
      .ctx_queued       (ctx_queued),
      .ctx_head_ready   (ctx_head_ready),
      .ctx_blocked      (ctx_blocked),
      .ctx_follow       ('1),
      .ctx_pend_valid   (ctx_pend_valid),
      .ctx_pend_time    (ctx_pend_time),
      .seq_free         (seq_free),
      .dispatch_valid   (dispatch_valid),
      .dispatch_ready   (dispatch_ready),
      .dispatch_ctx     (dispatch_ctx),
      .retire_valid     (retire_valid),
      .retire_ctx       (retire_ctx),
      .retire_end_of_job(retire_end_of_job),
      .ctx_susp_retire  (ctx_susp_retire),
      .job_stop         (job_stop),
      .job_start_valid  (job_start_valid),
      .job_start_ctx    (job_start_ctx),
      .job_done_valid   (job_done_valid),
      .job_done_ctx     (job_done_ctx),
      .job_suspended    (job_suspended),
      .ctx_issue_eoj    (ctx_issue_eoj),
      .ctx_release_ok   (ctx_release_ok),
      .preempt_req      (preempt_req),
      .tile_boundary    (tile_boundary),
      .lead_time        (lead_time),
      .standby_valid    (standby_valid),
      .standby_ctx      (standby_ctx),
      .standby_preempt  (standby_preempt),
      .deadline_passed  (deadline_passed),
      .ctx_running      (ctx_running),
      .ctx_ready        (ctx_ready),
      .release_armed    (release_armed),
      .overrun_err      (overrun_err),
      .deadline_err     (deadline_err),
      .decision_valid   (decision_valid),
      .decision_none    (decision_none),
      .decision_ctx     (decision_ctx)
  );

  // reset in the first cycle only
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started)
      assume (!rst_n);
      else assume (rst_n);
  end

  // inputs as the scheduler registers them, ctx_pending and ctx_queued excepted
  mar_ctx_cfg_t [NumCtx-1:0] v_cfg;
  mar_disc_e                 v_disc;
  logic         [NumCtx-1:0] v_blocked;
  logic         [NumCtx-1:0] v_issue;

  always_ff @(posedge clk) begin
    for (int c = 0; c < NumCtx; c++) v_cfg[c] <= rst_n ? ctx_cfg[c] : '0;
    v_disc    <= rst_n ? sched_discipline : DISC_FP;
    v_blocked <= rst_n ? ctx_blocked : '0;
    v_issue   <= rst_n ? ctx_issue_eoj : '0;
  end

  function automatic logic edf_before(time_t a, time_t b);
    time_t diff;
    diff = a - b;
    return diff[TimeW-1];
  endfunction

  // job start times and release chains
  logic  [NumCtx-1:0] pending_q;
  logic  [NumCtx-1:0] queued_q;
  logic  [NumCtx-1:0] gap_q;
  logic  [NumCtx-1:0] arrived_q;
  logic  [NumCtx-1:0] arrive;
  logic  [NumCtx-1:0] periodic;
  logic  [NumCtx-1:0] chain_q;
  logic  [NumCtx-1:0] moved_q;
  logic  [NumCtx-1:0] reached_q;
  time_t [NumCtx-1:0] rel_q;
  logic  [NumCtx-1:0] next_reached;
  time_t [NumCtx-1:0] start_q;
  time_t [NumCtx-1:0] start_now;
  time_t [NumCtx-1:0] head_q;
  logic  [NumCtx-1:0] head_pend_q;
  logic  [NumCtx-1:0] late_q;
  logic  [NumCtx-1:0] restart;
  time_t              now;

  assign now = time_now[TimeW-1:0];

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      // The next job arrives two cycles after the previous one's END_OF_JOB issue, or when it is
      // rung if nothing was queued then. It starts at its release when periodic, unless rung a
      // period or more late, or else when it became the head job. A chained job queued behind
      // the head job is judged and restarted from its pending time, taken in the cycle after the
      // issue, and from the time base when none was given then.
      arrive[c] = ctx_queued[c] && (!pending_q[c] || moved_q[c] || gap_q[c]);
      periodic[c] = v_cfg[c].enable && v_cfg[c].periodic;
      // the release after the head job's has come, which keeps a chain released across its
      // END_OF_JOB issue
      next_reached[c] = !edf_before(now, rel_q[c] + time_t'(v_cfg[c].period));
      restart[c] = chain_q[c] && (((!pending_q[c] || gap_q[c] || (moved_q[c] && !head_pend_q[c]))
          && next_reached[c]) || (pending_q[c] && moved_q[c] && head_pend_q[c] && late_q[c]));
      if (chain_q[c] && !restart[c]) start_now[c] = rel_q[c];
      else if (pending_q[c] && moved_q[c] && (head_pend_q[c] || !chain_q[c]))
        start_now[c] = head_q[c];
      else start_now[c] = now;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q   <= '0;
      queued_q    <= '0;
      gap_q       <= '0;
      arrived_q   <= '0;
      chain_q     <= '0;
      moved_q     <= '0;
      reached_q   <= '0;
      head_pend_q <= '0;
      late_q      <= '0;
    end else begin
      pending_q   <= ctx_pending;
      queued_q    <= ctx_queued;
      gap_q       <= (moved_q | gap_q) & ~ctx_queued & ctx_pending;
      arrived_q   <= arrived_q | arrive;
      moved_q     <= v_issue;
      head_pend_q <= v_issue & chain_q & ctx_pend_valid;
      for (int c = 0; c < NumCtx; c++) begin
        late_q[c] <= !edf_before(ctx_pend_time[c][TimeW-1:0], rel_q[c] + time_t'(v_cfg[c].period));
        if (!periodic[c]) begin
          chain_q[c]   <= 1'b0;
          reached_q[c] <= 1'b0;
        end else if (arrive[c] && (!chain_q[c] || restart[c])) begin
          chain_q[c]   <= 1'b1;
          reached_q[c] <= 1'b1;
          rel_q[c]     <= (pending_q[c] && moved_q[c] && head_pend_q[c]) ? head_q[c] : now;
        end else if (ctx_issue_eoj[c] && chain_q[c]) begin
          reached_q[c] <= next_reached[c];
          rel_q[c]     <= rel_q[c] + time_t'(v_cfg[c].period);
        end else if (chain_q[c] && !edf_before(now, rel_q[c])) begin
          reached_q[c] <= 1'b1;
        end
      end
    end
    for (int c = 0; c < NumCtx; c++) begin
      if (arrive[c]) start_q[c] <= start_now[c];
      if (ctx_issue_eoj[c]) head_q[c] <= now;
      else if (v_issue[c] && chain_q[c] && ctx_pend_valid[c])
        head_q[c] <= ctx_pend_time[c][TimeW-1:0];
    end
  end

  // a chained context is released exactly when its release time has been reached
  always_comb begin
    if (rst_n) begin
      for (int c = 0; c < NumCtx; c++) assert (ctx_release_ok[c] == (!chain_q[c] || reached_q[c]));
    end
  end

  // jobs that have stopped and wait for their done, at the ports and as the scheduler sees them
  logic    [NumCtx-1:0] stop_wait_q;
  logic    [NumCtx-1:0] suspended_q;
  logic                 done_q;
  logic    [NumCtx-1:0] drain_q;
  logic                 v_done;
  ctx_id_t              v_done_ctx;
  logic    [NumCtx-1:0] excl_next;
  logic    [NumCtx-1:0] drain_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stop_wait_q <= '0;
      suspended_q <= '0;
      drain_q     <= '0;
      v_done      <= 1'b0;
      v_done_ctx  <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (job_done_valid && job_done_ctx == ctx_id_t'(c)) stop_wait_q[c] <= 1'b0;
        else if (job_stop && ctx_running[c]) stop_wait_q[c] <= 1'b1;
        if (ctx_susp_retire[c]
            || (dispatch_valid && dispatch_ready && dispatch_ctx == ctx_id_t'(c)))
          suspended_q[c] <= 1'b0;
        else if (job_done_valid && job_suspended && job_done_ctx == ctx_id_t'(c))
          suspended_q[c] <= 1'b1;
      end
      drain_q    <= drain_next;
      v_done     <= job_done_valid;
      v_done_ctx <= job_done_ctx;
    end
  end

  // the running and the draining contexts after this edge, without a dispatch
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      excl_next[c] = ctx_running[c] && !done_q;
      drain_next[c] = (drain_q[c] || (ctx_running[c] && done_q))
          && !(v_done && v_done_ctx == ctx_id_t'(c));
    end
  end

  // Software keeps the start of every pending job less than Behind ticks behind the time base or
  // less than Ahead ticks ahead of it, for a release still to come. With deadlines below
  // MaxDeadline, all live keys then lie within half the wrap. Keys of ended jobs are not
  // constrained.
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      assume (ctx_cfg[c].prio < 4);
      assume (ctx_cfg[c].period < 8);
      assume (ctx_cfg[c].deadline < MaxDeadline);
      if (arrived_q[c] && (ctx_pending[c] || pending_q[c])) begin
        assume (time_t'(now - start_q[c]) < time_t'(Behind)
            || time_t'(start_q[c] - now) < time_t'(Ahead));
      end
      // a queued descriptor is pending, and a context becomes pending only by a doorbell
      assume (!ctx_queued[c] || ctx_pending[c]);
      assume (!ctx_pending[c] || pending_q[c] || ctx_queued[c]);
      // an end of job issues from a head queued for two cycles, once in two cycles
      assume (!ctx_issue_eoj[c] || (ctx_queued[c] && queued_q[c] && !arrive[c] && !v_issue[c]));
    end
    assume (!(job_stop && ctx_running == '0));
    // The stop of mar_seq_dual is the fall of its front, and an instance becomes the front only by
    // taking the job of a new dispatch, so a job stops once. ctx_running still holds in the cycle
    // after the stop, when no second stop can come.
    assume (!(job_stop && done_q));
    // the first tile starts with the dispatch, as the top level connects it in this release
    assume (job_start_valid == (dispatch_valid && dispatch_ready));
    assume (!job_start_valid || job_start_ctx == dispatch_ctx);
    // mar_seq_dual: one done in a cycle, for a job that has stopped and has had no done, at the
    // earliest in the cycle of its stop
    assume (!job_done_valid || (32'(job_done_ctx) < NumCtx && (stop_wait_q[job_done_ctx]
        || (job_stop && ctx_running[job_done_ctx]))));
    // mar_cmd retires a suspended GEMM at its suspended done, when an ABORT makes that done
    // final, or later through its local issue while the context is neither running nor offered
    for (int c = 0; c < NumCtx; c++) begin
      assume (!ctx_susp_retire[c]
          || (job_done_valid && job_suspended && job_done_ctx == ctx_id_t'(c))
          || (suspended_q[c] && !ctx_running[c]
          && !(dispatch_valid && dispatch_ctx == ctx_id_t'(c))));
    end
`ifdef PROOF_DISC
    assume (sched_discipline == `PROOF_DISC);
`endif
  end

  // Reference choice from the registered inputs, compared two cycles later. Releases enter
  // through the scheduler's own release bits, which the assertion above ties to the chains.
  logic    [NumCtx-1:0] ready;
  logic                 ref_any;
  ctx_id_t              ref_ctx;
  logic    [       1:0] ref_any_q;
  ctx_id_t [       1:0] ref_ctx_q;
  logic    [       1:0] live_q;
  logic                 runs;
  ctx_id_t              run_ctx;
  logic                 ref_better;
  logic    [       1:0] ref_better_q;
  logic                 runs_q;
  logic                 preempt_q;
  logic                 dispatch_q;
  logic    [NumCtx-1:0] next_ready;
  logic                 next_any;
  ctx_id_t              next_ctx;
  logic    [       1:0] next_any_q;
  ctx_id_t [       1:0] next_ctx_q;

  // the running context, from dispatch to the registered job end
  always_comb begin
    run_ctx = '0;
    for (int c = 0; c < NumCtx; c++) if (ctx_running[c]) run_ctx = ctx_id_t'(c);
    runs = ctx_running != '0 && !done_q;
  end

  always_comb begin
    time_t key_abs [NumCtx];
    time_t run_abs;
    ready   = '0;
    ref_any = 1'b0;
    ref_ctx = '0;
    for (int c = 0; c < NumCtx; c++) begin
      key_abs[c] = (arrive[c] ? start_now[c] : start_q[c]) + time_t'(v_cfg[c].deadline);
      ready[c]   = v_cfg[c].enable && ctx_cfg[c].enable && ctx_queued[c]
          && !(ctx_issue_eoj[c] && chain_q[c] && !next_reached[c])
          && !v_blocked[c] && !ctx_running[c] && ctx_release_ok[c];
    end
    for (int c = 0; c < NumCtx; c++) begin
      if (ready[c]) begin
        if (!ref_any) begin
          ref_any = 1'b1;
          ref_ctx = ctx_id_t'(c);
        end else if (v_disc == DISC_RM) begin
          if (v_cfg[c].period < v_cfg[ref_ctx].period) ref_ctx = ctx_id_t'(c);
        end else if (v_disc == DISC_EDF) begin
          if (edf_before(key_abs[c], key_abs[ref_ctx])) ref_ctx = ctx_id_t'(c);
        end else begin
          if (v_cfg[c].prio < v_cfg[ref_ctx].prio) ref_ctx = ctx_id_t'(c);
        end
      end
    end
    // for the dispatch, the running context is the one after this edge
    next_ready = '0;
    next_any   = 1'b0;
    next_ctx   = '0;
    for (int c = 0; c < NumCtx; c++) begin
      next_ready[c] = v_cfg[c].enable && ctx_cfg[c].enable && ctx_queued[c]
          && !(ctx_issue_eoj[c] && chain_q[c] && !next_reached[c])
          && !v_blocked[c] && !excl_next[c] && ctx_release_ok[c];
      if (next_ready[c]) begin
        if (!next_any) begin
          next_any = 1'b1;
          next_ctx = ctx_id_t'(c);
        end else if (v_disc == DISC_RM) begin
          if (v_cfg[c].period < v_cfg[next_ctx].period) next_ctx = ctx_id_t'(c);
        end else if (v_disc == DISC_EDF) begin
          if (edf_before(key_abs[c], key_abs[next_ctx])) next_ctx = ctx_id_t'(c);
        end else begin
          if (v_cfg[c].prio < v_cfg[next_ctx].prio) next_ctx = ctx_id_t'(c);
        end
      end
    end
    // strictly lower than the running job's key, with no tie-break
    run_abs = start_q[run_ctx] + time_t'(v_cfg[run_ctx].deadline);
    if (v_disc == DISC_RM) ref_better = v_cfg[ref_ctx].period < v_cfg[run_ctx].period;
    else if (v_disc == DISC_EDF) ref_better = edf_before(key_abs[ref_ctx], run_abs);
    else ref_better = v_cfg[ref_ctx].prio < v_cfg[run_ctx].prio;
    ref_better = ref_better && ref_any && runs;
  end

  always_ff @(posedge clk) begin
    ref_any_q[0] <= ref_any;
    ref_ctx_q[0] <= ref_ctx;
    ref_any_q[1] <= ref_any_q[0];
    ref_ctx_q[1] <= ref_ctx_q[0];
    next_any_q[0] <= next_any;
    next_ctx_q[0] <= next_ctx;
    next_any_q[1] <= next_any_q[0];
    next_ctx_q[1] <= next_ctx_q[0];
    live_q <= rst_n ? {live_q[0], 1'b1} : 2'b00;
    ref_better_q[0] <= ref_better;
    ref_better_q[1] <= ref_better_q[0];
    runs_q <= runs;
    done_q <= rst_n && job_stop;
    preempt_q <= rst_n && preempt_req;
    dispatch_q <= rst_n && dispatch_valid;
  end

  always_comb begin
    if (rst_n && live_q[1] && decision_valid) begin
      assert (decision_none == !ref_any_q[1]);
      assert (decision_none || decision_ctx == ref_ctx_q[1]);
    end
  end

  // A dispatch names the best ready context of two cycles before, also when the running job
  // stopped in that cycle, and preempt_req is raised exactly by a decision that finds a strictly
  // better one while a job runs, then held until the job ends. A draining context stays in the
  // choice but is neither dispatched nor named as the standby before its done.
  always_comb begin
    if (rst_n && live_q[1]) begin
      assert (!dispatch_valid || !drain_q[dispatch_ctx]);
      assert (!standby_valid || !drain_q[standby_ctx]);
      assert (!dispatch_valid || dispatch_q || (ref_any_q[1] && dispatch_ctx == ref_ctx_q[1]));
      assert (!dispatch_valid || dispatch_q || (next_any_q[1] && dispatch_ctx == next_ctx_q[1]));
      assert (!preempt_req || ctx_running != '0);
      assert (!preempt_req || preempt_q || (decision_valid && ref_better_q[1]));
      assert (!(decision_valid && ref_better_q[1] && runs_q) || preempt_req);
      assert (!(preempt_q && runs_q) || preempt_req);
    end
  end

`ifdef PROOF_COVER
  // the first raised request and the first standby choice, which set the depth the bounded
  // proofs need to reach them
  always_comb begin
    if (rst_n) begin
      cover (preempt_req);
      cover (standby_valid);
    end
  end
`endif

endmodule
