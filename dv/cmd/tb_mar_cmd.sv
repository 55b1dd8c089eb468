`timescale 1ns / 1ps

module tb_mar_cmd
  import mar_pkg::*;
;

  localparam mar_cfg_t CFG = MAR_CFG_FULL;
  localparam int NumCtx = CFG.NUM_CTX;
  localparam int NumSem = CFG.NUM_SEM;
  // two polls, each behind a round-robin turn of every context
  localparam int WakeLimit = 4 * CFG.NUM_CTX + 16;
  // a SEM_WAIT becomes the head within this many cycles of its fetch response and of the record
  // command of the descriptor before it
  localparam int HeadLimit = 12;
  localparam int Dim = CFG.ARRAY_DIM;
  localparam int MaxDesc = 512;
  localparam int HalfLines = 8192;

  // descriptor kinds as generated
  localparam int KindNop = 0;
  localparam int KindGemm = 1;
  localparam int KindSignal = 2;
  localparam int KindWait = 3;
  localparam int KindBadType = 4;

  // directed ABORT races with a dispatch
  localparam int RaceNone = 0;
  localparam int RaceNextJob = 1;
  localparam int RaceRecord = 2;

  // directed SEM_WAIT whose counter a software write moves
  localparam int WaitNone = 0;
  localparam int WaitStaysReached = 1;
  localparam int WaitGetsReached = 2;

  // fetch and job outcome
  localparam int Unknown = 0;
  localparam int Good = 1;
  localparam int Failed = 2;

  logic                            clk = 1'b0;
  logic                            rst_n = 1'b0;

  // DUT ports
  mar_ctx_cfg_t                    ctx_cfg           [NumCtx];
  logic           [RING_IDX_W-1:0] prod_idx          [NumCtx];
  logic           [RING_IDX_W-1:0] cons_idx          [NumCtx];
  logic                            doorbell_valid;
  logic           [  CTX_ID_W-1:0] doorbell_ctx;
  mar_status_e                     ctx_last_status   [NumCtx];
  logic           [    NumCtx-1:0] ctx_pending;
  logic           [    NumCtx-1:0] ctx_queued;
  logic           [    NumCtx-1:0] ctx_head_ready;
  logic           [    NumCtx-1:0] ctx_blocked;
  logic                            dispatch_valid;
  logic                            dispatch_ready;
  logic           [  CTX_ID_W-1:0] dispatch_ctx;
  logic           [    NumCtx-1:0] deadline_passed;
  logic                            retire_valid;
  logic           [  CTX_ID_W-1:0] retire_ctx;
  logic                            retire_end_of_job;
  logic                            job_valid;
  logic                            job_ready;
  mar_gemm_t                       job;
  logic                            done_valid;
  mar_job_done_t                   done;
  logic                            dma_cmd_valid;
  logic                            dma_cmd_ready;
  mar_dma_cmd_t                    dma_cmd;
  logic                            dma_done_valid;
  mar_dma_done_t                   dma_done;
  logic                            desc_beat_valid;
  mar_desc_beat_t                  desc_beat;
  logic                            sem_wr_valid;
  logic           [  SEM_ID_W-1:0] sem_wr_idx;
  logic           [          31:0] sem_wr_value;
  logic           [          31:0] sem_value         [NumSem];
  logic           [MAX_TIME_W-1:0] time_now;
  logic                            irq_set_valid;
  logic           [  CTX_ID_W-1:0] irq_set_ctx;
  logic           [ERR_CAUSES-1:0] err_set;
  logic                            idle;

  // resume points, aborts and the standby job
  mar_resume_t                     ctx_resume        [NumCtx];
  logic                            abort_valid;
  logic           [  CTX_ID_W-1:0] abort_ctx;
  logic                            resume_clr_valid;
  logic           [  CTX_ID_W-1:0] resume_clr_ctx;
  logic                            dma_abort_valid;
  logic           [  CTX_ID_W-1:0] dma_abort_ctx;
  logic                            standby_valid;
  logic           [  CTX_ID_W-1:0] standby_ctx;
  logic                            pre_valid;
  logic                            pre_ready;
  mar_gemm_t                       pre_job;
  logic           [    NumCtx-1:0] pool_ctx_busy;

  // budget overruns from mar_top
  logic                            overrun_valid;
  logic           [  CTX_ID_W-1:0] overrun_ctx;
  logic           [    NumCtx-1:0] ctx_overrun_owed;

  // release chains are the scheduler's, so every head is released here
  logic           [    NumCtx-1:0] ctx_issue_eoj;
  logic           [    NumCtx-1:0] ctx_susp_retire;
  logic           [    NumCtx-1:0] ctx_pend_valid;
  logic           [MAX_TIME_W-1:0] ctx_pend_time    [NumCtx];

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
      .ctx_queued       (ctx_queued),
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
      .ctx_overrun_owed (ctx_overrun_owed),
      .standby_valid    (standby_valid),
      .standby_ctx      (standby_ctx),
      .pre_valid        (pre_valid),
      .pre_ready        (pre_ready),
      .pre_job          (pre_job),
      .pool_ctx_busy    (pool_ctx_busy),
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

  always #5 clk = ~clk;

  // memory, one 32-byte line per entry
  logic [LINE_W-1:0] mem[logic [ADDR_W-1:0]];

  // descriptors as written by software
  logic [DESC_W-1:0] desc_raw[NumCtx][MaxDesc];
  int desc_kind[NumCtx][MaxDesc];
  bit desc_eoj[NumCtx][MaxDesc];
  bit desc_irq[NumCtx][MaxDesc];
  bit desc_fence[NumCtx][MaxDesc];
  bit desc_bad[NumCtx][MaxDesc];
  int desc_sem[NumCtx][MaxDesc];
  logic [31:0] desc_target[NumCtx][MaxDesc];
  int fetch_state[NumCtx][MaxDesc];
  int gemm_state[NumCtx][MaxDesc];
  mar_status_e gemm_status[NumCtx][MaxDesc];

  // reference walk over each ring
  mar_status_e exp_status[NumCtx][MaxDesc];
  bit skip_at[NumCtx][MaxDesc];
  int ref_pos[NumCtx];
  bit ref_skip[NumCtx];

  // resume registers as mar_regs keeps them, written and cleared a cycle after the event
  mar_resume_t resume_model[NumCtx];
  bit resume_wr_due;
  int resume_wr_ctx;
  mar_resume_t resume_wr_point;
  bit resume_clr_due;
  int resume_clr_ctx_m;
  int suspends[NumCtx][MaxDesc];
  int clr_due[NumCtx];
  int clr_idx[NumCtx];

  // Aborts. An abort whose target is not known from outside waits with the window of
  // descriptors it may hit, from the first without a record to the last pending one.
  bit ab_pend[NumCtx];
  bit ab_must[NumCtx];
  int ab_lo[NumCtx];
  int ab_hi[NumCtx];
  int ab_cycle[NumCtx];
  int fetch_done_at[NumCtx][MaxDesc];
  int gemm_done_at[NumCtx][MaxDesc];
  int abort_odds;
  int dma_abort_due;
  int dma_abort_due_ctx;

  // END_OF_JOB issues, next descriptor index to match
  int eoj_scan[NumCtx];

  // standby
  int pre_last_ctx;
  int pre_last_idx;
  int stby_move_at;
  int pre_rise_at;
  int pre_last_rise;
  bit pre_valid_last;

  // Pool model of the standby: the job it holds, and the loads of dropped standby jobs, which
  // keep running for a while after the drop. An ABORT drops the held job of its context and a
  // standby job offered in its cycle.
  int stby_ctx_m;
  int stby_idx_m;
  int tail_until[NumCtx];
  int tail_idx[NumCtx];
  int abort_at[NumCtx];
  int pre_req_at[NumCtx];
  int pre_req_ctx_m;
  bit pre_inflight;
  int n_stby_abort;
  int n_tail_record;
  int n_pre_void;

  // software and scoreboard state per context
  bit active[NumCtx];
  int produced[NumCtx];
  int target_count[NumCtx];
  int fetch_next[NumCtx];
  int rec_next[NumCtx];
  int resp_count[NumCtx];
  int resp_prev[NumCtx];
  logic [31:0] last_stamp[NumCtx];
  bit role_producer[NumCtx];
  bit enable_late[NumCtx];

  // semaphore model, and the counters of the cycle before
  logic [31:0] sem_model[NumSem];
  logic [31:0] sem_last[NumSem];
  int signals_made[NumSem];
  int owed[NumSem];
  logic [31:0] sem_base[NumSem];
  localparam int SemUsed = 4;
  localparam int SemSoftware = 20;

  // DMA model
  typedef struct {
    bit               record;
    logic [TAG_W-1:0] tag;
    int               ctx;
    int               idx;
    int               ready_at;
    int               beats_sent;
    int               beats_due;
    bit               error;
  } dma_item_t;
  dma_item_t dma_q[$];

  // Sequencer and scheduler models. The sequencer holds up to two jobs of different contexts,
  // one draining and one running, and ends them in either order, one done per cycle.
  localparam int SeqSlots = 2;
  bit disp_active;
  bit seq_busy[SeqSlots];
  int seq_ctx[SeqSlots];
  bit seq_has_job[SeqSlots];
  int seq_idx[SeqSlots];
  int seq_exp_idx[SeqSlots];
  int seq_done_at[SeqSlots];
  bit seq_error[SeqSlots];
  bit seq_abort_seen[SeqSlots];
  bit seq_aborted[SeqSlots];
  int seq_order[SeqSlots];
  int seq_disp_at[SeqSlots];
  int seq_dispatches;
  int disp_view_at;
  // the pool stops the job for an overrun, or lets it finish as a finishing instance does
  bit seq_budget[SeqSlots];
  bit seq_drain[SeqSlots];

  // Overruns. A GEMM in the sequencer or suspended at the head owes an overrun until it is
  // retired. A suspended one is retired as BUDGET_ABORT without being dispatched again, unless a
  // decision taken before the overrun dispatches it, and then mar_top stops the job.
  bit bud_pend[NumCtx];
  bit bud_susp[NumCtx];
  int bud_idx[NumCtx];
  int bud_at[NumCtx];
  int overrun_odds;
  int n_overrun;
  int n_overrun_ignored;
  int n_bud_running;
  int n_bud_drained;
  int n_bud_suspended;
  int n_bud_raced;
  int n_bud_front;

  // Retirement of suspended GEMMs. A GEMM whose last done from the pool is suspended is retired
  // exactly once without a final done: at that done when an ABORT makes it final, or else at its
  // local issue after an ABORT or an owed overrun. The local issue is seen from outside only
  // through the END_OF_JOB issue of a GEMM that has the flag, so otherwise its pulse is bounded
  // by the cause and by the record and the next END_OF_JOB issue of the context.
  bit sr_susp[NumCtx];
  int sr_idx[NumCtx];
  int sr_cause_at[NumCtx];
  bit sr_done_due[NumCtx];
  int sr_done_idx[NumCtx];
  int sr_pulses[NumCtx][MaxDesc];
  int sr_pulse_at[NumCtx][MaxDesc];
  bit sr_final[NumCtx][MaxDesc];
  bit sr_at_done[NumCtx][MaxDesc];
  int n_sr_done;
  int n_sr_abort;
  int n_sr_budget;
  int n_sr_eoj;
  int n_sr_redispatched;

  // deadline history, indexed by cycle
  logic [NumCtx-1:0] deadline_hist[int];

  // events from the last drive
  bit resp_rec_last;
  int resp_ctx_last;
  bit dma_err_last;

  // statistics
  int cycle;
  int phase_start;
  int seed;
  int n_status[8];
  int n_fetch_err;
  int n_rec_err;
  int n_gemm;
  int n_decode_pulses;
  int n_irq;
  int n_blocked_cycles;
  int max_outstanding;
  int errors;
  int sem_write_odds;
  int n_poll_races;
  int wake_wait[NumCtx];
  int n_suspend;
  int n_resumed;
  int n_clr;
  int n_abort;
  int n_abort_hit;
  int n_abort_running;
  int n_abort_suspended;
  int n_abort_wait;
  int n_abort_ignored;
  int n_abort_taking;
  int n_dma_abort;
  int n_pre;
  int n_abort_eoj_running;
  int n_abort_signal;
  int n_two_jobs;
  int n_done_reordered;
  int n_resumed_failed;
  int n_rec_err_retired;
  bit held_abort_bias;
  bit stby_abort_bias;
  int n_poll_race_now;
  int n_poll_race_prev;
  int n_armed_dispatch;
  int n_issue_drop;
  int n_drop_waiting;

  // record status seen per descriptor, and the cycles of the directed abort cases
  mar_status_e rec_seen[NumCtx][MaxDesc];
  bit rec_failed[NumCtx][MaxDesc];
  bit directed;
  bit dir_poll;
  int dir_ctx;
  int dir_kind0;
  bit dir_eoj0;
  int dir_offset;
  int dir_abort_at;
  int dir_bell_at;
  int dir_done_at;
  int dir_rec_at;
  int dir_resp_at;
  int dir_disp_at;
  int dir_race;
  int dir_count;
  int dir_disp_cyc[4];
  int dir_wait_mode;
  bit dir_nop;
  int dir_wait;
  logic [31:0] dir_sem_value;
  bit dir_blocked_seen;
  int dir_load_at;
  bit dir_budget;
  int dir_overrun_at;
  int dir_abort_after;
  int dir_hold_until;
  int dir_susp_at;
  int dir_final_at;
  int dir_first_disp;
  int dir_last_disp;
  int dir_disp_count;
  bit dir_abort_sweep;

  // mar_sched dispatches from ctx_head_ready registered twice, once into its view and once
  // into dispatch_valid, so a head that loses its readiness can still be offered
  bit sched_lag;
  logic [NumCtx-1:0] head_ready_prev;
  logic [NumCtx-1:0] head_ready_prev2;

  function automatic void fail(string msg);
    $display("ERROR cycle %0d: %s", cycle, msg);
    errors++;
    if (errors > 10) $fatal(1, "too many errors");
  endfunction

  function automatic int urand(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  // window rule from the specification
  function automatic bit gemm_fits(int mb, int nb, int k, int kc, int shape, bit trans_a,
                                   bit trans_b, int ob, int win_lines);
    int kc_eff, kl, tm, tn, strip_a, strip_b, lower, upper;
    kc_eff = (kc == 0 || kc >= k) ? k : kc;
    kl = (kc_eff + 31) / 32;
    tm = (shape == SHAPE_FULL) ? Dim : Dim / 2;
    tn = (shape == SHAPE_QUARTER) ? Dim / 2 : Dim;
    strip_a = trans_a ? Dim : tm;
    strip_b = trans_b ? tn : Dim;
    lower = 2 * mb * strip_a * kl + 2 * mb * tm * ((nb * tn * ob + 31) / 32) + 2 * ((nb * tn * 4 + 31) / 32);
    if (kc != 0 && kc < k) lower += mb * tm * ((nb * tn * 4 + 31) / 32);
    upper = nb * strip_b * kl;
    return (lower <= win_lines) && (upper <= win_lines);
  endfunction

  // modes and the output formats each allows
  function automatic bit mode_allows(logic [1:0] fmt_a, logic [1:0] fmt_b, logic [2:0] fmt_out);
    bit int_mode;
    bit fp_mode;
    int_mode = (fmt_a == FMT_INT8 && (fmt_b == FMT_INT8 || fmt_b == FMT_INT4))
        || (fmt_a == FMT_INT4 && fmt_b == FMT_INT4);
    fp_mode = (fmt_a == FMT_E4M3 || fmt_a == FMT_E5M2) && (fmt_b == FMT_E4M3 || fmt_b == FMT_E5M2);
    if (int_mode) return fmt_out == OUT_INT8 || fmt_out == OUT_INT32;
    if (fp_mode) return fmt_out == OUT_FP32 || fmt_out == OUT_E4M3 || fmt_out == OUT_E5M2;
    return 0;
  endfunction

  function automatic bit producers_busy();
    for (int c = 0; c < NumCtx; c++) begin
      if (active[c] && role_producer[c] && target_count[c] - produced[c] > 20) return 1;
    end
    return 0;
  endfunction

  function automatic logic [31:0] word_of(int c, int i, int w);
    return desc_raw[c][i][32*w+:32];
  endfunction

  // a failed fetch ends its job
  function automatic bit eoj_eff(int c, int i);
    return (fetch_state[c][i] == Failed) ? 1'b1 : desc_eoj[c][i];
  endfunction

  // the slot of the sequencer model that holds a job of context c, else -1
  function automatic int slot_of(int c);
    for (int s = 0; s < SeqSlots; s++) if (seq_busy[s] && seq_ctx[s] == c) return s;
    return -1;
  endfunction

  // a dispatched GEMM whose descriptor is known only once the sequencer takes it
  function automatic bit job_unknown(int c);
    int s;
    s = slot_of(c);
    return s >= 0 && !seq_has_job[s] && seq_exp_idx[s] < 0;
  endfunction

  function automatic int free_slot();
    for (int s = 0; s < SeqSlots; s++) if (!seq_busy[s]) return s;
    return -1;
  endfunction

  function automatic int jobs_in_flight();
    int n;
    n = 0;
    for (int s = 0; s < SeqSlots; s++) n += int'(seq_busy[s]);
    return n;
  endfunction

  // a descriptor that ends a job lies in [lo, hi)
  function automatic bit job_end_in(int c, int lo, int hi);
    for (int j = lo; j < hi; j++) if (eoj_eff(c, j)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit runs_gemm(int c, int i);
    return fetch_state[c][i] == Good && !desc_bad[c][i] && desc_kind[c][i] == KindGemm
        && !skip_at[c][i];
  endfunction

  // build descriptor i of context c
  task automatic make_desc(int c, int i);
    logic [DESC_W-1:0] d;
    int kind, r, sem, debt;
    bit bad;
    int m, n, k, kc, mb, nb;
    bit out32;
    logic [31:0] w0;
    d = '0;
    for (int w = 0; w < 32; w++) d[32*w+:32] = $urandom;
    for (int w = 21; w < 32; w++) d[32*w+:32] = '0;
    bad = 1'b0;
    sem = 0;
    r   = urand(0, 99);
    if (r < 30) kind = KindGemm;
    else if (r < 50) kind = KindNop;
    else if (r < 70) kind = role_producer[c] ? KindSignal : KindWait;
    else if (r < 75) kind = KindBadType;
    else kind = KindGemm;

    // Producers near the end of their budget pay off every target still owed. The margin grows with
    // the debt, because a wait can raise the debt of all used semaphores at once.
    debt = 0;
    for (int q = 0; q < SemUsed; q++)
      if (owed[q] > signals_made[q]) debt += owed[q] - signals_made[q];
    if (role_producer[c] && target_count[c] - produced[c] <= debt + 8) begin
      for (int q = 0; q < SemUsed; q++) begin
        if (owed[q] > signals_made[q]) kind = KindSignal;
      end
    end

    w0 = '0;
    w0[7:0] = (kind == KindBadType) ? 8'(urand(4, 255)) : 8'(kind);
    w0[8+FLAG_END_OF_JOB] = (urand(0, 99) < 40);
    w0[8+FLAG_IRQ] = (urand(0, 99) < 30);
    w0[8+FLAG_FENCE] = (urand(0, 99) < 15);
    if (kind == KindBadType) bad = 1'b1;

    if (kind == KindGemm) begin
      m = urand(1, 300);
      n = urand(1, 300);
      k = urand(1, 256);
      kc = (urand(0, 1) == 0) ? 0 : urand(k, 400);
      mb = urand(1, 2);
      nb = urand(1, 2);
      out32 = urand(0, 1);
      w0[17:16] = FMT_INT8;
      w0[21:20] = FMT_INT8;
      w0[26:24] = out32 ? OUT_INT32 : OUT_INT8;
      w0[29:28] = SHAPE_FULL;
      w0[30] = urand(0, 1);
      w0[31] = urand(0, 1);
      case (urand(
          0, 19
      ))
        0: m = 0;
        1: n = 0;
        2: k = 0;
        3: mb = 0;
        4: nb = 0;
        5: w0[17:16] = 2'(urand(0, 3));
        6: w0[21:20] = 2'(urand(0, 3));
        7: w0[26:24] = 3'(urand(0, 7));
        8: w0[29:28] = 2'(urand(0, 3));
        9: if (k > 1) kc = urand(1, k - 1);
        10: begin
          w0[17:16] = FMT_INT4;
          w0[21:20] = FMT_INT4;
          if (k > 1) kc = urand(1, k - 1);
        end
        default: ;
      endcase
      if (m == 0 || n == 0 || k == 0 || mb == 0 || nb == 0) bad = 1'b1;
      if (!mode_allows(w0[17:16], w0[21:20], w0[26:24])) bad = 1'b1;
      if (w0[29:28] == 2'd3) bad = 1'b1;
      if (kc != 0 && kc < k && kc % 2 == 1
          && ((w0[17:16] == FMT_INT4 && !w0[30]) || (w0[21:20] == FMT_INT4 && w0[31])))
        bad = 1'b1;
      if (int'(ctx_cfg[c].win_base) + int'(ctx_cfg[c].win_lines) > HalfLines) bad = 1'b1;
      out32 = (w0[26:24] == OUT_INT32) || (w0[26:24] == OUT_FP32);
      if (!bad && !gemm_fits(
              mb,
              nb,
              k,
              kc,
              int'(w0[29:28]),
              w0[30],
              w0[31],
              out32 ? 4 : 1,
              int'(ctx_cfg[c].win_lines)
          ))
        bad = 1'b1;
      d[32*DW_MN+:32] = {16'(n), 16'(m)};
      d[32*DW_K+:32] = {16'(kc), 16'(k)};
      d[32*DW_BLOCK+:32] = {12'h0, 4'(urand(0, 15)), 8'(nb), 8'(mb)};
      for (int w = DW_A_HI; w <= DW_SCALE_HI; w += 1) begin
        if (w == DW_A_HI || w == DW_B_HI || w == DW_C_HI || w == DW_BIAS_HI || w == DW_SCALE_HI)
          d[32*w+:32] = {24'h0, 8'($urandom)};
      end
    end

    if (kind == KindSignal || kind == KindWait) begin
      sem = urand(0, SemUsed - 1);
      if (kind == KindSignal) begin
        for (int q = 0; q < SemUsed; q++) if (owed[q] > signals_made[q]) sem = q;
      end
      if (urand(0, 29) == 0 && !(kind == KindSignal && owed[sem] > signals_made[sem])) begin
        sem = urand(NumSem, 255);
        bad = 1'b1;
      end
      d[32*DW_SEM+:32] = {24'h0, 8'(sem)};
      if (kind == KindWait) begin
        // targets run ahead of the signals while producers still have budget
        int ahead;
        ahead = producers_busy() ? urand(0, 3) : 0;
        d[32*DW_SEM_TARGET+:32] = sem_base[sem%SemUsed] + 32'(signals_made[sem%SemUsed] + ahead);
        if (!bad && signals_made[sem] + ahead > owed[sem]) owed[sem] = signals_made[sem] + ahead;
      end
      if (kind == KindSignal && !bad) signals_made[sem]++;
    end

    d[32*0+:32] = w0;
    desc_raw[c][i] = d;
    desc_kind[c][i] = kind;
    desc_eoj[c][i] = w0[8+FLAG_END_OF_JOB];
    desc_irq[c][i] = w0[8+FLAG_IRQ];
    desc_fence[c][i] = w0[8+FLAG_FENCE];
    desc_bad[c][i] = bad;
    desc_sem[c][i] = sem;
    desc_target[c][i] = d[32*DW_SEM_TARGET+:32];
    fetch_state[c][i] = Unknown;
    gemm_state[c][i] = Unknown;

    // place it in its ring slot
    begin
      logic [ADDR_W-1:0] slot;
      int size;
      size = 1 << ctx_cfg[c].ring_log2;
      slot = ctx_cfg[c].ring_base + ADDR_W'(DESC_BYTES * (i % size));
      for (int b = 0; b < DESC_BEATS; b++) mem[slot+ADDR_W'(LINE_BYTES*b)] = d[LINE_W*b+:LINE_W];
    end
  endtask

  // walk the ring as far as the known outcomes allow
  task automatic ref_advance(int c);
    while (ref_pos[c] < produced[c]) begin
      int i;
      mar_status_e st;
      bit eoj;
      i = ref_pos[c];
      if (fetch_state[c][i] == Unknown) break;
      skip_at[c][i] = ref_skip[c];
      eoj = eoj_eff(c, i);
      if (ref_skip[c]) begin
        st = ST_SKIPPED;
      end else if (fetch_state[c][i] == Failed) begin
        st = ST_DMA_ERROR;
      end else if (desc_bad[c][i]) begin
        st = ST_DECODE_ERROR;
      end else if (desc_kind[c][i] == KindGemm) begin
        if (gemm_state[c][i] == Unknown) break;
        st = gemm_status[c][i];
      end else begin
        st = ST_OK;
      end
      exp_status[c][i] = st;
      ref_skip[c] = (st != ST_OK) && !eoj;
      ref_pos[c]++;
    end
  endtask

  task automatic reset_models();
    dma_q.delete();
    disp_active = 0;
    seq_dispatches = 0;
    for (int s = 0; s < SeqSlots; s++) begin
      seq_busy[s] = 0;
      seq_has_job[s] = 0;
      seq_abort_seen[s] = 0;
      seq_aborted[s] = 0;
      seq_budget[s] = 0;
      seq_drain[s] = 0;
    end
    resume_wr_due  = 0;
    resume_clr_due = 0;
    dma_abort_due  = -1;
    pre_last_ctx   = -1;
    pre_last_idx   = -1;
    stby_move_at   = 0;
    pre_valid_last = 0;
    stby_ctx_m     = -1;
    stby_idx_m     = -1;
    pre_req_ctx_m  = -1;
    pre_inflight   = 0;
    resp_rec_last  = 0;
    dma_err_last   = 0;
    head_ready_prev  = '0;
    head_ready_prev2 = '0;
    for (int c = 0; c < NumCtx; c++) begin
      produced[c] = 0;
      fetch_next[c] = 0;
      rec_next[c] = 0;
      resp_count[c] = 0;
      resp_prev[c] = 0;
      ref_pos[c] = 0;
      ref_skip[c] = 0;
      last_stamp[c] = '0;
      prod_idx[c] = '0;
      resume_model[c] = '0;
      ctx_resume[c] = '0;
      clr_due[c] = 0;
      ab_pend[c] = 0;
      bud_pend[c] = 0;
      bud_susp[c] = 0;
      bud_idx[c] = -1;
      bud_at[c] = -1;
      tail_until[c] = 0;
      tail_idx[c] = -1;
      abort_at[c] = -1;
      pre_req_at[c] = -1;
      eoj_scan[c] = 0;
      sr_susp[c] = 0;
      sr_idx[c] = -1;
      sr_cause_at[c] = -1;
      sr_done_due[c] = 0;
      for (int i = 0; i < MaxDesc; i++) begin
        sr_pulses[c][i] = 0;
        sr_pulse_at[c][i] = -1;
        sr_final[c][i] = 0;
        sr_at_done[c][i] = 0;
        suspends[c][i] = 0;
        rec_failed[c][i] = 0;
        fetch_done_at[c][i] = 0;
        gemm_done_at[c][i] = 0;
        skip_at[c][i] = 0;
      end
    end
    for (int s = 0; s < NumSem; s++) begin
      sem_model[s] = '0;
      signals_made[s] = 0;
      owed[s] = 0;
    end
  endtask

  task automatic setup_contexts(int per_ctx);
    for (int c = 0; c < NumCtx; c++) begin
      active[c] = (c % 3 == 0) || (c == NumCtx - 1) || (c == 1);
      role_producer[c] = (c % 2 == 1);
      enable_late[c] = (c == 3);
      target_count[c] = active[c] ? per_ctx : 0;
      ctx_cfg[c] = '0;
      ctx_cfg[c].enable = active[c] && !enable_late[c];
      ctx_cfg[c].ring_log2 = 4'(urand(1, 5));
      ctx_cfg[c].ring_base = {8'(urand(0, 255)), 25'($urandom), 7'h0};
      ctx_cfg[c].win_base = 13'(urand(0, 1000));
      ctx_cfg[c].win_lines = 14'(urand(3000, 7000));
      if (c == 6) ctx_cfg[c].win_lines = 14'(urand(300, 900));
      if (c == 9) begin
        ctx_cfg[c].win_base  = 13'd6000;
        ctx_cfg[c].win_lines = 14'd4000;
      end
    end
  endtask

  // Software abort of context c, with the descriptor it must hit where that is known from
  // outside. Returns whether the write was made.
  function automatic bit soft_abort(int c);
    int s;
    s = slot_of(c);
    if (!active[c] || ab_pend[c]) return 1'b0;
    // the descriptor of a dispatched job is known from the reference walk at its dispatch
    if (s >= 0 && !seq_has_job[s] && seq_exp_idx[s] < 0) return 1'b0;
    abort_valid = 1'b1;
    abort_ctx   = CTX_ID_W'(c);
    n_abort++;
    ab_cycle[c] = cycle;
    ab_must[c]  = 0;
    if (s >= 0) begin
      int i;
      i = seq_has_job[s] ? seq_idx[s] : seq_exp_idx[s];
      // A dispatched GEMM is hit, also when it belongs to the next job behind a record with
      // END_OF_JOB still being written. mar_top stops the sequencer once it holds the job.
      if (job_end_in(c, resp_count[c], i)) n_abort_eoj_running++;
      ab_pend[c] = 1;
      ab_must[c] = 1;
      ab_lo[c] = i;
      ab_hi[c] = i + 1;
      seq_aborted[s] = 1;
      if (!seq_has_job[s]) n_abort_taking++;
      if (seq_has_job[s]) begin
        seq_abort_seen[s] = 1;
        if (seq_done_at[s] > cycle + 8) seq_done_at[s] = cycle + urand(1, 8);
      end
      dma_abort_due = cycle + 1;
      dma_abort_due_ctx = c;
    end else if (rec_next[c] == produced[c]) begin
      n_abort_ignored++;
    end else if (job_end_in(c, resp_count[c], rec_next[c])) begin
      // the job's last record is being written
      n_abort_ignored++;
    end else begin
      ab_pend[c] = 1;
      ab_lo[c]   = rec_next[c];
      ab_hi[c]   = produced[c];
    end
    return 1'b1;
  endfunction

  // the suspended GEMM at the head of context c, else -1
  task automatic suspended_head(int c, output int i);
    i = -1;
    if (slot_of(c) >= 0) return;
    ref_advance(c);
    if (ref_pos[c] >= produced[c] || !runs_gemm(c, ref_pos[c])) return;
    if (gemm_state[c][ref_pos[c]] != Unknown || suspends[c][ref_pos[c]] == 0) return;
    i = ref_pos[c];
  endtask

  // a suspended GEMM that owes an overrun has been retired as BUDGET_ABORT
  task automatic resolve_budget(int c);
    if (bud_susp[c] && gemm_state[c][bud_idx[c]] == Unknown && slot_of(c) < 0) begin
      gemm_state[c][bud_idx[c]] = Good;
      gemm_status[c][bud_idx[c]] = ST_BUDGET_ABORT;
      gemm_done_at[c][bud_idx[c]] = bud_at[c] + 1;
    end
    bud_susp[c] = 0;
  endtask

  // A budget overrun of context c, with OVERRUN_ABORT. It is owed by a GEMM that is dispatched
  // or suspended, and ignored otherwise. A GEMM in a pool instance that still starts tiles is
  // stopped by mar_top, and one in a finishing instance runs on.
  task automatic overrun(int c);
    int s, i;
    overrun_valid = 1'b1;
    overrun_ctx = CTX_ID_W'(c);
    n_overrun++;
    s = slot_of(c);
    suspended_head(c, i);
    if (s >= 0 && (seq_has_job[s] || seq_exp_idx[s] >= 0)) begin
      bud_pend[c] = 1;
      bud_susp[c] = 0;
      bud_idx[c] = seq_has_job[s] ? seq_idx[s] : seq_exp_idx[s];
      bud_at[c] = cycle;
      n_bud_running++;
      if (!seq_drain[s]) begin
        seq_budget[s] = 1;
        n_bud_front++;
        if (seq_has_job[s] && seq_done_at[s] > cycle + 8) seq_done_at[s] = cycle + urand(1, 8);
      end
    end else if (i >= 0) begin
      bud_pend[c] = 1;
      bud_susp[c] = 1;
      bud_idx[c] = i;
      bud_at[c] = cycle;
      n_bud_suspended++;
    end else begin
      n_overrun_ignored++;
    end
  endtask

  // descriptor i of context c with a given kind and END_OF_JOB, no IRQ and no FENCE
  task automatic make_fixed(int c, int i, int kind, bit eoj);
    logic [ADDR_W-1:0] slot;
    do make_desc(c, i); while (desc_kind[c][i] != kind || desc_bad[c][i]);
    desc_raw[c][i][8+FLAG_END_OF_JOB] = eoj;
    desc_raw[c][i][8+FLAG_IRQ] = 1'b0;
    desc_raw[c][i][8+FLAG_FENCE] = 1'b0;
    desc_eoj[c][i] = eoj;
    desc_irq[c][i] = 1'b0;
    desc_fence[c][i] = 1'b0;
    slot = ctx_cfg[c].ring_base + ADDR_W'(DESC_BYTES * (i % (1 << ctx_cfg[c].ring_log2)));
    mem[slot] = desc_raw[c][i][LINE_W-1:0];
  endtask

  // the target of wait descriptor i of context c, in its ring slot as well
  task automatic set_target(int c, int i, logic [31:0] target);
    logic [ADDR_W-1:0] slot;
    desc_raw[c][i][32*DW_SEM_TARGET+:32] = target;
    desc_target[c][i] = target;
    slot = ctx_cfg[c].ring_base + ADDR_W'(DESC_BYTES * (i % (1 << ctx_cfg[c].ring_log2)));
    for (int b = 0; b < DESC_BEATS; b++) mem[slot+ADDR_W'(LINE_BYTES*b)] = desc_raw[c][i][LINE_W*b+:LINE_W];
  endtask

  // the held standby job is dropped, and its loads land within 200 cycles
  function automatic void drop_standby();
    if (stby_ctx_m < 0) return;
    tail_until[stby_ctx_m] = cycle + urand(1, 200);
    tail_idx[stby_ctx_m] = stby_idx_m;
    stby_ctx_m = -1;
    stby_idx_m = -1;
  endfunction

  // a standby read started within the last six cycles and its job is not yet offered
  function automatic bit pre_reading();
    return pre_inflight && !pre_valid && (cycle - pre_req_at[pre_req_ctx_m] <= 6);
  endfunction

  // drive one cycle of stimulus
  task automatic drive();
    time_now = MAX_TIME_W'(cycle);
    doorbell_valid = 1'b0;
    dma_done_valid = 1'b0;
    desc_beat_valid = 1'b0;
    done_valid = 1'b0;
    sem_wr_valid = 1'b0;
    dma_cmd_ready = directed || (urand(0, 99) < 70);
    job_ready = directed || (urand(0, 99) < 60);
    resp_rec_last = 0;
    dma_err_last = 0;
    abort_valid = 1'b0;
    overrun_valid = 1'b0;
    pre_ready = (urand(0, 99) < 50);
    for (int c = 0; c < NumCtx; c++) begin
      resp_prev[c]   = resp_count[c];
      sr_done_due[c] = 0;
    end

    // resume registers, where a clear wins over a write of the same cycle
    if (resume_wr_due) resume_model[resume_wr_ctx] = resume_wr_point;
    if (resume_clr_due) resume_model[resume_clr_ctx_m].valid = 1'b0;
    resume_wr_due = 0;
    resume_clr_due = 0;
    ctx_resume = resume_model;

    // standby moves now and then
    if (directed) begin
      standby_valid = 1'b0;
    end else if (urand(0, stby_abort_bias ? 7 : 39) == 0) begin
      int c;
      int ready[$];
      c = urand(0, NumCtx - 1);
      // the run that aborts standby jobs mostly names a context with a GEMM that can be offered
      if (stby_abort_bias) begin
        for (int h = 0; h < NumCtx; h++) begin
          if (ctx_head_ready[h] || (resume_model[h].valid && slot_of(h) < 0)) ready.push_back(h);
        end
        if (ready.size() > 0 && urand(0, 3) != 0) c = ready[urand(0, ready.size()-1)];
      end
      if (!standby_valid || int'(standby_ctx) != c) stby_move_at = cycle;
      standby_valid = (urand(0, 3) != 0);
      if (!standby_valid) stby_move_at = cycle;
      standby_ctx = CTX_ID_W'(c);
      if (standby_valid && c != stby_ctx_m && urand(0, 1) == 0) drop_standby();
    end

    // deadline flags change now and then
    if (urand(0, 49) == 0) deadline_passed[urand(0, NumCtx-1)] ^= 1'b1;
    deadline_hist[cycle] = deadline_passed;

    // late enable
    for (int c = 0; c < NumCtx; c++) begin
      if (enable_late[c] && cycle > phase_start + 3000) ctx_cfg[c].enable = 1'b1;
    end

    // software: new descriptors and a doorbell
    if (directed && dir_race != RaceNone) begin
      if (cycle == phase_start + 2) begin
        // the job under the ABORT, three GEMMs in the record case
        dir_bell_at = cycle;
        make_fixed(dir_ctx, 0, KindGemm, dir_race == RaceNextJob);
        if (dir_race == RaceRecord) begin
          make_fixed(dir_ctx, 1, KindGemm, 1'b0);
          make_fixed(dir_ctx, 2, KindGemm, 1'b1);
        end
        produced[dir_ctx] = (dir_race == RaceRecord) ? 3 : 1;
        prod_idx[dir_ctx] = RING_IDX_W'(produced[dir_ctx]);
        doorbell_valid = 1'b1;
        doorbell_ctx = CTX_ID_W'(dir_ctx);
      end else if (dir_race == RaceNextJob && dir_abort_at >= 0 && cycle == dir_abort_at + 1) begin
        // the next job is rung the cycle after the ABORT
        make_fixed(dir_ctx, 1, KindGemm, 1'b1);
        produced[dir_ctx] = 2;
        prod_idx[dir_ctx] = RING_IDX_W'(2);
        doorbell_valid = 1'b1;
        doorbell_ctx = CTX_ID_W'(dir_ctx);
      end
    end else if (directed && dir_wait_mode != WaitNone && cycle == phase_start + 2) begin
      // an optional NOP, the SEM_WAIT and a GEMM with END_OF_JOB, the counter and the target
      // 2^31 - 1 apart on the reached side or 2^31 apart on the other
      logic [31:0] base;
      dir_bell_at = cycle;
      dir_wait = dir_nop ? 1 : 0;
      if (dir_nop) make_fixed(dir_ctx, 0, KindNop, 1'b0);
      make_fixed(dir_ctx, dir_wait, KindWait, 1'b0);
      base = sem_base[desc_sem[dir_ctx][dir_wait]];
      if (dir_wait_mode == WaitStaysReached) begin
        set_target(dir_ctx, dir_wait, base - 32'h7fff_ffff);
        dir_sem_value = base - 32'h7fff_ffff;
      end else begin
        set_target(dir_ctx, dir_wait, base + 32'h8000_0000);
        dir_sem_value = base - 32'h1;
      end
      make_fixed(dir_ctx, dir_wait + 1, KindGemm, 1'b1);
      produced[dir_ctx] = dir_wait + 2;
      prod_idx[dir_ctx] = RING_IDX_W'(produced[dir_ctx]);
      doorbell_valid = 1'b1;
      doorbell_ctx = CTX_ID_W'(dir_ctx);
    end else if (directed && dir_budget) begin
      if (cycle == phase_start + 2) begin
        // a GEMM and a NOP with END_OF_JOB, and the next job's GEMM, where the suspend and abort
        // sweep also runs the first GEMM with END_OF_JOB
        dir_bell_at = cycle;
        if (dir_abort_sweep) dir_abort_at = cycle + dir_offset;
        else if (dir_abort_after == 1000) dir_overrun_at = cycle + dir_offset;
        make_fixed(dir_ctx, 0, KindGemm, dir_abort_sweep && dir_eoj0);
        make_fixed(dir_ctx, 1, KindNop, 1'b1);
        make_fixed(dir_ctx, 2, KindGemm, 1'b1);
        produced[dir_ctx] = 3;
        prod_idx[dir_ctx] = RING_IDX_W'(3);
        doorbell_valid = 1'b1;
        doorbell_ctx = CTX_ID_W'(dir_ctx);
      end
    end else if (directed && cycle == phase_start + 2) begin
      dir_bell_at = cycle;
      make_fixed(dir_ctx, 0, dir_kind0, dir_eoj0);
      if (dir_poll) set_target(dir_ctx, 0, sem_base[desc_sem[dir_ctx][0]] + 1);
      make_fixed(dir_ctx, 1, KindGemm, 1'b1);
      produced[dir_ctx] = 2;
      prod_idx[dir_ctx] = RING_IDX_W'(2);
      doorbell_valid = 1'b1;
      doorbell_ctx = CTX_ID_W'(dir_ctx);
    end else if (!directed && urand(0, 9) == 0) begin
      int c, n, size;
      c = urand(0, NumCtx - 1);
      size = 1 << ctx_cfg[c].ring_log2;
      if (active[c] && produced[c] < target_count[c]) begin
        n = urand(1, 4);
        for (int j = 0; j < n; j++) begin
          if (produced[c] < target_count[c] && produced[c] - resp_count[c] < size) begin
            make_desc(c, produced[c]);
            produced[c]++;
          end
        end
        prod_idx[c] = RING_IDX_W'(produced[c]);
        doorbell_valid = 1'b1;
        doorbell_ctx = CTX_ID_W'(c);
      end
    end

    // software write to a semaphore no descriptor uses
    if (directed && dir_poll) begin
      if (cycle == phase_start + 2 + dir_offset) begin
        dir_abort_at = cycle;
        sem_wr_valid = 1'b1;
        sem_wr_idx = SEM_ID_W'(desc_sem[dir_ctx][0]);
        sem_wr_value = desc_target[dir_ctx][0];
        sem_model[desc_sem[dir_ctx][0]] = sem_wr_value;
      end
    end else if (directed && dir_wait_mode != WaitNone) begin
      if (cycle == phase_start + 2 + dir_offset) begin
        dir_abort_at = cycle;
        sem_wr_valid = 1'b1;
        sem_wr_idx = SEM_ID_W'(desc_sem[dir_ctx][dir_wait]);
        sem_wr_value = dir_sem_value;
        sem_model[desc_sem[dir_ctx][dir_wait]] = sem_wr_value;
      end
    end else if (!directed && urand(0, sem_write_odds - 1) == 0) begin
      sem_wr_valid = 1'b1;
      sem_wr_idx = SEM_ID_W'(SemSoftware);
      sem_wr_value = $urandom;
      sem_model[SemSoftware] = sem_wr_value;
    end

    // scheduler: dispatch a ready head while the sequencer can take a job
    if (!disp_active && free_slot() >= 0 && !(dir_budget && cycle < dir_hold_until)
        && (directed || urand(0, stby_abort_bias ? 7 : 1) == 0)) begin
      int pick[$];
      logic [NumCtx-1:0] view;
      view = sched_lag ? head_ready_prev2 : ctx_head_ready;
      for (int c = 0; c < NumCtx; c++) if (view[c] && slot_of(c) < 0) pick.push_back(c);
      if (pick.size() > 0) begin
        disp_active  = 1;
        dispatch_ctx = CTX_ID_W'(pick[urand(0, pick.size()-1)]);
        disp_view_at = sched_lag ? cycle - 2 : cycle;
      end
    end
    dispatch_valid = disp_active;

    // the scheduler's registered view
    head_ready_prev2 = head_ready_prev;
    head_ready_prev  = ctx_head_ready;

    // Sequencer: report one job once its delay has passed, or suspend it and save a point. An
    // abort that came before the job was taken is not seen here, as in mar_seq.
    begin
      int ends[$];
      for (int s = 0; s < SeqSlots; s++) begin
        if (seq_has_job[s] && cycle >= seq_done_at[s]) ends.push_back(s);
      end
      if (ends.size() > 0) begin
        int s;
        bit suspend;
        s = ends[urand(0, ends.size()-1)];
        for (int o = 0; o < SeqSlots; o++) begin
          if (o != s && seq_busy[o] && seq_order[o] < seq_order[s]) n_done_reordered++;
        end
        // a job that the pool stops for an overrun ends, and in the directed overrun runs the first
        // run of descriptor 0 is preempted and finishes suspended, whatever overrun it meets
        if (dir_budget) suspend = seq_ctx[s] == dir_ctx && seq_idx[s] == 0 && suspends[dir_ctx][0] == 0;
        else suspend = !directed && !seq_abort_seen[s] && !seq_budget[s]
            && suspends[seq_ctx[s]][seq_idx[s]] < 4 && urand(0, 99) < 35;
        done_valid = 1'b1;
        done.ctx = CTX_ID_W'(seq_ctx[s]);
        done.suspended = suspend;
        if (suspend) begin
          done.status = ST_OK;
          suspends[seq_ctx[s]][seq_idx[s]]++;
          n_suspend++;
          resume_wr_due = 1;
          resume_wr_ctx = seq_ctx[s];
          resume_wr_point = '0;
          resume_wr_point.valid = 1'b1;
          resume_wr_point.desc_idx = RING_IDX_W'(seq_idx[s]);
          resume_wr_point.tile = DIM_W'($urandom);
          resume_wr_point.n_block = DIM_W'($urandom);
          resume_wr_point.m_block = DIM_W'($urandom);
          resume_wr_point.k_chunk = DIM_W'($urandom);
          resume_wr_point.m_tile = BLOCK_W'($urandom);
          resume_wr_point.n_tile = BLOCK_W'($urandom);
        end else begin
          done.status = seq_abort_seen[s] ? ST_SW_ABORT : seq_budget[s] ? ST_BUDGET_ABORT
              : seq_error[s] ? ST_DMA_ERROR : ST_OK;
          if (done.status == ST_DMA_ERROR && !seq_aborted[s]) dma_err_last = 1;
        end
        // An aborted job ends here even when the sequencer suspended it, and an ABORT wins over
        // an overrun. A job that owes an overrun and is suspended is retired as BUDGET_ABORT.
        if (!suspend || seq_aborted[s]) begin
          gemm_state[seq_ctx[s]][seq_idx[s]]   = Good;
          gemm_status[seq_ctx[s]][seq_idx[s]]  = seq_aborted[s] ? ST_SW_ABORT : done.status;
          gemm_done_at[seq_ctx[s]][seq_idx[s]] = cycle;
        end else if (bud_pend[seq_ctx[s]] && bud_idx[seq_ctx[s]] == seq_idx[s]) begin
          bud_susp[seq_ctx[s]] = 1;
          bud_at[seq_ctx[s]] = cycle;
          n_bud_drained++;
        end
        // a suspended done leaves the GEMM at the head unless an ABORT makes it final
        if (!suspend) begin
          sr_final[seq_ctx[s]][seq_idx[s]] = 1;
        end else if (seq_aborted[s]) begin
          sr_done_due[seq_ctx[s]] = 1;
          sr_done_idx[seq_ctx[s]] = seq_idx[s];
        end else begin
          sr_susp[seq_ctx[s]] = 1;
          sr_idx[seq_ctx[s]] = seq_idx[s];
          // an overrun owed from the run arms the head at once
          sr_cause_at[seq_ctx[s]] = bud_pend[seq_ctx[s]] && bud_idx[seq_ctx[s]] == seq_idx[s] ? cycle : -1;
        end
        if (dir_budget && seq_ctx[s] == dir_ctx && seq_idx[s] == 0) begin
          if (suspend) begin
            dir_susp_at = cycle;
            dir_hold_until = cycle + 30;
            // the ABORT sweep places its overrun in the suspended wait
            if (dir_abort_after != 1000) begin
              dir_overrun_at = cycle + 10;
              dir_abort_at = dir_overrun_at + dir_abort_after;
            end
          end else begin
            dir_final_at = cycle;
          end
        end
        if (directed && seq_ctx[s] == dir_ctx && seq_idx[s] == 0) dir_done_at = cycle;
        seq_has_job[s] = 0;
        seq_busy[s] = 0;
        seq_abort_seen[s] = 0;
        seq_aborted[s] = 0;
        seq_budget[s] = 0;
        seq_drain[s] = 0;
      end
    end

    // software abort of a context
    if (dir_budget) begin
      if (cycle == dir_abort_at) begin
        if (!soft_abort(dir_ctx)) fail("directed abort not sent");
      end
    end else if (directed) begin
      if (!dir_poll && dir_wait_mode == WaitNone && cycle == phase_start + 2 + dir_offset) begin
        dir_abort_at = cycle;
        if (!soft_abort(dir_ctx)) fail("directed abort not sent");
      end
    end else if (urand(0, abort_odds - 1) == 0) begin
      int c;
      int held[$];
      int busy[$];
      for (int h = 0; h < NumCtx; h++) begin
        if (resume_model[h].valid && slot_of(h) < 0) held.push_back(h);
      end
      for (int s = 0; s < SeqSlots; s++) if (seq_busy[s]) busy.push_back(seq_ctx[s]);
      c = urand(0, NumCtx - 1);
      if (held.size() > 0 && urand(0, 2) == 0) c = held[urand(0, held.size()-1)];
      else if (busy.size() > 0 && urand(0, 1) == 0) c = busy[urand(0, busy.size()-1)];
      void'(soft_abort(c));
    end else if (held_abort_bias && urand(0, 3) == 0) begin
      int held[$];
      for (int h = 0; h < NumCtx; h++) begin
        // a dispatch already offered would take the abort as a running one
        if (resume_model[h].valid && slot_of(h) < 0 && !ab_pend[h]
            && !(disp_active && int'(dispatch_ctx) == h))
          held.push_back(h);
      end
      if (held.size() > 0) void'(soft_abort(held[urand(0, held.size()-1)]));
    end else if (sched_lag && urand(0, 15) == 0) begin
      // an ABORT in the cycles between a head's readiness and the dispatch decided from it
      int fresh[$];
      for (int h = 0; h < NumCtx; h++) begin
        if (head_ready_prev[h] && !head_ready_prev2[h] && slot_of(h) < 0 && !ab_pend[h])
          fresh.push_back(h);
      end
      if (fresh.size() > 0) void'(soft_abort(fresh[urand(0, fresh.size()-1)]));
    end else if (stby_abort_bias && stby_ctx_m >= 0 && urand(0, 3) == 0) begin
      // an ABORT of the context whose standby job is held
      void'(soft_abort(stby_ctx_m));
    end else if (stby_abort_bias && pre_reading() && urand(0, 15) == 0) begin
      // an ABORT while the standby read of its context is in flight
      void'(soft_abort(pre_req_ctx_m));
    end

    // Budget overruns: in the directed runs at the swept cycle, else now and then for a context
    // with a GEMM in the sequencer or suspended, and for any context now and then. A context
    // whose abort is not yet resolved is left alone, since its head is not known from outside,
    // and so is one whose GEMM was dispatched while an abort was unresolved and has not reached
    // the sequencer yet, since that GEMM's descriptor is not known either.
    if (dir_budget) begin
      if (cycle == dir_overrun_at) overrun(dir_ctx);
    end else if (overrun_odds > 0) begin
      int c;
      int running[$];
      int held[$];
      for (int h = 0; h < NumCtx; h++) begin
        int i;
        suspended_head(h, i);
        if (!ab_pend[h] && !bud_pend[h] && !job_unknown(h) && slot_of(h) >= 0) running.push_back(h);
        if (!ab_pend[h] && !bud_pend[h] && i >= 0) held.push_back(h);
      end
      // a suspended GEMM waits only a few cycles for its next dispatch, so it is taken at once
      if (held.size() > 0 && urand(0, 3) == 0) begin
        overrun(held[urand(0, held.size()-1)]);
      end else if (urand(0, overrun_odds - 1) == 0) begin
        c = urand(0, NumCtx - 1);
        if (running.size() > 0 && urand(0, 7) != 0) c = running[urand(0, running.size()-1)];
        if (!ab_pend[c] && !bud_pend[c] && !job_unknown(c)) overrun(c);
      end
    end

    // the first ABORT or overrun that meets a suspended GEMM, which its retirement must follow
    for (int c = 0; c < NumCtx; c++) begin
      if (sr_susp[c] && sr_cause_at[c] < 0
          && ((abort_valid && int'(abort_ctx) == c) || (overrun_valid && int'(overrun_ctx) == c)))
        sr_cause_at[c] = cycle;
    end

    // Pool: an ABORT drops the standby job of its context, also one offered in its cycle, and a
    // job waits for the loads of a dropped standby job of its context.
    if (abort_valid) begin
      abort_at[int'(abort_ctx)] = cycle;
      if (pre_valid && pre_job.ctx == abort_ctx) pre_ready = 1'b1;
      if (pre_reading() && int'(abort_ctx) == pre_req_ctx_m) n_pre_void++;
      if (int'(abort_ctx) == stby_ctx_m) begin
        drop_standby();
        n_stby_abort++;
      end
    end
    if (job_valid && int'(job.ctx) == stby_ctx_m && int'(job.desc_idx) != stby_idx_m) drop_standby();
    // mar_top shows a context that owes an overrun to the pool as disabled
    if (stby_ctx_m >= 0 && ctx_overrun_owed[stby_ctx_m]) drop_standby();
    if (pre_valid && ctx_overrun_owed[int'(pre_job.ctx)]) pre_ready = 1'b1;
    if (job_valid && tail_until[int'(job.ctx)] > cycle) job_ready = 1'b0;
    for (int c = 0; c < NumCtx; c++) pool_ctx_busy[c] = (c == stby_ctx_m) || (tail_until[c] > cycle);

    // DMA: one descriptor beat and one done per cycle
    begin
      int beat_pick[$];
      int done_pick[$];
      for (int j = 0; j < dma_q.size(); j++) begin
        if (dma_q[j].ready_at <= cycle) begin
          if (!dma_q[j].record && dma_q[j].beats_sent < dma_q[j].beats_due) beat_pick.push_back(j);
          else done_pick.push_back(j);
        end
      end
      if (beat_pick.size() > 0) begin
        int j;
        logic [ADDR_W-1:0] line;
        j = directed ? beat_pick[0] : beat_pick[urand(0, beat_pick.size()-1)];
        line = ctx_cfg[dma_q[j].ctx].ring_base
            + ADDR_W'(DESC_BYTES * (dma_q[j].idx % (1 << ctx_cfg[dma_q[j].ctx].ring_log2)))
            + ADDR_W'(LINE_BYTES * dma_q[j].beats_sent);
        desc_beat_valid = 1'b1;
        desc_beat.tag = dma_q[j].tag;
        desc_beat.beat = 2'(dma_q[j].beats_sent);
        desc_beat.data = mem[line];
        dma_q[j].beats_sent++;
      end
      if (done_pick.size() > 0) begin
        int j, c;
        j = directed ? done_pick[0] : done_pick[urand(0, done_pick.size()-1)];
        c = dma_q[j].ctx;
        dma_done_valid = 1'b1;
        dma_done.tag = dma_q[j].tag;
        dma_done.error = dma_q[j].error;
        if (dma_q[j].error) dma_err_last = 1;
        if (dma_q[j].record) begin
          rec_failed[c][dma_q[j].idx] = dma_q[j].error;
          if (directed && c == dir_ctx && dma_q[j].idx == 0) dir_resp_at = cycle;
          resp_count[c]++;
          resp_rec_last = 1;
          resp_ctx_last = c;
        end else begin
          fetch_state[c][dma_q[j].idx]   = dma_q[j].error ? Failed : Good;
          fetch_done_at[c][dma_q[j].idx] = cycle;
        end
        dma_q.delete(j);
      end
    end
  endtask

  // check a record write against the reference
  task automatic check_record(mar_dma_cmd_t cmd);
    int c, i, size;
    mar_record_t rec;
    logic [ADDR_W-1:0] addr;
    c = int'(cmd.ctx);
    rec = mar_record_t'(cmd.imm);
    i = rec_next[c];
    size = 1 << ctx_cfg[c].ring_log2;
    addr = ctx_cfg[c].ring_base + ADDR_W'(DESC_BYTES * (i % size) + RECORD_OFFSET);
    if (rec.desc_idx != RING_IDX_W'(i))
      fail($sformatf("ctx %0d record index %0d, expected %0d", c, rec.desc_idx, i));
    if (i >= produced[c]) fail($sformatf("ctx %0d record for unsubmitted descriptor %0d", c, i));
    if (cmd.ext_addr != addr)
      fail($sformatf("ctx %0d record address %h, expected %h", c, cmd.ext_addr, addr));
    if (rec_next[c] != resp_count[c])
      fail($sformatf("ctx %0d record %0d issued before the previous response", c, i));
    // a suspended GEMM that owes an overrun has been retired without a dispatch
    if (bud_pend[c] && bud_idx[c] <= i) begin
      resolve_budget(c);
      bud_pend[c] = 0;
      bud_susp[c] = 0;
    end
    ref_advance(c);

    // An abort hits one descriptor of its window. A descriptor fetched after the abort, or a GEMM
    // that had not finished by then, cannot have been issued before it.
    if (ab_pend[c] && i >= ab_hi[c]) begin
      ab_pend[c] = 0;
      n_abort_ignored++;
    end
    if (ab_pend[c] && i >= ab_lo[c]) begin
      bit must;
      bit gemm_open;
      gemm_open = (ref_pos[c] <= i) || (runs_gemm(c, i) && gemm_done_at[c][i] > ab_cycle[c]);
      must = ab_must[c] || fetch_done_at[c][i] > ab_cycle[c] || gemm_open;
      if (rec.status == ST_SW_ABORT) begin
        exp_status[c][i] = ST_SW_ABORT;
        skip_at[c][i] = 0;
        ref_pos[c] = i + 1;
        ref_skip[c] = !eoj_eff(c, i);
        ab_pend[c] = 0;
        n_abort_hit++;
        if (ab_must[c]) n_abort_running++;
        else if (desc_kind[c][i] == KindGemm && suspends[c][i] > 0) n_abort_suspended++;
        else if (desc_kind[c][i] == KindWait) n_abort_wait++;
      end else if (must) begin
        fail($sformatf("ctx %0d record %0d status %0d, expected SW_ABORT", c, i, rec.status));
      end else if (eoj_eff(c, i)) begin
        ab_pend[c] = 0;
        n_abort_ignored++;
      end
    end

    // the point of a finished descriptor is dropped soon after
    if (resume_model[c].valid && int'(resume_model[c].desc_idx) == (i & 16'hffff)) begin
      clr_due[c] = cycle + 64;
      clr_idx[c] = i;
    end

    // its END_OF_JOB issue came first
    if (eoj_eff(c, i) && eoj_scan[c] <= i)
      fail($sformatf("ctx %0d record %0d of a job end without its END_OF_JOB issue", c, i));

    // A GEMM whose last done was suspended has been retired once without a final done, before
    // its record, and no other descriptor has.
    begin
      int want;
      want = (suspends[c][i] > 0 && !sr_final[c][i]) ? 1 : 0;
      if (sr_pulses[c][i] != want)
        fail($sformatf(
             "ctx %0d record %0d after %0d suspended retirements, expected %0d",
             c,
             i,
             sr_pulses[c][i],
             want
             ));
      else if (want == 1 && sr_pulse_at[c][i] >= cycle)
        fail($sformatf("ctx %0d suspended GEMM %0d retired in the cycle of its record", c, i));
      if (want == 1 && !sr_at_done[c][i]) begin
        if (rec.status == ST_BUDGET_ABORT) n_sr_budget++;
        else n_sr_abort++;
      end
      if (want == 0 && suspends[c][i] > 0) n_sr_redispatched++;
      if (sr_susp[c] && sr_idx[c] == i) sr_susp[c] = 0;
    end
    if (ref_pos[c] <= i) begin
      fail($sformatf("ctx %0d record %0d written before its outcome is known", c, i));
    end else if (rec.status != exp_status[c][i]) begin
      fail($sformatf(
           "ctx %0d record %0d status %0d, expected %0d (kind %0d)",
           c,
           i,
           rec.status,
           exp_status[c][i],
           desc_kind[c][i]
           ));
    end
    if (rec.timestamp > 32'(cycle) || rec.timestamp < last_stamp[c])
      fail($sformatf("ctx %0d record %0d timestamp %0d", c, i, rec.timestamp));
    else if (rec.deadline_miss != deadline_hist[int'(rec.timestamp)][c])
      fail($sformatf("ctx %0d record %0d deadline flag %0d", c, i, rec.deadline_miss));
    last_stamp[c] = rec.timestamp;
    n_status[rec.status]++;
    rec_seen[c][i] = mar_status_e'(rec.status);
    if (rec.status == ST_SW_ABORT && desc_kind[c][i] == KindSignal && fetch_state[c][i] == Good
        && !desc_bad[c][i])
      n_abort_signal++;
    if (suspends[c][i] > 0 && rec.status != ST_OK) n_resumed_failed++;

    // semaphores, counted in record order
    if (fetch_state[c][i] == Good && !desc_bad[c][i]) begin
      if (desc_kind[c][i] == KindSignal) sem_model[desc_sem[c][i]]++;
      if (desc_kind[c][i] == KindWait && rec.status == ST_OK) begin
        if (((sem_model[desc_sem[c][i]] - desc_target[c][i]) >> 31) != 0)
          fail($sformatf(
               "ctx %0d wait %0d released at %h below target %h",
               c,
               i,
               sem_model[desc_sem[c][i]],
               desc_target[c][i]
               ));
      end
    end
    rec_next[c]++;
  endtask

  // the saved point of this descriptor, else none
  function automatic mar_resume_t resume_of(int c, int i);
    if (resume_model[c].valid && int'(resume_model[c].desc_idx) == (i & 16'hffff))
      return resume_model[c];
    return '0;
  endfunction

  task automatic check_job(mar_gemm_t g);
    int c, i, s;
    c = int'(g.ctx);
    i = int'(g.desc_idx);
    n_gemm++;
    s = -1;
    for (int t = 0; t < SeqSlots; t++) if (seq_busy[t] && !seq_has_job[t]) s = t;
    if (s < 0 || seq_ctx[s] != c) begin
      fail($sformatf("ctx %0d job %0d without its dispatch", c, i));
      return;
    end
    if (seq_exp_idx[s] >= 0 && seq_exp_idx[s] != i)
      fail($sformatf("ctx %0d job %0d, dispatched head was %0d", c, i, seq_exp_idx[s]));
    ref_advance(c);
    // an abort not yet resolved stops the reference walk short of this descriptor
    if ((ref_pos[c] != i && !(ab_pend[c] && ref_pos[c] < i)) || desc_kind[c][i] != KindGemm
        || desc_bad[c][i] || gemm_state[c][i] != Unknown)
      fail($sformatf("ctx %0d job %0d should not execute (reference at %0d)", c, i, ref_pos[c]));
    check_fields(g, "job");
    if (g.resume != resume_of(c, i))
      fail($sformatf("ctx %0d job %0d resume point differs from RESUME", c, i));
    if (suspends[c][i] > 0 && !g.resume.valid)
      fail($sformatf("ctx %0d job %0d resumed without its point", c, i));
    if (g.resume.valid) n_resumed++;
    if (seq_aborted[s]) begin
      ab_lo[c] = i;
      ab_hi[c] = i + 1;
    end
    if (desc_fence[c][i] && int'(cons_idx[c]) != i)
      fail($sformatf("ctx %0d fenced job %0d started with consumer %0d", c, i, cons_idx[c]));
    seq_has_job[s] = 1;
    seq_idx[s] = i;
    if (directed && c == dir_ctx && i == 1) dir_disp_at = seq_disp_at[s];
    if (dir_budget && c == dir_ctx && i == 0) begin
      if (dir_first_disp < 0) dir_first_disp = seq_disp_at[s];
      dir_last_disp = seq_disp_at[s];
      dir_disp_count++;
    end
    if (directed && c == dir_ctx && i < 4) dir_disp_cyc[i] = seq_disp_at[s];
    if (directed) seq_done_at[s] = cycle + ((i == 0 || dir_race != RaceNone || dir_budget) ? 20 : 150);
    else seq_done_at[s] = cycle + urand(1, 60);
    if (seq_budget[s]) seq_done_at[s] = cycle + (directed ? 3 : urand(1, 8));
    seq_error[s] = !directed && (urand(0, 9) == 0);
  endtask

  // a standby job is a GEMM at its context's head that has not finished
  task automatic check_pre(mar_gemm_t g);
    int c, i;
    c = int'(g.ctx);
    i = int'(g.desc_idx);
    n_pre++;
    if (c >= NumCtx || i >= produced[c] || i < rec_next[c] || desc_kind[c][i] != KindGemm
        || desc_bad[c][i] || fetch_state[c][i] != Good || gemm_state[c][i] != Unknown)
      fail($sformatf("ctx %0d standby job %0d is not a waiting GEMM", c, i));
    check_fields(g, "standby job");
    if (g.resume != resume_of(c, i))
      fail($sformatf("ctx %0d standby job %0d resume point differs from RESUME", c, i));
    // The read of a standby job starts at most eight cycles before it is offered, and standby
    // must have moved since the read of the last one.
    if (c == pre_last_ctx && i == pre_last_idx && stby_move_at < pre_last_rise - 8)
      fail($sformatf("ctx %0d standby job %0d offered twice", c, i));
    pre_last_ctx  = c;
    pre_last_idx  = i;
    pre_last_rise = pre_rise_at;
  endtask

  task automatic check_fields(mar_gemm_t g, string what);
    int c, i;
    c = int'(g.ctx);
    i = int'(g.desc_idx);
    if (g.m != word_of(
            c, i, DW_MN
        ) [15:0] || g.n != word_of(
            c, i, DW_MN
        ) [31:16] || g.k != word_of(
            c, i, DW_K
        ) [15:0] || g.kc != word_of(
            c, i, DW_K
        ) [31:16] || g.mb != word_of(
            c, i, DW_BLOCK
        ) [7:0] || g.nb != word_of(
            c, i, DW_BLOCK
        ) [15:8] || g.relu != word_of(
            c, i, DW_BLOCK
        ) [16] || g.clamp_en != word_of(
            c, i, DW_BLOCK
        ) [19] || g.clamp_min != word_of(
            c, i, DW_CLAMP_MIN
        ) || g.clamp_max != word_of(
            c, i, DW_CLAMP_MAX
        ) || g.a_addr != {word_of(
            c, i, DW_A_HI
        ) [7:0], word_of(
            c, i, DW_A_LO
        )} || g.b_stride != word_of(
            c, i, DW_B_STRIDE
        ) || g.c_addr != {word_of(
            c, i, DW_C_HI
        ) [7:0], word_of(
            c, i, DW_C_LO
        )} || g.scale_addr != {word_of(
            c, i, DW_SCALE_HI
        ) [7:0], word_of(
            c, i, DW_SCALE_LO
        )} || g.fmt_out != mar_out_fmt_e'(word_of(
            c, i, DW_CTRL
        ) [26:24]) || g.trans_a != word_of(
            c, i, DW_CTRL
        ) [30] || g.trans_b != word_of(
            c, i, DW_CTRL
        ) [31] || g.win_base != ctx_cfg[c].win_base || g.win_lines != ctx_cfg[c].win_lines)
      fail($sformatf("ctx %0d %s %0d fields differ from the descriptor", c, what, i));
  endtask

  // observe the cycle after the drive has settled
  task automatic sample ();
    // descriptors C to P-1 are pending whatever ENABLE is, and a queued one is still pending
    for (int c = 0; c < NumCtx; c++) begin
      if (ctx_pending[c] !== (prod_idx[c] != cons_idx[c]))
        fail($sformatf("ctx %0d pending %b with producer %0d and consumer %0d", c, ctx_pending[c],
                       prod_idx[c], cons_idx[c]));
      if (ctx_queued[c] && !ctx_pending[c]) fail($sformatf("ctx %0d queued but not pending", c));
      if (ctx_head_ready[c] && !ctx_queued[c])
        fail($sformatf("ctx %0d head ready with nothing queued", c));
    end

    // a semaphore changed while the poll of a blocked wait was in flight
    if (dut.issue_valid && !dut.issue_go && (dut.sem_changed || dut.sem_changed_q)) n_poll_races++;
    if (dut.issue_valid && !dut.issue_go && dut.sem_changed) n_poll_race_now++;
    if (dut.issue_valid && !dut.issue_go && !dut.sem_changed && dut.sem_changed_q) n_poll_race_prev++;

    // A head wait whose counter has reached its target issues within two polls. A wake-up lost
    // to a change during a poll would wait for the next change of any semaphore.
    for (int c = 0; c < NumCtx; c++) begin
      logic [31:0] counter;
      counter = sem_value[int'(dut.head_q[c].sem)%NumSem];
      if (dut.head_valid_q[c] && dut.head_q[c].kind == mar_cmd_pkg::HEAD_WAIT && !dut.skip_q[c]
          && dut.head_go[c] && ((counter - dut.head_q[c].target) >> 31) == 0)
        wake_wait[c]++;
      else wake_wait[c] = 0;
      if (wake_wait[c] == WakeLimit)
        fail($sformatf("ctx %0d wait not issued on a reached semaphore", c));
    end

    // A context is blocked only by an unreached SEM_WAIT at its head in a job that has not
    // failed. The head is one of the next three descriptors without a record, and the blocked
    // view may follow a software write a cycle late.
    for (int c = 0; c < NumCtx; c++) begin
      bit cause;
      cause = 0;
      for (int i = rec_next[c]; i < rec_next[c] + 3 && i < produced[c]; i++) begin
        if (fetch_state[c][i] == Good && desc_kind[c][i] == KindWait && !desc_bad[c][i]
            && !(ref_pos[c] > i && skip_at[c][i])
            && (((sem_value[desc_sem[c][i]] - desc_target[c][i]) >> 31) != 0
            || ((sem_last[desc_sem[c][i]] - desc_target[c][i]) >> 31) != 0))
          cause = 1;
      end
      if (ctx_blocked[c] && !cause)
        fail($sformatf("ctx %0d blocked with no unreached SEM_WAIT among descriptors %0d to %0d", c,
                       rec_next[c], rec_next[c] + 2));
    end

    // The directed SEM_WAIT blocks while its counter is short of the target, once it can be the
    // head, and until it has its record. A write moves the blocked view at most a cycle late.
    if (directed && dir_wait_mode != WaitNone && dir_bell_at >= 0) begin
      int c, w;
      bit reached_now, reached_last, due;
      c = dir_ctx;
      w = dir_wait;
      reached_now = ((sem_value[desc_sem[c][w]] - desc_target[c][w]) >> 31) == 0;
      reached_last = ((sem_last[desc_sem[c][w]] - desc_target[c][w]) >> 31) == 0;
      due = fetch_state[c][w] == Good && cycle >= fetch_done_at[c][w] + HeadLimit
          && rec_next[c] <= w && (w == 0 || (dir_rec_at >= 0 && cycle >= dir_rec_at + HeadLimit));
      if (ctx_blocked[c] && reached_now && reached_last)
        fail($sformatf("ctx %0d blocked on a reached SEM_WAIT, counter %h, target %h", c,
                       sem_value[desc_sem[c][w]], desc_target[c][w]));
      if (!ctx_blocked[c] && !reached_now && !reached_last && (due || dir_blocked_seen))
        fail($sformatf("ctx %0d not blocked by its unreached SEM_WAIT, counter %h, target %h", c,
                       sem_value[desc_sem[c][w]], desc_target[c][w]));
      if (ctx_blocked[c]) dir_blocked_seen = 1;
      // the cycle the wait is loaded as the head, seen inside the unit
      if (dir_load_at < 0 && dut.head_valid_q[c] && dut.head_q[c].kind == mar_cmd_pkg::HEAD_WAIT)
        dir_load_at = cycle;
    end
    sem_last = sem_value;

    // A suspended GEMM that owes an overrun is offered neither for dispatch nor as a standby job
    // from the cycle after the overrun, and only a context with such a GEMM owes one.
    for (int c = 0; c < NumCtx; c++) begin
      if (bud_susp[c] && !ab_pend[c] && cycle > bud_at[c] && ctx_head_ready[c])
        fail($sformatf("ctx %0d head ready while its suspended GEMM %0d owes an overrun", c, bud_idx[c]));
      if (ctx_overrun_owed[c] && !bud_pend[c] && !ab_pend[c])
        fail($sformatf("ctx %0d owes an overrun without a GEMM that took one", c));
    end
    if (dut.pre_req_valid && dut.pre_req_ready && ctx_overrun_owed[int'(dut.stby_ctx)])
      fail($sformatf("ctx %0d standby read while it owes an overrun", dut.stby_ctx));

    // Suspended retirements. A done that an ABORT makes final retires its suspended GEMM in the
    // done's cycle. Any other pulse is the local issue of the suspended GEMM at the head, after
    // the ABORT or overrun that armed it, never beside a dispatch offer or a done of its context,
    // and in the cycle of its END_OF_JOB issue when it has the flag.
    for (int c = 0; c < NumCtx; c++) begin
      int i;
      if (sr_done_due[c]) begin
        i = sr_done_idx[c];
        if (!ctx_susp_retire[c]) begin
          fail($sformatf("ctx %0d GEMM %0d not retired at its suspended done after an ABORT", c, i
               ));
        end else begin
          sr_pulses[c][i]++;
          sr_pulse_at[c][i] = cycle;
          sr_at_done[c][i]  = 1;
          n_sr_done++;
        end
      end else if (ctx_susp_retire[c]) begin
        i = sr_idx[c];
        if (done_valid && int'(done.ctx) == c && done.suspended) begin
          fail($sformatf("ctx %0d suspended retirement at a suspended done that keeps the head", c
               ));
        end else if (done_valid && int'(done.ctx) == c) begin
          fail($sformatf("ctx %0d suspended retirement at a final done", c));
        end else if (!sr_susp[c]) begin
          fail($sformatf("ctx %0d suspended retirement without a suspended GEMM at the head", c));
        end else begin
          if (sr_cause_at[c] < 0 || cycle <= sr_cause_at[c])
            fail($sformatf("ctx %0d suspended GEMM %0d retired before an ABORT or overrun", c, i));
          if (dispatch_valid && int'(dispatch_ctx) == c)
            fail($sformatf("ctx %0d suspended GEMM %0d retired beside its dispatch offer", c, i));
          if (eoj_eff(c, i) && !ctx_issue_eoj[c])
            fail($sformatf(
                 "ctx %0d suspended GEMM %0d retired apart from its END_OF_JOB issue", c, i));
          if (eoj_eff(c, i) && ctx_issue_eoj[c]) n_sr_eoj++;
          sr_pulses[c][i]++;
          sr_pulse_at[c][i] = cycle;
          sr_susp[c] = 0;
        end
      end else if (sr_susp[c] && ctx_issue_eoj[c]) begin
        fail($sformatf(
             "ctx %0d END_OF_JOB issued while GEMM %0d is suspended and not retired", c, sr_idx[c]
             ));
        sr_susp[c] = 0;
      end
    end

    // DMA command port
    if (dma_cmd_valid && dma_cmd_ready) begin
      dma_item_t it;
      mar_record_t rec;
      int c;
      c = int'(dma_cmd.ctx);
      it.record = (dma_cmd.op == DMA_RECORD);
      it.tag = dma_cmd.tag;
      it.ctx = c;
      if (directed) it.ready_at = cycle + ((dma_cmd.op == DMA_RECORD) ? 40 : 4);
      else it.ready_at = cycle + ((urand(0, 9) == 0) ? urand(100, 220) : urand(2, 40));
      it.beats_sent = 0;
      it.beats_due = DESC_BEATS;
      it.error = 0;
      if (c >= NumCtx || !ctx_cfg[c].enable && dma_cmd.op == DMA_DESC)
        fail($sformatf("fetch for disabled or unknown context %0d", c));
      if (dma_cmd.op == DMA_DESC) begin
        int size;
        logic [ADDR_W-1:0] addr;
        size = 1 << ctx_cfg[c].ring_log2;
        addr = ctx_cfg[c].ring_base + ADDR_W'(DESC_BYTES * (fetch_next[c] % size));
        if (dma_cmd.ext_addr != addr)
          fail($sformatf("ctx %0d fetch address %h, expected %h", c, dma_cmd.ext_addr, addr));
        if (fetch_next[c] >= produced[c])
          fail($sformatf("ctx %0d fetch of unsubmitted descriptor", c));
        it.idx = fetch_next[c];
        fetch_next[c]++;
        // a signal lost to a fetch error could leave a waiter blocked for good
        if (!directed && urand(0, 29) == 0 && desc_kind[c][it.idx] != KindSignal) begin
          it.error = 1;
          it.beats_due = urand(0, DESC_BEATS);
          n_fetch_err++;
        end
      end else if (dma_cmd.op == DMA_RECORD) begin
        it.idx = rec_next[c];
        // the record frees the operands, so no load of the descriptor may still be running
        if (c == stby_ctx_m && it.idx == stby_idx_m)
          fail($sformatf("ctx %0d record %0d issued while its standby job is held", c, it.idx));
        if (tail_until[c] > cycle && tail_idx[c] == it.idx)
          fail($sformatf("ctx %0d record %0d issued %0d cycles before the loads of its dropped standby job end",
                         c, it.idx, tail_until[c] - cycle));
        rec = mar_record_t'(dma_cmd.imm);
        if (tail_idx[c] == it.idx && rec.status == ST_SW_ABORT) n_tail_record++;
        check_record(dma_cmd);
        if (directed && c == dir_ctx && it.idx == 0) dir_rec_at = cycle;
        if (!directed && urand(0, 29) == 0) begin
          it.error = 1;
          n_rec_err++;
        end
      end else begin
        fail("unexpected DMA operation");
      end
      dma_q.push_back(it);
      if (dma_q.size() > max_outstanding) max_outstanding = dma_q.size();
    end

    // a dispatch that meets an armed head, and a local issue it drops
    if (dispatch_valid && dispatch_ready && dut.abort_arm_q[int'(dispatch_ctx)]) n_armed_dispatch++;
    if (dut.issue_drop != '0) n_issue_drop++;
    if (dut.issue_drop != '0 && dispatch_valid && !dispatch_ready) n_drop_waiting++;

    // dispatch and job hand-off
    if (dispatch_valid && dispatch_ready) begin
      int s, c;
      c = int'(dispatch_ctx);
      s = free_slot();
      disp_active = 0;
      // a suspended GEMM dispatched again ends at a done of its new run
      sr_susp[c] = 0;
      if (s < 0 || slot_of(c) >= 0) begin
        fail($sformatf("ctx %0d dispatched with the sequencer full or holding the context", c));
      end else begin
        seq_busy[s] = 1;
        seq_ctx[s] = c;
        seq_has_job[s] = 0;
        seq_budget[s] = 0;
        seq_order[s] = seq_dispatches++;
        // A suspended GEMM that owes an overrun is dispatched only by a decision taken from a view
        // of ctx_head_ready no later than the overrun's cycle, and mar_top then stops the job,
        // which it sees from ctx_overrun_owed after the overrun's cycle. A later decision finds
        // the GEMM retired and dispatches a later descriptor, and the job check tells them apart.
        if (bud_susp[c]) begin
          if (disp_view_at <= bud_at[c]) begin
            if (cycle > bud_at[c] && !ctx_overrun_owed[c])
              fail($sformatf("ctx %0d GEMM %0d dispatched after its overrun without owing it", c,
                             bud_idx[c]));
            bud_susp[c] = 0;
            seq_budget[s] = 1;
            n_bud_raced++;
          end else begin
            resolve_budget(c);
          end
        end
        ref_advance(c);
        seq_exp_idx[s] = ab_pend[c] ? -1 : ref_pos[c];
        seq_disp_at[s] = cycle;
        if (!seq_budget[s]) begin
          seq_drain[s] = dir_budget ? (c == dir_ctx && seq_exp_idx[s] == 0 && suspends[c][0] == 0)
              : (urand(0, 1) == 0);
        end
        // an overrun in the dispatch cycle is owed by the dispatched GEMM, and mar_top stops it
        if (overrun_valid && int'(overrun_ctx) == c && !bud_pend[c] && seq_exp_idx[s] >= 0) begin
          bud_pend[c] = 1;
          bud_idx[c] = seq_exp_idx[s];
          bud_at[c] = cycle;
          seq_budget[s] = 1;
          seq_drain[s] = 0;
          n_overrun_ignored--;
          n_bud_running++;
        end
        if (jobs_in_flight() == SeqSlots) n_two_jobs++;
        // an ABORT in the dispatch cycle hits the GEMM, also behind an END_OF_JOB record
        if (abort_valid && int'(abort_ctx) == c && ab_cycle[c] == cycle && !ab_pend[c]) begin
          if (job_end_in(c, resp_count[c], seq_exp_idx[s])) n_abort_eoj_running++;
          n_abort_ignored--;
          ab_pend[c] = 1;
          ab_must[c] = 1;
          ab_lo[c] = seq_exp_idx[s];
          ab_hi[c] = seq_exp_idx[s] + 1;
          seq_aborted[s] = 1;
          n_abort_taking++;
          dma_abort_due = cycle + 1;
          dma_abort_due_ctx = c;
        end
      end
    end
    if (job_valid && job_ready) check_job(job);
    if (pre_valid && !pre_valid_last) pre_rise_at = cycle;
    pre_valid_last = pre_valid;
    if (pre_valid && pre_ready) check_pre(pre_job);

    // standby reads and the pool model
    if (dut.pre_req_valid && dut.pre_req_ready) begin
      pre_req_ctx_m = int'(dut.stby_ctx);
      pre_req_at[pre_req_ctx_m] = cycle;
      pre_inflight = 1;
    end else if (pre_valid) begin
      pre_inflight = 0;
    end
    if (pre_valid && pre_req_at[int'(pre_job.ctx)] >= 0 && abort_at[int'(pre_job.ctx)] < cycle
        && abort_at[int'(pre_job.ctx)] >= pre_req_at[int'(pre_job.ctx)])
      fail($sformatf("ctx %0d standby job %0d offered after an ABORT during its read", pre_job.ctx,
                     pre_job.desc_idx));
    // the pool discards an offer of an aborted context and of one whose job it has
    if (pre_valid && pre_ready && !(abort_valid && abort_ctx == pre_job.ctx)
        && !ctx_overrun_owed[int'(pre_job.ctx)]
        && !(job_valid && job.ctx == pre_job.ctx)
        && !(slot_of(int'(pre_job.ctx)) >= 0 && seq_has_job[slot_of(int'(pre_job.ctx))])) begin
      drop_standby();
      stby_ctx_m = int'(pre_job.ctx);
      stby_idx_m = int'(pre_job.desc_idx);
    end
    if (job_valid && job_ready && int'(job.ctx) == stby_ctx_m) begin
      stby_ctx_m = -1;
      stby_idx_m = -1;
    end

    // resume clears, never of a point whose descriptor is still suspended
    if (resume_clr_valid) begin
      int c, i;
      c = int'(resume_clr_ctx);
      i = int'(resume_model[c].desc_idx);
      n_clr++;
      resume_clr_due   = 1;
      resume_clr_ctx_m = c;
      if (resume_model[c].valid && gemm_state[c][i] == Unknown && !ab_pend[c]
          && !(bud_pend[c] && bud_idx[c] == i))
        fail($sformatf("ctx %0d resume point of %0d cleared while suspended", c, i));
    end
    for (int c = 0; c < NumCtx; c++) begin
      if (clr_due[c] != 0 && cycle > clr_due[c]) begin
        if (resume_model[c].valid && int'(resume_model[c].desc_idx) == (clr_idx[c] & 16'hffff))
          fail($sformatf("ctx %0d resume point of retired %0d still valid", c, clr_idx[c]));
        clr_due[c] = 0;
      end
    end

    // DMA aborts follow an abort of the running context
    if (dma_abort_valid) begin
      int c;
      c = int'(dma_abort_ctx);
      n_dma_abort++;
      if (!(dma_abort_due == cycle && c == dma_abort_due_ctx) && !(slot_of(
              c
          ) >= 0 && ab_pend[c] && ab_cycle[c] < cycle))
        fail($sformatf("DMA abort of ctx %0d, which has no running aborted job", dma_abort_ctx));
      // mar_top stops the job with it, also one dispatched onto an armed head
      if (slot_of(c) >= 0 && !seq_aborted[slot_of(c)]) begin
        int s;
        s = slot_of(c);
        seq_aborted[s] = 1;
        if (seq_has_job[s]) begin
          seq_abort_seen[s] = 1;
          if (seq_done_at[s] > cycle + 8) seq_done_at[s] = cycle + urand(1, 8);
        end
      end
    end
    if (dma_abort_due == cycle && !(dma_abort_valid && int'(dma_abort_ctx) == dma_abort_due_ctx))
      fail($sformatf("no DMA abort for running ctx %0d", dma_abort_due_ctx));

    // END_OF_JOB issues come once per job, in ring order, and a GEMM's at its last done
    for (int c = 0; c < NumCtx; c++) begin
      if (ctx_issue_eoj[c]) begin
        int j;
        // the job's end retires a suspended GEMM that owes an overrun
        resolve_budget(c);
        j = eoj_scan[c];
        while (j < produced[c] && fetch_state[c][j] != Unknown && !eoj_eff(c, j)) j++;
        if (j >= produced[c] || fetch_state[c][j] == Unknown) begin
          fail($sformatf("ctx %0d END_OF_JOB issue with no job end pending", c));
        end else begin
          bit held;
          if (j < rec_next[c])
            fail($sformatf("ctx %0d END_OF_JOB issue of %0d after its record", c, j));
          held = (slot_of(c) >= 0) || (suspends[c][j] > 0 && !ab_pend[c]);
          if (desc_kind[c][j] == KindGemm && gemm_state[c][j] == Unknown && held)
            fail($sformatf("ctx %0d END_OF_JOB issue of %0d before its last done", c, j));
          eoj_scan[c] = j + 1;
        end
      end
    end

    // consumer indices follow record responses
    for (int c = 0; c < NumCtx; c++) begin
      if (int'(cons_idx[c]) != (resp_prev[c] & 16'hffff))
        fail($sformatf("ctx %0d consumer %0d, expected %0d", c, cons_idx[c], resp_prev[c]));
    end

    // retirement events follow the previous cycle's response
    if (retire_valid != resp_rec_prev_q) fail("retire pulse without a record response");
    if (retire_valid) begin
      int c, i;
      bit eoj, irq;
      c   = int'(retire_ctx);
      i   = resp_prev[c] - 1;
      eoj = (fetch_state[c][i] == Failed) ? 1'b1 : desc_eoj[c][i];
      irq = (fetch_state[c][i] == Failed) ? 1'b1 : desc_irq[c][i];
      if (c != resp_ctx_prev_q) fail("retire for the wrong context");
      if (retire_end_of_job != eoj) fail($sformatf("ctx %0d retire %0d end-of-job flag", c, i));
      if (irq_set_valid != irq || (irq && irq_set_ctx != retire_ctx))
        fail($sformatf("ctx %0d retire %0d interrupt event", c, i));
      // a record write that failed leaves DMA_ERROR in STATUS whatever the record said
      if (ctx_last_status[c] != (rec_failed[c][i] ? ST_DMA_ERROR : exp_status[c][i]))
        fail($sformatf("ctx %0d last status %0d after record %0d", c, ctx_last_status[c], i));
      if (rec_failed[c][i]) n_rec_err_retired++;
      if (irq) n_irq++;
    end else if (irq_set_valid) begin
      fail("interrupt without retirement");
    end

    if (err_set[ERR_DMA] != dma_err_prev_q) fail("DMA error pulse mismatch");
    if (err_set[ERR_DECODE]) n_decode_pulses++;
    n_blocked_cycles += $countones(ctx_blocked);

    if (sem_value[SemSoftware] != sem_model[SemSoftware] && !sem_wr_valid && cycle > 2)
      fail("software semaphore value");
  endtask

  bit resp_rec_prev_q;
  int resp_ctx_prev_q;
  bit dma_err_prev_q;

  task automatic run_phase(int per_ctx, int limit, int cut_at);
    int done_at;
    setup_contexts(per_ctx);
    if (directed) begin
      for (int c = 0; c < NumCtx; c++) begin
        active[c] = (c == dir_ctx);
        enable_late[c] = 0;
        target_count[c] = active[c] ? dir_count : 0;
        ctx_cfg[c].enable = active[c];
        // the ring holds the three descriptors of the record race, of a NOP and a wait and of
        // the overrun runs
        if ((dir_count > 2 || dir_budget) && ctx_cfg[c].ring_log2 < 2) ctx_cfg[c].ring_log2 = 4'd2;
      end
    end
    for (int s = 0; s < NumSem; s++) begin
      sem_base[s] = (s == 1) ? 32'hffff_fff8 : $urandom;
    end
    reset_models();
    for (int s = 0; s < NumSem; s++) sem_model[s] = '0;

    // program the used semaphores with a software write each
    for (int s = 0; s < SemUsed; s++) begin
      @(negedge clk);
      cycle++;
      sem_wr_valid = 1'b1;
      sem_wr_idx   = SEM_ID_W'(s);
      sem_wr_value = sem_base[s];
      sem_model[s] = sem_base[s];
    end
    @(negedge clk);
    sem_wr_valid = 1'b0;

    done_at = -1;
    phase_start = cycle;
    n_decode_pulses = 0;
    for (int s = 0; s < 8; s++) n_status[s] = 0;
    for (int t = 0; t < limit; t++) begin
      bit all_done;
      @(negedge clk);
      cycle++;
      resp_rec_prev_q = resp_rec_last;
      resp_ctx_prev_q = resp_ctx_last;
      dma_err_prev_q  = dma_err_last;
      drive();
      #1;
      sample ();
      if (cut_at >= 0 && t == cut_at) return;
      all_done = 1;
      for (int c = 0; c < NumCtx; c++) begin
        if (resp_count[c] != target_count[c]) all_done = 0;
      end
      if (all_done && done_at < 0) done_at = t;
      if (done_at >= 0 && t > done_at + 20) begin
        if (!idle) fail("not idle after the last record");
        if (ctx_pending != '0) fail("pending work after the last record");
        for (int c = 0; c < NumCtx; c++) begin
          if (resume_model[c].valid) fail($sformatf("ctx %0d resume point left valid", c));
        end
        return;
      end
    end
    fail("watchdog: records missing at the cycle limit");
    for (int c = 0; c < NumCtx; c++) begin
      if (resp_count[c] != target_count[c])
        $display(
            "  ctx %0d: %0d of %0d records, fetched %0d, ref at %0d, cons %0d, pending %b head %b blocked %b",
            c,
            resp_count[c],
            target_count[c],
            fetch_next[c],
            ref_pos[c],
            cons_idx[c],
            ctx_pending[c],
            ctx_head_ready[c],
            ctx_blocked[c]
        );
      if (ctx_blocked[c])
        $display(
            "  ctx %0d waits on semaphore %0d for %h, counter %h, signals made %0d, owed %0d",
            c,
            dut.head_q[c].sem,
            dut.head_q[c].target,
            sem_value[int'(dut.head_q[c].sem)],
            signals_made[int'(dut.head_q[c].sem)],
            owed[int'(dut.head_q[c].sem)]
        );
    end
    for (int c = 0; c < NumCtx; c++)
      if (active[c] && role_producer[c])
        $display(
            "  producer %0d made %0d of %0d, %0d records",
            c,
            produced[c],
            target_count[c],
            resp_count[c]
        );
  endtask

  // Directed: descriptor 0 (a GEMM, NOP or SEM_SIGNAL, with or without END_OF_JOB) and a GEMM
  // with END_OF_JOB behind it, the second running through the record of the first. One ABORT per
  // run, a cycle later in every run, until it lands after the record response of descriptor 0.
  task automatic run_abort_sweep(int kind0, bit eoj0);
    int first, span, covered, at_dispatch, life_hit, life_ignored;
    bit gemm0;
    mar_status_e exp0, exp1;
    directed     = 1;
    dir_ctx      = 5;
    dir_kind0    = kind0;
    dir_eoj0     = eoj0;
    gemm0        = (kind0 == KindGemm);
    covered      = 0;
    span         = -1;
    at_dispatch  = 0;
    life_hit     = 0;
    life_ignored = 0;
    for (dir_offset = 0; dir_offset < 400; dir_offset++) begin
      dir_abort_at = -1;
      dir_done_at  = -1;
      dir_rec_at   = -1;
      dir_resp_at  = -1;
      dir_disp_at  = -1;
      apply_reset(3);
      run_phase(2, 5000, -1);
      // a GEMM aborted before its dispatch never runs and issues locally
      first = (gemm0 && dir_done_at >= 0) ? dir_done_at : dir_rec_at;
      if (dir_abort_at < 0 || first < 0 || dir_resp_at < 0) begin
        fail($sformatf("directed abort run %0d did not reach the record response", dir_offset));
        break;
      end

      // the descriptor the ABORT may still hit, from the specification
      if (dir_abort_at >= first && dir_abort_at <= dir_resp_at) begin
        covered++;
        span = dir_resp_at - first + 1;
        if (dir_abort_at == dir_disp_at) at_dispatch++;
      end
      if (dir_disp_at >= 0 && dir_abort_at >= dir_disp_at) begin
        // descriptor 1 is dispatched and has no record, so it is hit
        exp0 = ST_OK;
        exp1 = ST_SW_ABORT;
        if (eoj0 && dir_abort_at <= dir_resp_at) life_hit++;
      end else if (dir_abort_at < first) begin
        // a NOP may issue before the abort without a sign outside, so either outcome holds
        exp0 = (!gemm0 && rec_seen[dir_ctx][0] == ST_OK) ? ST_OK : ST_SW_ABORT;
        if (exp0 == ST_SW_ABORT) exp1 = eoj0 ? ST_OK : ST_SKIPPED;
        else exp1 = eoj0 ? ST_OK : ST_SW_ABORT;
      end else if (dir_abort_at <= dir_resp_at) begin
        exp0 = ST_OK;
        exp1 = eoj0 ? ST_OK : ST_SW_ABORT;
        if (eoj0) life_ignored++;
      end else begin
        exp0 = ST_OK;
        exp1 = ST_SW_ABORT;
      end
      if (rec_seen[dir_ctx][0] != exp0 || rec_seen[dir_ctx][1] != exp1)
        fail($sformatf(
             "abort %0d cycles after the doorbell (record %0d to %0d): statuses %0d %0d, expected %0d %0d",
             dir_offset,
             first - dir_bell_at,
             dir_resp_at - dir_bell_at,
             rec_seen[dir_ctx][0],
             rec_seen[dir_ctx][1],
             exp0,
             exp1
             ));
      // a signal adds one whatever its status
      if (kind0 == KindSignal && sem_value[desc_sem[dir_ctx][0]] != sem_base[desc_sem[dir_ctx][0]] + 1)
        fail($sformatf(
             "signal with status %0d left semaphore %0d at %h",
             rec_seen[dir_ctx][0],
             desc_sem[dir_ctx][0],
             sem_value[desc_sem[dir_ctx][0]]
             ));
      if (dir_abort_at > dir_resp_at + 1) break;
    end
    if (span <= 0 || covered != span)
      fail($sformatf("abort sweep covered %0d of %0d cycles of the record's life", covered, span));
    // descriptor 1 is dispatched while the record is written, and one ABORT lands in that cycle
    if (at_dispatch != 1)
      fail("no ABORT in the dispatch cycle of descriptor 1 within the record's life");
    // behind an END_OF_JOB record, an ABORT is ignored before that dispatch and hits it after
    if (eoj0 && (life_hit == 0 || life_ignored == 0))
      fail($sformatf(
           "END_OF_JOB record: %0d ABORTs hit descriptor 1 and %0d were ignored",
           life_hit,
           life_ignored
           ));
    $display(
        "abort sweep kind=%0d eoj=%0d: %0d runs, %0d in the record's life (%0d hit, %0d ignored)",
        kind0, eoj0, dir_offset + 1, covered, life_hit, life_ignored);
    directed = 0;
  endtask

  // Directed: an ABORT a cycle later in every run, across the dispatch of a GEMM, with the
  // scheduler deciding from its registered view of ctx_head_ready. RaceNextJob has one GEMM with
  // END_OF_JOB and rings the next job's GEMM the cycle after the ABORT. RaceRecord has a job of
  // three GEMMs, and the second is dispatched while the record of the first is written. The
  // ABORT hits the first GEMM not done by its cycle, and the rest of that job is SKIPPED.
  task automatic run_abort_race_sweep(int race);
    int raced, hit, job_len;
    int lagged[3];
    int in_record;
    mar_status_e exp_st[3];
    directed  = 1;
    dir_race  = race;
    dir_ctx   = 7;
    dir_count = (race == RaceRecord) ? 3 : 2;
    raced     = (race == RaceRecord) ? 1 : 0;
    job_len   = (race == RaceRecord) ? 3 : 1;
    sched_lag = 1;
    in_record = 0;
    for (int d = 0; d < 3; d++) lagged[d] = 0;
    for (dir_offset = 0; dir_offset < 300; dir_offset++) begin
      dir_abort_at = -1;
      dir_rec_at   = -1;
      dir_resp_at  = -1;
      for (int i = 0; i < 4; i++) dir_disp_cyc[i] = -1;
      apply_reset(3);
      run_phase(2, 5000, -1);
      if (dir_abort_at < 0 || dir_resp_at < 0) begin
        fail($sformatf("race sweep run %0d did not reach the record response", dir_offset));
        break;
      end

      // the descriptor the ABORT hits, from the specification
      hit = job_len;
      for (int i = job_len - 1; i >= 0; i--) begin
        if (!(gemm_state[dir_ctx][i] == Good && gemm_done_at[dir_ctx][i] <= dir_abort_at)) hit = i;
      end
      for (int i = 0; i < 3; i++) begin
        exp_st[i] = (i < hit) ? ST_OK : (i == hit) ? ST_SW_ABORT : ST_SKIPPED;
      end
      // the next job is never touched
      if (race == RaceNextJob) exp_st[1] = ST_OK;
      for (int i = 0; i < dir_count; i++) begin
        if (rec_seen[dir_ctx][i] != exp_st[i])
          fail($sformatf(
               "race sweep %0d, abort %0d cycles after the doorbell: record %0d status %0d, expected %0d",
               race,
               dir_offset,
               i,
               rec_seen[dir_ctx][i],
               exp_st[i]
               ));
      end

      // a dispatch of the raced GEMM decided before the ABORT and offered after it
      if (dir_disp_cyc[raced] >= dir_abort_at && dir_disp_cyc[raced] - dir_abort_at < 3) begin
        lagged[dir_disp_cyc[raced]-dir_abort_at]++;
        if (race == RaceRecord && dir_abort_at > dir_rec_at && dir_abort_at < dir_resp_at)
          in_record++;
      end
      if (hit == job_len && dir_abort_at > gemm_done_at[dir_ctx][job_len-1] + 1) break;
    end
    $display(
        "abort race sweep %0d: %0d runs, dispatch 0, 1 and 2 cycles after the ABORT %0d %0d %0d",
        race, dir_offset + 1, lagged[0], lagged[1], lagged[2]);
    if (lagged[0] == 0 || lagged[1] == 0 || lagged[2] == 0)
      fail($sformatf("race sweep %0d: a dispatch 0 to 2 cycles after the ABORT not reached", race));
    if (race == RaceRecord && in_record < 3)
      fail($sformatf("race sweep: %0d races inside the record write of descriptor 0", in_record));
    directed  = 0;
    dir_race  = RaceNone;
    dir_count = 2;
    sched_lag = 0;
  endtask

  // Directed: a SEM_WAIT one below its target, then a GEMM. One software write per run brings
  // the semaphore to the target, a cycle later in every run, so that runs land the change in
  // each stage of the first poll. No other semaphore changes, so a wake-up lost in a poll is
  // never repaired by a later change and the wait stays unissued.
  task automatic run_poll_sweep();
    directed         = 1;
    dir_poll         = 1;
    dir_ctx          = 4;
    dir_kind0        = KindWait;
    dir_eoj0         = 1'b1;
    n_poll_race_now  = 0;
    n_poll_race_prev = 0;
    for (dir_offset = 0; dir_offset < 80; dir_offset++) begin
      dir_abort_at = -1;
      dir_rec_at   = -1;
      dir_resp_at  = -1;
      apply_reset(3);
      run_phase(2, 3000, -1);
      if (dir_abort_at < 0 || dir_resp_at < 0) begin
        fail($sformatf("poll sweep run %0d: write at %0d, record response at %0d", dir_offset,
                       dir_abort_at, dir_resp_at));
        break;
      end
      if (rec_seen[dir_ctx][0] != ST_OK || rec_seen[dir_ctx][1] != ST_OK)
        fail($sformatf("poll sweep run %0d: statuses %0d %0d", dir_offset, rec_seen[dir_ctx][0],
                       rec_seen[dir_ctx][1]));
    end
    $display("poll sweep: %0d runs, changes in the issue stage of a missed poll %0d, in the compare stage %0d",
             dir_offset, n_poll_race_now, n_poll_race_prev);
    if (n_poll_race_now == 0 || n_poll_race_prev == 0)
      fail("poll sweep: no semaphore change in the last two stages of a missed poll");
    directed = 0;
    dir_poll = 0;
  endtask

  // Directed: a SEM_WAIT, alone or behind a NOP, then a GEMM with END_OF_JOB. One software
  // write per run moves the wait's counter, a cycle later in every run, so that the new value
  // lands before, in and after the cycle the wait is loaded as the head. The counter stays on
  // the reached side of the target, or crosses to it from the other side.
  task automatic run_wait_sweep(int mode, bit nop);
    int around_load[3];
    int blocked_runs;
    directed      = 1;
    dir_ctx       = 8;
    dir_wait_mode = mode;
    dir_nop       = nop;
    dir_count     = nop ? 3 : 2;
    blocked_runs  = 0;
    around_load   = '{0, 0, 0};
    for (dir_offset = 0; dir_offset < 70; dir_offset++) begin
      int lands;
      dir_bell_at      = -1;
      dir_abort_at     = -1;
      dir_rec_at       = -1;
      dir_resp_at      = -1;
      dir_load_at      = -1;
      dir_blocked_seen = 0;
      apply_reset(3);
      run_phase(2, 3000, -1);
      if (dir_abort_at < 0 || dir_load_at < 0) begin
        fail($sformatf("wait sweep run %0d: write at %0d, head loaded at %0d", dir_offset,
                       dir_abort_at, dir_load_at));
        break;
      end
      for (int i = 0; i < dir_count; i++) begin
        if (rec_seen[dir_ctx][i] != ST_OK)
          fail($sformatf("wait sweep run %0d: record %0d status %0d", dir_offset, i,
                         rec_seen[dir_ctx][i]));
      end
      // a write is visible in the cycle after it is made
      lands = dir_abort_at + 1 - dir_load_at;
      if (lands >= -1 && lands <= 1) around_load[lands+1]++;
      if (dir_blocked_seen) blocked_runs++;
    end
    $display(
        "wait sweep mode=%0d nop=%0d: %0d runs, blocked in %0d, counter changed a cycle before, in and after the head load %0d %0d %0d",
        mode, nop, dir_offset, blocked_runs, around_load[0], around_load[1], around_load[2]);
    if (around_load[0] == 0 || around_load[1] == 0 || around_load[2] == 0)
      fail("wait sweep: no counter change in the cycle before, of or after the head load");
    if (mode == WaitGetsReached && blocked_runs == 0) fail("wait sweep: the wait never blocked");
    directed      = 0;
    dir_wait_mode = WaitNone;
    dir_nop       = 0;
    dir_count     = 2;
  endtask

  // one run of the overrun sweeps, from reset
  task automatic run_budget_once();
    dir_overrun_at = -1;
    dir_abort_at = -1;
    dir_hold_until = 0;
    dir_susp_at = -1;
    dir_final_at = -1;
    dir_first_disp = -1;
    dir_last_disp = -1;
    dir_disp_count = 0;
    apply_reset(3);
    run_phase(2, 5000, -1);
  endtask

  // Directed: a GEMM without END_OF_JOB, a NOP with END_OF_JOB and the next job's GEMM. The
  // GEMM's first run is preempted and finishes suspended whatever overrun it meets, as in a
  // finishing pool instance. The scheduler dispatches it again no earlier than 30 cycles after
  // that done, from ctx_head_ready of two cycles before, and the pool stops the second run at an
  // overrun. One overrun per run, a cycle later in every run, until it lands after the last done.
  task automatic run_budget_sweep();
    int t, n_before, n_in_run, n_at_susp, n_local, n_second, n_at_final, n_retired;
    int n_raced[3];
    mar_status_e exp0;
    directed = 1;
    dir_budget = 1;
    dir_ctx = 2;
    dir_count = 3;
    dir_abort_after = 1000;
    sched_lag = 1;
    n_before = 0;
    n_in_run = 0;
    n_at_susp = 0;
    n_local = 0;
    n_second = 0;
    n_at_final = 0;
    n_retired = 0;
    for (int d = 0; d < 3; d++) n_raced[d] = 0;
    for (dir_offset = 0; dir_offset < 400; dir_offset++) begin
      run_budget_once();
      t = dir_overrun_at;
      if (t < 0 || dir_first_disp < 0 || dir_susp_at < 0) begin
        fail($sformatf("overrun sweep run %0d: overrun %0d, dispatch %0d, suspend %0d", dir_offset,
                       t, dir_first_disp, dir_susp_at));
        break;
      end

      // From its dispatch until its last done the GEMM owes an overrun, and a GEMM that owes one
      // starts no further run, except one decided before a suspended GEMM's overrun.
      exp0 = (t >= dir_first_disp && (dir_final_at < 0 || t < dir_final_at)) ? ST_BUDGET_ABORT : ST_OK;
      if (rec_seen[dir_ctx][0] != exp0
          || rec_seen[dir_ctx][1] != ((exp0 == ST_OK) ? ST_OK : ST_SKIPPED)
          || rec_seen[dir_ctx][2] != ST_OK)
        fail($sformatf(
             "overrun %0d cycles after the doorbell (dispatch %0d, suspend %0d, final done %0d): statuses %0d %0d %0d, expected %0d",
             t - dir_bell_at, dir_first_disp - dir_bell_at, dir_susp_at - dir_bell_at,
             dir_final_at - dir_bell_at, rec_seen[dir_ctx][0], rec_seen[dir_ctx][1],
             rec_seen[dir_ctx][2], exp0));
      if (t >= dir_first_disp && t <= dir_susp_at && dir_disp_count != 1)
        fail($sformatf("overrun %0d cycles after the doorbell: the GEMM ran again",
                       t - dir_bell_at));

      // A BUDGET_ABORT without a second run retires the suspended GEMM once, after both the
      // overrun and the suspended done. A second run ends it with a final done.
      if (exp0 == ST_BUDGET_ABORT && dir_disp_count == 1) begin
        n_retired++;
        if (sr_pulses[dir_ctx][0] != 1
            || sr_pulse_at[dir_ctx][0] <= ((t > dir_susp_at) ? t : dir_susp_at))
          fail($sformatf(
               "overrun %0d cycles after the doorbell (suspend %0d): %0d suspended retirements, the last %0d",
               t - dir_bell_at,
               dir_susp_at - dir_bell_at,
               sr_pulses[dir_ctx][0],
               sr_pulse_at[dir_ctx][0] - dir_bell_at
               ));
      end else if (sr_pulses[dir_ctx][0] != 0) begin
        fail($sformatf(
             "overrun %0d cycles after the doorbell: descriptor 0 retired while suspended, %0d dispatches",
             t - dir_bell_at,
             dir_disp_count
             ));
      end

      if (t < dir_first_disp) n_before++;
      else if (t < dir_susp_at) n_in_run++;
      else if (t == dir_susp_at) n_at_susp++;
      else if (dir_disp_count == 1) n_local++;
      else if (dir_last_disp >= t && dir_last_disp - t <= 2) n_raced[dir_last_disp-t]++;
      else if (t < dir_final_at) n_second++;
      else if (t == dir_final_at) n_at_final++;
      if (dir_final_at >= 0 && t > dir_final_at + 1) break;
    end
    $display(
        "overrun sweep: %0d runs, before the dispatch %0d, running %0d, at the suspend %0d, suspended %0d, dispatched 0, 1 and 2 cycles after %0d %0d %0d, second run %0d, at the last done %0d, retired while suspended %0d",
        dir_offset + 1, n_before, n_in_run, n_at_susp, n_local, n_raced[0], n_raced[1], n_raced[2],
        n_second, n_at_final, n_retired);
    if (n_before == 0 || n_in_run == 0 || n_at_susp == 0 || n_local == 0 || n_raced[0] == 0
        || n_raced[1] == 0 || n_raced[2] == 0 || n_second == 0 || n_at_final == 0 || n_retired == 0)
      fail("overrun sweep: a case was not reached");
    directed = 0;
    dir_budget = 0;
    dir_count = 2;
    sched_lag = 0;
  endtask

  // Directed: the same descriptors, with an overrun 10 cycles into the suspended wait of the
  // GEMM and an ABORT from 6 cycles before it to 8 cycles after it. An ABORT in or before the
  // overrun's cycle retires the GEMM as SW_ABORT. A later one finds it as SW_ABORT or, once it
  // has been retired as BUDGET_ABORT, applies to the NOP or is ignored.
  task automatic run_budget_abort_sweep();
    int n_sw_late, n_budget_late;
    directed = 1;
    dir_budget = 1;
    dir_ctx = 2;
    dir_count = 3;
    sched_lag = 1;
    n_sw_late = 0;
    n_budget_late = 0;
    for (dir_abort_after = -6; dir_abort_after <= 8; dir_abort_after++) begin
      run_budget_once();
      if (dir_overrun_at < 0 || dir_abort_at < 0) begin
        fail($sformatf("overrun and abort run %0d: no suspend", dir_abort_after));
        break;
      end
      if (dir_disp_count != 1) fail($sformatf("overrun and abort run %0d: the GEMM ran again", dir_abort_after));
      if (rec_seen[dir_ctx][2] != ST_OK)
        fail($sformatf("overrun and abort run %0d: next job %0d", dir_abort_after, rec_seen[dir_ctx][2]));
      // the suspended GEMM is retired once by its local issue, after the earlier of the two
      if (sr_pulses[dir_ctx][0] != 1 || sr_pulse_at[dir_ctx][0]
          <= ((dir_abort_at < dir_overrun_at) ? dir_abort_at : dir_overrun_at))
        fail($sformatf(
             "overrun and abort run %0d: %0d suspended retirements, the last %0d cycles after the overrun",
             dir_abort_after,
             sr_pulses[dir_ctx][0],
             sr_pulse_at[dir_ctx][0] - dir_overrun_at
             ));
      if (rec_seen[dir_ctx][0] == ST_SW_ABORT && rec_seen[dir_ctx][1] == ST_SKIPPED) begin
        if (dir_abort_after > 0) n_sw_late++;
      end else if (dir_abort_after > 0 && rec_seen[dir_ctx][0] == ST_BUDGET_ABORT
                   && (rec_seen[dir_ctx][1] == ST_SW_ABORT || rec_seen[dir_ctx][1] == ST_SKIPPED)) begin
        n_budget_late++;
      end else begin
        fail($sformatf("ABORT %0d cycles after the overrun: statuses %0d %0d", dir_abort_after,
                       rec_seen[dir_ctx][0], rec_seen[dir_ctx][1]));
      end
    end
    $display("overrun and abort sweep: later ABORTs retiring the GEMM as SW_ABORT %0d, after its BUDGET_ABORT %0d",
             n_sw_late, n_budget_late);
    if (n_sw_late == 0 || n_budget_late == 0)
      fail("overrun and abort sweep: no later ABORT before or after the retirement");
    directed = 0;
    dir_budget = 0;
    dir_abort_after = 1000;
    dir_count = 2;
    sched_lag = 0;
  endtask

  // Directed: the descriptors of the overrun sweeps, descriptor 0 with or without END_OF_JOB,
  // and no overrun. One ABORT per run, a cycle later in every run, from the doorbell until after
  // the last done of descriptor 0. An ABORT before the first run, or one that meets a second run,
  // retires the GEMM without a suspended retirement. One that reaches the first run, also through
  // a dispatch onto the armed head, retires it at its suspended done, and one from the suspended
  // done on retires it by its local issue, unless a dispatch decided earlier runs it again.
  task automatic run_susp_abort_sweep(bit eoj0);
    int a, want, n_never, n_armed, n_in_run, n_at_susp, n_local, n_raced, n_second, n_after;
    mar_status_e exp0, exp1;
    directed = 1;
    dir_budget = 1;
    dir_abort_sweep = 1;
    dir_eoj0 = eoj0;
    dir_ctx = 2;
    dir_count = 3;
    dir_abort_after = 1000;
    sched_lag = 1;
    n_never = 0;
    n_armed = 0;
    n_in_run = 0;
    n_at_susp = 0;
    n_local = 0;
    n_raced = 0;
    n_second = 0;
    n_after = 0;
    for (dir_offset = 0; dir_offset < 400; dir_offset++) begin
      run_budget_once();
      a = dir_abort_at;
      if (a < 0 || (dir_first_disp >= 0 && dir_susp_at < 0)) begin
        fail($sformatf("suspend and abort run %0d: abort %0d, dispatch %0d, suspend %0d", dir_offset,
                       a, dir_first_disp, dir_susp_at));
        break;
      end

      // statuses, where an ABORT after the last done lands on the NOP or is ignored behind an
      // END_OF_JOB record
      if (dir_final_at >= 0 && a >= dir_final_at) begin
        exp0 = ST_OK;
        exp1 = eoj0 ? ST_OK : ST_SW_ABORT;
      end else begin
        exp0 = ST_SW_ABORT;
        exp1 = eoj0 ? ST_OK : ST_SKIPPED;
      end
      if (rec_seen[dir_ctx][0] != exp0 || rec_seen[dir_ctx][1] != exp1
          || rec_seen[dir_ctx][2] != ST_OK)
        fail($sformatf(
             "ABORT %0d cycles after the doorbell (dispatch %0d, suspend %0d, final done %0d): statuses %0d %0d %0d, expected %0d %0d 0",
             a - dir_bell_at, dir_first_disp - dir_bell_at, dir_susp_at - dir_bell_at,
             dir_final_at - dir_bell_at, rec_seen[dir_ctx][0], rec_seen[dir_ctx][1],
             rec_seen[dir_ctx][2], exp0, exp1));

      // A GEMM that ran once was suspended and never ran again, so it is retired once without a
      // final done, at its suspended done if the ABORT came before it, else by its local issue.
      want = (dir_disp_count == 1) ? 1 : 0;
      if (sr_pulses[dir_ctx][0] != want)
        fail($sformatf("ABORT %0d cycles after the doorbell, %0d dispatches: %0d suspended retirements",
                       a - dir_bell_at, dir_disp_count, sr_pulses[dir_ctx][0]));
      else if (want == 1 && a < dir_susp_at && sr_pulse_at[dir_ctx][0] != dir_susp_at)
        fail($sformatf("ABORT %0d cycles after the doorbell: retired %0d cycles after it, suspended done %0d",
                       a - dir_bell_at, sr_pulse_at[dir_ctx][0] - a, dir_susp_at - a));
      else if (want == 1 && a >= dir_susp_at && sr_pulse_at[dir_ctx][0] <= a)
        fail($sformatf("ABORT %0d cycles after the doorbell: suspended GEMM retired %0d cycles before it",
                       a - dir_bell_at, a - sr_pulse_at[dir_ctx][0]));

      if (dir_first_disp < 0) n_never++;
      else if (a < dir_first_disp) n_armed++;
      else if (a < dir_susp_at) n_in_run++;
      else if (a == dir_susp_at) n_at_susp++;
      else if (dir_disp_count == 1) n_local++;
      else if (a < dir_last_disp) n_raced++;
      else if (a < dir_final_at) n_second++;
      else n_after++;
      if (dir_final_at >= 0 && a > dir_final_at + 1) break;
    end
    $display(
        "suspend and abort sweep eoj=%0d: %0d runs, before the dispatch %0d, dispatched onto the armed head %0d, running %0d, at the suspend %0d, suspended %0d, dispatched after %0d, second run %0d, after the last done %0d",
        eoj0, dir_offset + 1, n_never, n_armed, n_in_run, n_at_susp, n_local, n_raced, n_second,
        n_after);
    if (n_never == 0 || n_armed == 0 || n_in_run == 0 || n_at_susp == 0 || n_local == 0
        || n_raced == 0 || n_second == 0 || n_after == 0)
      fail("suspend and abort sweep: a case was not reached");
    directed = 0;
    dir_budget = 0;
    dir_abort_sweep = 0;
    dir_count = 2;
    sched_lag = 0;
  endtask

  // Pending times. Every producer index move takes a mark with its time base value, and the
  // descriptors it adds are pending from that time. A move that finds PEND_MARKS marks with
  // unissued descriptors joins the newest one and keeps its time. The first mark ends when
  // its last descriptor issues, and the outputs give its time while one is left.
  typedef logic [CFG.TIME_W-1:0] time_t;

  typedef struct {
    int    last;
    time_t at;
  } pend_mark_t;

  pend_mark_t              pend_marks          [NumCtx] [$];
  int                      pend_issued         [NumCtx];
  int                      pend_produced       [NumCtx];
  int                      n_pend_moves;
  int                      n_pend_joined;
  int                      n_pend_checks;
  int                      n_pend_issue_checks;
  int                      n_pend_full_checks;
  logic       [NumCtx-1:0] pend_issue_prev;

  // The outputs are checked at the clock edge, ahead of the model's update, so they are seen
  // with the producer index and time base of the cycle that ends there.
  always @(posedge clk) begin
    for (int c = 0; c < NumCtx; c++) begin
      if (!rst_n) begin
        pend_marks[c].delete();
        pend_issued[c]   = 0;
        pend_produced[c] = 0;
      end else begin
        int    moved;
        logic  valid;
        time_t expected;
        moved = int'(RING_IDX_W'(prod_idx[c] - RING_IDX_W'(pend_produced[c])));
        // the descriptor after the issue index, rung in this cycle when no mark covers it
        valid = pend_produced[c] + moved - pend_issued[c] >= 2;
        expected = time_t'(time_now);
        for (int m = pend_marks[c].size() - 1; m >= 0; m--) begin
          if (pend_marks[c][m].last >= pend_issued[c] + 1) expected = pend_marks[c][m].at;
        end
        if (ctx_pend_valid[c] !== valid) begin
          fail($sformatf(
               "ctx %0d pend_valid %b with %0d issued of %0d",
               c,
               ctx_pend_valid[c],
               pend_issued[c],
               pend_produced[c]
               ));
        end else if (valid) begin
          n_pend_checks++;
          if (pend_issue_prev[c]) n_pend_issue_checks++;
          if (pend_marks[c].size() == PEND_MARKS) n_pend_full_checks++;
          if (ctx_pend_time[c] !== MAX_TIME_W'(expected))
            fail($sformatf(
                 "ctx %0d pend_time %0d for descriptor %0d, expected %0d",
                 c,
                 ctx_pend_time[c],
                 pend_issued[c],
                 expected
                 ));
        end

        if (dut.issue_now[c]) begin
          if (pend_marks[c].size() == 0) fail($sformatf("ctx %0d issue with no mark", c));
          else if (pend_marks[c][0].last == pend_issued[c]) void'(pend_marks[c].pop_front());
          pend_issued[c]++;
        end
        if (moved != 0) begin
          pend_produced[c] += moved;
          n_pend_moves++;
          if (pend_marks[c].size() == PEND_MARKS) begin
            pend_marks[c][$].last = pend_produced[c] - 1;
            n_pend_joined++;
          end else begin
            pend_marks[c].push_back('{last: pend_produced[c] - 1, at: time_t'(time_now)});
          end
        end
      end
    end
    pend_issue_prev <= rst_n ? dut.issue_now : '0;
  end

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    dispatch_valid = 1'b0;
    doorbell_valid = 1'b0;
    dma_done_valid = 1'b0;
    desc_beat_valid = 1'b0;
    done_valid = 1'b0;
    sem_wr_valid = 1'b0;
    job_ready = 1'b0;
    dma_cmd_ready = 1'b0;
    abort_valid = 1'b0;
    overrun_valid = 1'b0;
    standby_valid = 1'b0;
    pre_ready = 1'b0;
    pool_ctx_busy = '0;
    for (int c = 0; c < NumCtx; c++) begin
      prod_idx[c]   = '0;
      ctx_resume[c] = '0;
    end
    repeat (cycles) @(negedge clk);
    #1;
    if (dma_cmd_valid || job_valid || retire_valid || irq_set_valid || err_set != '0 || !idle
        || pre_valid || resume_clr_valid || dma_abort_valid || ctx_overrun_owed != '0
        || ctx_susp_retire != '0)
      fail("outputs active in reset");
    for (int c = 0; c < NumCtx; c++) if (cons_idx[c] != '0) fail("consumer index not reset");
    rst_n = 1'b1;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle  = 0;
    n_pend_moves = 0;
    n_pend_joined = 0;
    n_pend_checks = 0;
    n_pend_issue_checks = 0;
    n_pend_full_checks = 0;
    for (int c = 0; c < NumCtx; c++) begin
      prod_idx[c] = '0;
      ctx_cfg[c]  = '0;
    end
    deadline_passed = '0;
    time_now = '0;
    dispatch_valid = 1'b0;
    dispatch_ctx = '0;
    doorbell_valid = 1'b0;
    doorbell_ctx = '0;
    job_ready = 1'b0;
    done_valid = 1'b0;
    done = '0;
    dma_cmd_ready = 1'b0;
    dma_done_valid = 1'b0;
    dma_done = '0;
    desc_beat_valid = 1'b0;
    desc_beat = '0;
    sem_wr_valid = 1'b0;
    sem_wr_idx = '0;
    sem_wr_value = '0;
    resp_rec_prev_q = 0;
    dma_err_prev_q = 0;
    abort_valid = 1'b0;
    abort_ctx = '0;
    overrun_valid = 1'b0;
    overrun_ctx = '0;
    overrun_odds = 0;
    n_overrun = 0;
    n_overrun_ignored = 0;
    n_bud_running = 0;
    n_bud_drained = 0;
    n_bud_suspended = 0;
    n_bud_raced = 0;
    n_bud_front = 0;
    n_sr_done = 0;
    n_sr_abort = 0;
    n_sr_budget = 0;
    n_sr_eoj = 0;
    n_sr_redispatched = 0;
    dir_budget = 0;
    dir_abort_sweep = 0;
    dir_abort_after = 1000;
    dir_overrun_at = -1;
    dir_hold_until = 0;
    standby_valid = 1'b0;
    standby_ctx = '0;
    pre_ready = 1'b0;
    abort_odds = 300;
    n_suspend = 0;
    n_resumed = 0;
    n_clr = 0;
    n_abort = 0;
    n_abort_hit = 0;
    n_abort_running = 0;
    n_abort_suspended = 0;
    n_abort_wait = 0;
    n_abort_ignored = 0;
    n_abort_taking = 0;
    n_dma_abort = 0;
    n_pre = 0;
    n_stby_abort = 0;
    n_tail_record = 0;
    n_pre_void = 0;
    n_abort_eoj_running = 0;
    n_abort_signal = 0;
    n_two_jobs = 0;
    n_done_reordered = 0;
    n_resumed_failed = 0;
    n_rec_err_retired = 0;
    directed = 0;
    dir_poll = 0;
    dir_wait_mode = WaitNone;
    dir_nop = 0;
    dir_wait = 0;
    dir_load_at = -1;
    dir_blocked_seen = 0;
    dir_offset = 0;
    dir_race = RaceNone;
    dir_count = 2;
    sched_lag = 0;
    dir_ctx = 0;
    held_abort_bias = 0;
    stby_abort_bias = 0;
    n_poll_race_now = 0;
    n_poll_race_prev = 0;

    apply_reset(4);

    // traffic cut by a reset, then a full run
    sem_write_odds = 200;
    n_poll_races   = 0;
    for (int c = 0; c < NumCtx; c++) wake_wait[c] = 0;
    run_phase(60, 4000, 2500);
    apply_reset(3);
    run_phase(120, 200000, -1);

    // Software writes an unused semaphore every few cycles, which re-polls every blocked wait,
    // so signals land during polls. A wake-up lost there leaves its wait unissued to the limit.
    apply_reset(3);
    sem_write_odds = 6;
    run_phase(120, 200000, -1);
    if (n_poll_races == 0) fail("no semaphore change landed during a poll");

    // every used semaphore counted each signal once
    for (int s = 0; s < SemUsed; s++) begin
      if (sem_value[s] != sem_model[s])
        fail($sformatf("semaphore %0d is %h, expected %h", s, sem_value[s], sem_model[s]));
    end
    if (n_decode_pulses != n_status[ST_DECODE_ERROR] || n_decode_pulses == 0)
      fail($sformatf(
           "%0d decode error pulses for %0d records", n_decode_pulses, n_status[ST_DECODE_ERROR]));

    // Aborts of suspended GEMMs depend on a suspend, no dispatch soon after it and a random abort
    // landing in between, so this run also aborts held contexts at random while they wait.
    apply_reset(3);
    sem_write_odds = 200;
    held_abort_bias = 1;
    run_phase(60, 200000, -1);
    held_abort_bias = 0;

    // The standby context mostly names a context whose GEMM can be offered, and ABORTs land on a
    // held standby job and on standby reads in flight. The loads of a dropped standby job run on
    // for up to 200 cycles, and the record of its descriptor must wait for them.
    apply_reset(3);
    stby_abort_bias = 1;
    run_phase(60, 200000, -1);
    stby_abort_bias = 0;
    $display("standby jobs aborted while held %0d, SW_ABORT records of dropped standby jobs %0d, standby reads aborted %0d",
             n_stby_abort, n_tail_record, n_pre_void);
    if (n_stby_abort == 0 || n_tail_record == 0 || n_pre_void == 0)
      fail("no ABORT of a held standby job, SW_ABORT record of a dropped one or ABORT during a standby read");

    // The scheduler model decides from ctx_head_ready of two cycles before, as mar_sched does, so
    // an ABORT can arm a head that is then offered for dispatch while the local pipeline holds it.
    apply_reset(3);
    n_armed_dispatch = 0;
    n_issue_drop = 0;
    n_drop_waiting = 0;
    sched_lag = 1;
    run_phase(60, 200000, -1);
    sched_lag = 0;
    $display(
        "lagged dispatch run: dispatches of an armed head %0d, local issues dropped %0d (%0d with the dispatch waiting)",
        n_armed_dispatch, n_issue_drop, n_drop_waiting);
    if (n_armed_dispatch == 0 || n_issue_drop == 0)
      fail("no dispatch of an armed head, or no local issue dropped for one, in the lagged run");

    $display("records ok=%0d decode_error=%0d dma_error=%0d skipped=%0d", n_status[ST_OK],
             n_status[ST_DECODE_ERROR], n_status[ST_DMA_ERROR], n_status[ST_SKIPPED]);
    $display(
        "gemm=%0d fetch_errors=%0d record_errors=%0d irq=%0d blocked_cycles=%0d max_outstanding=%0d cycles=%0d",
        n_gemm, n_fetch_err, n_rec_err, n_irq, n_blocked_cycles, max_outstanding, cycle);
    $display("semaphore changes during a poll %0d", n_poll_races);
    $display("suspends=%0d resumed=%0d resume_clears=%0d standby_jobs=%0d", n_suspend, n_resumed,
             n_clr, n_pre);
    $display(
        "aborts=%0d hit=%0d running=%0d before_taken=%0d suspended=%0d wait=%0d ignored=%0d dma_aborts=%0d",
        n_abort, n_abort_hit, n_abort_running, n_abort_taking, n_abort_suspended, n_abort_wait,
        n_abort_ignored, n_dma_abort);
    if (n_suspend == 0 || n_resumed == 0 || n_clr == 0 || n_pre == 0)
      fail("suspend, resume or standby case not reached");
    $display(
        "two_jobs=%0d done_reordered=%0d aborted_signals=%0d failed_resumed=%0d record_errors_retired=%0d",
        n_two_jobs, n_done_reordered, n_abort_signal, n_resumed_failed, n_rec_err_retired);
    if (n_abort_running == 0 || n_abort_taking == 0 || n_abort_suspended == 0 || n_abort_wait == 0
        || n_abort_ignored == 0 || n_dma_abort == 0)
      fail("an abort case was not reached");
    if (n_two_jobs == 0 || n_done_reordered == 0 || n_resumed_failed == 0 || n_rec_err_retired == 0)
      fail("a case of two jobs, a late done, a failed resumed job or a failed record not reached");

    // Overruns land on GEMMs in the sequencer, on suspended GEMMs and on other contexts, with the
    // scheduler deciding from ctx_head_ready of two cycles before. Half of the sequencer's jobs
    // run on through an overrun, as in a finishing pool instance.
    apply_reset(3);
    overrun_odds = 40;
    sched_lag = 1;
    run_phase(60, 200000, -1);
    sched_lag = 0;
    overrun_odds = 0;
    $display(
        "overrun run: overruns %0d, ignored %0d, in the sequencer %0d (stopped %0d, suspended after %0d), suspended %0d, dispatched after %0d, BUDGET_ABORT records %0d",
        n_overrun, n_overrun_ignored, n_bud_running, n_bud_front, n_bud_drained, n_bud_suspended,
        n_bud_raced, n_status[ST_BUDGET_ABORT]);
    if (n_overrun_ignored == 0 || n_bud_front == 0 || n_bud_drained == 0 || n_bud_suspended == 0
        || n_status[ST_BUDGET_ABORT] == 0)
      fail("overrun run: an overrun case was not reached");
    $display(
        "suspended GEMMs retired at a done made final %0d, by local issue as SW_ABORT %0d and BUDGET_ABORT %0d (%0d at their END_OF_JOB issue), at a final done after a new dispatch %0d",
        n_sr_done, n_sr_abort, n_sr_budget, n_sr_eoj, n_sr_redispatched);
    if (n_sr_done == 0 || n_sr_abort == 0 || n_sr_budget == 0 || n_sr_eoj == 0
        || n_sr_redispatched == 0)
      fail("random runs: a retirement of a suspended GEMM was not reached");

    // an ABORT in every cycle of a record's life
    n_abort_eoj_running = 0;
    n_abort_signal = 0;
    run_abort_sweep(KindGemm, 1'b1);
    if (n_abort_eoj_running == 0) fail("no abort of a GEMM dispatched behind an END_OF_JOB record");
    run_abort_sweep(KindGemm, 1'b0);
    run_abort_sweep(KindNop, 1'b1);
    run_abort_sweep(KindSignal, 1'b0);
    if (n_abort_signal == 0) fail("no SEM_SIGNAL was aborted");
    $display("aborted signals in the sweep=%0d", n_abort_signal);

    // an ABORT just before a dispatch the scheduler has already decided
    run_abort_race_sweep(RaceNextJob);
    run_abort_race_sweep(RaceRecord);

    // an overrun in every cycle of a GEMM's runs and suspended wait, and an ABORT that meets one
    run_budget_sweep();
    run_budget_abort_sweep();

    // an ABORT in every cycle of a GEMM's runs and suspended wait
    run_susp_abort_sweep(1'b0);
    run_susp_abort_sweep(1'b1);

    // a semaphore change in each stage of a wait's poll
    run_poll_sweep();

    // a counter write around the cycle a SEM_WAIT becomes the head
    run_wait_sweep(WaitStaysReached, 1'b0);
    run_wait_sweep(WaitStaysReached, 1'b1);
    run_wait_sweep(WaitGetsReached, 1'b0);
    run_wait_sweep(WaitGetsReached, 1'b1);
    $display("pending marks: moves %0d, joined %0d, checks %0d (%0d after an issue, %0d full)",
             n_pend_moves, n_pend_joined, n_pend_checks, n_pend_issue_checks, n_pend_full_checks);
    if (n_pend_joined == 0 || n_pend_issue_checks == 0 || n_pend_full_checks == 0)
      fail("no producer index move joined a mark, or no pending time checked after an issue");
    if (errors != 0) $fatal(1, "FAIL test-cmd seed %0d: %0d errors", seed, errors);
    $display("PASS test-cmd seed %0d", seed);
    $finish;
  end

endmodule
