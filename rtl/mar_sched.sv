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

    // work state from mar_cmd
    input logic [NumCtx-1:0] ctx_pending,
    input logic [NumCtx-1:0] ctx_head_ready,
    input logic [NumCtx-1:0] ctx_blocked,

    // dispatch to mar_cmd; seq_free: no job holds the tile channel and a sequencer can take one
    input  logic                seq_free,
    output logic                dispatch_valid,
    input  logic                dispatch_ready,
    output logic [CTX_ID_W-1:0] dispatch_ctx,

    // retirement from mar_cmd
    input logic                retire_valid,
    input logic [CTX_ID_W-1:0] retire_ctx,
    input logic                retire_end_of_job,

    // the running job left the tile channel: it starts no further tile
    input logic job_stop,

    // a sequencer has finished a job, at most one in a cycle
    input logic                job_done_valid,
    input logic [CTX_ID_W-1:0] job_done_ctx,

    // release chains with mar_cmd
    input  logic [NumCtx-1:0] ctx_issue_eoj,
    output logic [NumCtx-1:0] ctx_release_ok,

    // preemption with mar_seq
    output logic preempt_req,
    input  logic tile_boundary,

    // standby prefetch ahead of a release
    input  logic [REL_TIME_W-1:0] lead_time,
    input  logic [    NumCtx-1:0] ctx_preloaded,
    output logic                  standby_valid,
    output logic [  CTX_ID_W-1:0] standby_ctx,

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
  localparam int unsigned NumGroups = 4;
  localparam int unsigned GroupW = $clog2(NumGroups);
  localparam int unsigned BudgetW = REL_TIME_W;
  localparam int unsigned NumLate = 2;
  localparam int unsigned NumCand = NumGroups + 2 + NumLate;
  localparam int unsigned CandNow = NumGroups + 1;
  localparam int unsigned CandLate = NumGroups + 2;

  typedef logic [TimeW-1:0] time_t;
  typedef logic [CTX_ID_W-1:0] ctx_id_t;

  // a is before b over the wrapping time base
  function automatic logic time_before(time_t a, time_t b);
    time_t diff;
    diff = a - b;
    return diff[TimeW-1];
  endfunction

  function automatic time_t to_time(logic [REL_TIME_W-1:0] value);
    return TimeW'(value);
  endfunction

  localparam int unsigned PickW = TimeW > REL_TIME_W ? TimeW : REL_TIME_W;

  typedef struct packed {
    ctx_id_t          id;
    logic [PickW-1:0] key;
  } pick_t;

  localparam int unsigned TreeLevels = $clog2(NumCtx);
  localparam int unsigned TreeW = 1 << TreeLevels;

  // lowest hit entry, as a tree of pairs
  function automatic void first_hit(input logic [NumCtx-1:0] hit, input pick_t item[NumCtx],
                                    output logic any, output pick_t pick);
    logic  [TreeW-1:0] node_hit;
    pick_t             node     [TreeW];
    for (int i = 0; i < TreeW; i++) begin
      node_hit[i] = i < NumCtx ? hit[i] : 1'b0;
      node[i]     = i < NumCtx ? item[i] : '0;
    end
    for (int level = 0; level < TreeLevels; level++) begin
      for (int i = 0; i < (TreeW >> (level + 1)); i++) begin
        node[i]     = node_hit[2*i] ? node[2*i] : node[2*i+1];
        node_hit[i] = node_hit[2*i] || node_hit[2*i+1];
      end
    end
    any  = node_hit[0];
    pick = node[0];
  endfunction

  // input registers
  // Inputs are registered before they reach the decision logic, because the unit constraints
  // leave only 70% of the period to paths from the ports. ctx_pending is the exception, so that
  // a doorbell is decided two cycles after its producer index changes. Its paths avoid the
  // arrival group logic.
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

  assign pending_in = ctx_pending;
  logic    [    NumCtx-1:0] head_ready;
  logic    [    NumCtx-1:0] blocked;
  logic                     retire_eoj;
  ctx_id_t                  retire_id;
  logic                     job_done;
  logic                     seq_done;
  ctx_id_t                  seq_done_ctx;
  logic    [    NumCtx-1:0] periodic;
  logic    [    NumCtx-1:0] issue_eoj;
  logic    [REL_TIME_W-1:0] lead_q;
  logic    [    NumCtx-1:0] preloaded_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable       <= '0;
      disc         <= DISC_FP;
      engine_on    <= 1'b0;
      hold         <= 1'b0;
      seq_free_q   <= 1'b0;
      head_ready   <= '0;
      blocked      <= '0;
      retire_eoj   <= 1'b0;
      retire_id    <= '0;
      job_done     <= 1'b0;
      seq_done     <= 1'b0;
      seq_done_ctx <= '0;
      periodic     <= '0;
      issue_eoj    <= '0;
      lead_q       <= '0;
      preloaded_q  <= '0;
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
      engine_on    <= engine_enable;
      hold         <= dispatch_hold;
      seq_free_q   <= seq_free;
      head_ready   <= ctx_head_ready;
      blocked      <= ctx_blocked;
      retire_eoj   <= retire_valid && retire_end_of_job;
      retire_id    <= retire_ctx;
      job_done     <= job_stop;
      seq_done     <= job_done_valid;
      seq_done_ctx <= job_done_ctx;
      issue_eoj    <= ctx_issue_eoj;
      lead_q       <= lead_time;
      preloaded_q  <= ctx_preloaded;
    end
  end

  // time base
  time_t        time_q;
  logic  [15:0] prescale_q;

  // The prescaler counts down so that the advance does not wait for a compare with the port. A
  // new PRESCALER value takes effect at the next advance.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_q     <= '0;
      prescale_q <= '0;
    end else if (time_wr_valid) begin
      time_q     <= time_wr_value[TimeW-1:0];
      prescale_q <= prescaler;
    end else if (prescale_q == '0) begin
      time_q     <= time_q + 1'b1;
      prescale_q <= prescaler;
    end else begin
      prescale_q <= prescale_q - 1'b1;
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
  logic    [NumCtx-1:0] excluded_q;
  logic                 freed;

  assign ready_now = enable & pending_in & ~blocked & ~running_q & ~drain_q & release_ok;

  // job arrivals
  logic  [NumCtx-1:0] pending_q;
  logic  [NumCtx-1:0] arrive;
  time_t              start_q      [NumCtx];
  time_t              abs_q        [NumCtx];
  logic  [NumCtx-1:0] abs_ok_q;
  logic  [NumCtx-1:0] passed_q;
  logic  [NumCtx-1:0] job_open_q;
  logic  [NumCtx-1:0] job_end;
  logic  [NumCtx-1:0] moved_q;
  logic  [NumCtx-1:0] next_job;
  logic  [NumCtx-1:0] held_arrive;
  time_t              held_start_q [NumCtx];
  logic  [NumCtx-1:0] chained;
  logic  [NumCtx-1:0] released;
  time_t              rel_time     [NumCtx];
  time_t              start_now    [NumCtx];
  time_t              horizon_q;
  logic  [NumCtx-1:0] standby_want;

  // A periodic job starts at its release, every other job when it arrives. The next job of a
  // chain arrives, for its key, as soon as the chain has moved on to its release, because the
  // record of the previous job can follow many cycles later and its deadline is no key for the
  // job at the head. The held deadline still ends with that record.
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      job_end[c]     = retire_eoj && retire_id == ctx_id_t'(c);
      next_job[c]    = chained[c] ? moved_q[c] : job_end[c];
      arrive[c]      = pending_in[c] && (!pending_q[c] || next_job[c]);
      held_arrive[c] = pending_in[c] && (!pending_q[c] || job_end[c]);
      start_now[c]   = chained[c] ? rel_time[c] : time_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) moved_q <= '0;
    else moved_q <= issue_eoj & chained;
  end

  mar_sched_release #(
      .CFG(CFG)
  ) u_release (
      .clk          (clk),
      .rst_n        (rst_n),
      .time_now     (time_q),
      .periodic     (periodic),
      .period       (period),
      .pending      (pending_in),
      .chain_start  (arrive & periodic & ~chained),
      .job_issued   (issue_eoj),
      .chained      (chained),
      .release_time (rel_time),
      .released     (released),
      .horizon      (horizon_q),
      .standby_want (standby_want),
      .standby_valid(standby_valid),
      .standby_ctx  (standby_ctx)
  );

  assign release_ok = ~chained | released;

  always_ff @(posedge clk) begin
    for (int c = 0; c < NumCtx; c++) begin
      if (arrive[c]) start_q[c] <= start_now[c];
      if (held_arrive[c]) held_start_q[c] <= start_now[c];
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

  assign deadline_passed = passed_q;

  // arrival groups
  logic    [   NumCtx-1:0] group_q        [NumGroups];
  time_t                   group_time_q   [NumGroups];
  logic    [   GroupW-1:0] young_q;
  logic    [NumGroups-1:0] group_busy;
  logic    [NumGroups-1:0] group_match;
  logic                    group_join;
  logic                    group_alloc;
  logic    [   GroupW-1:0] group_target;
  logic    [   NumCtx-1:0] group_view     [NumGroups];
  time_t                   group_time_view[NumGroups];
  logic    [   NumCtx-1:0] grouped_q;
  logic    [   NumCtx-1:0] group_leave;
  logic    [   NumCtx-1:0] arrive_now;
  logic    [   NumCtx-1:0] arrive_late;
  logic    [   NumCtx-1:0] late_pick      [  NumLate];
  logic    [  NumLate-1:0] late_alloc;
  logic    [   GroupW-1:0] late_target    [  NumLate];
  time_t                   late_time      [  NumLate];
  ctx_id_t                 late_id        [  NumLate];
  time_t                   late_off       [  NumLate];

  // Arrivals that start now share a group. A job of a running release chain starts at its
  // release time instead, so the lowest and the highest such arrival each take a free group of
  // their own, and any other one waits for its insert. A doorbell and an END_OF_JOB issue
  // usually bring at most two such arrivals in one cycle.
  assign arrive_now  = arrive & ~chained;
  assign arrive_late = arrive & chained;

  always_comb begin
    for (int k = 0; k < NumLate; k++) begin
      late_pick[k] = '0;
      late_time[k] = '0;
      late_id[k]   = '0;
      late_off[k]  = '0;
    end
    for (int c = NumCtx - 1; c >= 0; c--) begin
      if (arrive_late[c]) begin
        late_pick[0]    = '0;
        late_pick[0][c] = 1'b1;
        late_time[0]    = rel_time[c];
        late_id[0]      = ctx_id_t'(c);
        late_off[0]     = to_time(dline[c]);
      end
    end
    for (int c = 0; c < NumCtx; c++) begin
      if (arrive_late[c]) begin
        late_pick[1]    = '0;
        late_pick[1][c] = 1'b1;
        late_time[1]    = rel_time[c];
        late_id[1]      = ctx_id_t'(c);
        late_off[1]     = to_time(dline[c]);
      end
    end
  end

  always_comb begin
    group_join   = 1'b0;
    group_alloc  = 1'b0;
    group_target = '0;
    late_alloc   = '0;
    for (int k = 0; k < NumLate; k++) late_target[k] = '0;
    for (int g = 0; g < NumGroups; g++) begin
      group_busy[g]  = |group_q[g];
      group_match[g] = group_busy[g] && group_time_q[g] == time_q;
    end
    for (int g = NumGroups - 1; g >= 0; g--) begin
      if (!group_busy[g]) begin
        group_alloc  = 1'b1;
        group_target = GroupW'(g);
      end
    end
    for (int g = NumGroups - 1; g >= 0; g--) begin
      if (group_match[g]) begin
        group_join   = 1'b1;
        group_target = GroupW'(g);
      end
    end
    if (group_join || !(|arrive_now)) group_alloc = 1'b0;
    for (int g = 0; g < NumGroups; g++) begin
      if (!group_busy[g] && !(group_alloc && group_target == GroupW'(g))) begin
        late_alloc[1]  = late_alloc[0];
        late_target[1] = late_target[0];
        late_alloc[0]  = 1'b1;
        late_target[0] = GroupW'(g);
      end
    end
    late_alloc[0] = late_alloc[0] && (|arrive_late);
    late_alloc[1] = late_alloc[1] && (late_pick[1] != late_pick[0]) && (|arrive_late);
  end

  always_comb begin
    grouped_q = '0;
    for (int g = 0; g < NumGroups; g++) begin
      group_view[g] = group_q[g] & ~arrive;
      if ((group_join || group_alloc) && group_target == GroupW'(g)) group_view[g] |= arrive_now;
      group_time_view[g] = group_time_q[g];
      if (group_alloc && group_target == GroupW'(g)) group_time_view[g] = time_q;
      for (int k = 0; k < NumLate; k++) begin
        if (late_alloc[k] && late_target[k] == GroupW'(g)) begin
          group_view[g] |= late_pick[k];
          group_time_view[g] = late_time[k];
        end
      end
      grouped_q |= group_q[g];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      young_q <= '0;
      for (int g = 0; g < NumGroups; g++) group_q[g] <= '0;
    end else begin
      if (group_alloc) young_q <= group_target;
      else if (late_alloc[0]) young_q <= late_target[0];
      for (int g = 0; g < NumGroups; g++) group_q[g] <= group_view[g] & ~group_leave;
    end
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < NumGroups; g++) group_time_q[g] <= group_time_view[g];
  end

  // queue maintenance state
  logic    [    NumCtx-1:0] member_q;
  logic    [    PRIO_W-1:0] prio_q       [NumCtx];
  logic    [REL_TIME_W-1:0] period_q     [NumCtx];
  logic    [REL_TIME_W-1:0] dline_q      [NumCtx];
  logic    [    NumCtx-1:0] edf_member_q;
  logic    [    NumCtx-1:0] edf_sync_q;
  logic    [    NumCtx-1:0] edf_fresh_q;
  logic    [    NumCtx-1:0] edf_held_q;
  logic    [    NumCtx-1:0] edf_live;
  logic    [    NumCtx-1:0] static_dirty;
  logic    [    NumCtx-1:0] dirty;
  logic    [    NumCtx-1:0] in_flight;
  logic    [    NumCtx-1:0] candidate;
  logic    [    NumCtx-1:0] urgent;
  logic    [    NumCtx-1:0] pick_set;
  logic                     pick_valid;
  ctx_id_t                  pick_id;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      static_dirty[c] = (enable[c] != member_q[c]) || (enable[c]
          && (prio[c] != prio_q[c] || period[c] != period_q[c] || dline[c] != dline_q[c]));
    end
  end

  // select, fetch and apply stages
  logic                     sel_valid_q;
  ctx_id_t                  sel_id_q;
  logic                     op_valid_q;
  ctx_id_t                  op_id_q;
  logic                     op_static_q;
  logic                     op_member_q;
  logic                     op_edf_member_q;
  logic    [    PRIO_W-1:0] op_prio_q;
  logic    [REL_TIME_W-1:0] op_period_q;
  logic    [REL_TIME_W-1:0] op_dline_q;
  time_t                    op_edf_key_q;
  logic    [    NumCtx-1:0] op_select;
  logic                     edf_insert;
  logic                     static_busy;
  logic    [    NumCtx-1:0] static_wait;
  logic    [    NumCtx-1:0] enable_early;

  // An ENABLE write is usually the last one before the context's first doorbell, so its update
  // is selected from the port a cycle before the registered copy changes. Fetch then reads the
  // registered copy.
  always_comb begin
    for (int c = 0; c < NumCtx; c++) enable_early[c] = ctx_cfg[c].enable != member_q[c];
  end

  assign dirty = static_dirty | enable_early | (pending_q ^ edf_member_q)
      | (pending_q & ~edf_sync_q);
  assign candidate = dirty & ~in_flight;
  assign urgent = candidate & (static_dirty | enable_early
      | (pending_q & ~edf_sync_q & ~grouped_q));
  // Only a ready context with keys not yet applied holds back decisions, because the arrays are
  // read through the ready set. A write to an idle context then does not delay a doorbell.
  always_comb begin
    static_wait = static_dirty;
    if (op_valid_q && op_static_q) static_wait[op_id_q] = 1'b1;
  end

  assign static_busy = |(static_wait & ready_now);

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      in_flight[c] = (sel_valid_q && sel_id_q == ctx_id_t'(c))
          || (op_valid_q && op_id_q == ctx_id_t'(c));
      op_select[c] = op_valid_q && op_id_q == ctx_id_t'(c);
      group_leave[c] = op_select[c] && edf_sync_q[c] && !arrive[c];
    end
  end

  // A key left by an ended job may lie outside the wrap-safe window of the live keys. The EDF
  // array leaves such entries out of its compares until they are removed.
  assign edf_live   = edf_held_q & edf_fresh_q & pending_q;
  assign edf_insert = op_valid_q && op_edf_member_q;

  // contexts that hold back decisions go first, then the youngest group
  always_comb begin
    pick_set = candidate;
    for (int k = NumGroups - 1; k >= 0; k--) begin
      if (|(candidate & group_q[GroupW'(young_q+GroupW'(k))])) begin
        pick_set = candidate & group_q[GroupW'(young_q+GroupW'(k))];
      end
    end
    if (|urgent) pick_set = urgent;
    pick_valid = |pick_set;
    pick_id = '0;
    for (int c = NumCtx - 1; c >= 0; c--) begin
      if (pick_set[c]) pick_id = ctx_id_t'(c);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid_q  <= 1'b0;
      sel_id_q     <= '0;
      op_valid_q   <= 1'b0;
      op_id_q      <= '0;
      op_static_q  <= 1'b0;
      member_q     <= '0;
      edf_member_q <= '0;
      edf_sync_q   <= '0;
      edf_fresh_q  <= '0;
      edf_held_q   <= '0;
      for (int c = 0; c < NumCtx; c++) begin
        prio_q[c]   <= '0;
        period_q[c] <= '0;
        dline_q[c]  <= '0;
      end
    end else begin
      sel_valid_q <= pick_valid;
      sel_id_q <= pick_id;
      op_valid_q <= sel_valid_q;
      op_id_q <= sel_id_q;
      op_static_q <= sel_valid_q && static_dirty[sel_id_q];
      if (sel_valid_q) begin
        member_q[sel_id_q]     <= enable[sel_id_q];
        prio_q[sel_id_q]       <= prio[sel_id_q];
        period_q[sel_id_q]     <= period[sel_id_q];
        dline_q[sel_id_q]      <= dline[sel_id_q];
        edf_member_q[sel_id_q] <= pending_q[sel_id_q];
      end
      if (op_valid_q) edf_held_q[op_id_q] <= edf_insert;
      for (int c = 0; c < NumCtx; c++) begin
        if (arrive[c]) begin
          edf_sync_q[c]  <= 1'b0;
          edf_fresh_q[c] <= 1'b0;
        end else begin
          if (sel_valid_q && sel_id_q == ctx_id_t'(c)) edf_sync_q[c] <= 1'b1;
          if (op_select[c]) edf_fresh_q[c] <= edf_sync_q[c] && edf_insert;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    op_member_q     <= enable[sel_id_q];
    op_edf_member_q <= pending_q[sel_id_q];
    op_prio_q       <= prio[sel_id_q];
    op_period_q     <= period[sel_id_q];
    op_dline_q      <= dline[sel_id_q];
    op_edf_key_q    <= start_q[sel_id_q] + to_time(dline[sel_id_q]);
  end

  // sorted shift arrays
  logic    [    NumCtx-1:0] fp_valid;
  ctx_id_t                  fp_id     [NumCtx];
  logic    [    PRIO_W-1:0] fp_key    [NumCtx];
  logic    [    NumCtx-1:0] rm_valid;
  ctx_id_t                  rm_id     [NumCtx];
  logic    [REL_TIME_W-1:0] rm_key    [NumCtx];
  logic    [    NumCtx-1:0] rel_valid;
  ctx_id_t                  rel_id    [NumCtx];
  logic    [REL_TIME_W-1:0] rel_key   [NumCtx];
  logic    [    NumCtx-1:0] edf_valid;
  ctx_id_t                  edf_id    [NumCtx];
  time_t                    edf_key   [NumCtx];

  mar_sched_queue #(
      .CFG  (CFG),
      .KEY_W(PRIO_W),
      .WRAP (1'b0)
  ) u_fp_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .remove_valid(op_valid_q),
      .remove_id   (op_id_q),
      .insert_valid(op_valid_q && op_member_q),
      .insert_id   (op_id_q),
      .insert_key  (op_prio_q),
      .live        ('1),
      .entry_valid (fp_valid),
      .entry_id    (fp_id),
      .entry_key   (fp_key)
  );

  mar_sched_queue #(
      .CFG  (CFG),
      .KEY_W(REL_TIME_W),
      .WRAP (1'b0)
  ) u_rm_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .remove_valid(op_valid_q),
      .remove_id   (op_id_q),
      .insert_valid(op_valid_q && op_member_q),
      .insert_id   (op_id_q),
      .insert_key  (op_period_q),
      .live        ('1),
      .entry_valid (rm_valid),
      .entry_id    (rm_id),
      .entry_key   (rm_key)
  );

  mar_sched_queue #(
      .CFG  (CFG),
      .KEY_W(REL_TIME_W),
      .WRAP (1'b0)
  ) u_rel_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .remove_valid(op_valid_q),
      .remove_id   (op_id_q),
      .insert_valid(op_valid_q && op_member_q),
      .insert_id   (op_id_q),
      .insert_key  (op_dline_q),
      .live        ('1),
      .entry_valid (rel_valid),
      .entry_id    (rel_id),
      .entry_key   (rel_key)
  );

  mar_sched_queue #(
      .CFG  (CFG),
      .KEY_W(TimeW),
      .WRAP (1'b1)
  ) u_edf_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .remove_valid(op_valid_q),
      .remove_id   (op_id_q),
      .insert_valid(edf_insert),
      .insert_id   (op_id_q),
      .insert_key  (op_edf_key_q),
      .live        (edf_live),
      .entry_valid (edf_valid),
      .entry_id    (edf_id),
      .entry_key   (edf_key)
  );

  // decision, first stage: head of every array
  logic      [    NumCtx-1:0] fresh_view;
  logic      [    NumCtx-1:0] orphan;
  logic                       view_ok;
  logic                       changed;
  logic                       fire;
  logic                       owed_q;
  mar_disc_e                  disc_q;
  logic                       fp_any;
  ctx_id_t                    fp_ctx;
  logic      [    PRIO_W-1:0] fp_best_key;
  logic                       rm_any;
  ctx_id_t                    rm_ctx;
  logic      [REL_TIME_W-1:0] rm_best_key;
  logic                       run_key_changed;
  logic                       run_rekey_q;
  logic      [   NumCand-1:0] cand_any;
  ctx_id_t                    cand_ctx        [  NumCand];
  time_t                      cand_base       [  NumCand];
  time_t                      cand_off        [  NumCand];

  logic      [    NumCtx-1:0] group_dec       [NumGroups];
  logic      [    NumCtx-1:0] covered;

  // Arrivals of this cycle compete directly, so the view does not wait for their groups.
  always_comb begin
    covered = arrive_now | late_pick[0] | late_pick[1];
    for (int g = 0; g < NumGroups; g++) begin
      group_dec[g] = group_q[g] & ~arrive;
      covered |= group_dec[g];
    end
  end

  assign fresh_view = edf_fresh_q & ~arrive;
  assign orphan = ready_now & ~fresh_view & ~covered;
  assign view_ok = !static_busy && (disc != DISC_EDF || orphan == '0);
  assign changed = (ready_now != ready_q) || (disc != disc_q) || (|arrive) || static_busy
      || run_key_changed || run_rekey_q;
  assign fire = (changed || owed_q) && view_ok;

  // ctx_pending enters each entry only through its own lookup, ANDed with a mask formed from
  // registers, and every find-first is a tree over the entries. The port is given 30% of the
  // period, and a find-first written as a chain of overrides missed the rest.
  logic  [NumCtx-1:0] base_ok;
  logic  [NumCtx-1:0] fresh_ok;
  logic  [NumCtx-1:0] now_ok;
  logic  [NumCtx-1:0] group_ok    [NumGroups];
  logic  [NumCtx-1:0] fp_hit;
  logic  [NumCtx-1:0] rm_hit;
  logic  [NumCtx-1:0] edf_hit;
  logic  [NumCtx-1:0] now_hit;
  logic  [NumCtx-1:0] group_hit   [NumGroups];
  pick_t              fp_item     [   NumCtx];
  pick_t              rm_item     [   NumCtx];
  pick_t              edf_item    [   NumCtx];
  pick_t              rel_item    [   NumCtx];
  pick_t              fp_pick;
  pick_t              rm_pick;
  pick_t              edf_pick;
  pick_t              now_pick;
  pick_t              group_pick  [NumGroups];
  logic  [NumCtx-1:0] fp_pending;
  logic  [NumCtx-1:0] rm_pending;
  logic  [NumCtx-1:0] rel_pending;
  logic  [NumCtx-1:0] edf_pending;

  // ready_now without ctx_pending, and the views that hold a pending context back from arriving
  always_comb begin
    base_ok  = enable & ~blocked & ~running_q & ~drain_q & release_ok;
    fresh_ok = base_ok & edf_fresh_q & pending_q & ~next_job;
    now_ok   = base_ok & ~chained & (~pending_q | job_end);
    for (int g = 0; g < NumGroups; g++) group_ok[g] = base_ok & group_q[g] & pending_q & ~next_job;
  end

  always_comb begin
    for (int i = 0; i < NumCtx; i++) begin
      fp_pending[i]  = pending_in[fp_id[i]];
      rm_pending[i]  = pending_in[rm_id[i]];
      rel_pending[i] = pending_in[rel_id[i]];
      edf_pending[i] = pending_in[edf_id[i]];
      fp_hit[i]      = fp_valid[i] && fp_pending[i] && base_ok[fp_id[i]];
      rm_hit[i]      = rm_valid[i] && rm_pending[i] && base_ok[rm_id[i]];
      edf_hit[i]     = edf_valid[i] && edf_pending[i] && fresh_ok[edf_id[i]];
      now_hit[i]     = rel_valid[i] && rel_pending[i] && now_ok[rel_id[i]];
      for (int g = 0; g < NumGroups; g++) begin
        group_hit[g][i] = rel_valid[i] && rel_pending[i] && group_ok[g][rel_id[i]];
      end
      fp_item[i]  = '{id: fp_id[i], key: PickW'(fp_key[i])};
      rm_item[i]  = '{id: rm_id[i], key: PickW'(rm_key[i])};
      edf_item[i] = '{id: edf_id[i], key: PickW'(edf_key[i])};
      rel_item[i] = '{id: rel_id[i], key: PickW'(rel_key[i])};
    end
    first_hit(fp_hit, fp_item, fp_any, fp_pick);
    first_hit(rm_hit, rm_item, rm_any, rm_pick);
    fp_ctx      = fp_pick.id;
    fp_best_key = fp_pick.key[PRIO_W-1:0];
    rm_ctx      = rm_pick.id;
    rm_best_key = rm_pick.key[REL_TIME_W-1:0];
  end

  // edf array head, the best of each arrival group and of this cycle's arrivals in relative
  // deadline order, and the jobs of running chains that arrive in this cycle
  always_comb begin
    first_hit(edf_hit, edf_item, cand_any[0], edf_pick);
    cand_ctx[0]  = edf_pick.id;
    cand_base[0] = edf_pick.key[TimeW-1:0];
    cand_off[0]  = '0;
    for (int g = 0; g < NumGroups; g++) begin
      first_hit(group_hit[g], rel_item, cand_any[g+1], group_pick[g]);
      cand_ctx[g+1]  = group_pick[g].id;
      cand_base[g+1] = group_time_q[g];
      cand_off[g+1]  = group_pick[g].key[TimeW-1:0];
    end
    first_hit(now_hit, rel_item, cand_any[CandNow], now_pick);
    cand_ctx[CandNow]  = now_pick.id;
    cand_base[CandNow] = time_q;
    cand_off[CandNow]  = now_pick.key[TimeW-1:0];
    // with a single such arrival both picks name it, and the pairwise compare needs it once
    for (int k = 0; k < NumLate; k++) begin
      cand_any[CandLate+k]  = |(late_pick[k] & ready_now)
          && (k == 0 || late_pick[k] != late_pick[0]);
      cand_ctx[CandLate+k] = late_id[k];
      cand_base[CandLate+k] = late_time[k];
      cand_off[CandLate+k] = late_off[k];
    end
  end

  logic                       fire_q;
  mar_disc_e                  disc_a_q;
  logic                       fp_any_q;
  ctx_id_t                    fp_ctx_q;
  logic      [    PRIO_W-1:0] fp_key_q;
  logic                       rm_any_q;
  ctx_id_t                    rm_ctx_q;
  logic      [REL_TIME_W-1:0] rm_key_q;
  logic      [   NumCand-1:0] cand_any_q;
  ctx_id_t                    cand_ctx_q [NumCand];
  time_t                      cand_base_q[NumCand];
  time_t                      cand_off_q [NumCand];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q  <= '0;
      disc_q   <= DISC_FP;
      owed_q   <= 1'b0;
      fire_q   <= 1'b0;
      disc_a_q <= DISC_FP;
    end else begin
      ready_q  <= ready_now;
      disc_q   <= disc;
      owed_q   <= (changed || owed_q) && !view_ok;
      fire_q   <= fire;
      disc_a_q <= disc;
    end
  end

  always_ff @(posedge clk) begin
    fp_any_q <= fp_any;
    fp_ctx_q <= fp_ctx;
    fp_key_q <= fp_best_key;
    rm_any_q <= rm_any;
    rm_ctx_q <= rm_ctx;
    rm_key_q <= rm_best_key;
    for (int k = 0; k < NumCand; k++) begin
      cand_any_q[k]  <= cand_any[k];
      cand_ctx_q[k]  <= cand_ctx[k];
      cand_base_q[k] <= cand_base[k];
      cand_off_q[k]  <= cand_off[k];
    end
  end

  // running context keys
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

  // decision, second stage: earliest edf candidate and discipline select
  logic    [NumCand-1:0] beats      [NumCand];
  logic                  edf_any;
  ctx_id_t               edf_ctx;
  logic                  best_any;
  ctx_id_t               best_ctx;
  logic    [NumCand-1:0] run_beaten;
  logic                  better;

  // Any candidate before the running deadline means the earliest one is, so no compare waits
  // for the pairwise result. Equal keys never preempt, so there is no tie-break here.
  always_comb begin
    for (int k = 0; k < NumCand; k++) begin
      time_t diff;
      diff = cand_base_q[k] + cand_off_q[k] - run_abs_q;
      run_beaten[k] = cand_any_q[k] && diff[TimeW-1];
    end
  end

  always_comb begin
    for (int k = 0; k < NumCand; k++) begin
      for (int j = 0; j < NumCand; j++) begin
        time_t diff;
        // the lower context wins a tie, which takes one off the difference
        diff = cand_base_q[k] + cand_off_q[k] - cand_base_q[j] - cand_off_q[j]
            - time_t'(cand_ctx_q[k] < cand_ctx_q[j]);
        beats[k][j] = (k == j) || (cand_any_q[k] && (!cand_any_q[j] || diff[TimeW-1]));
      end
    end
    edf_any = |cand_any_q;
    edf_ctx = '0;
    for (int k = NumCand - 1; k >= 0; k--) begin
      if (&beats[k]) edf_ctx = cand_ctx_q[k];
    end
    case (disc_a_q)
      DISC_RM: begin
        best_any = rm_any_q;
        best_ctx = rm_ctx_q;
        better   = rm_any_q && rm_key_q < run_period_q;
      end
      DISC_EDF: begin
        best_any = edf_any;
        best_ctx = edf_ctx;
        better   = |run_beaten;
      end
      default: begin
        best_any = fp_any_q;
        best_ctx = fp_ctx_q;
        better   = fp_any_q && fp_key_q < run_prio_q;
      end
    endcase
  end

  logic    decided_valid_q;
  ctx_id_t decided_ctx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decision_valid  <= 1'b0;
      decision_none   <= 1'b0;
      decision_ctx    <= '0;
      decided_valid_q <= 1'b0;
      decided_ctx_q   <= '0;
    end else begin
      decision_valid <= fire_q;
      if (fire_q) begin
        decision_none   <= !best_any;
        decision_ctx    <= best_any ? best_ctx : '0;
        decided_valid_q <= best_any;
        decided_ctx_q   <= best_ctx;
      end
    end
  end

  // dispatch
  logic dispatch_go;
  logic handshake;

  assign running_any = |running_q;
  assign handshake   = dispatch_valid && dispatch_ready;

  // A stopped job drains in its sequencer until its done, and its context stays out of the
  // ready set until then, because mar_cmd cannot dispatch it again before the done.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q    <= '0;
      excluded_q <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (seq_done && seq_done_ctx == ctx_id_t'(c)) drain_q[c] <= 1'b0;
        else if (job_done && running_q[c]) drain_q[c] <= 1'b1;
      end
      excluded_q <= running_q | drain_q;
    end
  end

  // The decision in hand when a context leaves the running or draining state was taken without
  // that context, which is often still the best ready one, so no dispatch is made until its new
  // decision is out.
  assign freed = |(excluded_q & ~(running_q | drain_q));

  assign dispatch_go = !dispatch_valid && !running_any && !freed && engine_on && !hold
      && seq_free_q && decided_valid_q && !fire_q && !owed_q && ready_q[decided_ctx_q]
      && head_ready[decided_ctx_q];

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

  // budget of the running job, kept per context between its descriptors
  logic [ NumCtx-1:0] budget_new_q;
  logic               load_q;
  logic               load_new_q;
  logic [BudgetW-1:0] saved_used;
  logic [BudgetW-1:0] used_q;
  logic [BudgetW-1:0] used_base;
  logic [BudgetW-1:0] used_next;
  logic [BudgetW-1:0] run_budget_q;
  logic               dl_reported_q;

  // the registered job end trails the last running cycle by one
  assign counting = running_any && !job_done;

  // a job that starts while its context runs restarts the count
  always_comb begin
    if ((load_q && load_new_q) || arrive[run_ctx_q]) used_base = '0;
    else if (load_q) used_base = saved_used;
    else used_base = used_q;
  end
  assign used_next = (&used_base) ? used_base : used_base + 1'b1;

  mar_ram_1r1w #(
      .WIDTH(BudgetW),
      .DEPTH(NumCtx)
  ) u_budget_ram (
      .clk    (clk),
      .wr_en  (job_done && running_any),
      .wr_addr(run_ctx_q[$clog2(NumCtx)-1:0]),
      .wr_data(used_base),
      .rd_en  (dispatch_valid),
      .rd_addr(dispatch_ctx[$clog2(NumCtx)-1:0]),
      .rd_data(saved_used)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      budget_new_q  <= '0;
      load_q        <= 1'b0;
      load_new_q    <= 1'b0;
      used_q        <= '0;
      run_budget_q  <= '0;
      overrun_err   <= 1'b0;
      deadline_err  <= 1'b0;
      dl_reported_q <= 1'b0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (handshake && dispatch_ctx == ctx_id_t'(c)) budget_new_q[c] <= 1'b0;
        else if (arrive[c]) budget_new_q[c] <= !running_q[c];
      end
      load_q       <= handshake;
      load_new_q   <= budget_new_q[dispatch_ctx] || arrive[dispatch_ctx];
      run_budget_q <= handshake ? budget[dispatch_ctx] : budget[run_ctx_q];
      if (counting) used_q <= used_next;
      overrun_err  <= counting && run_budget_q != '0 && used_base == run_budget_q;
      deadline_err <= running_any && !dl_reported_q && passed_q[run_ctx_q];
      if (handshake) dl_reported_q <= 1'b0;
      else if (running_any && passed_q[run_ctx_q]) dl_reported_q <= 1'b1;
    end
  end

  // a pending periodic job waits for its release time
  assign release_armed = |(enable & pending_in & ~release_ok);

  // standby: contexts whose next job would preempt the running one
  // The running keys are those of the previous cycle, because the deadline of the running job
  // needs an add of its own before the per-context compares.
  always_ff @(posedge clk) horizon_q <= time_q + to_time(lead_q);

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      time_t diff;
      logic  lower;
      diff = rel_time[c] + to_time(dline[c]) - run_abs_q;
      case (disc)
        DISC_RM:  lower = period[c] < run_period_q;
        DISC_EDF: lower = diff[TimeW-1];
        default:  lower = prio[c] < run_prio_q;
      endcase
      standby_want[c] = counting && run_view_q && lower && !preloaded_q[c];
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // mar_seq stops at its own tile boundaries, so the scheduler does not need them
  logic unused_inputs;
  assign unused_inputs = tile_boundary;
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(sel_id_q) < NumCtx && 32'(op_id_q) < NumCtx && 32'(run_ctx_q) < NumCtx);
  // reference choice from the ready set and the configured keys
  logic    [NumCtx-1:0] ref_present  [4];
  logic    [NumCtx-1:0] ref_key_ok   [4];
  logic                 ref_any;
  ctx_id_t              ref_ctx;
  logic    [       1:0] ref_any_q;
  ctx_id_t [       1:0] ref_ctx_q;
  logic    [       1:0] ref_fire_q;
  logic                 ref_better;
  logic    [       1:0] ref_better_q;
  logic                 counting_q;
  logic                 preempt_q;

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
  assert property (@(posedge clk) disable iff (!rst_n) disc_a_q == disc_q);
  assert property (@(posedge clk) disable iff (!rst_n) !(fire_q && disc_a_q == DISC_FP)
      || (fp_any_q == ref_any_q[0] && (!fp_any_q || fp_ctx_q == ref_ctx_q[0])));
  assert property (@(posedge clk) disable iff (!rst_n) !(fire_q && disc_a_q == DISC_RM)
      || (rm_any_q == ref_any_q[0] && (!rm_any_q || rm_ctx_q == ref_ctx_q[0])));
  assert property (@(posedge clk) disable iff (!rst_n) !(fire_q && disc_a_q == DISC_EDF)
      || (edf_any == ref_any_q[0] && (!edf_any || edf_ctx == ref_ctx_q[0])));
  assert property (@(posedge clk) disable iff (!rst_n)
      !(fire_q && run_view_q) || better == ref_better_q[0]);
  assert property (@(posedge clk) disable iff (!rst_n) !ref_live_q[1] || fire_q || owed_q
      || (ref_any_q[0] == ref_any_q[1] && ref_ctx_q[0] == ref_ctx_q[1]));

  // array contents against the maintenance copies
  always_comb begin
    for (int a = 0; a < 4; a++) begin
      ref_present[a] = '0;
      ref_key_ok[a]  = '1;
    end
    for (int i = 0; i < NumCtx; i++) begin
      if (fp_valid[i]) begin
        ref_present[0][fp_id[i]] = 1'b1;
        ref_key_ok[0][fp_id[i]]  = fp_key[i] == prio_q[fp_id[i]];
      end
      if (rm_valid[i]) begin
        ref_present[1][rm_id[i]] = 1'b1;
        ref_key_ok[1][rm_id[i]]  = rm_key[i] == period_q[rm_id[i]];
      end
      if (rel_valid[i]) begin
        ref_present[2][rel_id[i]] = 1'b1;
        ref_key_ok[2][rel_id[i]]  = rel_key[i] == dline_q[rel_id[i]];
      end
      if (edf_valid[i]) ref_present[3][edf_id[i]] = 1'b1;
    end
  end

  logic [NumCtx-1:0] settled;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) settled[c] = !(op_valid_q && op_id_q == ctx_id_t'(c));
  end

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

  // entries are neither lost nor stale
  for (genvar a = 0; a < 3; a++) begin : g_static_member
    assert property (@(posedge clk) disable iff (!rst_n)
        ((ref_present[a] ^ member_q) & settled) == '0);
    assert property (@(posedge clk) disable iff (!rst_n)
        (~ref_key_ok[a] & member_q & settled) == '0);
  end
  assert property (@(posedge clk) disable iff (!rst_n)
      ((ref_present[3] ^ edf_member_q) & settled) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) ref_present[3] == edf_held_q);
  assert property (@(posedge clk) disable iff (!rst_n) (edf_fresh_q & ~edf_held_q) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) (edf_fresh_q & grouped_q) == '0);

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
  // a done ends the drain of a stopped job, and a draining context is never dispatched
  assert property (@(posedge clk) disable iff (!rst_n) !seq_done || drain_q[seq_done_ctx]
      || (job_done && running_q[seq_done_ctx]));
  assert property (@(posedge clk) disable iff (!rst_n) !(dispatch_valid && drain_q[dispatch_ctx]));
  assert property (@(posedge clk) disable iff (!rst_n) !decision_valid || decision_none
      || int'(decision_ctx) < NumCtx);
`endif

endmodule
