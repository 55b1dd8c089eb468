module tb_mar_sched;
  import mar_pkg::*;

  localparam mar_cfg_t Cfg = MAR_CFG_FULL;
  localparam int unsigned NumCtx = Cfg.NUM_CTX;
  localparam int unsigned TimeW = Cfg.TIME_W;
  localparam int unsigned QueueSettle = 12;

  typedef logic [TimeW-1:0] time_t;
  typedef logic [CTX_ID_W-1:0] ctx_id_t;

  logic                          clk = 1'b0;
  logic                          rst_n;
  mar_ctx_cfg_t                  ctx_cfg           [NumCtx];
  mar_disc_e                     sched_discipline;
  logic                          engine_enable;
  logic                          dispatch_hold;
  logic         [          15:0] prescaler;
  logic                          time_wr_valid;
  logic         [MAX_TIME_W-1:0] time_wr_value;
  logic         [MAX_TIME_W-1:0] time_now;
  logic         [    NumCtx-1:0] ctx_pending;
  logic         [    NumCtx-1:0] ctx_queued;
  logic         [    NumCtx-1:0] ctx_unrecorded;
  logic         [    NumCtx-1:0] ctx_head_ready;
  logic         [    NumCtx-1:0] ctx_blocked;
  logic         [    NumCtx-1:0] ctx_pend_valid;
  logic         [MAX_TIME_W-1:0] ctx_pend_time     [NumCtx];
  logic                          seq_free;
  logic                          dispatch_valid;
  logic                          dispatch_ready;
  ctx_id_t                       dispatch_ctx;
  logic                          retire_valid;
  ctx_id_t                       retire_ctx;
  logic                          retire_end_of_job;
  logic                          job_stop;
  logic                          job_done_valid;
  ctx_id_t                       job_done_ctx;
  logic                          job_suspended;
  logic         [    NumCtx-1:0] ctx_issue_eoj;
  logic         [    NumCtx-1:0] ctx_susp_retire;
  logic         [    NumCtx-1:0] ctx_release_ok;
  logic                          preempt_req;
  logic                          tile_boundary;
  logic         [REL_TIME_W-1:0] lead_time;
  logic                          standby_valid;
  ctx_id_t                       standby_ctx;
  logic         [    NumCtx-1:0] deadline_passed;
  logic         [    NumCtx-1:0] ctx_running;
  logic         [    NumCtx-1:0] ctx_ready;
  logic                          release_armed;
  logic                          overrun_err;
  logic                          deadline_err;
  logic                          decision_valid;
  logic                          decision_none;
  ctx_id_t                       decision_ctx;

  mar_sched #(
      .CFG(Cfg)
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
      .job_done_valid   (job_done_valid),
      .job_done_ctx     (job_done_ctx),
      .job_suspended    (job_suspended),
      .ctx_issue_eoj    (ctx_issue_eoj),
      .job_start_valid  (job_start_valid),
      .job_start_ctx    (job_start_ctx),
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

  always #1 clk = !clk;

  // The first tile of a job starts with its dispatch unless a case drives the start itself.
  logic    job_start_valid;
  ctx_id_t job_start_ctx;
  logic    standby_preempt;
  logic    start_manual;
  logic    start_manual_valid;
  ctx_id_t start_manual_ctx;

  // a context stays pending while an issued descriptor waits for its record
  assign ctx_pending = ctx_queued | ctx_unrecorded;

  assign job_start_valid = start_manual ? start_manual_valid : dispatch_valid && dispatch_ready;
  assign job_start_ctx   = start_manual ? start_manual_ctx : dispatch_ctx;

  // Pending times as mar_cmd gives them. Every doorbell takes a mark with the time base value
  // of its cycle, and the first mark ends after the END_OF_JOB issues that it covers. A rise of
  // ctx_queued is a doorbell for every job that stays queued (jobs 0), and ring_now adds one to
  // a queued context with ring_jobs jobs, closing an open newest mark after ring_rest jobs. A
  // doorbell that finds every mark taken joins the newest one.
  localparam int unsigned Marks = PEND_MARKS;

  time_t                         mark_time        [NumCtx] [Marks];
  int                            mark_jobs        [NumCtx] [Marks];
  int                            mark_count       [NumCtx];
  logic         [    NumCtx-1:0] ring_now;
  int                            ring_jobs        [NumCtx];
  int                            ring_rest        [NumCtx];
  int                            rings_joined;
  int                            rings_marked;

  // reference state, advanced at every rising edge from the driven inputs
  time_t                         model_time;
  logic         [          15:0] model_prescale;
  logic         [    NumCtx-1:0] model_pending;
  logic         [    NumCtx-1:0] model_queued;
  logic         [    NumCtx-1:0] model_gap;
  logic         [    NumCtx-1:0] model_running;
  time_t                         model_start      [NumCtx];
  time_t                         model_head_time  [NumCtx];
  logic         [    NumCtx-1:0] model_head_pend;
  logic         [    NumCtx-1:0] model_late;
  logic         [    NumCtx-1:0] model_pend_valid;
  time_t                         model_pend_time  [NumCtx];
  int                            pend_restarts;
  logic                          model_charge;
  ctx_id_t                       model_charge_ctx;
  logic                          v_start;
  ctx_id_t                       v_start_ctx;
  logic         [          31:0] model_used       [NumCtx];
  logic                          expect_overrun;
  logic                          ref_any          [     3];
  logic                          ref_next_any     [     2];
  ctx_id_t                       ref_next_ctx     [     2];
  ctx_id_t                       ref_ctx          [     3];
  logic                          ref_change       [     3];
  logic                          ref_quiet        [     3];
  mar_ctx_cfg_t                  cfg_seen         [NumCtx];
  int                            cycle;
  int                            errors;
  int                            decisions;
  int                            dispatches;
  int                            overruns;
  int                            quiet_count;
  int                            crowd_age;
  logic                          changed_prev;
  logic                          check_latency;
  logic                          dispatch_held;
  logic                          last_any;
  ctx_id_t                       last_ctx;

  // inputs as the scheduler sees them, one cycle after they are driven, except ctx_pending and
  // ctx_queued
  mar_ctx_cfg_t                  v_cfg            [NumCtx];
  mar_disc_e                     v_disc;
  logic         [    NumCtx-1:0] v_blocked;
  logic                          v_retire_eoj;
  ctx_id_t                       v_retire_ctx;
  logic                          v_job_done;
  logic         [    NumCtx-1:0] v_issue_eoj;
  logic         [    NumCtx-1:0] v_moved;
  logic                          v_done;
  ctx_id_t                       v_done_ctx;
  logic                          v_suspended;
  logic         [    NumCtx-1:0] v_susp_retire;
  logic         [    NumCtx-1:0] model_drain;
  int                            charge_retires;

  // release chains: a chain starts with the first job, and each issued end of job moves the
  // release on by the PERIOD in force
  logic         [    NumCtx-1:0] model_chain;
  logic         [    NumCtx-1:0] model_released;
  time_t                         model_rel        [NumCtx];
  int                            latency_checked;
  int                            latency_waived;
  int                            releases;

  // preemption: a strictly better ready context than the running one, from the same view as the
  // decision
  logic                          ref_better       [     3];
  logic                          run_view_prev;
  logic                          preempt_prev;
  int                            better_age;
  int                            preempts;
  int                            preempt_checks;

  // standby: the first queued release within the lead time whose job would preempt, with the
  // running keys and the time base of the cycle before
  logic         [REL_TIME_W-1:0] v_lead;
  time_t                         horizon;
  logic         [    PRIO_W-1:0] prev_run_prio;
  logic         [REL_TIME_W-1:0] prev_run_period;
  time_t                         prev_run_abs;
  logic         [    NumCtx-1:0] prev_periodic;
  int                            queue_settle     [NumCtx];
  logic                          ref_sb_valid     [     2];
  ctx_id_t                       ref_sb_ctx       [     2];
  logic                          ref_sb_unsure    [     2];
  int                            standby_checked;
  int                            standby_named;
  int                            standby_waived;
  int                            standby_preempts;
  logic                          last_better;
  logic                          exp_sb_valid;
  ctx_id_t                       exp_sb_ctx;
  logic                          exp_sb_preempt;
  logic                          exp_sb_unsure;

  // pending-time marks
  typedef struct {
    time_t times[Marks];
    int    jobs[Marks];
    int    count;
    logic  joined;
  } marks_t;

  // the marks of a context after an END_OF_JOB issue and the doorbell of this cycle, if any
  function automatic marks_t marks_next(int c, logic issue);
    marks_t m;
    m.times = mark_time[c];
    m.jobs  = mark_jobs[c];
    m.count = mark_count[c];
    m.joined = 1'b0;
    if (!rst_n || !ctx_queued[c]) begin
      m.count = 0;
      return m;
    end
    if (issue && m.count != 0 && m.jobs[0] != 0) begin
      m.jobs[0]--;
      if (m.jobs[0] == 0) begin
        for (int k = 1; k < Marks; k++) begin
          m.times[k-1] = m.times[k];
          m.jobs[k-1]  = m.jobs[k];
        end
        m.count--;
      end
    end
    if (!model_queued[c] || ring_now[c]) begin
      if (m.count == Marks) begin
        m.joined = 1'b1;
        if (ring_jobs[c] == 0) m.jobs[m.count-1] = 0;
        else if (m.jobs[m.count-1] != 0) m.jobs[m.count-1] += ring_jobs[c];
      end else begin
        if (m.count != 0 && m.jobs[m.count-1] == 0) m.jobs[m.count-1] = ring_rest[c];
        m.times[m.count] = model_time;
        m.jobs[m.count]  = ring_now[c] ? ring_jobs[c] : 0;
        m.count++;
      end
    end
    return m;
  endfunction

  always @(posedge clk) begin
    for (int c = 0; c < NumCtx; c++) begin
      marks_t m;
      m = marks_next(c, ctx_issue_eoj[c]);
      if (rst_n && ctx_queued[c] && (!model_queued[c] || ring_now[c])) begin
        if (m.joined) rings_joined++;
        else rings_marked++;
      end
      mark_time[c]  <= m.times;
      mark_jobs[c]  <= m.jobs;
      mark_count[c] <= m.count;
    end
  end

  // The outputs give the pending time of the first descriptor of the job after the head job,
  // which the scheduler reads in the cycle of the head job's END_OF_JOB issue.
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      marks_t m;
      m = marks_next(c, 1'b1);
      ctx_pend_valid[c] = m.count != 0;
      ctx_pend_time[c]  = MAX_TIME_W'(m.times[0]);
    end
  end

  function automatic logic earlier(time_t a, time_t b);
    time_t diff;
    diff = a - b;
    return diff[TimeW-1];
  endfunction

  function automatic mar_disc_e disc_eff(mar_disc_e d);
    return (d == DISC_RM || d == DISC_EDF) ? d : DISC_FP;
  endfunction

  task automatic fail(string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  // a chain is released once the time base has reached the release of its head job
  function automatic logic gate(int c);
    return !model_chain[c] || model_released[c];
  endfunction

  // the release of the job after the head job has come
  function automatic logic next_reached(int c);
    return !earlier(model_time, model_rel[c] + time_t'(v_cfg[c].period));
  endfunction

  // In the cycle of its END_OF_JOB issue a chain already stands for its next job, so it stays
  // ready only if that job's release has come.
  function automatic logic pend_view(int c);
    return ctx_cfg[c].enable && ctx_queued[c]
        && !(ctx_issue_eoj[c] && model_chain[c] && !next_reached(c));
  endfunction

  // A periodic job rung a period or more after its release restarts the chain. A job queued
  // behind the head job is judged from its pending time, taken in the cycle after the END_OF_JOB
  // issue, or from the time base when none was given then.
  function automatic logic pend_restart(int c);
    return model_chain[c] && model_pending[c] && v_moved[c] && model_head_pend[c] && model_late[c];
  endfunction

  function automatic logic restart(int c);
    return pend_restart(c) || (model_chain[c]
        && (!model_pending[c] || model_gap[c] || (v_moved[c] && !model_head_pend[c]))
        && !earlier(model_time, model_rel[c] + time_t'(v_cfg[c].period)));
  endfunction

  // A job starts at its release when it is periodic, at the time it became the head job when it
  // was queued behind another one, or its pending time in a chain, and otherwise when it is rung.
  function automatic time_t start_now(int c);
    if (model_chain[c] && !restart(c)) return model_rel[c];
    if (model_pending[c] && v_moved[c] && (model_head_pend[c] || !model_chain[c]))
      return model_head_time[c];
    return model_time;
  endfunction

  // a restarted chain is released at the pending time of its job, or else at the time base
  function automatic time_t chain_time(int c);
    if (model_pending[c] && v_moved[c] && model_head_pend[c]) return model_head_time[c];
    return model_time;
  endfunction

  // A job arrives when its context becomes pending, or while it stays pending, when the END_OF_JOB
  // of the previous job has issued, or later when the first descriptor behind that END_OF_JOB is
  // rung. A descriptor rung in the middle of a pending job is no arrival.
  function automatic logic arrival(int c);
    return ctx_queued[c] && (!model_pending[c] || v_moved[c] || model_gap[c]);
  endfunction

  // best ready context from the inputs as the scheduler registered them
  function automatic logic running_view();
    return model_running != '0 && !v_job_done;
  endfunction

  function automatic ctx_id_t running_ctx();
    ctx_id_t r;
    r = '0;
    for (int c = 0; c < NumCtx; c++) if (model_running[c]) r = ctx_id_t'(c);
    return r;
  endfunction

  // A context is out of the ready set only while it runs. A stopped job that is still finishing
  // leaves its context in the set. With stop_ready the set is the one after this edge, which the
  // next dispatch must respect.
  function automatic logic excluded(int c);
    return model_running[c];
  endfunction

  function automatic logic excluded_next(int c);
    return model_running[c] && !v_job_done;
  endfunction

  task automatic reference(input logic stop_ready, output logic any, output ctx_id_t best,
                           output logic better);
    time_t   abs_key[NumCtx];
    logic    ready;
    ctx_id_t run;
    any  = 1'b0;
    best = '0;
    for (int c = 0; c < NumCtx; c++) begin
      abs_key[c] = (arrival(c) ? start_now(c) : model_start[c]) + time_t'(v_cfg[c].deadline);
    end
    for (int c = 0; c < NumCtx; c++) begin
      ready = v_cfg[c].enable && pend_view(c) && !v_blocked[c] && gate(c) &&
          !(stop_ready ? excluded_next(c) : excluded(c));
      if (ready) begin
        if (!any) begin
          any  = 1'b1;
          best = ctx_id_t'(c);
        end else begin
          case (disc_eff(
              v_disc
          ))
            DISC_RM:  if (v_cfg[c].period < v_cfg[best].period) best = ctx_id_t'(c);
            DISC_EDF: if (earlier(abs_key[c], abs_key[best])) best = ctx_id_t'(c);
            default:  if (v_cfg[c].prio < v_cfg[best].prio) best = ctx_id_t'(c);
          endcase
        end
      end
    end
    // the held deadline of the running job, without the tie-break
    run = running_ctx();
    case (disc_eff(
        v_disc
    ))
      DISC_RM:  better = v_cfg[best].period < v_cfg[run].period;
      DISC_EDF: better = earlier(abs_key[best], model_start[run] + time_t'(v_cfg[run].deadline));
      default:  better = v_cfg[best].prio < v_cfg[run].prio;
    endcase
    better = better && any && running_view();
  endtask

  function automatic logic [NumCtx-1:0] ready_set();
    logic [NumCtx-1:0] r;
    for (int c = 0; c < NumCtx; c++) begin
      r[c] = v_cfg[c].enable && pend_view(c) && !v_blocked[c] && !excluded(c) && gate(c);
    end
    return r;
  endfunction

  logic [NumCtx-1:0] ready_prev;

  // a queue entry is placed a few cycles after its context is re-keyed or rung
  function automatic logic queue_event(int c);
    return (ctx_queued[c] && !model_queued[c]) || v_issue_eoj[c]
        || (v_cfg[c].enable && v_cfg[c].periodic) != prev_periodic[c]
        || (v_retire_eoj && v_retire_ctx == ctx_id_t'(c)) || v_moved[c];
  endfunction

  task automatic standby_reference(output logic valid, output ctx_id_t ctx, output logic unsure_sb);
    valid = 1'b0;
    ctx = '0;
    unsure_sb = 1'b0;
    for (int c = 0; c < NumCtx; c++) begin
      logic queued;
      logic lower;
      queued = model_chain[c] && !model_released[c] && ctx_cfg[c].enable && ctx_queued[c];
      case (disc_eff(
          v_disc
      ))
        DISC_RM:  lower = v_cfg[c].period < prev_run_period;
        DISC_EDF: lower = earlier(model_rel[c] + time_t'(v_cfg[c].deadline), prev_run_abs);
        default:  lower = v_cfg[c].prio < prev_run_prio;
      endcase
      if (queued && lower && !model_drain[c] && running_view() && run_view_prev && !earlier(
              horizon, model_rel[c]
          )) begin
        if (!valid || earlier(model_rel[c], model_rel[ctx])) ctx = ctx_id_t'(c);
        valid = 1'b1;
      end
      unsure_sb |= queued && (queue_settle[c] != 0 || queue_event(c));
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      model_time     <= '0;
      model_prescale <= '0;
      model_pending  <= '0;
      model_queued   <= '0;
      model_gap      <= '0;
      model_running  <= '0;
      model_charge   <= 1'b0;
      model_drain    <= '0;
      model_chain    <= '0;
      model_released <= '0;
      model_head_pend <= '0;
      model_late     <= '0;
      model_pend_valid <= '0;
      expect_overrun <= 1'b0;
      dispatch_held  <= 1'b0;
      ready_prev     <= '0;
      run_view_prev  <= 1'b0;
      preempt_prev   <= 1'b0;
      better_age     <= 0;
      prev_periodic  <= '0;
      for (int c = 0; c < NumCtx; c++) queue_settle[c] <= 0;
      for (int k = 0; k < 2; k++) begin
        ref_sb_valid[k]  <= 1'b0;
        ref_sb_unsure[k] <= 1'b1;
      end
      exp_sb_valid   <= 1'b0;
      exp_sb_preempt <= 1'b0;
      exp_sb_unsure  <= 1'b1;
      last_better = 1'b0;
      last_any    = 1'b0;
      for (int c = 0; c < NumCtx; c++) model_used[c] <= '0;
      for (int k = 0; k < 3; k++) begin
        ref_change[k] <= 1'b0;
        ref_quiet[k]  <= 1'b0;
        ref_better[k] <= 1'b0;
      end
      quiet_count <= 0;
      crowd_age    = 64;
      changed_prev = 1'b0;
    end else begin
      logic    any;
      ctx_id_t best;
      logic    better;
      logic    next_any;
      ctx_id_t next_best;
      logic    next_better;
      logic    sb_valid;
      ctx_id_t sb_ctx;
      logic    sb_unsure;
      logic    cfg_change;
      cycle++;

      // time base
      if (time_now != MAX_TIME_W'(model_time))
        fail($sformatf("time %0h expected %0h", time_now, model_time));
      if (time_wr_valid) begin
        model_time     <= time_wr_value[TimeW-1:0];
        model_prescale <= prescaler;
      end else if (model_prescale == 0) begin
        model_time     <= model_time + 1'b1;
        model_prescale <= prescaler;
      end else begin
        model_prescale <= model_prescale - 1'b1;
      end

      // decision against the view of two cycles ago
      reference(1'b0, any, best, better);
      reference(1'b1, next_any, next_best, next_better);
      if (decision_valid) begin
        decisions++;
        if (decision_none != !ref_any[1]) fail("decision_none");
        else if (!decision_none && decision_ctx != ref_ctx[1]) begin
          fail($sformatf("decision %0d expected %0d", decision_ctx, ref_ctx[1]));
        end
      end
      if (decision_valid) begin
        last_any = !decision_none;
        last_ctx = decision_ctx;
      end
      if (check_latency && ref_change[1] && ref_quiet[1]) latency_checked++;
      if (check_latency && ref_change[1] && !ref_quiet[1]) latency_waived++;
      if (check_latency && ref_change[1] && ref_quiet[1] && !decision_valid) begin
        fail("ready set change without decision two cycles later");
      end
      // Register writes come at least two cycles apart, and then no write delays a decision.
      // Keys of several contexts changed in one cycle or in consecutive cycles queue for their
      // array updates, one a cycle, and decisions may wait for them meanwhile.
      begin
        int changed_now;
        changed_now = 0;
        for (int c = 0; c < NumCtx; c++) begin
          if (v_cfg[c].enable != cfg_seen[c].enable || v_cfg[c].prio != cfg_seen[c].prio
              || v_cfg[c].period != cfg_seen[c].period)
            changed_now++;
        end
        if (changed_now > 1 || (changed_now == 1 && changed_prev)) crowd_age = 0;
        else if (crowd_age < 64) crowd_age++;
        changed_prev = changed_now != 0;
      end
      cfg_change = crowd_age < NumCtx + 8;
      cfg_seen   = v_cfg;
      quiet_count <= cfg_change ? 0 : quiet_count + 1;
      // preemption request against the view of the decision that raises it
      if (preempt_req && model_running == '0) fail("preempt_req while nothing runs");
      if (preempt_req && !preempt_prev) begin
        preempts++;
        if (!decision_valid) fail("preempt_req rose without a decision");
        else if (!ref_better[1]) fail("preempt_req rose without a better context");
      end
      if (decision_valid && ref_better[1] && run_view_prev) begin
        preempt_checks++;
        if (!preempt_req) fail($sformatf("no preempt_req with decision %0d", decision_ctx));
      end
      if (preempt_prev && run_view_prev && !preempt_req)
        fail("preempt_req fell before the job end");
      if (better) begin
        if (better_age > 24 && !preempt_req) fail("a better context waits without preempt_req");
        better_age <= better_age + 1;
      end else begin
        better_age <= 0;
      end
      // Standby, one cycle after its inputs: a decided context that beats the running job, then
      // the first chain in release order that would preempt within the lead time, from the view
      // of two cycles before, then the decided context as the plain next job.
      standby_reference(sb_valid, sb_ctx, sb_unsure);
      if (exp_sb_unsure) begin
        standby_waived++;
      end else begin
        standby_checked++;
        if (standby_valid) standby_named++;
        if (standby_valid && standby_preempt) standby_preempts++;
        if (standby_valid != exp_sb_valid) begin
          fail($sformatf("standby_valid %0b expected %0b", standby_valid, exp_sb_valid));
        end else if (standby_valid && (standby_ctx != exp_sb_ctx
            || standby_preempt != exp_sb_preempt)) begin
          fail($sformatf(
               "standby %0d preempt %0b expected %0d %0b",
               standby_ctx,
               standby_preempt,
               exp_sb_ctx,
               exp_sb_preempt
               ));
        end
      end
      if (decision_valid) last_better = ref_better[1];
      exp_sb_valid   <= 1'b0;
      exp_sb_preempt <= 1'b0;
      exp_sb_unsure  <= 1'b0;
      if (running_view() && last_any && ctx_ready[last_ctx] && !model_drain[last_ctx]
          && !model_running[last_ctx] && last_better) begin
        exp_sb_valid   <= 1'b1;
        exp_sb_ctx     <= last_ctx;
        exp_sb_preempt <= 1'b1;
      end else if (ref_sb_unsure[1]) begin
        exp_sb_unsure <= 1'b1;
      end else if (running_view() && ref_sb_valid[1]) begin
        exp_sb_valid   <= 1'b1;
        exp_sb_ctx     <= ref_sb_ctx[1];
        exp_sb_preempt <= 1'b1;
      end else if (running_view() && last_any && ctx_ready[last_ctx] && !model_drain[last_ctx]
          && !model_running[last_ctx]) begin
        exp_sb_valid <= 1'b1;
        exp_sb_ctx   <= last_ctx;
      end
      ref_sb_valid[1]  <= ref_sb_valid[0];
      ref_sb_ctx[1]    <= ref_sb_ctx[0];
      ref_sb_unsure[1] <= ref_sb_unsure[0];
      ref_sb_valid[0]  <= sb_valid;
      ref_sb_ctx[0]    <= sb_ctx;
      ref_sb_unsure[0] <= sb_unsure;
      for (int c = 0; c < NumCtx; c++) begin
        if (queue_event(c)) queue_settle[c] <= QueueSettle;
        else if (queue_settle[c] != 0) queue_settle[c] <= queue_settle[c] - 1;
        prev_periodic[c] <= v_cfg[c].enable && v_cfg[c].periodic;
      end
      horizon         <= model_time + time_t'(v_lead);
      prev_run_prio   <= v_cfg[running_ctx()].prio;
      prev_run_period <= v_cfg[running_ctx()].period;
      prev_run_abs    <= model_start[running_ctx()] + time_t'(v_cfg[running_ctx()].deadline);

      preempt_prev    <= preempt_req;
      run_view_prev   <= running_view();
      ref_better[1]   <= ref_better[0];
      ref_better[0]   <= better;

      ref_any[1]      <= ref_any[0];
      ref_ctx[1]      <= ref_ctx[0];
      ref_any[0]      <= any;
      ref_next_any[1] <= ref_next_any[0];
      ref_next_ctx[1] <= ref_next_ctx[0];
      ref_next_any[0] <= next_any;
      ref_next_ctx[0] <= next_best;
      ref_ctx[0]      <= best;
      ref_change[1]   <= ref_change[0];
      ref_change[0]   <= ready_set() != ready_prev;
      ref_quiet[1]    <= ref_quiet[0];
      ref_quiet[0]    <= quiet_count > 4 && !cfg_change;
      ready_prev      <= ready_set();

      // release chains
      for (int c = 0; c < NumCtx; c++) begin
        logic arrive;
        logic periodic;
        arrive   = arrival(c);
        periodic = v_cfg[c].enable && v_cfg[c].periodic;
        if (ctx_release_ok[c] != gate(c)) begin
          fail($sformatf("ctx %0d release_ok %0b expected %0b", c, ctx_release_ok[c], gate(c)));
        end
        if (!periodic) begin
          model_chain[c]    <= 1'b0;
          model_released[c] <= 1'b0;
        end else if (arrive && (!model_chain[c] || restart(c))) begin
          // a restart at a pending time after which the time base was written back waits for
          // its release
          model_chain[c]    <= 1'b1;
          model_released[c] <= !pend_restart(c) || !earlier(model_time, chain_time(c));
          model_rel[c]      <= chain_time(c);
          if (pend_restart(c)) pend_restarts++;
        end else if (ctx_issue_eoj[c] && model_chain[c]) begin
          model_rel[c]      <= model_rel[c] + time_t'(v_cfg[c].period);
          model_released[c] <= next_reached(c);
          if (next_reached(c)) releases++;
        end else if (model_chain[c] && !model_released[c] && !earlier(
                model_time, model_rel[c]
            )) begin
          model_released[c] <= 1'b1;
          releases++;
        end
      end

      // job start times
      for (int c = 0; c < NumCtx; c++) begin
        if (arrival(c)) model_start[c] <= start_now(c);
        // the pending time given in the END_OF_JOB issue cycle, or the time base for a job rung
        // in the cycle after it
        if (ctx_issue_eoj[c]) model_head_time[c] <= model_time;
        else if (v_issue_eoj[c] && model_chain[c] && (model_pend_valid[c] || ctx_queued[c]))
          model_head_time[c] <= model_pend_valid[c] ? model_pend_time[c] : model_time;
        model_head_pend[c] <= v_issue_eoj[c] && model_chain[c]
            && (model_pend_valid[c] || ctx_queued[c]);
        model_late[c] <= !earlier(model_pend_valid[c] ? model_pend_time[c] : model_time,
                                  model_rel[c] + time_t'(v_cfg[c].period));
        model_pend_valid[c] <= ctx_pend_valid[c];
        model_pend_time[c]  <= time_t'(ctx_pend_time[c]);
      end
      model_pending <= ctx_pending;
      model_queued  <= ctx_queued;
      model_gap     <= (v_moved | model_gap) & ~ctx_queued & ctx_pending;

      // dispatch and running context
      if (ctx_running != model_running) fail("ctx_running");
      if (overrun_err != expect_overrun) fail("overrun_err");
      if (overrun_err) overruns++;
      expect_overrun <= 1'b0;
      if (dispatch_valid && model_drain[dispatch_ctx])
        fail($sformatf("dispatch of ctx %0d while its stopped job finishes", dispatch_ctx));
      if (dispatch_valid && !dispatch_held) begin
        if (!last_any || dispatch_ctx != last_ctx)
          fail("dispatch of a context that was not decided");
        else if (!ref_any[1] || dispatch_ctx != ref_ctx[1])
          fail($sformatf(
               "dispatch of %0d, best ready two cycles before %0d", dispatch_ctx, ref_ctx[1]));
        else if (!ref_next_any[1] || dispatch_ctx != ref_next_ctx[1])
          fail($sformatf(
               "dispatch of %0d, best with the next excluded set %0d", dispatch_ctx, ref_next_ctx[1]
               ));
      end
      dispatch_held <= dispatch_valid && !dispatch_ready;
      if (dispatch_valid && dispatch_ready) begin
        dispatches++;
        model_running[dispatch_ctx] <= 1'b1;
      end

      // Cycles used by each job, restarted when the next job arrives. A job is charged from its
      // first tile start until the next start or its own end, which is its final done or the
      // retirement of its suspended GEMM.
      for (int c = 0; c < NumCtx; c++) begin
        logic [31:0] used;
        logic        charged;
        used = arrival(c) ? '0 : model_used[c];
        charged = v_start ? v_start_ctx == ctx_id_t'(c) : model_charge
            && model_charge_ctx == ctx_id_t'(c) && !(v_done && !v_suspended
            && v_done_ctx == ctx_id_t'(c)) && !v_susp_retire[c];
        if (charged) begin
          used = used + 1;
          if (v_cfg[c].budget != 0 && used == v_cfg[c].budget + 1) expect_overrun <= 1'b1;
        end
        model_used[c] <= used;
      end
      if (v_start) begin
        model_charge     <= 1'b1;
        model_charge_ctx <= v_start_ctx;
      end else if (v_done && !v_suspended && v_done_ctx == model_charge_ctx) begin
        model_charge <= 1'b0;
      end else if (model_charge && v_susp_retire[model_charge_ctx]) begin
        model_charge <= 1'b0;
        charge_retires++;
      end
      if (v_job_done) model_running <= '0;
      for (int c = 0; c < NumCtx; c++) begin
        if (v_done && v_done_ctx == ctx_id_t'(c)) model_drain[c] <= 1'b0;
        else if (v_job_done && model_running[c]) model_drain[c] <= 1'b1;
      end
    end
    v_cfg          <= ctx_cfg;
    v_disc         <= sched_discipline;
    ctx_queued     <= rst_n ? ctx_queued : '0;
    ctx_unrecorded <= rst_n ? ctx_unrecorded : '0;
    v_blocked      <= rst_n ? ctx_blocked : '0;
    v_retire_eoj   <= rst_n && retire_valid && retire_end_of_job;
    v_retire_ctx   <= retire_ctx;
    v_job_done     <= rst_n && job_stop;
    v_done         <= rst_n && job_done_valid;
    v_done_ctx     <= job_done_ctx;
    v_suspended    <= job_suspended;
    v_susp_retire  <= rst_n ? ctx_susp_retire : '0;
    v_start        <= rst_n && job_start_valid;
    v_start_ctx    <= job_start_ctx;
    v_issue_eoj    <= rst_n ? ctx_issue_eoj : '0;
    v_moved        <= rst_n ? v_issue_eoj : '0;
    v_lead         <= rst_n ? lead_time : '0;
  end

  // stimulus
  task automatic step();
    @(posedge clk);
    #0.2;
    time_wr_valid = 1'b0;
    retire_valid = 1'b0;
    job_stop = 1'b0;
    job_done_valid = 1'b0;
    job_suspended = 1'b0;
    ctx_issue_eoj = '0;
    ctx_susp_retire = '0;
    start_manual_valid = 1'b0;
    ring_now = '0;
  endtask

  // a doorbell that adds jobs to context c, queued or not
  task automatic ring(int c, int jobs);
    ring_now[c]   = 1'b1;
    ring_jobs[c]  = jobs;
    ring_rest[c]  = 1;
    ctx_queued[c] = 1'b1;
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    for (int c = 0; c < NumCtx; c++) begin
      ctx_cfg[c] = '0;
      ctx_cfg[c].enable = 1'b1;
      ctx_cfg[c].prio = PRIO_W'(c);
      ctx_cfg[c].period = 32'(100 + c);
      ctx_cfg[c].deadline = 32'(1000 - c);
    end
    sched_discipline = DISC_FP;
    engine_enable = 1'b0;
    dispatch_hold = 1'b0;
    prescaler = '0;
    time_wr_valid = 1'b0;
    time_wr_value = '0;
    ctx_queued = '0;
    ctx_unrecorded = '0;
    ctx_head_ready = '1;
    ctx_blocked = '0;
    seq_free = 1'b1;
    dispatch_ready = 1'b0;
    retire_valid = 1'b0;
    retire_ctx = '0;
    retire_end_of_job = 1'b0;
    job_stop = 1'b0;
    job_done_valid = 1'b0;
    job_done_ctx = '0;
    job_suspended = 1'b0;
    ctx_issue_eoj = '0;
    ctx_susp_retire = '0;
    ring_now = '0;
    for (int c = 0; c < NumCtx; c++) begin
      ring_jobs[c] = 0;
      ring_rest[c] = 1;
    end
    tile_boundary = 1'b0;
    lead_time = '0;
    check_latency = 1'b1;
    start_manual = 1'b0;
    start_manual_valid = 1'b0;
    start_manual_ctx = '0;
    repeat (3) @(posedge clk);
    #0.2 rst_n = 1'b1;
    repeat (40) step();
  endtask

  // all contexts pending in one cycle, decision exactly two cycles later
  task automatic burst(mar_disc_e disc, int unsigned expected);
    sched_discipline = disc;
    repeat (8) step();
    ctx_queued = '1;
    repeat (2) step();
    if (!decision_valid) fail($sformatf("burst %s: no decision after two cycles", disc.name()));
    else if (decision_none || decision_ctx != ctx_id_t'(expected)) begin
      fail($sformatf("burst %s: decided %0d, expected %0d", disc.name(), decision_ctx, expected));
    end
    repeat (40) step();
    ctx_queued = '0;
    repeat (40) step();
  endtask

  // One doorbell every other cycle, the AXI4-Lite maximum, to every context with distinct
  // deadlines, each one a cycle after a PRIORITY write to a context rung four doorbells later.
  // The clocked checks above require each decision two cycles after its doorbell.
  task automatic doorbells(mar_disc_e disc);
    logic [REL_TIME_W-1:0] saved[NumCtx];
    sched_discipline = disc;
    for (int c = 0; c < NumCtx; c++) begin
      saved[c] = ctx_cfg[c].deadline;
      ctx_cfg[c].deadline = 32'(200 + 37 * ((c * 13) % NumCtx));
    end
    repeat (60) step();
    for (int n = 0; n < NumCtx; n++) begin
      int c;
      c = (n * 7 + 3) % NumCtx;
      if (n + 4 < NumCtx) ctx_cfg[((n+4)*7+3)%NumCtx].prio ^= 8'h40;
      step();
      ctx_queued[c] = 1'b1;
      step();
    end
    repeat (40) step();
    ctx_queued = '0;
    for (int c = 0; c < NumCtx; c++) ctx_cfg[c].deadline = saved[c];
    repeat (40) step();
  endtask

  // A key write to context 6, which makes it better than the ready context 21, comes write_ago
  // cycles before its own doorbell. With switch_ago of 0 or more, the discipline is switched from
  // disc to final_disc that many cycles before the doorbell, and the written key is that of
  // final_disc. The doorbell is decided two cycles later and context 6 is named within four.
  task automatic key_write_doorbell(mar_disc_e disc, mar_disc_e final_disc, int write_ago,
                                    int switch_ago);
    int named;
    sched_discipline = disc;
    ctx_cfg[6].prio = 8'd9;
    ctx_cfg[6].period = 32'd600;
    ctx_cfg[21].prio = 8'd5;
    ctx_cfg[21].period = 32'd495;
    repeat (20) step();
    ctx_queued[21] = 1'b1;
    repeat (10) step();
    for (int ago = 3; ago >= 0; ago--) begin
      if (ago == write_ago) begin
        if (final_disc == DISC_RM) ctx_cfg[6].period = 32'd200;
        else ctx_cfg[6].prio = 8'd2;
      end
      if (ago == switch_ago) sched_discipline = final_disc;
      if (ago == 0) ctx_queued[6] = 1'b1;
      else step();
    end
    named = -1;
    for (int n = 1; n <= 8 && named < 0; n++) begin
      step();
      if (n == 2 && !decision_valid) begin
        fail($sformatf(
             "key write %0d cycles before the doorbell, %s to %s: no decision after two",
             write_ago,
             disc.name(),
             final_disc.name()
             ));
      end
      if (decision_valid && !decision_none && decision_ctx == ctx_id_t'(6)) named = n;
    end
    if (named < 0 || named > 4) begin
      fail($sformatf(
           "key write %0d cycles before the doorbell, %s to %s: named after %0d cycles",
           write_ago,
           disc.name(),
           final_disc.name(),
           named
           ));
    end
    ctx_queued[6]  = 1'b0;
    ctx_queued[21] = 1'b0;
    repeat (20) step();
    ctx_cfg[6].prio = 8'd7;
    ctx_cfg[6].period = 32'd499;
    ctx_cfg[21].period = 32'd495;
    repeat (20) step();
  endtask

  // Jobs end and the time base jumps by half the wrap in the same cycle. New keys then lie before
  // some of the ended keys and after others, which is legal because the ended keys are not live.
  task automatic stale_keys();
    time_t base;
    sched_discipline = DISC_EDF;
    time_wr_value = '0;
    time_wr_valid = 1'b1;
    step();
    for (int c = 0; c < 8; c++) ctx_cfg[c].deadline = 32'(1000 + 10 * c);
    for (int c = 8; c < 16; c++) ctx_cfg[c].deadline = 32'(4 + 10 * (c - 8));
    repeat (60) step();
    ctx_queued[7:0] = '1;
    base = model_time;
    repeat (40) step();
    ctx_queued[7:0] = '0;
    time_wr_value = MAX_TIME_W'(base + (time_t'(1) << (TimeW - 1)) + time_t'(1000));
    time_wr_valid = 1'b1;
    step();
    ctx_queued[15:8] = '1;
    repeat (2) step();
    if (!decision_valid || decision_none || decision_ctx != ctx_id_t'(8)) begin
      fail("stale keys: new jobs not decided in deadline order");
    end
    repeat (8) step();
    ctx_queued[8] = 1'b0;
    repeat (4) step();
    if (decision_none || decision_ctx != ctx_id_t'(9)) fail("stale keys: second decision");
    ctx_queued = '0;
    repeat (40) step();
    time_wr_value = '0;
    time_wr_valid = 1'b1;
    step();
  endtask

  // Half of the contexts run release chains and end their first job together, so that all
  // their second jobs are released on one tick. The other half is rung at the AXI4-Lite rate
  // across that tick.
  task automatic releases_one_tick(mar_disc_e disc);
    time_t base;
    sched_discipline = disc;
    time_wr_value = 48'h7fff_ffff_ff00;
    time_wr_valid = 1'b1;
    step();
    for (int c = 0; c < NumCtx; c++) begin
      ctx_cfg[c].periodic = c % 2 == 0;
      ctx_cfg[c].period = 32'd300;
      ctx_cfg[c].deadline = 32'(500 + 17 * ((c * 11) % NumCtx));
      ctx_cfg[c].prio = 8'((c * 5) % 7);
    end
    repeat (60) step();
    for (int c = 0; c < NumCtx; c += 2) ctx_queued[c] = 1'b1;
    base = model_time;
    repeat (4) step();
    for (int c = 0; c < NumCtx; c += 2) begin
      ctx_issue_eoj[c] = 1'b1;
      step();
      retire_valid = 1'b1;
      retire_ctx = ctx_id_t'(c);
      retire_end_of_job = 1'b1;
      step();
    end
    while (earlier(model_time, base + time_t'(300 - 20))) step();
    for (int c = 1; c < NumCtx; c += 2) begin
      ctx_queued[c] = 1'b1;
      step();
      step();
    end
    repeat (60) step();
    if (!(&ctx_release_ok)) fail($sformatf("release_ok %h after the release", ctx_release_ok));
    ctx_queued = '0;
    repeat (40) step();
    for (int c = 0; c < NumCtx; c++) ctx_cfg[c].periodic = 1'b0;
    repeat (40) step();
  endtask

  // A chain whose next job is rung after its release time is ready at once, with the deadline
  // counted from the release.
  task automatic late_doorbell();
    sched_discipline = DISC_EDF;
    for (int c = 0; c < 4; c++) begin
      ctx_cfg[c].periodic = 1'b1;
      ctx_cfg[c].period   = 32'(40 + 10 * c);
      ctx_cfg[c].deadline = 32'(400 - 90 * c);
    end
    repeat (60) step();
    ctx_queued[3:0] = '1;
    repeat (4) step();
    for (int c = 0; c < 4; c++) begin
      ctx_issue_eoj[c] = 1'b1;
      step();
      ctx_queued[c] = 1'b0;
      step();
      retire_valid = 1'b1;
      retire_ctx = ctx_id_t'(c);
      retire_end_of_job = 1'b1;
      step();
    end
    repeat (100) step();
    for (int c = 0; c < 4; c++) begin
      ctx_queued[c] = 1'b1;
      repeat (2) step();
      if (!decision_valid || decision_none || decision_ctx != ctx_id_t'(c))
        fail($sformatf("late doorbell ctx %0d not decided first", c));
    end
    ctx_queued = '0;
    repeat (40) step();
    for (int c = 0; c < 4; c++) ctx_cfg[c].periodic = 1'b0;
    repeat (40) step();
    time_wr_value = '0;
    time_wr_valid = 1'b1;
    step();
  endtask

  // Under EDF, the END_OF_JOB issues of two chains whose next releases have passed and a doorbell
  // of a third context arrive in one cycle, once with the issues and once with the key arrivals
  // two cycles later. Every change of the ready set is decided two cycles later, which the
  // clocked checks require, and chain 0 with the earliest key is named within four cycles.
  task automatic edf_crowd(int offset);
    int found;
    sched_discipline = DISC_EDF;
    for (int c = 0; c < 2; c++) begin
      ctx_cfg[c].periodic = 1'b1;
      ctx_cfg[c].period   = 32'd5;
      ctx_cfg[c].deadline = 32'(3 + 100 * c);
    end
    ctx_cfg[2].deadline = 32'd50;
    repeat (40) step();
    ctx_queued[1:0] = '1;
    repeat (60) step();
    ctx_issue_eoj[1:0] = '1;
    repeat (offset) step();
    ctx_queued[2] = 1'b1;
    found = -1;
    for (int n = 0; n < 8 && found < 0; n++) begin
      step();
      if (decision_valid && !decision_none && decision_ctx == ctx_id_t'(0)) found = n;
    end
    if (found < 0 || found > 4 + offset) fail($sformatf("crowd: chain 0 decided after %0d", found));
    ctx_queued = '0;
    repeat (20) step();
    for (int c = 0; c < 2; c++) ctx_cfg[c].periodic = 1'b0;
    ctx_cfg[0].deadline = 32'd1000;
    ctx_cfg[1].deadline = 32'd999;
    ctx_cfg[2].deadline = 32'd998;
    repeat (20) step();
  endtask

  // A periodic job rung less than a period after its release keeps that release and its
  // deadline, and one rung a period or more after it restarts the chain at the doorbell.
  task automatic periodic_restart();
    sched_discipline = DISC_FP;
    ctx_cfg[5].periodic = 1'b1;
    ctx_cfg[5].period = 32'd50;
    ctx_cfg[5].deadline = 32'd30;
    repeat (20) step();
    for (int late = 0; late < 2; late++) begin
      ctx_queued[5] = 1'b1;
      step();
      ctx_issue_eoj[5] = 1'b1;
      step();
      ctx_queued[5] = 1'b0;
      step();
      retire_valid = 1'b1;
      retire_ctx = ctx_id_t'(5);
      retire_end_of_job = 1'b1;
      step();
      // the next release is 50 ticks after the first doorbell
      repeat (late != 0 ? 110 : 66) step();
      ctx_queued[5] = 1'b1;
      repeat (4) step();
      if (!ctx_release_ok[5]) fail("restart: rung job not released");
      repeat (20) step();
      if (deadline_passed[5] == (late != 0))
        fail($sformatf(
             "restart: deadline_passed %0b rung %0s",
             deadline_passed[5],
             late != 0 ? "a period late" : "within a period"
             ));
      ctx_issue_eoj[5] = 1'b1;
      step();
      ctx_queued[5] = 1'b0;
      step();
      retire_valid = 1'b1;
      retire_ctx = ctx_id_t'(5);
      retire_end_of_job = 1'b1;
      repeat (20) step();
      ctx_cfg[5].periodic = 1'b0;
      repeat (20) step();
      ctx_cfg[5].periodic = 1'b1;
      repeat (20) step();
    end
    ctx_cfg[5].periodic = 1'b0;
    ctx_cfg[5].period   = 32'd105;
    ctx_cfg[5].deadline = 32'd995;
    repeat (20) step();
  endtask

  // An aperiodic job queued behind another is keyed and timed from the issue of the previous
  // job's END_OF_JOB, when it becomes the head job, not from that job's record.
  task automatic aperiodic_head();
    sched_discipline = DISC_EDF;
    ctx_cfg[6].deadline = 32'd40;
    ctx_cfg[7].deadline = 32'd30;
    ctx_cfg[8].deadline = 32'd5000;
    repeat (20) step();
    ctx_queued[6] = 1'b1;
    repeat (100) step();
    ctx_issue_eoj[6] = 1'b1;
    repeat (20) step();
    ctx_queued[7] = 1'b1;
    repeat (30) step();
    retire_valid = 1'b1;
    retire_ctx = ctx_id_t'(6);
    retire_end_of_job = 1'b1;
    repeat (6) step();
    if (!deadline_passed[6]) fail("head: queued job timed from its record");
    ctx_queued[8] = 1'b1;
    repeat (2) step();
    if (!decision_valid || decision_none || decision_ctx != ctx_id_t'(6))
      fail("head: queued job keyed from its record");
    ctx_queued = '0;
    repeat (20) step();
    ctx_cfg[6].deadline = 32'd994;
    ctx_cfg[7].deadline = 32'd993;
    ctx_cfg[8].deadline = 32'd992;
    repeat (20) step();
  endtask

  // A chain whose next release is still to come is out of the ready set from the cycle its
  // END_OF_JOB issues, so a decision started by a doorbell in the same cycle names another context.
  task automatic release_window();
    sched_discipline    = DISC_FP;
    ctx_cfg[9].periodic = 1'b1;
    ctx_cfg[9].period   = 32'd400;
    ctx_cfg[9].prio     = 8'd0;
    ctx_cfg[0].prio     = 8'd50;
    repeat (20) step();
    ctx_queued[9] = 1'b1;
    repeat (10) step();
    ctx_issue_eoj[9] = 1'b1;
    ctx_queued[10]  = 1'b1;
    step();
    if (ctx_release_ok[9]) fail("window: release_ok held after the END_OF_JOB issue");
    step();
    if (!decision_valid || decision_none || decision_ctx != ctx_id_t'(10))
      fail("window: decision named a chain whose next job is not released");
    ctx_queued = '0;
    repeat (20) step();
    ctx_cfg[9].periodic = 1'b0;
    ctx_cfg[9].prio     = 8'd9;
    ctx_cfg[0].prio     = 8'd0;
    repeat (20) step();
  endtask

  // The budget of a job counts from its first tile start, not from its dispatch, and the job
  // is charged until the next job starts.
  task automatic budget_start();
    int started;
    int overrun_at;
    sched_discipline   = DISC_FP;
    ctx_cfg[11].budget = 32'd10;
    ctx_cfg[12].budget = 32'd0;
    repeat (20) step();
    start_manual = 1'b1;
    start_job(11);
    repeat (20) step();
    start_manual_valid = 1'b1;
    start_manual_ctx   = ctx_id_t'(11);
    step();
    started = cycle;
    overrun_at = -1;
    for (int n = 0; n < 30 && overrun_at < 0; n++) begin
      if (overrun_err) overrun_at = cycle;
      step();
    end
    if (overrun_at - started < 9 || overrun_at - started > 13)
      fail($sformatf(
           "budget: overrun %0d cycles after the first tile start, BUDGET 10", overrun_at - started
           ));
    end_job();
    start_job(12);
    start_manual_valid = 1'b1;
    start_manual_ctx   = ctx_id_t'(12);
    step();
    ctx_queued[11] = 1'b0;
    quiesce();
    start_manual = 1'b0;
    ctx_cfg[11].budget = 32'd0;
    repeat (20) step();
  endtask

  // A job stopped before its first tile has used nothing, so when it starts after its next
  // dispatch its count begins at zero, not at the count that an earlier job of its context left.
  task automatic budget_unstarted();
    int started;
    int overrun_at;
    sched_discipline   = DISC_FP;
    ctx_cfg[11].prio   = 8'd5;
    ctx_cfg[12].prio   = 8'd1;
    ctx_cfg[11].budget = 32'd0;
    ctx_cfg[12].budget = 32'd0;
    repeat (20) step();
    start_manual = 1'b1;

    // an earlier job of context 11 leaves a count of about 40
    start_job(11);
    start_manual_valid = 1'b1;
    start_manual_ctx   = ctx_id_t'(11);
    step();
    repeat (40) step();
    end_job();
    ctx_queued[11] = 1'b0;
    repeat (4) step();

    // the next job is dispatched and stopped before its first tile by a better context, and it
    // stays pending
    ctx_cfg[11].budget = 32'd10;
    start_job(11);
    ctx_queued[12] = 1'b1;
    repeat (4) step();
    end_job();

    // the better context runs, then the job of context 11 is dispatched again and starts
    start_job(12);
    start_manual_valid = 1'b1;
    start_manual_ctx   = ctx_id_t'(12);
    step();
    repeat (5) step();
    end_job();
    ctx_queued[12] = 1'b0;
    start_job(11);
    start_manual_valid = 1'b1;
    start_manual_ctx   = ctx_id_t'(11);
    step();
    started = cycle;
    overrun_at = -1;
    for (int n = 0; n < 30 && overrun_at < 0; n++) begin
      if (overrun_err) overrun_at = cycle;
      step();
    end
    if (overrun_at < 0 || overrun_at - started < 9 || overrun_at - started > 13)
      fail($sformatf(
           "budget: job stopped before its first tile, overrun at %0d, started at %0d",
           overrun_at,
           started
           ));
    quiesce();
    start_manual = 1'b0;
    ctx_cfg[11].budget = 32'd0;
    ctx_cfg[11].prio = 8'd6;
    ctx_cfg[12].prio = 8'd6;
    repeat (20) step();
  endtask

  // A job of one context starts its first tile, and another context preempts it 10 cycles later.
  // Returns with the running job stopped and seq_free set for the preemptor's dispatch.
  task automatic start_preempted(int running, int preemptor, string what, output int first);
    start_job(running);
    start_manual_valid = 1'b1;
    start_manual_ctx   = ctx_id_t'(running);
    step();
    first = cycle;
    repeat (10) step();
    ctx_queued[preemptor] = 1'b1;
    for (int n = 0; n < 10 && !preempt_req; n++) step();
    if (!preempt_req) fail($sformatf("%s: context %0d does not preempt", what, preemptor));
    job_stop = 1'b1;
    step();
    seq_free = 1'b1;
  endtask

  // Context 11 starts a job with the given BUDGET, and context 12 preempts it 10 cycles later.
  // Context 11 stops, is suspended 6 cycles after the dispatch of context 12, whose first tile
  // starts 30 cycles after that done when other_tile is set. Otherwise context 12 ends without a
  // tile. Context 11 is then dispatched again and runs for 60 cycles or until an overrun.
  task automatic budget_preempt_run(input int budget, input logic other_tile, output int first,
                                    output int other, output int resumed, output int overrun_at,
                                    output int early);
    sched_discipline   = DISC_FP;
    ctx_cfg[11].prio   = 8'd5;
    ctx_cfg[12].prio   = 8'd1;
    ctx_cfg[11].budget = 32'(budget);
    ctx_cfg[12].budget = 32'd0;
    repeat (20) step();
    start_manual = 1'b1;
    early = 0;
    other = -1;

    start_preempted(11, 12, "budget", first);
    for (int n = 0; n < 20 && !ctx_running[12]; n++) begin
      if (overrun_err) early++;
      step();
    end
    if (!ctx_running[12]) fail("budget: the preemptor was not dispatched");
    seq_free = 1'b0;
    repeat (6) step();
    job_done_valid = 1'b1;
    job_done_ctx   = ctx_id_t'(11);
    job_suspended  = 1'b1;
    step();
    for (int n = 0; n < 30; n++) begin
      if (overrun_err) early++;
      step();
    end

    // the preemptor runs its only job, with or without a tile
    if (other_tile) begin
      start_manual_valid = 1'b1;
      start_manual_ctx   = ctx_id_t'(12);
      step();
      other = cycle;
      for (int n = 0; n < 20; n++) begin
        if (overrun_err) early++;
        step();
      end
    end
    ctx_queued[12] = 1'b0;
    end_job();
    for (int n = 0; n < 20 && !ctx_running[11]; n++) begin
      if (overrun_err) early++;
      step();
    end
    if (!ctx_running[11]) fail("budget: the preempted job was not dispatched again");
    seq_free = 1'b0;
    repeat (4) step();
    start_manual_valid = 1'b1;
    start_manual_ctx   = ctx_id_t'(11);
    step();
    resumed = cycle;
    overrun_at = -1;
    for (int n = 0; n < 60 && overrun_at < 0; n++) begin
      if (overrun_err) overrun_at = cycle;
      step();
    end
    ctx_queued[11] = 1'b0;
    end_job();
    repeat (4) step();
    start_manual = 1'b0;
    ctx_cfg[11].budget = 32'd0;
    ctx_cfg[11].prio = 8'd6;
    ctx_cfg[12].prio = 8'd6;
    repeat (20) step();
  endtask

  // A preempted job is charged through its drain until the first tile of its preemptor, and
  // from its own first tile after the next dispatch. When no other tile starts in between, the
  // charge runs on from its first tile to its next one. The first run places the budget beyond
  // the charge before the preemptor's tile, the second between the charged cycles and the wall
  // time, and the third across the wait for a preemptor without a tile.
  task automatic budget_preempted();
    int first;
    int other;
    int resumed;
    int overrun_at;
    int early;
    int charged;
    int budget;

    budget = 100;
    budget_preempt_run(budget, 1'b1, first, other, resumed, overrun_at, early);
    charged = other - first + overrun_at - resumed;
    $display(
        "budget: preempted job charged %0d cycles before the preemptor tile, overrun %0d cycles after its resumed tile",
        other - first, overrun_at - resumed);
    if (early != 0) fail("budget: overrun before the preempted job resumed");
    if (overrun_at < 0)
      fail("budget: no overrun of the preempted job within 60 cycles of its resumed tile");
    else if (charged < budget - 1 || charged > budget + 3)
      fail($sformatf(
           "budget: preempted job charged %0d cycles at its overrun, BUDGET %0d", charged, budget));

    // 60 cycles after the resumed start the job has been charged for less than this budget
    budget = other - first + 75;
    budget_preempt_run(budget, 1'b1, first, other, resumed, overrun_at, early);
    if (resumed + 60 - first <= budget) fail("budget: the wall time does not pass the budget");
    if (early != 0 || overrun_at >= 0)
      fail($sformatf(
           "budget: overrun at %0d, wall time %0d, BUDGET %0d",
           overrun_at - first,
           resumed + 60 - first,
           budget
           ));

    budget = 100;
    budget_preempt_run(budget, 1'b0, first, other, resumed, overrun_at, early);
    $display(
        "budget: suspended job with no other tile resumed %0d cycles after its first tile, overrun %0d cycles after it",
        resumed - first, overrun_at - first);
    if (early != 0)
      fail("budget: overrun before the suspended job resumed without a preemptor tile");
    if (overrun_at < 0)
      fail("budget: no overrun of the suspended job within 60 cycles of its resumed tile");
    else if (overrun_at - first < budget - 1 || overrun_at - first > budget + 3)
      fail($sformatf(
           "budget: suspended job with no other tile overran %0d cycles after its first tile, BUDGET %0d",
           overrun_at - first,
           budget
           ));
  endtask

  // overrun pulses by the cycle of the edge that raised them, for the directed budget cases
  int overrun_log[$];

  always @(negedge clk) if (rst_n && overrun_err) overrun_log.push_back(cycle);

  // Context 11 starts a job with the given BUDGET, context 12 preempts it 10 cycles later, and
  // context 11 has a suspended done. mar_cmd then retires the suspended GEMM of retired_ctx,
  // retire_at cycles after the first tile of context 11, together with that done when at_done is
  // set (an ABORT made it final), or later through its local issue. A retired job of context 11
  // leaves its ring empty, unless with_eoj is set, when the retired GEMM issues END_OF_JOB with a
  // next job already rung. With ring_at of 0 or more a new job of context 11 is rung that many
  // cycles after the first tile. Context 12 starts its first tile other_at cycles after that of
  // context 11 and ends 20 cycles later. A pending job of context 11 is then dispatched, starts
  // and runs for BUDGET + 10 cycles. With retired_ctx 10, context 10 runs first and is suspended
  // by context 11 before the start of context 11.
  task automatic budget_retire_run(input int budget, input int retired_ctx, input logic at_done,
                                   input int retire_at, input logic with_eoj, input int ring_at,
                                   input int other_at, output int first, output int retired,
                                   output int other, output int resumed);
    int suspended_first;
    sched_discipline   = DISC_FP;
    ctx_cfg[10].prio   = 8'd6;
    ctx_cfg[11].prio   = 8'd5;
    ctx_cfg[12].prio   = 8'd1;
    ctx_cfg[10].budget = 32'd0;
    ctx_cfg[11].budget = 32'(budget);
    ctx_cfg[12].budget = 32'd0;
    repeat (20) step();
    start_manual = 1'b1;
    retired = -1;
    resumed = -1;

    // context 10 is suspended by context 11
    if (retired_ctx == 10) begin
      start_preempted(10, 11, "budget retire", suspended_first);
      for (int n = 0; n < 20 && !ctx_running[11]; n++) step();
      seq_free = 1'b0;
      repeat (6) step();
      job_done_valid = 1'b1;
      job_done_ctx   = ctx_id_t'(10);
      job_suspended  = 1'b1;
      step();
    end

    overrun_log.delete();
    start_preempted(11, 12, "budget retire", first);
    for (int n = 0; n < 20 && !ctx_running[12]; n++) step();
    if (!ctx_running[12]) fail("budget retire: the preemptor was not dispatched");
    seq_free = 1'b0;
    repeat (6) step();
    if (cycle - first > retire_at - (at_done ? 1 : 2))
      fail("budget retire: suspended done after the retirement");

    // suspended done, then the retirement
    if (at_done) while (cycle - first < retire_at - 1) step();
    job_done_valid = 1'b1;
    job_done_ctx   = ctx_id_t'(11);
    job_suspended  = 1'b1;
    if (!at_done) begin
      step();
      while (cycle - first < retire_at - 1) step();
    end
    ctx_susp_retire[retired_ctx] = 1'b1;
    ctx_issue_eoj[retired_ctx] = with_eoj;
    ctx_queued[retired_ctx] = with_eoj;
    step();
    retired = cycle;

    // a new job of context 11 rung before the preemptor's first tile
    if (ring_at >= 0) begin
      if (cycle - first >= ring_at) fail("budget retire: doorbell not after the retirement");
      while (cycle - first < ring_at - 1) step();
      ctx_queued[11] = 1'b1;
      step();
    end

    // the preemptor's only job
    if (cycle - first >= other_at) fail("budget retire: preemptor tile not after the retirement");
    while (cycle - first < other_at - 1) step();
    start_manual_valid = 1'b1;
    start_manual_ctx   = ctx_id_t'(12);
    step();
    other = cycle;
    repeat (20) step();
    ctx_queued[12] = 1'b0;
    end_job();

    // the next job of context 11, if one is pending
    if (ctx_queued[11]) begin
      for (int n = 0; n < 20 && !ctx_running[11]; n++) step();
      if (!ctx_running[11]) fail("budget retire: context 11 was not dispatched again");
      seq_free = 1'b0;
      repeat (4) step();
      start_manual_valid = 1'b1;
      start_manual_ctx   = ctx_id_t'(11);
      step();
      resumed = cycle;
      repeat (budget + 10) step();
      ctx_queued[11] = 1'b0;
      end_job();
    end
    repeat (20) step();
    quiesce();
    start_manual = 1'b0;
  endtask

  // Overruns seen since the start of context 11 against the expected ones, both as cycles after
  // that start. The count passes BUDGET in charged cycle BUDGET + 1, and with the registered start
  // and the registered pulse a job charged without a break pulses BUDGET + 1 cycles after the
  // edge that takes its first tile start.
  task automatic budget_overruns(string what, int first, int expected[$]);
    string seen;
    string wanted;
    logic  same;
    seen   = "";
    wanted = "";
    same   = overrun_log.size() == expected.size();
    foreach (overrun_log[k]) begin
      seen = {seen, $sformatf(" %0d", overrun_log[k] - first)};
      if (same && overrun_log[k] - first != expected[k]) same = 1'b0;
    end
    foreach (expected[k]) wanted = {wanted, $sformatf(" %0d", expected[k])};
    if (!same) fail($sformatf("%s: overruns at {%s }, expected at {%s }", what, seen, wanted));
  endtask

  // A suspended job that mar_cmd retires finishes at the retirement. Its count stops there, so
  // it passes its BUDGET only when the cycles up to the retirement do, however long its
  // preemptor waits for a tile, and the next job of its context is charged from its own first
  // tile. A retirement of a context other than the charged one ends no charge.
  task automatic budget_retired();
    mar_ctx_cfg_t saved[NumCtx];
    int first;
    int retired;
    int other;
    int resumed;
    int expected[$];
    saved = ctx_cfg;

    // retired with or after the suspended done, with the count up to the retirement exactly at
    // BUDGET and one past it
    for (int past = 0; past < 2; past++) begin
      for (int at_done = 0; at_done < 2; at_done++) begin
        string what;
        what = $sformatf(
            "budget retire %0s, %0d cycles charged, BUDGET 60",
            at_done != 0 ? "at the suspended done" : "after the suspended done",
            60 + past
        );
        budget_retire_run(60, 11, at_done != 0, 60 + past, 1'b0, -1, 100, first, retired, other,
                          resumed);
        expected.delete();
        if (past != 0) expected.push_back(61);
        budget_overruns(what, first, expected);
        if (retired - first != 60 + past || other - first != 100 || resumed >= 0)
          fail($sformatf(
               "%s: retired at %0d, preemptor tile at %0d, resumed at %0d",
               what,
               retired - first,
               other - first,
               resumed
               ));
      end
    end

    // A new job rung 6 cycles after the retirement, and a next job that arrives with the
    // END_OF_JOB issue of the retired GEMM, both before the preemptor's first tile. Their
    // context is not charged when they arrive, so each is new until its own first tile.
    for (int eoj = 0; eoj < 2; eoj++) begin
      string what;
      what = eoj != 0 ? "budget retire with END_OF_JOB, next job" : "budget retire, next job rung";
      budget_retire_run(50, 11, 1'b0, 36, eoj != 0, eoj != 0 ? -1 : 42, 70, first, retired, other,
                        resumed);
      expected.delete();
      if (resumed >= 0) expected.push_back(resumed - first + 51);
      budget_overruns(what, first, expected);
      if (resumed < 0) fail($sformatf("%s: the next job did not start", what));
    end

    // context 10 retired while context 11 is charged, which resumes after the preemptor
    budget_retire_run(100, 10, 1'b0, 40, 1'b0, -1, 70, first, retired, other, resumed);
    expected.delete();
    if (resumed >= 0) expected.push_back(resumed - first + 101 - (other - first));
    budget_overruns("budget retire of another context", first, expected);
    if (resumed < 0 || other - first != 70)
      fail($sformatf(
           "budget retire of another context: preemptor tile at %0d, resumed at %0d",
           other - first,
           resumed
           ));

    ctx_cfg = saved;
    repeat (20) step();
  endtask

  // A running job that passes its deadline raises deadline_err once. A job that has stopped
  // and only finishes its last tiles and stores no longer runs, so its deadline passing raises
  // nothing, although the job is still charged.
  task automatic deadline_drain();
    int pulses;
    sched_discipline = DISC_FP;
    ctx_cfg[13].deadline = 32'd60;
    ctx_cfg[14].deadline = 32'd60;
    repeat (20) step();
    start_manual = 1'b1;

    start_job(13);
    start_manual_valid = 1'b1;
    start_manual_ctx   = ctx_id_t'(13);
    step();
    pulses = 0;
    for (int n = 0; n < 80; n++) begin
      if (deadline_err) pulses++;
      step();
    end
    if (!deadline_passed[13]) fail("deadline: the running job did not pass its deadline");
    if (pulses != 1) fail($sformatf("deadline: running job past its deadline, %0d pulses", pulses));
    end_job();
    ctx_queued[13] = 1'b0;
    repeat (4) step();

    start_job(14);
    start_manual_valid = 1'b1;
    start_manual_ctx   = ctx_id_t'(14);
    step();
    job_stop = 1'b1;
    step();
    pulses = 0;
    for (int n = 0; n < 80; n++) begin
      if (deadline_err) pulses++;
      step();
    end
    if (!deadline_passed[14]) fail("deadline: the stopped job did not pass its deadline");
    if (pulses != 0) fail($sformatf("deadline: stopped job past its deadline, %0d pulses", pulses));
    job_done_valid = 1'b1;
    job_done_ctx   = ctx_id_t'(14);
    step();
    quiesce();
    start_manual = 1'b0;
    ctx_cfg[13].deadline = 32'd1000;
    ctx_cfg[14].deadline = 32'd1000;
    repeat (20) step();
  endtask

  // The next record of a context can read deadline_passed in the cycle after the scheduler
  // registers the last record of the previous job, and then sees the next job's deadline, met
  // in the first run and passed in the second.
  task automatic deadline_handover();
    sched_discipline = DISC_FP;
    ctx_cfg[9].deadline = 32'd30;
    repeat (20) step();
    ctx_queued[9] = 1'b1;
    repeat (60) step();
    for (int late = 0; late < 2; late++) begin
      ctx_issue_eoj[9] = 1'b1;
      repeat (late != 0 ? 60 : 5) step();
      if (!deadline_passed[9]) fail("handover: the held deadline ended before its record");
      retire_valid = 1'b1;
      retire_ctx = ctx_id_t'(9);
      retire_end_of_job = 1'b1;
      step();
      for (int n = 0; n < 10; n++) begin
        if (deadline_passed[9] != (late != 0))
          fail($sformatf(
               "handover: deadline_passed %0b %0d cycles after the record, next job %s",
               deadline_passed[9],
               n + 1,
               late != 0 ? "late" : "in time"
               ));
        step();
      end
    end
    ctx_queued[9] = 1'b0;
    repeat (4) step();
    retire_valid = 1'b1;
    retire_ctx = ctx_id_t'(9);
    retire_end_of_job = 1'b1;
    step();
    ctx_cfg[9].deadline = 32'd1000;
    repeat (20) step();
  endtask

  // A context stays pending until the record of its last descriptor. A descriptor rung while
  // an issued one of the same job waits for its record keeps the job's deadline, and a job rung
  // while the END_OF_JOB before it waits for its record is timed from its doorbell.
  task automatic pending_until_record();
    sched_discipline = DISC_FP;
    ctx_cfg[27].deadline = 32'd40;
    ctx_cfg[28].deadline = 32'd40;
    repeat (20) step();

    // a doorbell in the middle of a job
    ctx_queued[27] = 1'b1;
    repeat (11) step();
    ctx_queued[27] = 1'b0;
    ctx_unrecorded[27] = 1'b1;
    repeat (10) step();
    ctx_queued[27] = 1'b1;
    step();
    ctx_unrecorded[27] = 1'b0;
    repeat (8) step();
    if (deadline_passed[27]) fail("mid-job doorbell: deadline passed too early");
    repeat (20) step();
    if (!deadline_passed[27]) fail("mid-job doorbell: deadline restarted");
    ctx_issue_eoj[27] = 1'b1;
    step();
    ctx_queued[27] = 1'b0;
    ctx_unrecorded[27] = 1'b1;
    repeat (4) step();
    retire_valid = 1'b1;
    retire_ctx = ctx_id_t'(27);
    retire_end_of_job = 1'b1;
    step();
    ctx_unrecorded[27] = 1'b0;
    repeat (20) step();

    // the next job rung while the END_OF_JOB before it waits for its record
    ctx_queued[28] = 1'b1;
    repeat (10) step();
    ctx_issue_eoj[28] = 1'b1;
    step();
    ctx_queued[28] = 1'b0;
    ctx_unrecorded[28] = 1'b1;
    repeat (20) step();
    ctx_queued[28] = 1'b1;
    repeat (5) step();
    retire_valid = 1'b1;
    retire_ctx = ctx_id_t'(28);
    retire_end_of_job = 1'b1;
    step();
    ctx_unrecorded[28] = 1'b0;
    repeat (24) step();
    if (deadline_passed[28]) fail("job behind a record: timed from the END_OF_JOB before it");
    repeat (20) step();
    if (!deadline_passed[28]) fail("job behind a record: deadline not held");
    ctx_issue_eoj[28] = 1'b1;
    step();
    ctx_queued[28] = 1'b0;
    ctx_unrecorded[28] = 1'b1;
    repeat (4) step();
    retire_valid = 1'b1;
    retire_ctx = ctx_id_t'(28);
    retire_end_of_job = 1'b1;
    step();
    ctx_unrecorded[28] = 1'b0;
    ctx_cfg[27].deadline = 32'd973;
    ctx_cfg[28].deadline = 32'd972;
    repeat (20) step();
  endtask

  // dispatch one context and keep the sequencer busy with it
  task automatic start_job(int c);
    engine_enable = 1'b1;
    dispatch_ready = 1'b1;
    seq_free = 1'b1;
    ctx_queued[c] = 1'b1;
    for (int n = 0; n < 20 && !ctx_running[c]; n++) step();
    if (!ctx_running[c]) fail($sformatf("ctx %0d was not dispatched", c));
    seq_free = 1'b0;
    repeat (4) step();
  endtask

  task automatic end_job();
    job_stop = 1'b1;
    job_done_ctx = running_ctx();
    step();
    job_done_valid = 1'b1;
    step();
    seq_free = 1'b1;
  endtask

  // nothing pending, nothing running, no dispatch
  task automatic quiesce();
    ctx_queued = '0;
    repeat (4) step();
    if (ctx_running != '0) end_job();
    engine_enable = 1'b0;
    repeat (20) step();
  endtask

  // ring c and check the request two and eight cycles later
  task automatic ring_expect(int c, logic expected, string what);
    ctx_queued[c] = 1'b1;
    repeat (2) step();
    if (preempt_req != expected) fail($sformatf("%s: preempt_req %0b", what, preempt_req));
    repeat (6) step();
    if (preempt_req != expected) fail($sformatf("%s: preempt_req %0b later", what, preempt_req));
  endtask

  // equal priorities never preempt, whatever the context numbers
  task automatic preempt_fixed();
    sched_discipline = DISC_FP;
    ctx_cfg[4].prio  = 8'd3;
    ctx_cfg[9].prio  = 8'd3;
    ctx_cfg[3].prio  = 8'd3;
    ctx_cfg[2].prio  = 8'd1;
    repeat (40) step();
    start_job(4);
    ring_expect(9, 1'b0, "fp tie with a higher number");
    ring_expect(3, 1'b0, "fp tie with a lower number");
    ring_expect(2, 1'b1, "fp better priority");
    repeat (30) step();
    if (!preempt_req) fail("fp: preempt_req not held");
    ctx_queued[4] = 1'b0;
    end_job();
    if (preempt_req) fail("fp: preempt_req held after the job end");
    for (int n = 0; n < 20 && !ctx_running[2]; n++) step();
    if (!ctx_running[2]) fail("fp: the preemptor was not dispatched next");
    seq_free = 1'b0;
    repeat (4) step();
    quiesce();
  endtask

  // absolute deadlines on both sides of the 48-bit wrap, with a stopped time base
  task automatic preempt_edf_wrap();
    sched_discipline = DISC_EDF;
    prescaler = 16'd2000;
    time_wr_value = 48'hffff_ffff_fff0;
    time_wr_valid = 1'b1;
    step();
    ctx_cfg[6].deadline  = 32'd40;
    ctx_cfg[7].deadline  = 32'd40;
    ctx_cfg[5].deadline  = 32'd40;
    ctx_cfg[10].deadline = 32'd41;
    ctx_cfg[8].deadline  = 32'd8;
    repeat (40) step();
    start_job(6);
    ring_expect(7, 1'b0, "edf tie with a higher number");
    ring_expect(5, 1'b0, "edf tie with a lower number");
    ring_expect(10, 1'b0, "edf later deadline");
    ring_expect(8, 1'b1, "edf deadline before the wrap");
    ctx_queued[6] = 1'b0;
    end_job();
    for (int n = 0; n < 20 && !ctx_running[8]; n++) step();
    if (!ctx_running[8]) fail("edf: the preemptor was not dispatched next");
    seq_free = 1'b0;
    repeat (4) step();
    quiesce();
    prescaler = '0;
    time_wr_value = '0;
    time_wr_valid = 1'b1;
    step();
  endtask

  // a discipline write while a job runs is taken at the next decision
  task automatic preempt_switch();
    sched_discipline   = DISC_FP;
    ctx_cfg[11].prio   = 8'd0;
    ctx_cfg[11].period = 32'd500;
    ctx_cfg[12].prio   = 8'd5;
    ctx_cfg[12].period = 32'd100;
    repeat (40) step();
    start_job(11);
    ring_expect(12, 1'b0, "switch: fixed priority");
    sched_discipline = DISC_RM;
    repeat (3) step();
    if (!preempt_req) fail("switch: no preempt_req three cycles after the discipline write");
    sched_discipline = DISC_FP;
    repeat (10) step();
    if (!preempt_req) fail("switch: preempt_req dropped with the discipline");
    quiesce();
  endtask

  // a better context rung around the end of the running job
  task automatic preempt_at_end();
    sched_discipline = DISC_FP;
    ctx_cfg[13].prio = 8'd4;
    ctx_cfg[14].prio = 8'd1;
    repeat (40) step();
    for (int offset = -3; offset <= 1; offset++) begin
      logic seen;
      seen = 1'b0;
      start_job(13);
      ctx_queued[13] = 1'b0;
      for (int k = 0; k < 8; k++) begin
        if (k == 3 + offset) ctx_queued[14] = 1'b1;
        if (k == 3) job_stop = 1'b1;
        if (k == 5) begin
          job_done_valid = 1'b1;
          job_done_ctx   = ctx_id_t'(13);
        end
        step();
        seen |= preempt_req;
      end
      seq_free = 1'b1;
      if (seen != (offset < 0)) begin
        fail($sformatf("ring %0d cycles from the job end: preempt_req %0b", offset, seen));
      end
      for (int n = 0; n < 20 && !ctx_running[14]; n++) step();
      if (!ctx_running[14]) fail("job end: the rung context was not dispatched next");
      seq_free = 1'b0;
      repeat (4) step();
      quiesce();
    end
  endtask

  // A preempted job stops and drains while the preemptor is dispatched. A job that completes
  // with more work pending stays in the decision while it drains, so the worse ready context is
  // not dispatched ahead of it, and it is dispatched again within four cycles of its done.
  task automatic drain_overlap();
    int waited;
    sched_discipline = DISC_FP;
    ctx_cfg[15].prio = 8'd4;
    ctx_cfg[16].prio = 8'd1;
    ctx_cfg[17].prio = 8'd6;
    repeat (40) step();
    start_job(15);
    ring_expect(16, 1'b1, "drain: better priority");
    job_stop = 1'b1;
    ctx_head_ready[15] = 1'b0;
    step();
    seq_free = 1'b1;
    step();
    if (preempt_req) fail("drain: preempt_req held after the stop");
    if (ctx_running[15]) fail("drain: the stopped context still runs");
    waited = 0;
    while (!ctx_running[16] && waited < 20) begin
      step();
      waited++;
    end
    if (!ctx_running[16]) fail("drain: the preemptor was not dispatched during the drain");
    seq_free = 1'b0;
    ctx_head_ready[16] = 1'b0;
    ctx_queued[17] = 1'b1;
    repeat (30) step();
    job_done_valid = 1'b1;
    job_done_ctx = ctx_id_t'(15);
    ctx_head_ready[15] = 1'b1;
    repeat (6) step();
    if (preempt_req) fail("drain: the suspended job preempts its preemptor");

    // context 16 completes a descriptor and has another one pending
    job_stop = 1'b1;
    step();
    seq_free = 1'b1;
    for (int n = 0; n < 30; n++) begin
      if (dispatch_valid)
        fail($sformatf("drain: ctx %0d dispatched ahead of the best", dispatch_ctx));
      step();
    end
    job_done_valid = 1'b1;
    job_done_ctx = ctx_id_t'(16);
    ctx_head_ready[16] = 1'b1;
    waited = 0;
    while (!dispatch_valid && waited < 8) begin
      step();
      waited++;
    end
    if (!dispatch_valid || dispatch_ctx != ctx_id_t'(16) || waited > 4) begin
      fail($sformatf(
           "drain: dispatch of ctx %0d %0d cycles after the done of the best context",
           dispatch_ctx,
           waited
           ));
    end
    step();
    seq_free = 1'b0;
    repeat (4) step();
    quiesce();
    ctx_head_ready = '1;
  endtask

  // A preempted context that is still finishing is not overtaken by a worse one. While its
  // preemptor runs it is the next job but is not named as the standby, and when the preemptor
  // ends, nothing is dispatched until its done.
  task automatic finish_wait();
    int waited;
    sched_discipline = DISC_FP;
    ctx_cfg[17].prio = 8'd6;
    ctx_cfg[18].prio = 8'd2;
    ctx_cfg[19].prio = 8'd1;
    repeat (40) step();
    start_job(18);
    ctx_queued[17] = 1'b1;
    ring_expect(19, 1'b1, "finish: better priority");
    job_stop = 1'b1;
    ctx_head_ready[18] = 1'b0;
    step();
    seq_free = 1'b1;
    for (int n = 0; n < 20 && !ctx_running[19]; n++) step();
    if (!ctx_running[19]) fail("finish: the preemptor was not dispatched");
    seq_free = 1'b0;
    ctx_head_ready[19] = 1'b0;
    repeat (4) step();
    for (int n = 0; n < 12; n++) begin
      if (standby_valid) fail($sformatf("finish: standby %0d named", standby_ctx));
      step();
    end

    // the preemptor ends its only job
    ctx_queued[19] = 1'b0;
    job_stop = 1'b1;
    job_done_valid = 1'b1;
    job_done_ctx = ctx_id_t'(19);
    step();
    seq_free = 1'b1;
    ctx_head_ready[19] = 1'b1;
    for (int n = 0; n < 30; n++) begin
      if (dispatch_valid)
        fail($sformatf("finish: ctx %0d dispatched ahead of ctx 18", dispatch_ctx));
      step();
    end
    job_done_valid = 1'b1;
    job_done_ctx = ctx_id_t'(18);
    ctx_head_ready[18] = 1'b1;
    waited = 0;
    while (!dispatch_valid && waited < 8) begin
      step();
      waited++;
    end
    if (!dispatch_valid || dispatch_ctx != ctx_id_t'(18) || waited > 4) begin
      fail($sformatf(
           "finish: dispatch of ctx %0d %0d cycles after the done of ctx 18", dispatch_ctx, waited
           ));
    end
    step();
    seq_free = 1'b0;
    repeat (4) step();
    quiesce();
    ctx_head_ready   = '1;
    ctx_cfg[18].prio = 8'd5;
    ctx_cfg[19].prio = 8'd5;
    repeat (20) step();
  endtask

  // A chain whose job finishes while its next job is pending and already released stays the best
  // ready context across its END_OF_JOB issue, so it is dispatched next and the worse context is
  // not.
  task automatic chain_issue_gap();
    mar_ctx_cfg_t saved[2];
    int waited;
    saved[0] = ctx_cfg[20];
    saved[1] = ctx_cfg[21];
    sched_discipline = DISC_FP;
    ctx_cfg[20].periodic = 1'b1;
    ctx_cfg[20].prio = 8'd1;
    ctx_cfg[20].period = 32'd10;
    ctx_cfg[21].periodic = 1'b0;
    ctx_cfg[21].prio = 8'd5;
    repeat (20) step();
    start_job(20);
    ctx_queued[21] = 1'b1;
    repeat (4) step();

    job_stop = 1'b1;
    ctx_head_ready[20] = 1'b0;
    step();
    seq_free = 1'b1;
    for (int n = 0; n < 30; n++) begin
      if (dispatch_valid)
        fail($sformatf("chain gap: ctx %0d dispatched during the drain", dispatch_ctx));
      step();
    end

    job_done_valid = 1'b1;
    job_done_ctx = ctx_id_t'(20);
    ctx_issue_eoj[20] = 1'b1;
    ctx_head_ready[20] = 1'b1;
    waited = 0;
    while (!dispatch_valid && waited < 12) begin
      step();
      waited++;
    end
    if (!dispatch_valid || dispatch_ctx != ctx_id_t'(20))
      fail($sformatf(
           "chain gap: ctx %0d dispatched %0d cycles after the END_OF_JOB issue of ctx 20",
           dispatch_ctx,
           waited
           ));
    step();
    seq_free = 1'b0;
    repeat (4) step();
    quiesce();
    ctx_cfg[20] = saved[0];
    ctx_cfg[21] = saved[1];
    repeat (20) step();
  endtask

  // A chain whose next release has come by the cycle of its END_OF_JOB issue stays in the ready
  // set and in every decision, also when that release comes in the issue cycle itself. A chain
  // whose next release is later leaves the ready set in the issue cycle and is named again within
  // four cycles of its release. Chain 12 issues together with chain 22, whose next release is far
  // off, while a worse context is blocked and unblocked every cycle, so that a decision is taken
  // in every cycle. lag is the time base of the issue cycle minus the next release of chain 12,
  // and with tick_end the issue comes in the last cycle of its tick instead of the first. With
  // write_ago above 0, PERIOD of chain 12 changes from old_period to 60 that many cycles before
  // the issue.
  task automatic chain_issue_ready(time_t base, int prescale, int lag, logic tick_end,
                                   int write_ago, int old_period);
    mar_ctx_cfg_t saved         [NumCtx];
    time_t        rel;
    time_t        next_rel;
    time_t        target;
    int           issue_cycle;
    int           release_cycle;
    int           named;
    logic         kept;
    string        what;
    what = $sformatf("chain issue base %0h prescaler %0d lag %0d", base, prescale, lag);
    if (tick_end) what = {what, " at the tick end"};
    if (write_ago > 0) what = {what, $sformatf(" PERIOD write %0d before", write_ago)};
    saved = ctx_cfg;
    sched_discipline = DISC_FP;
    prescaler = 16'(prescale);
    time_wr_value = MAX_TIME_W'(base);
    time_wr_valid = 1'b1;
    ctx_cfg[12].periodic = 1'b1;
    ctx_cfg[12].prio = 8'd1;
    ctx_cfg[12].period = 32'(write_ago > 0 ? old_period : 60);
    ctx_cfg[22].periodic = 1'b1;
    ctx_cfg[22].prio = 8'd2;
    ctx_cfg[22].period = 32'd200;
    ctx_cfg[13].periodic = 1'b0;
    ctx_cfg[13].prio = 8'd6;
    ctx_cfg[14].periodic = 1'b0;
    ctx_cfg[14].prio = 8'd7;
    step();
    repeat (30) step();

    // both chains start at the doorbell, released at the time base of that cycle
    ctx_queued[12] = 1'b1;
    ctx_queued[22] = 1'b1;
    ctx_queued[13] = 1'b1;
    ctx_queued[14] = 1'b1;
    rel = time_t'(time_now);
    next_rel = rel + time_t'(60);
    target = next_rel + time_t'(lag);
    kept = lag >= 0;
    repeat (4) step();

    // every decision names chain 12 up to the issue
    for (int n = 0; n < 2000 && time_t'(time_now) != target; n++) begin
      if (write_ago > 0 && time_t'(time_now) == target - time_t'(write_ago))
        ctx_cfg[12].period = 32'd60;
      ctx_blocked[14] = !ctx_blocked[14];
      step();
      if (decision_valid && (decision_none || decision_ctx != ctx_id_t'(12)))
        fail($sformatf("%s: decision %0d before the issue", what, decision_ctx));
    end
    for (int n = 0; n < (tick_end ? prescale : 0); n++) begin
      ctx_blocked[14] = !ctx_blocked[14];
      step();
    end
    if (time_t'(time_now) != target) fail($sformatf("%s: issue time not reached", what));

    // both END_OF_JOB issues in one cycle, with the next jobs pending
    ctx_issue_eoj[12] = 1'b1;
    ctx_issue_eoj[22] = 1'b1;
    ctx_blocked[14] = !ctx_blocked[14];
    issue_cycle = cycle;
    release_cycle = kept ? issue_cycle : -1;
    named = -1;
    for (int n = 1; n <= 400; n++) begin
      if (n > 16 && (kept || (release_cycle >= 0 && cycle >= release_cycle + 6))) break;
      step();
      ctx_blocked[14] = !ctx_blocked[14];
      if (release_cycle < 0 && !earlier(time_t'(time_now), next_rel)) release_cycle = cycle;
      if (n == 1 && ctx_ready[22]) fail($sformatf("%s: chain 22 ready after its issue", what));
      if (ctx_release_ok[22])
        fail($sformatf("%s: chain 22 released before its release time", what));
      if (kept) begin
        if (!ctx_ready[12] || !ctx_release_ok[12])
          fail($sformatf("%s: chain 12 left the ready set %0d cycles after its issue", what, n));
        if (decision_valid && (decision_none || decision_ctx != ctx_id_t'(12)))
          fail($sformatf("%s: decision %0d %0d cycles after the issue", what, decision_ctx, n));
      end else begin
        // ctx_ready and the decisions show the ready set one and two cycles before
        if ((release_cycle < 0 || cycle <= release_cycle) && ctx_ready[12])
          fail($sformatf("%s: chain 12 ready %0d cycles after its issue", what, n));
        if (n >= 2 && (release_cycle < 0 || cycle <= release_cycle + 1) && decision_valid
            && !decision_none && decision_ctx == ctx_id_t'(12))
          fail($sformatf("%s: chain 12 named %0d cycles after its issue", what, n));
        if (release_cycle >= 0 && named < 0 && decision_valid && !decision_none
            && decision_ctx == ctx_id_t'(12))
          named = cycle - release_cycle;
      end
    end
    if (!kept && (release_cycle < 0 || named < 0 || named > 4))
      fail($sformatf("%s: chain 12 named %0d cycles after its release", what, named));

    ctx_queued = '0;
    ctx_blocked[14] = 1'b0;
    repeat (20) step();
    ctx_cfg = saved;
    prescaler = '0;
    time_wr_value = '0;
    time_wr_valid = 1'b1;
    step();
    repeat (40) step();
  endtask

  // A chain whose END_OF_JOB issues in the cycle after its first doorbell, with the time base
  // moving on every cycle. With PERIOD 0 or 1 the next release has come in the issue cycle and the
  // chain stays ready, and with PERIOD 2 it comes a cycle later.
  task automatic chain_issue_at_start(int period);
    mar_ctx_cfg_t saved[NumCtx];
    logic         kept;
    int           named;
    saved = ctx_cfg;
    sched_discipline = DISC_FP;
    ctx_cfg[12].periodic = 1'b1;
    ctx_cfg[12].prio = 8'd1;
    ctx_cfg[12].period = 32'(period);
    ctx_cfg[13].periodic = 1'b0;
    ctx_cfg[13].prio = 8'd6;
    repeat (30) step();
    ctx_queued[13] = 1'b1;
    repeat (6) step();
    kept = period <= 1;
    ctx_queued[12] = 1'b1;
    step();
    ctx_issue_eoj[12] = 1'b1;
    named = -1;
    for (int n = 1; n <= 12; n++) begin
      step();
      if (kept && !ctx_ready[12])
        fail($sformatf("chain PERIOD %0d: not ready %0d cycles after its issue", period, n));
      if (kept && decision_valid && decision_ctx != ctx_id_t'(12))
        fail($sformatf("chain PERIOD %0d: decision %0d after its issue", period, decision_ctx));
      // the release comes in the first cycle after the issue, and ctx_ready shows the cycle before
      if (!kept && n <= 2 && ctx_ready[12])
        fail($sformatf("chain PERIOD %0d: ready %0d cycles after its issue", period, n));
      if (!kept && n == 2 && decision_valid && decision_ctx == ctx_id_t'(12))
        fail($sformatf("chain PERIOD %0d: named by the decision of its issue cycle", period));
      if (!kept && named < 0 && n >= 2 && decision_valid && decision_ctx == ctx_id_t'(12))
        named = n - 1;
    end
    if (!kept && (named < 0 || named > 4))
      fail($sformatf("chain PERIOD %0d: named %0d cycles after its release", period, named));
    ctx_queued = '0;
    repeat (20) step();
    ctx_cfg = saved;
    repeat (40) step();
  endtask

  // Under EDF, the next job of a chain is keyed by its own release once the END_OF_JOB of the
  // previous job has issued, while the held deadline of that job lasts until its record. The
  // running job's deadline lies between the two.
  task automatic edf_next_key();
    sched_discipline = DISC_EDF;
    ctx_cfg[25].periodic = 1'b1;
    ctx_cfg[25].period = 32'd20;
    ctx_cfg[25].deadline = 32'd60;
    ctx_cfg[26].deadline = 32'd60;
    repeat (40) step();
    ctx_blocked[25] = 1'b1;
    ctx_queued[25] = 1'b1;
    repeat (2) step();
    start_job(26);
    repeat (25) step();
    ctx_issue_eoj[25] = 1'b1;
    repeat (4) step();
    ctx_blocked[25] = 1'b0;
    repeat (8) step();
    if (preempt_req) fail("edf next key: the ended job's deadline preempts");
    if (deadline_passed[25]) fail("edf next key: deadline passed too early");
    repeat (20) step();
    if (!deadline_passed[25]) fail("edf next key: the held deadline ended before its record");
    retire_valid = 1'b1;
    retire_ctx = ctx_id_t'(25);
    retire_end_of_job = 1'b1;
    step();
    repeat (4) step();
    if (deadline_passed[25]) fail("edf next key: the held deadline outlived its record");
    if (preempt_req) fail("edf next key: preempt_req after the record");
    quiesce();
    ctx_cfg[25].periodic = 1'b0;
    repeat (40) step();
  endtask

  // step until the time base reaches t, at most limit cycles
  task automatic step_to(time_t t, int limit, string what);
    for (int n = 0; n < limit && time_t'(time_now) != t; n++) step();
    if (time_t'(time_now) != t) fail($sformatf("%s: time %0h not reached", what, t));
  endtask

  // deadline_passed of context c is low five ticks before the deadline and high five after
  task automatic deadline_at(int c, time_t deadline, string what);
    if (earlier(time_t'(time_now), deadline - time_t'(5))) begin
      step_to(deadline - time_t'(5), 400, what);
      if (deadline_passed[c]) fail($sformatf("%s: deadline passed before %0h", what, deadline));
    end
    if (earlier(time_t'(time_now), deadline + time_t'(5)))
      step_to(deadline + time_t'(5), 400, what);
    if (!deadline_passed[c]) fail($sformatf("%s: deadline %0h not passed", what, deadline));
  endtask

  // Job 1 of a chain holds the head while jobs 2 and 3 are rung late ticks after the release of
  // job 2. Rung a period or more late, job 2 restarts the chain at its doorbell, so job 3 is
  // released a period after it, and the deadlines follow. Rung less than a period late, both keep
  // their releases.
  task automatic restart_behind_head(int late);
    localparam int Ctx = 29;
    localparam int Period = 200;
    localparam int Deadline = 60;
    mar_ctx_cfg_t saved;
    time_t        first;
    time_t        rung;
    time_t        release2;
    time_t        release3;
    time_t        issue2;
    time_t        rise;
    logic         dropped;
    logic         restarted;
    string        what;
    what = $sformatf("restart behind the head, rung %0d late", late);
    saved = ctx_cfg[Ctx];
    sched_discipline = DISC_EDF;
    ctx_cfg[Ctx].periodic = 1'b1;
    ctx_cfg[Ctx].period = 32'(Period);
    ctx_cfg[Ctx].deadline = 32'(Deadline);
    repeat (20) step();

    // job 1 holds the head, and one doorbell rings jobs 2 and 3
    ring(Ctx, 1);
    first = time_t'(time_now);
    step();
    step_to(first + time_t'(Period + late), Period + late + 10, what);
    ring(Ctx, 2);
    rung = time_t'(time_now);
    step();
    restarted = late >= Period;
    release2  = restarted ? rung : first + time_t'(Period);
    release3  = release2 + time_t'(Period);

    // job 1 ends, and job 2 is released and keyed from its own release
    step_to(rung + time_t'(30), 40, what);
    ctx_issue_eoj[Ctx] = 1'b1;
    repeat (4) step();
    retire_valid = 1'b1;
    retire_ctx = ctx_id_t'(Ctx);
    retire_end_of_job = 1'b1;
    repeat (6) step();
    if (!ctx_release_ok[Ctx] || !ctx_ready[Ctx]) fail($sformatf("%s: job 2 not ready", what));
    deadline_at(Ctx, release2 + time_t'(Deadline), {what, ", job 2"});

    // job 3 is ready at its release
    step_to(rung + time_t'(70), 40, what);
    ctx_issue_eoj[Ctx] = 1'b1;
    issue2 = time_t'(time_now);
    step();
    dropped = 1'b0;
    rise = issue2;
    for (int n = 0; n < 2 * Period && !(dropped && ctx_ready[Ctx]); n++) begin
      if (n == 4) begin
        retire_valid = 1'b1;
        retire_ctx = ctx_id_t'(Ctx);
        retire_end_of_job = 1'b1;
      end
      if (!ctx_release_ok[Ctx]) dropped = 1'b1;
      else if (dropped) rise = time_t'(time_now);
      step();
    end
    if (earlier(issue2, release3)) begin
      if (!dropped || !ctx_ready[Ctx] || earlier(rise, release3)
          || earlier(release3 + time_t'(2), rise))
        fail($sformatf("%s: job 3 released at %0h, expected %0h", what, rise, release3));
    end else if (dropped) begin
      fail($sformatf("%s: job 3 not released at the issue, release %0h", what, release3));
    end
    deadline_at(Ctx, release3 + time_t'(Deadline), {what, ", job 3"});

    ctx_issue_eoj[Ctx] = 1'b1;
    step();
    ctx_queued[Ctx] = 1'b0;
    step();
    retire_valid = 1'b1;
    retire_ctx = ctx_id_t'(Ctx);
    retire_end_of_job = 1'b1;
    repeat (20) step();
    ctx_cfg[Ctx] = saved;
    repeat (40) step();
  endtask

  // Periodic contexts queued behind a running job are named in release order, skipping those
  // that would not preempt it, and each one is taken as loaded after three cycles.
  task automatic standby_order();
    ctx_id_t named         [$];
    logic    flagged       [$];
    int      first_named;
    int      release_cycle;
    sched_discipline = DISC_FP;
    for (int c = 21; c <= 24; c++) begin
      ctx_cfg[c].periodic = 1'b1;
      ctx_cfg[c].period   = 32'(300 + 20 * (c - 21));
    end
    ctx_cfg[20].prio = 8'd5;
    ctx_cfg[21].prio = 8'd2;
    ctx_cfg[22].prio = 8'd7;
    ctx_cfg[23].prio = 8'd5;
    ctx_cfg[24].prio = 8'd1;
    ctx_cfg[25].prio = 8'd9;
    repeat (40) step();
    ctx_queued[24:21] = '1;
    repeat (4) step();
    for (int c = 21; c <= 24; c++) begin
      ctx_issue_eoj[c] = 1'b1;
      repeat (2) step();
    end
    repeat (10) step();
    start_job(20);
    ctx_queued[25] = 1'b1;
    lead_time = 32'd250;
    first_named = -1;
    release_cycle = -1;
    for (int n = 0; n < 400 && release_cycle < 0; n++) begin
      if (standby_valid && (named.size() == 0 || named[$] != standby_ctx
          || flagged[$] != standby_preempt)) begin
        named.push_back(standby_ctx);
        flagged.push_back(standby_preempt);
        if (standby_ctx == ctx_id_t'(21) && first_named < 0) first_named = n;
      end
      if (ctx_release_ok[21]) release_cycle = n;
      step();
    end
    // the worse context 25 is the plain next job until chain 21 comes within the lead time
    if (named.size() != 2 || named[0] != ctx_id_t'(25) || flagged[0]
        || named[1] != ctx_id_t'(21) || !flagged[1]) begin
      fail($sformatf("standby order %p %p, expected 25 then preempting 21", named, flagged));
    end
    if (release_cycle - first_named < 246 || release_cycle - first_named > 252) begin
      fail($sformatf(
           "standby named %0d cycles before the release, LEAD_TIME 250", release_cycle - first_named
           ));
    end
    repeat (4) step();
    if (!preempt_req) fail("standby: the release did not preempt");
    if (!standby_valid || standby_ctx != ctx_id_t'(21) || !standby_preempt)
      fail("standby: the released preemptor is not named");
    ctx_queued[25] = 1'b0;
    quiesce();
    for (int c = 21; c <= 24; c++) ctx_cfg[c].periodic = 1'b0;
    ctx_cfg[25].prio = 8'd25;
    lead_time = '0;
    repeat (40) step();
  endtask

  int unsigned seed;
  int          last_write;
  int          random_waived;
  int          issued_at     [NumCtx];
  int          retired_at    [NumCtx];
  int          retire_wait   [NumCtx];

  // Two sequencer instances. A dispatched job reaches its instance a few cycles after the
  // handshake, starts its first tile, holds the tile channel (front) until it stops, and then
  // drains before its done. A preemption can also stop it before its first tile.
  // The next job may be dispatched while one instance drains, and mar_cmd keeps the head of a
  // context low from its dispatch to its done.
  typedef enum logic [1:0] {
    INST_IDLE,
    INST_WAIT,
    INST_FRONT,
    INST_DRAIN
  } inst_state_e;

  inst_state_e              inst_state       [2];
  ctx_id_t                  inst_ctx         [2];
  int                       inst_left        [2];
  logic                     inst_preempted   [2];
  logic                     inst_suspended   [2];
  logic        [NumCtx-1:0] head_base;
  logic        [NumCtx-1:0] seq_held;
  int                       drain_dispatches;
  int                       drain_cycles;
  int                       unstarted_stops;
  logic        [NumCtx-1:0] susp_held;
  int                       susp_retires;
  int                       retire_seed;

  function automatic logic [NumCtx-1:0] held_mask();
    logic [NumCtx-1:0] m;
    m = '0;
    for (int k = 0; k < 2; k++) if (inst_state[k] != INST_IDLE) m[inst_ctx[k]] = 1'b1;
    return m;
  endfunction

  // The retirements draw from a stream of their own, so the rest of the traffic keeps its draws.
  function automatic int retire_draw(int low, int high);
    return low + int'($unsigned($random(retire_seed)) % (high - low + 1));
  endfunction

  // Retirement of a suspended GEMM by mar_cmd. Half of the time the retired GEMM issues
  // END_OF_JOB, as the last descriptor of its job.
  task automatic susp_retire(int c, int n);
    ctx_susp_retire[c] = 1'b1;
    susp_held[c] = 1'b0;
    retire_wait[c] = 0;
    susp_retires++;
    if (ctx_queued[c] && model_queued[c] && n - issued_at[c] > 2 && n - retired_at[c] > 2
        && retire_draw(0, 1) == 0) begin
      ctx_issue_eoj[c] = 1'b1;
      issued_at[c] = n;
    end
  endtask

  // drive the channel of the two instances for the coming edge
  task automatic seq_model(int n);
    logic done_used;
    logic front;
    logic spare;
    logic draining;
    done_used = 1'b0;
    for (int k = 0; k < 2; k++) begin
      logic stopped_now;
      stopped_now = 1'b0;
      case (inst_state[k])
        INST_WAIT: begin
          inst_left[k]--;
          if (preempt_req && $urandom_range(0, 3) == 0) begin
            job_stop = 1'b1;
            stopped_now = 1'b1;
            inst_state[k] = INST_DRAIN;
            inst_preempted[k] = 1'b1;
            inst_suspended[k] = 1'b1;
            inst_left[k] = $urandom_range(0, 3);
            unstarted_stops++;
          end else if (inst_left[k] == 0) begin
            inst_state[k] = INST_FRONT;
            inst_left[k] = $urandom_range(1, 120);
            inst_preempted[k] = 1'b0;
            start_manual_valid = 1'b1;
            start_manual_ctx = inst_ctx[k];
          end
        end
        INST_FRONT: begin
          // The sequencer stops at a tile boundary a few cycles after a preemption request. A job
          // that would have ended by then completes, and one with tiles left is suspended.
          if (preempt_req && !inst_preempted[k]) begin
            inst_preempted[k] = 1'b1;
            if (inst_left[k] > 6) begin
              inst_left[k] = $urandom_range(1, 6);
              inst_suspended[k] = 1'b1;
            end
          end
          inst_left[k]--;
          if (inst_left[k] == 0) begin
            job_stop = 1'b1;
            stopped_now = 1'b1;
            inst_state[k] = INST_DRAIN;
            case ($urandom_range(
                0, 7
            ))
              0: inst_left[k] = 0;
              1, 2: inst_left[k] = $urandom_range(1, 3);
              default: inst_left[k] = $urandom_range(1, 80);
            endcase
          end
        end
        default: ;
      endcase
      // the drain ends with the done, one done in a cycle, possibly in the cycle of the stop
      if (inst_state[k] == INST_DRAIN) begin
        if (inst_left[k] > 0 && !stopped_now) inst_left[k]--;
        if (inst_left[k] == 0 && !done_used) begin
          int c;
          c = int'(inst_ctx[k]);
          done_used = 1'b1;
          job_done_valid = 1'b1;
          job_done_ctx = inst_ctx[k];
          job_suspended = inst_suspended[k];
          inst_state[k] = INST_IDLE;
          // A quarter of the suspended jobs is retired at the done by an ABORT, and another
          // quarter 1 to 30 cycles later unless dispatched again first.
          if (inst_suspended[k]) begin
            case (retire_draw(
                0, 3
            ))
              0: susp_retire(c, n);
              1: begin
                susp_held[c]   = 1'b1;
                retire_wait[c] = retire_draw(1, 30);
              end
              default: susp_held[c] = 1'b1;
            endcase
          end
          // a GEMM that completes issues its end of job with its done
          if (!inst_preempted[k] && $urandom_range(
                  0, 1
              ) == 0 && ctx_queued[c] && model_queued[c] && n - issued_at[c] > 2 &&
                  n - retired_at[c] > 2) begin
            ctx_issue_eoj[c] = 1'b1;
            issued_at[c] = n;
          end
        end
      end
    end
    front = 1'b0;
    spare = 1'b0;
    draining = 1'b0;
    for (int k = 0; k < 2; k++) begin
      front |= inst_state[k] == INST_FRONT;
      spare |= inst_state[k] == INST_IDLE;
      draining |= inst_state[k] == INST_DRAIN;
    end
    seq_free = !front && spare;
    if (draining) drain_cycles++;
    seq_held = held_mask();
    ctx_head_ready = head_base & ~seq_held;

    // The local issue of mar_cmd retires one suspended GEMM a cycle, and none of a context that
    // the scheduler offers in that cycle.
    begin
      logic issued;
      issued = 1'b0;
      for (int c = 0; c < NumCtx; c++) begin
        if (retire_wait[c] > 1) begin
          retire_wait[c]--;
        end else if (retire_wait[c] == 1 && !issued && susp_held[c] && !ctx_susp_retire[c]
            && !(dispatch_valid && dispatch_ctx == ctx_id_t'(c))) begin
          issued = 1'b1;
          susp_retire(c, n);
        end
      end
    end

    // a handshake at this edge hands the job to the idle instance
    if (dispatch_valid && dispatch_ready) begin
      int k;
      k = inst_state[0] == INST_IDLE ? 0 : 1;
      if (seq_held[dispatch_ctx])
        fail($sformatf("dispatch of ctx %0d before its done", dispatch_ctx));
      susp_held[dispatch_ctx]   = 1'b0;
      retire_wait[dispatch_ctx] = 0;
      if (inst_state[k] != INST_IDLE) fail("dispatch with no sequencer instance free");
      if (draining) drain_dispatches++;
      inst_state[k] = INST_WAIT;
      inst_ctx[k] = dispatch_ctx;
      inst_suspended[k] = 1'b0;
      // a first tile that waits for its loads now and then
      inst_left[k] = $urandom_range(0, 3) == 0 ? $urandom_range(9, 40) : $urandom_range(1, 8);
      // now and then the first tile starts in the handshake cycle itself
      if ($urandom_range(0, 7) == 0) begin
        inst_state[k] = INST_FRONT;
        inst_left[k] = $urandom_range(1, 120);
        inst_preempted[k] = 1'b0;
        start_manual_valid = 1'b1;
        start_manual_ctx = dispatch_ctx;
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    errors = 0;
    decisions = 0;
    dispatches = 0;
    overruns = 0;
    charge_retires = 0;
    releases = 0;
    preempts = 0;
    preempt_checks = 0;
    standby_checked = 0;
    standby_named = 0;
    standby_waived = 0;
    latency_checked = 0;
    latency_waived = 0;
    rings_marked = 0;
    rings_joined = 0;
    pend_restarts = 0;
    reset_all();

    // equal priorities and periods, lower id wins
    for (int c = 0; c < NumCtx; c++) begin
      ctx_cfg[c].prio = 8'(7 - (c >> 3));
      ctx_cfg[c].period = 32'(500 - (c >> 2));
      ctx_cfg[c].deadline = 32'(300 + (c & 3));
    end
    repeat (80) step();
    burst(DISC_FP, 24);
    burst(DISC_RM, 28);
    burst(DISC_EDF, 0);
    doorbells(DISC_FP);
    doorbells(DISC_RM);
    doorbells(DISC_EDF);
    $display("cycle %0d: key writes before a doorbell", cycle);
    for (int ago = 0; ago < 4; ago++) begin
      key_write_doorbell(DISC_FP, DISC_FP, ago, -1);
      key_write_doorbell(DISC_RM, DISC_RM, ago, -1);
      key_write_doorbell(DISC_FP, DISC_RM, ago, (ago + 2) % 4);
      key_write_doorbell(DISC_RM, DISC_FP, ago, (ago + 1) % 4);
      key_write_doorbell(DISC_EDF, DISC_FP, ago, (ago + 3) % 4);
      key_write_doorbell(DISC_EDF, DISC_RM, ago, ago);
    end

    // deadline ties across the 48-bit wrap
    time_wr_value = 48'hffff_ffff_fff0;
    time_wr_valid = 1'b1;
    step();
    prescaler = 16'd0;
    sched_discipline = DISC_EDF;
    for (int c = 0; c < NumCtx; c++) ctx_cfg[c].deadline = 32'(40 - c);
    repeat (60) step();
    for (int c = 0; c < NumCtx; c++) begin
      ctx_queued[c] = 1'b1;
      step();
    end
    repeat (60) step();
    if (time_now[MAX_TIME_W-1:32] != '0) fail("time base did not wrap");
    if (deadline_passed != '1)
      fail($sformatf("deadline_passed %h after the wrap", deadline_passed));
    ctx_queued = '0;
    repeat (60) step();
    stale_keys();
    $display("cycle %0d: releases on one tick", cycle);
    releases_one_tick(DISC_EDF);
    releases_one_tick(DISC_FP);
    $display("cycle %0d: late doorbells", cycle);
    late_doorbell();
    $display("cycle %0d: arrivals in one cycle under EDF", cycle);
    edf_crowd(0);
    edf_crowd(2);
    $display("cycle %0d: periodic restart, head job, release window", cycle);
    periodic_restart();
    aperiodic_head();
    release_window();
    $display("cycle %0d: budget from the first tile", cycle);
    budget_start();
    budget_unstarted();
    budget_preempted();
    budget_retired();
    deadline_drain();
    deadline_handover();
    pending_until_record();
    $display("cycle %0d: preemption", cycle);
    preempt_fixed();
    preempt_edf_wrap();
    preempt_switch();
    preempt_at_end();
    drain_overlap();
    finish_wait();
    chain_issue_gap();
    $display("cycle %0d: chains across their END_OF_JOB issue", cycle);
    chain_issue_ready(48'h1000, 0, 5, 1'b0, 0, 0);
    chain_issue_ready(48'h1000, 0, 0, 1'b0, 0, 0);
    chain_issue_ready(48'h1000, 0, -1, 1'b0, 0, 0);
    chain_issue_ready(48'h1000, 0, -25, 1'b0, 0, 0);
    chain_issue_ready(48'h1000, 2, 0, 1'b0, 0, 0);
    chain_issue_ready(48'h1000, 2, 0, 1'b1, 0, 0);
    chain_issue_ready(48'h1000, 2, -1, 1'b1, 0, 0);
    chain_issue_ready(48'hffff_ffff_ffc0, 0, 0, 1'b0, 0, 0);
    chain_issue_ready(48'hffff_ffff_ffc0, 1, -1, 1'b1, 0, 0);
    chain_issue_ready(48'h1000, 0, 3, 1'b0, 1, 90);
    chain_issue_ready(48'h1000, 0, 3, 1'b0, 3, 40);
    chain_issue_ready(48'h1000, 0, -3, 1'b0, 1, 40);
    chain_issue_ready(48'h1000, 0, -3, 1'b0, 3, 90);
    for (int period = 0; period < 3; period++) chain_issue_at_start(period);
    edf_next_key();
    $display("cycle %0d: restarts behind the head job", cycle);
    restart_behind_head(250);
    restart_behind_head(200);
    restart_behind_head(199);
    restart_behind_head(100);
    $display("cycle %0d: standby", cycle);
    standby_order();
    $display("cycle %0d: random traffic", cycle);

    // random traffic
    engine_enable = 1'b1;
    for (int k = 0; k < 2; k++) inst_state[k] = INST_IDLE;
    head_base = ctx_head_ready;
    drain_dispatches = 0;
    drain_cycles = 0;
    unstarted_stops = 0;
    susp_held = '0;
    susp_retires = 0;
    retire_seed = int'(seed);
    charge_retires = 0;
    start_manual = 1'b1;
    for (int c = 0; c < NumCtx; c++) begin
      ctx_cfg[c].budget = 32'($urandom_range(0, 3) * 20);
      ctx_cfg[c].period = 32'($urandom_range(0, 7) * 29);
      ctx_cfg[c].periodic = c % 2 == 0;
      issued_at[c] = -10;
      retired_at[c] = -10;
      retire_wait[c] = 0;
    end
    lead_time  = 32'd300;
    last_write = -10;
    repeat (60) step();
    random_waived = latency_waived;
    for (int n = 0; n < 120000; n++) begin
      if ($urandom_range(0, 99) < 3) ctx_queued[$urandom_range(0, NumCtx-1)] ^= 1'b1;
      if ($urandom_range(0, 199) == 0) ctx_queued = ctx_queued | 32'($urandom);
      // a further doorbell to a queued context, which closes the open mark after 1 or 2 jobs
      if ($urandom_range(0, 99) < 2) begin
        int c;
        c = $urandom_range(0, NumCtx - 1);
        if (ctx_queued[c] && model_queued[c]) begin
          ring_now[c]  = 1'b1;
          ring_jobs[c] = 0;
          ring_rest[c] = $urandom_range(1, 2);
        end
      end
      // a context becomes pending only by a doorbell, so a record stays outstanding only in a
      // context that is or was pending
      if ($urandom_range(0, 99) < 2) begin
        int c;
        c = $urandom_range(0, NumCtx - 1);
        if (ctx_unrecorded[c] || ctx_pending[c] || model_pending[c]) ctx_unrecorded[c] ^= 1'b1;
      end
      if ($urandom_range(0, 99) < 2) ctx_blocked[$urandom_range(0, NumCtx-1)] ^= 1'b1;
      // one configuration write at a time, at most every other cycle as on AXI4-Lite
      if ($urandom_range(0, 99) < 2 && n - last_write >= 2) begin
        int c;
        c = $urandom_range(0, NumCtx - 1);
        last_write = n;
        case ($urandom_range(
            0, 4
        ))
          0: ctx_cfg[c].prio = 8'($urandom_range(0, 7));
          1: ctx_cfg[c].period = 32'($urandom_range(0, 7) * ($urandom_range(0, 1) ? 1 : 29));
          2: ctx_cfg[c].deadline = 32'($urandom_range(0, 60));
          3: ctx_cfg[c].periodic = $urandom_range(0, 1);
          default: ctx_cfg[c].enable = $urandom_range(0, 3) != 0;
        endcase
      end
      if ($urandom_range(0, 499) == 0) sched_discipline = mar_disc_e'($urandom_range(0, 3));
      if ($urandom_range(0, 999) == 0) prescaler = 16'($urandom_range(0, 3));
      if ($urandom_range(0, 499) == 0) lead_time = 32'($urandom_range(0, 600));
      if ($urandom_range(0, 1999) == 0) begin
        time_wr_value = 48'hffff_ffff_ff00 + 48'($urandom_range(0, 511));
        time_wr_valid = 1'b1;
      end
      if ($urandom_range(0, 99) < 2) begin
        retire_valid = 1'b1;
        retire_ctx = ctx_id_t'($urandom_range(0, NumCtx - 1));
        retire_end_of_job = $urandom_range(0, 1);
        retired_at[retire_ctx] = n;
      end
      if ($urandom_range(0, 99) < 3) begin
        int c;
        c = $urandom_range(0, NumCtx - 1);
        if (ctx_queued[c] && model_queued[c] && n - issued_at[c] > 2
            && n - retired_at[c] > 2) begin
          ctx_issue_eoj[c] = 1'b1;
          issued_at[c] = n;
        end
      end
      head_base = head_base ^ (32'($urandom) & 32'($urandom) & 32'($urandom));
      dispatch_ready = $urandom_range(0, 2) != 0;
      dispatch_hold = $urandom_range(0, 19) == 0;
      seq_model(n);
      step();
    end
    random_waived = latency_waived - random_waived;
    check_latency = 1'b0;
    repeat (20) step();
    if (random_waived != 0)
      fail($sformatf("%0d latency checks waived in random traffic", random_waived));

    $display("decisions %0d, dispatches %0d, overruns %0d, releases %0d, cycles %0d", decisions,
             dispatches, overruns, releases, cycle);
    $display("latency checked %0d, waived %0d", latency_checked, latency_waived);
    $display("preemptions %0d, preempt checks %0d", preempts, preempt_checks);
    $display("dispatches during a drain %0d, drain cycles %0d", drain_dispatches, drain_cycles);
    $display("jobs stopped before their first tile %0d", unstarted_stops);
    $display("suspended jobs retired %0d, charges ended by a retirement %0d", susp_retires,
             charge_retires);
    $display("standby checked %0d (%0d named, %0d preemptors), waived %0d", standby_checked,
             standby_named, standby_preempts, standby_waived);
    $display("doorbell marks %0d, joined %0d, restarts from a pending time %0d", rings_marked,
             rings_joined, pend_restarts);
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    if (dispatches < 100 || overruns == 0 || releases < 100 || preempts < 50 || standby_named < 50
        || standby_preempts < 20 || drain_dispatches < 50 || unstarted_stops < 20
        || charge_retires < 10 || rings_joined < 10 || pend_restarts < 20)
      $fatal(1, "FAIL: random traffic did too little");
    $display("PASS test-sched");
    $finish;
  end

  initial begin
    #2000000;
    $fatal(1, "FAIL: watchdog");
  end

endmodule
