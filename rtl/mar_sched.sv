module mar_sched
  import mar_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    localparam int unsigned NumCtx = CFG.NUM_CTX
) (
    input logic clk,
    input logic rst_n,

    // configuration
    input  mar_ctx_cfg_t                  ctx_cfg         [NumCtx],
    input  mar_disc_e                     sched_discipline,
    input  logic                          engine_enable,
    input  logic                          dispatch_hold,
    input  logic         [          15:0] prescaler,
    input  logic                          time_wr_valid,
    input  logic         [MAX_TIME_W-1:0] time_wr_value,
    output logic         [MAX_TIME_W-1:0] time_now,

    // work state from mar_cmd; queued: a pending descriptor is not yet issued
    input logic [    NumCtx-1:0] ctx_pending,
    input logic [    NumCtx-1:0] ctx_queued,
    input logic [    NumCtx-1:0] ctx_head_ready,
    input logic [    NumCtx-1:0] ctx_blocked,
    // a descriptor is pending behind the dispatched one
    input logic [    NumCtx-1:0] ctx_follow,
    // time at which the descriptor after mar_cmd's issue index became pending
    input logic [    NumCtx-1:0] ctx_pend_valid,
    input logic [MAX_TIME_W-1:0] ctx_pend_time [NumCtx],

    // dispatch to mar_cmd; seq_free: no job holds the tile channel and a sequencer can take one
    input  logic                seq_free,
    output logic                dispatch_valid,
    input  logic                dispatch_ready,
    output logic [CTX_ID_W-1:0] dispatch_ctx,

    // retirement from mar_cmd
    input logic                retire_valid,
    input logic [CTX_ID_W-1:0] retire_ctx,
    input logic                retire_end_of_job,
    // a suspended job is retired without a final done, which ends it
    input logic [  NumCtx-1:0] ctx_susp_retire,

    // the running job left the tile channel: it starts no further tile
    input logic job_stop,

    // the first tile of a dispatched job starts, which begins its budget count
    input logic                job_start_valid,
    input logic [CTX_ID_W-1:0] job_start_ctx,

    // a sequencer has finished a job, at most one in a cycle
    input logic                job_done_valid,
    input logic [CTX_ID_W-1:0] job_done_ctx,
    input logic                job_suspended,

    // release chains with mar_cmd
    input  logic [NumCtx-1:0] ctx_issue_eoj,
    output logic [NumCtx-1:0] ctx_release_ok,

    // preemption with mar_seq
    output logic preempt_req,
    input  logic tile_boundary,

    // standby prefetch ahead of a release
    input  logic [REL_TIME_W-1:0] lead_time,
    output logic                  standby_valid,
    output logic [  CTX_ID_W-1:0] standby_ctx,
    output logic                  standby_preempt,

    // status
    output logic [NumCtx-1:0] deadline_passed,
    output logic [NumCtx-1:0] ctx_running,
    output logic [NumCtx-1:0] ctx_ready,
    output logic              release_armed,
    output logic              overrun_err,
    output logic              deadline_err,

    // trace
    output logic                decision_valid,
    output logic                decision_none,
    output logic [CTX_ID_W-1:0] decision_ctx
);


  localparam int unsigned TimeW = CFG.TIME_W;
  localparam int unsigned Slots = 3;

  typedef logic [TimeW-1:0] time_t;
  typedef logic [CTX_ID_W-1:0] ctx_id_t;

  // a is before b over the wrapping time base
  function automatic logic time_before(time_t a, time_t b);
    time_t diff;
    diff = a - b;
    return diff[TimeW-1];
  endfunction

  // a + b is before c, with a + b - c in carry-save form: for the sum s and carry k of a, b and
  // ~c it is s + 2k + 1, so one adder follows the operands
  function automatic logic sum_before(time_t a, time_t b, time_t c);
    time_t             sum;
    logic  [TimeW-2:0] carry;
    time_t             diff;
    sum   = a ^ b ^ ~c;
    carry = (TimeW - 1)'((a & b) | (a & ~c) | (b & ~c));
    diff  = sum + {carry, 1'b1};
    return diff[TimeW-1];
  endfunction

  function automatic time_t to_time(logic [REL_TIME_W-1:0] value);
    return TimeW'(value);
  endfunction

  // input registers
  // Inputs are registered before they reach the decision logic, because the unit constraints
  // leave only 70% of the period to paths from the ports. ctx_pending and ctx_queued are the
  // exception, so that a doorbell is decided two cycles after its producer index changes. Their
  // paths avoid the arrival group logic.
  logic      [    NumCtx-1:0] enable;
  logic      [    PRIO_W-1:0] prio       [NumCtx];
  logic      [REL_TIME_W-1:0] period     [NumCtx];
  logic      [REL_TIME_W-1:0] dline      [NumCtx];
  logic      [REL_TIME_W-1:0] budget     [NumCtx];
  mar_disc_e                  disc;
  logic                       engine_on;
  logic                       hold;
  logic                       seq_free_q;
  logic      [    NumCtx-1:0] pending_in;
  logic      [    NumCtx-1:0] queued_in;
  logic      [    NumCtx-1:0] work_in;
  logic      [    NumCtx-1:0] pend_view;

  // readiness and releases look at enabled work not yet issued
  assign pending_in = ctx_pending;
  assign queued_in  = ctx_queued;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) work_in[c] = ctx_cfg[c].enable && ctx_queued[c];
  end

  logic    [    NumCtx-1:0] head_ready;
  logic    [    NumCtx-1:0] blocked;
  logic                     retire_eoj;
  ctx_id_t                  retire_id;
  logic                     job_done;
  logic                     seq_done;
  ctx_id_t                  seq_done_ctx;
  logic                     seq_suspended;
  logic    [    NumCtx-1:0] susp_retire;
  logic                     start_seen;
  ctx_id_t                  start_seen_ctx;
  logic    [    NumCtx-1:0] periodic;
  logic    [    NumCtx-1:0] issue_eoj;
  logic    [REL_TIME_W-1:0] lead_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable         <= '0;
      disc           <= DISC_FP;
      engine_on      <= 1'b0;
      hold           <= 1'b0;
      seq_free_q     <= 1'b0;
      head_ready     <= '0;
      blocked        <= '0;
      retire_eoj     <= 1'b0;
      retire_id      <= '0;
      job_done       <= 1'b0;
      seq_done       <= 1'b0;
      seq_done_ctx   <= '0;
      seq_suspended  <= 1'b0;
      susp_retire    <= '0;
      start_seen     <= 1'b0;
      start_seen_ctx <= '0;
      periodic       <= '0;
      issue_eoj      <= '0;
      lead_q         <= '0;
      for (int c = 0; c < NumCtx; c++) begin
        prio[c]   <= '0;
        period[c] <= '0;
        dline[c]  <= '0;
        budget[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        enable[c] <= ctx_cfg[c].enable;
        prio[c] <= ctx_cfg[c].prio;
        period[c] <= ctx_cfg[c].period;
        dline[c] <= ctx_cfg[c].deadline;
        budget[c] <= ctx_cfg[c].budget;
        periodic[c] <= ctx_cfg[c].enable && ctx_cfg[c].periodic;
      end
      case (sched_discipline)
        DISC_RM, DISC_EDF: disc <= sched_discipline;
        default: disc <= DISC_FP;
      endcase
      engine_on      <= engine_enable;
      hold           <= dispatch_hold;
      seq_free_q     <= seq_free;
      head_ready     <= ctx_head_ready;
      blocked        <= ctx_blocked;
      retire_eoj     <= retire_valid && retire_end_of_job;
      retire_id      <= retire_ctx;
      job_done       <= job_stop;
      seq_done       <= job_done_valid;
      seq_done_ctx   <= job_done_ctx;
      seq_suspended  <= job_suspended;
      susp_retire    <= ctx_susp_retire;
      start_seen     <= job_start_valid;
      start_seen_ctx <= job_start_ctx;
      issue_eoj      <= ctx_issue_eoj;
      lead_q         <= lead_time;
    end
  end

  // time base
  time_t        time_q;
  time_t        time_next;
  logic  [15:0] prescale_q;

  // The prescaler counts down so that the advance does not wait for a compare with the port. A
  // new PRESCALER value takes effect at the next advance.
  always_comb begin
    if (time_wr_valid) time_next = time_wr_value[TimeW-1:0];
    else if (prescale_q == '0) time_next = time_q + 1'b1;
    else time_next = time_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_q     <= '0;
      prescale_q <= '0;
    end else begin
      time_q <= time_next;
      if (time_wr_valid || prescale_q == '0) prescale_q <= prescaler;
      else prescale_q <= prescale_q - 1'b1;
    end
  end

  assign time_now = MAX_TIME_W'(time_q);

  // ready set
  logic    [NumCtx-1:0] running_q;
  logic                 running_any;
  ctx_id_t              run_ctx_q;
  logic                 counting;
  logic    [NumCtx-1:0] ready_now;
  logic    [NumCtx-1:0] ready_q;
  logic    [NumCtx-1:0] release_ok;

  logic    [NumCtx-1:0] drain_q;
  logic    [NumCtx-1:0] drain_done_q;
  logic    [NumCtx-1:0] running_prev_q;
  logic                 freed;
  logic    [NumCtx-1:0] base_ok;
  logic    [NumCtx-1:0] chained;
  logic    [NumCtx-1:0] next_due;

  // The released bit of a chain follows its next job from the cycle after the END_OF_JOB issue,
  // so in the issue cycle the port masks the pending bit of a chain whose next release has not
  // come yet. A GEMM that stopped without a preemption request completes, and when it is the
  // last pending descriptor of its context nothing is left to wait for, so the context is not
  // ready while it drains.
  assign base_ok = enable & ~blocked & ~running_q & release_ok;
  assign pend_view = work_in & ~(ctx_issue_eoj & chained & ~next_due)
      & ~(drain_done_q & ~ctx_follow);
  assign ready_now = base_ok & pend_view;

  // job arrivals
  logic    [NumCtx-1:0] pending_q;
  logic    [NumCtx-1:0] arrive;
  time_t                start_q      [NumCtx];
  time_t                abs_q        [NumCtx];
  logic    [NumCtx-1:0] abs_ok_q;
  logic    [NumCtx-1:0] passed_q;
  logic    [NumCtx-1:0] job_open_q;
  logic    [NumCtx-1:0] job_end;
  logic    [NumCtx-1:0] moved_q;
  logic    [NumCtx-1:0] head_gap_q;
  logic    [NumCtx-1:0] head_pend_q;
  logic    [NumCtx-1:0] pend_late;
  logic    [NumCtx-1:0] restart_gate;
  logic    [NumCtx-1:0] restart_late;
  logic    [NumCtx-1:0] chain_start;
  logic    [NumCtx-1:0] pend_valid_q;
  time_t                pend_time_q  [NumCtx];
  time_t                chain_time   [NumCtx];
  logic    [NumCtx-1:0] next_job;
  logic    [NumCtx-1:0] held_arrive;
  time_t                held_start_q [NumCtx];
  logic    [NumCtx-1:0] released;
  time_t                rel_time     [NumCtx];
  time_t                start_now    [NumCtx];
  time_t                horizon_q;
  logic    [NumCtx-1:0] standby_want;
  logic    [NumCtx-1:0] restart;
  logic    [NumCtx-1:0] overdue;
  logic    [NumCtx-1:0] key_new;
  time_t                head_time_q  [NumCtx];
  time_t                key_base     [NumCtx];
  logic    [NumCtx-1:0] key_on_rel;
  logic                 chain_valid;
  ctx_id_t              chain_ctx;

  // A job becomes its context's head job when the END_OF_JOB of the job before it issues, and
  // its key takes effect two cycles later. A periodic job starts at its release and any other at
  // the time it became the head, or when it was rung into an idle context. The held deadline of
  // the previous job lasts until its record, which can follow many cycles later.
  // A context stays pending until the record of its last descriptor. When nothing is queued
  // behind an issued END_OF_JOB, head_gap_q waits for the next job, whose key starts when its
  // first descriptor is rung. A doorbell in the middle of a job that is still pending does not
  // restart the job.
  // A periodic job rung a period or more after its release restarts the chain at the time its
  // first descriptor became pending. For a job queued behind the head job, mar_cmd gives that
  // time in the END_OF_JOB issue cycle, and head_time_q takes it from its register a cycle later,
  // or the time base of that cycle for a job rung in it. A job rung a cycle later still arrives
  // at its doorbell and is judged from the time base, as in an idle context.
  assign next_job = pending_q & moved_q;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      job_end[c]     = retire_eoj && retire_id == ctx_id_t'(c);
      key_new[c]     = !pending_q[c] || moved_q[c] || head_gap_q[c];
      arrive[c]      = queued_in[c] && key_new[c];
      held_arrive[c] = pending_in[c] && (!pending_q[c] || job_end[c]);
      if (chained[c] && !restart[c]) start_now[c] = rel_time[c];
      else if (next_job[c] && (head_pend_q[c] || !chained[c])) start_now[c] = head_time_q[c];
      else start_now[c] = time_q;
      key_on_rel[c] = key_new[c] && chained[c] && !restart_late[c]
          && !(overdue[c] && restart_gate[c]);
      if (!key_new[c]) key_base[c] = start_q[c];
      else if (next_job[c] && (head_pend_q[c] || !chained[c])) key_base[c] = head_time_q[c];
      else key_base[c] = time_q;
      chain_time[c] = (next_job[c] && head_pend_q[c]) ? head_time_q[c] : time_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      moved_q      <= '0;
      head_gap_q   <= '0;
      head_pend_q  <= '0;
      pend_valid_q <= '0;
    end else begin
      moved_q      <= issue_eoj;
      head_gap_q   <= (moved_q | head_gap_q) & ~queued_in & pending_in;
      head_pend_q  <= issue_eoj & chained & (pend_valid_q | queued_in);
      pend_valid_q <= ctx_pend_valid;
    end
  end

  // Only the overdue compare is late, so it meets the registered terms in one gate.
  assign restart_gate = ~pending_q | head_gap_q | (moved_q & ~head_pend_q);
  assign restart_late = next_job & head_pend_q & pend_late;
  assign restart = (overdue & restart_gate) | restart_late;
  assign chain_start  = (arrive & periodic & (~chained | restart_late))
      | (arrive & periodic & restart_gate & overdue);

  always_ff @(posedge clk) begin
    for (int c = 0; c < NumCtx; c++) begin
      pend_time_q[c] <= ctx_pend_time[c][TimeW-1:0];
      if (ctx_issue_eoj[c]) head_time_q[c] <= time_q;
      else if (issue_eoj[c] && chained[c] && (pend_valid_q[c] || queued_in[c]))
        head_time_q[c] <= pend_valid_q[c] ? pend_time_q[c] : time_q;
    end
  end

  mar_sched_release #(
      .CFG(CFG)
  ) u_release (
      .clk          (clk),
      .rst_n        (rst_n),
      .time_now     (time_q),
      .periodic     (periodic),
      .period       (period),
      .pending      (work_in),
      .chain_start  (chain_start),
      .chain_time   (chain_time),
      .pend_valid   (pend_valid_q),
      .pend_time    (pend_time_q),
      .job_issued   (ctx_issue_eoj),
      .chained      (chained),
      .release_time (rel_time),
      .released     (released),
      .next_due     (next_due),
      .overdue      (overdue),
      .late_start   (restart_late),
      .pend_late    (pend_late),
      .horizon      (horizon_q),
      .standby_want (standby_want),
      .standby_valid(chain_valid),
      .standby_ctx  (chain_ctx)
  );

  assign release_ok = ~chained | released;

  always_ff @(posedge clk) begin
    for (int c = 0; c < NumCtx; c++) begin
      if (arrive[c]) start_q[c] <= start_now[c];
      if (held_arrive[c]) held_start_q[c] <= arrive[c] ? start_now[c] : start_q[c];
      abs_q[c] <= held_start_q[c] + to_time(dline[c]);
    end
  end

  // held deadlines, live from arrival until the job's last record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q  <= '0;
      abs_ok_q   <= '0;
      passed_q   <= '0;
      job_open_q <= '0;
    end else begin
      pending_q  <= pending_in;
      abs_ok_q   <= ~held_arrive;
      job_open_q <= held_arrive | (job_open_q & ~job_end);
      for (int c = 0; c < NumCtx; c++) begin
        passed_q[c] <= job_open_q[c] && !job_end[c] && abs_ok_q[c] && !held_arrive[c] &&
            time_before(abs_q[c], time_q);
      end
    end
  end

  // The held deadline of the next job takes three cycles to reach passed_q after the last
  // record of the job before it, and the next record of the context can read it in the first.
  // Meanwhile the output follows the start of the next job, which arrived before that record
  // was written. The head job's key would not do, because a job of local descriptors can issue
  // its END_OF_JOB before that record and move the chain on.
  logic [NumCtx-1:0] next_passed_q;
  logic [NumCtx-1:0] handover_q    [2];
  logic [NumCtx-1:0] handover;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_passed_q <= '0;
      handover_q[0] <= '0;
      handover_q[1] <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        next_passed_q[c] <= sum_before(start_q[c], to_time(dline[c]), time_q);
      end
      handover_q[0] <= job_end;
      handover_q[1] <= handover_q[0];
    end
  end

  assign handover = job_end | handover_q[0] | handover_q[1];
  assign deadline_passed = (handover & next_passed_q & pending_q) | (~handover & passed_q);

  // sorted arrays of the static disciplines
  logic                     static_busy;
  logic    [    NumCtx-1:0] moving;
  logic    [     Slots-1:0] slot_valid;
  ctx_id_t                  slot_id     [ Slots];
  logic    [    PRIO_W-1:0] slot_prio   [ Slots];
  logic    [REL_TIME_W-1:0] slot_period [ Slots];
  logic    [    NumCtx-1:0] fp_valid;
  ctx_id_t                  fp_id       [NumCtx];
  logic    [    PRIO_W-1:0] fp_key      [NumCtx];
  logic    [    NumCtx-1:0] rm_valid;
  ctx_id_t                  rm_id       [NumCtx];
  logic    [REL_TIME_W-1:0] rm_key      [NumCtx];
  logic    [    NumCtx-1:0] enable_port;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) enable_port[c] = ctx_cfg[c].enable;
  end

  mar_sched_order #(
      .CFG(CFG)
  ) u_order (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable_port(enable_port),
      .enable     (enable),
      .prio       (prio),
      .period     (period),
      .ready_now  (ready_now),
      .moving     (moving),
      .slot_valid (slot_valid),
      .slot_id    (slot_id),
      .slot_prio  (slot_prio),
      .slot_period(slot_period),
      .static_busy(static_busy),
      .fp_valid   (fp_valid),
      .fp_id      (fp_id),
      .fp_key     (fp_key),
      .rm_valid   (rm_valid),
      .rm_id      (rm_id),
      .rm_key     (rm_key)
  );

  // A DEADLINE write re-keys its context at once, so it starts a decision.
  logic [REL_TIME_W-1:0] dline_q       [NumCtx];
  logic                  dline_changed;

  always_comb begin
    dline_changed = 1'b0;
    for (int c = 0; c < NumCtx; c++) dline_changed |= dline[c] != dline_q[c];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) for (int c = 0; c < NumCtx; c++) dline_q[c] <= '0;
    else for (int c = 0; c < NumCtx; c++) dline_q[c] <= dline[c];
  end

  // running context keys
  logic                   run_key_changed;
  logic                   run_rekey_q;
  logic                   run_view_q;
  logic  [    PRIO_W-1:0] run_prio_q;
  logic  [REL_TIME_W-1:0] run_period_q;
  logic  [REL_TIME_W-1:0] run_dline_q;
  time_t                  run_abs_q;

  // A key write to the running context, or a new job of it, starts a decision of its own,
  // because the running context is not ready and would otherwise not be looked at again.
  assign run_key_changed = running_any && (prio[run_ctx_q] != run_prio_q
      || period[run_ctx_q] != run_period_q || dline[run_ctx_q] != run_dline_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_view_q  <= 1'b0;
      run_rekey_q <= 1'b0;
    end else begin
      run_view_q  <= counting;
      run_rekey_q <= |(arrive & running_q);
    end
  end

  always_ff @(posedge clk) begin
    run_prio_q   <= prio[run_ctx_q];
    run_period_q <= period[run_ctx_q];
    run_dline_q  <= dline[run_ctx_q];
    run_abs_q    <= start_q[run_ctx_q] + to_time(dline[run_ctx_q]);
  end


  // decision
  logic    fire;
  logic    fire_q;
  logic    owed_q;
  logic    best_any;
  ctx_id_t best_ctx;
  logic    better;
  logic    decided_valid_q;
  ctx_id_t decided_ctx_q;

  mar_sched_decide #(
      .CFG(CFG)
  ) u_decide (
      .clk            (clk),
      .rst_n          (rst_n),
      .disc           (disc),
      .base_ok        (base_ok),
      .pend_view      (pend_view),
      .ready_now      (ready_now),
      .ready_q        (ready_q),
      .arrive         (arrive),
      .rekey          (run_key_changed || run_rekey_q || dline_changed),
      .static_busy    (static_busy),
      .moving         (moving),
      .slot_valid     (slot_valid),
      .slot_id        (slot_id),
      .slot_prio      (slot_prio),
      .slot_period    (slot_period),
      .fp_valid       (fp_valid),
      .fp_id          (fp_id),
      .fp_key         (fp_key),
      .rm_valid       (rm_valid),
      .rm_id          (rm_id),
      .rm_key         (rm_key),
      .key_base       (key_base),
      .rel_time       (rel_time),
      .key_on_rel     (key_on_rel),
      .dline          (dline),
      .run_prio_q     (run_prio_q),
      .run_period_q   (run_period_q),
      .run_abs_q      (run_abs_q),
      .fire           (fire),
      .fire_q         (fire_q),
      .owed_q         (owed_q),
      .best_any       (best_any),
      .best_ctx       (best_ctx),
      .better         (better),
      .decision_valid (decision_valid),
      .decision_none  (decision_none),
      .decision_ctx   (decision_ctx),
      .decided_valid_q(decided_valid_q),
      .decided_ctx_q  (decided_ctx_q)
  );

  // dispatch
  logic dispatch_go;
  logic handshake;

  assign running_any = |running_q;
  assign handshake   = dispatch_valid && dispatch_ready;

  // A stopped job finishes in its sequencer until its done. Its context stays in the ready set
  // and in the decision meanwhile, so that a worse context is not dispatched ahead of it, but
  // mar_cmd cannot dispatch it again before the done, so a decision that names it waits.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q    <= '0;
      drain_done_q <= '0;
      running_prev_q <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (seq_done && seq_done_ctx == ctx_id_t'(c)) begin
          drain_q[c] <= 1'b0;
          drain_done_q[c] <= 1'b0;
        end else if (job_done && running_q[c]) begin
          drain_q[c] <= 1'b1;
          drain_done_q[c] <= !preempt_req;
        end
      end
      running_prev_q <= running_q;
    end
  end

  // The decision in hand when a context stops running was taken without that context, which is
  // often still the best ready one, so no dispatch is made until its new decision is out.
  assign freed = |(running_prev_q & ~running_q);

  assign dispatch_go = !dispatch_valid && !running_any && !freed && engine_on && !hold
      && seq_free_q && decided_valid_q && !fire_q && !owed_q && ready_q[decided_ctx_q]
      && !drain_q[decided_ctx_q] && head_ready[decided_ctx_q];

  // The request is raised with the decision that finds a better context and is held until the
  // job ends, because mar_seq flushes the feed on its first cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      preempt_req <= 1'b0;
    end else begin
      preempt_req <= counting && (preempt_req || (fire_q && run_view_q && better));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dispatch_valid <= 1'b0;
      dispatch_ctx   <= '0;
      running_q      <= '0;
      run_ctx_q      <= '0;
    end else begin
      if (dispatch_go) begin
        dispatch_valid <= 1'b1;
        dispatch_ctx   <= decided_ctx_q;
      end else if (handshake) begin
        dispatch_valid <= 1'b0;
      end
      if (handshake) begin
        running_q[dispatch_ctx] <= 1'b1;
        run_ctx_q <= dispatch_ctx;
      end else if (job_done) begin
        running_q <= '0;
      end
    end
  end

  assign ctx_running    = running_q;
  assign ctx_release_ok = release_ok;
  assign ctx_ready   = ready_q;


  // the registered job end trails the last running cycle by one
  assign counting = running_any && !job_done;

  // budget of the job in the array, kept per context between its descriptors
  mar_sched_budget #(
      .CFG(CFG)
  ) u_budget (
      .clk           (clk),
      .rst_n         (rst_n),
      .budget        (budget),
      .dispatch_valid(dispatch_valid),
      .dispatch_ctx  (dispatch_ctx),
      .handshake     (handshake),
      .start_port    (job_start_valid),
      .start_port_ctx(job_start_ctx),
      .start_valid   (start_seen),
      .start_ctx     (start_seen_ctx),
      .done_valid    (seq_done),
      .done_ctx      (seq_done_ctx),
      .done_suspended(seq_suspended),
      .retire_susp   (susp_retire),
      .stop_valid    (job_done),
      .arrive        (arrive),
      .passed_q      (passed_q),
      .overrun_err   (overrun_err),
      .deadline_err  (deadline_err)
  );

  // a pending periodic job waits for its release time
  assign release_armed = |(enable & work_in & ~release_ok);

  // standby: chains whose next job would preempt the running one
  // The running keys are those of the previous cycle, because the deadline of the running job
  // needs an add of its own before the per-context compares.
  always_ff @(posedge clk) horizon_q <= time_q + to_time(lead_q);

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      logic lower;
      case (disc)
        DISC_RM:  lower = period[c] < run_period_q;
        DISC_EDF: lower = sum_before(rel_time[c], to_time(dline[c]), run_abs_q);
        default:  lower = prio[c] < run_prio_q;
      endcase
      standby_want[c] = counting && run_view_q && lower && !drain_q[c];
    end
  end

  // standby choice
  // A ready context that beats the running job comes first, then the first chain in release
  // order that would preempt within the lead time, then the next job in decision order. A
  // finishing context is never named, because its next GEMM may not load before the stores of
  // the previous one have completed.
  logic decided_better_q;
  logic decided_loadable;

  // ready_q still holds a context in the cycle after its dispatch, so the running one is masked
  assign decided_loadable = decided_valid_q && ready_q[decided_ctx_q] && !drain_q[decided_ctx_q]
      && !running_q[decided_ctx_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) decided_better_q <= 1'b0;
    else if (fire_q) decided_better_q <= run_view_q && better;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      standby_valid   <= 1'b0;
      standby_ctx     <= '0;
      standby_preempt <= 1'b0;
    end else begin
      standby_valid   <= 1'b0;
      standby_preempt <= 1'b0;
      if (counting && decided_loadable && decided_better_q) begin
        standby_valid   <= 1'b1;
        standby_ctx     <= decided_ctx_q;
        standby_preempt <= 1'b1;
      end else if (counting && chain_valid) begin
        standby_valid   <= 1'b1;
        standby_ctx     <= chain_ctx;
        standby_preempt <= 1'b1;
      end else if (counting && decided_loadable) begin
        standby_valid <= 1'b1;
        standby_ctx   <= decided_ctx_q;
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // mar_seq stops at its own tile boundaries, so the input does not steer the scheduler
  logic unused_inputs;
  assign unused_inputs = tile_boundary;
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) 32'(run_ctx_q) < NumCtx);
  // reference choice from the ready set and the configured keys
  logic          ref_any;
  ctx_id_t       ref_ctx;
  logic    [1:0] ref_any_q;
  ctx_id_t [1:0] ref_ctx_q;
  logic    [1:0] ref_fire_q;
  logic          ref_better;
  logic    [1:0] ref_better_q;
  logic          counting_q;
  logic          preempt_q;

  always_comb begin
    time_t ref_abs;
    time_t best_abs;
    time_t run_abs;
    ref_any  = 1'b0;
    ref_ctx  = '0;
    best_abs = '0;
    for (int c = 0; c < NumCtx; c++) begin
      ref_abs = (arrive[c] ? start_now[c] : start_q[c]) + to_time(dline[c]);
      if (ready_now[c]) begin
        if (!ref_any) begin
          ref_any  = 1'b1;
          ref_ctx  = ctx_id_t'(c);
          best_abs = ref_abs;
        end else begin
          case (disc)
            DISC_RM: if (period[c] < period[ref_ctx]) ref_ctx = ctx_id_t'(c);
            DISC_EDF: begin
              if (time_before(ref_abs, best_abs)) begin
                ref_ctx  = ctx_id_t'(c);
                best_abs = ref_abs;
              end
            end
            default: if (prio[c] < prio[ref_ctx]) ref_ctx = ctx_id_t'(c);
          endcase
        end
      end
    end
    run_abs = start_q[run_ctx_q] + to_time(dline[run_ctx_q]);
    case (disc)
      DISC_RM:  ref_better = period[ref_ctx] < period[run_ctx_q];
      DISC_EDF: ref_better = time_before(best_abs, run_abs);
      default:  ref_better = prio[ref_ctx] < prio[run_ctx_q];
    endcase
    ref_better = ref_better && ref_any && counting;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_fire_q   <= '0;
      ref_better_q <= '0;
      counting_q   <= 1'b0;
      preempt_q    <= 1'b0;
    end else begin
      ref_fire_q[0]   <= fire;
      ref_fire_q[1]   <= ref_fire_q[0];
      ref_better_q[0] <= ref_better;
      ref_better_q[1] <= ref_better_q[0];
      counting_q      <= counting;
      preempt_q       <= preempt_req;
    end
  end

  always_ff @(posedge clk) begin
    ref_any_q[0] <= ref_any;
    ref_ctx_q[0] <= ref_ctx;
    ref_any_q[1] <= ref_any_q[0];
    ref_ctx_q[1] <= ref_ctx_q[0];
  end

  // Lemmas for the unbounded proof: registers that take the same value, the first decision
  // stage against the reference of its view, and a view without a change keeping its best
  // context.
  logic [1:0] ref_live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ref_live_q <= '0;
    else ref_live_q <= {ref_live_q[0], 1'b1};
  end

  assert property (@(posedge clk) disable iff (!rst_n) ref_fire_q[0] == fire_q);
  assert property (@(posedge clk) disable iff (!rst_n) run_view_q == counting_q);
  assert property (@(posedge clk) disable iff (!rst_n)
      !fire_q || (best_any == ref_any_q[0] && (!best_any || best_ctx == ref_ctx_q[0])));
  assert property (@(posedge clk) disable iff (!rst_n)
      !(fire_q && run_view_q) || better == ref_better_q[0]);
  assert property (@(posedge clk) disable iff (!rst_n) !ref_live_q[1] || fire_q || owed_q
      || (ref_any_q[0] == ref_any_q[1] && ref_ctx_q[0] == ref_ctx_q[1]));

  // decision is the best ready context two cycles after the view it was taken from
  assert property (@(posedge clk) disable iff (!rst_n) decision_valid == ref_fire_q[1]);
  assert property (@(posedge clk) disable iff (!rst_n)
      !decision_valid || decision_none == !ref_any_q[1]);
  assert property (@(posedge clk) disable iff (!rst_n)
      !decision_valid || decision_none || decision_ctx == ref_ctx_q[1]);

  // preemption request: raised by a decision that finds a strictly better context, held until
  // the job ends
  assert property (@(posedge clk) disable iff (!rst_n) !preempt_req || running_any);
  assert property (@(posedge clk) disable iff (!rst_n)
      !preempt_req || preempt_q || (decision_valid && ref_better_q[1]));
  assert property (@(posedge clk) disable iff (!rst_n)
      !(decision_valid && ref_better_q[1] && counting_q) || preempt_req);
  assert property (@(posedge clk) disable iff (!rst_n) !(preempt_q && counting_q) || preempt_req);

  // dispatch handshake and running context
  logic    stall_q;
  ctx_id_t stall_ctx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stall_q <= 1'b0;
    else stall_q <= dispatch_valid && !dispatch_ready;
  end

  always_ff @(posedge clk) stall_ctx_q <= dispatch_ctx;

  assert property (@(posedge clk) disable iff (!rst_n)
      !stall_q || (dispatch_valid && dispatch_ctx == stall_ctx_q));
  assert property (@(posedge clk) disable iff (!rst_n) (running_q & (running_q - 1'b1)) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) !(dispatch_valid && running_any));
  assert property (@(posedge clk) disable iff (!rst_n) !(handshake && job_done));
  // a done ends the drain of a stopped job, and a draining context is never dispatched, though
  // it can be decided
  assert property (@(posedge clk) disable iff (!rst_n) !seq_done || drain_q[seq_done_ctx]
      || (job_done && running_q[seq_done_ctx]));
  assert property (@(posedge clk) disable iff (!rst_n) !(dispatch_valid && drain_q[dispatch_ctx]));
  assert property (@(posedge clk) disable iff (!rst_n) !decision_valid || decision_none
      || int'(decision_ctx) < NumCtx);
  // a queued descriptor is pending, and only a pending context waits for its next job
  assert property (@(posedge clk) disable iff (!rst_n) (ctx_queued & ~ctx_pending) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) (head_gap_q & ~pending_q) == '0);
  // no END_OF_JOB issue of a context follows its previous one by a single cycle, so the pending
  // time and the lateness taken in the cycle after an issue belong to the next job
  assert property (@(posedge clk) disable iff (!rst_n) (issue_eoj & moved_q) == '0);

  // running and standby state, which the unbounded proof needs as strengthening
  assert property (@(posedge clk) disable iff (!rst_n) !running_any || running_q[run_ctx_q]);
  assert property (@(posedge clk) disable iff (!rst_n) (running_q & drain_q) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) !preempt_req || counting_q);
  assert property (@(posedge clk) disable iff (!rst_n)
      !decided_valid_q || int'(decided_ctx_q) < NumCtx);
  assert property (@(posedge clk) disable iff (!rst_n)
      !standby_valid || (counting_q && int'(standby_ctx) < NumCtx));
  assert property (@(posedge clk) disable iff (!rst_n) !standby_preempt || standby_valid);
  assert property (@(posedge clk) disable iff (!rst_n) !standby_valid || !drain_q[standby_ctx]);
`endif

endmodule
