module mar_top
  import mar_pkg::*;
  import mar_regs_pkg::PWR_LIMIT_W;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    parameter type axil_req_t = mar_axil_req_t,
    parameter type axil_rsp_t = mar_axil_rsp_t,
    parameter type axi_req_t = mar_axi_req_t,
    parameter type axi_rsp_t = mar_axi_rsp_t,
    localparam int unsigned IrqGroups = (CFG.NUM_CTX + 7) / 8
) (
    input logic clk,
    input logic rst_n,

    input  axil_req_t s_axil_req,
    output axil_rsp_t s_axil_rsp,

    output axi_req_t m_axi_req,
    input  axi_rsp_t m_axi_rsp,

    output logic [IrqGroups-1:0] irq,
    output logic                 irq_err,

    input  logic qreq_n,
    output logic qaccept_n,
    output logic qdeny,
    output logic qactive,

    output logic [QUADS-1:0] pwr_req,
    input  logic [QUADS-1:0] pwr_ack,

    output mar_trace_t trace
);

  localparam int unsigned NumCtx = CFG.NUM_CTX;
  localparam int unsigned NumSem = CFG.NUM_SEM;
  localparam int unsigned Dim = CFG.ARRAY_DIM;

  // reset and synchronizers
  logic             rst_sync_n;
  logic             qreq_sync_n;
  logic [QUADS-1:0] pwr_ack_sync;

  mar_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  mar_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_qreq_sync (
      .clk  (clk),
      .rst_n(rst_sync_n),
      .d    (qreq_n),
      .q    (qreq_sync_n)
  );

  mar_sync #(
      .WIDTH(QUADS)
  ) u_pwr_ack_sync (
      .clk  (clk),
      .rst_n(rst_sync_n),
      .d    (pwr_ack),
      .q    (pwr_ack_sync)
  );

  // registers and context table
  logic                                        axil_hold;
  logic                                        axil_busy;
  logic                                        axil_valid_any;
  mar_ctx_cfg_t                                ctx_cfg            [    NumCtx];
  logic           [ RING_IDX_W-1:0]            prod_idx           [    NumCtx];
  logic           [ RING_IDX_W-1:0]            cons_idx           [    NumCtx];
  logic                                        doorbell_valid;
  logic           [   CTX_ID_W-1:0]            doorbell_ctx;
  logic                                        resume_wr_valid;
  logic           [   CTX_ID_W-1:0]            resume_wr_ctx;
  mar_resume_t                                 resume_wr;
  logic           [     NumCtx-1:0]            ctx_running;
  logic           [     NumCtx-1:0]            ctx_ready;
  mar_status_e                                 ctx_last_status    [    NumCtx];
  mar_resume_t                                 ctx_resume         [    NumCtx];
  logic                                        ctx_abort_valid;
  logic           [   CTX_ID_W-1:0]            ctx_abort_ctx;
  logic           [ REL_TIME_W-1:0]            lead_time;
  logic           [     NumCtx-1:0]            ctx_overrun_abort;
  logic           [     NumCtx-1:0]            ctx_enable;
  logic           [     NumCtx-1:0]            pool_ctx_enable;
  logic                                        overrun_valid;
  logic           [     NumCtx-1:0]            overrun_onehot;
  logic           [   CTX_ID_W-1:0]            overrun_ctx_q;
  logic           [     NumCtx-1:0]            ctx_overrun_owed;
  logic           [     NumCtx-1:0]            abort_budget_now;
  logic           [     NumCtx-1:0]            abort_budget_disp;
  logic           [     NumCtx-1:0]            abort_sw_now;
  logic           [     NumCtx-1:0]            abort_now;
  logic           [     NumCtx-1:0]            dispatch_onehot;
  logic           [     NumCtx-1:0]            done_onehot;
  logic                                        resume_clr_valid;
  logic           [   CTX_ID_W-1:0]            resume_clr_ctx;
  logic                                        dma_abort_valid;
  logic           [   CTX_ID_W-1:0]            dma_abort_ctx;
  logic           [     NumCtx-1:0]            job_open_q;
  logic           [     NumCtx-1:0]            abort_pend_q;
  logic           [     NumCtx-1:0]            abort_budget_q;
  logic           [     NumCtx-1:0]            seq_abort_pend;
  logic           [     NumCtx-1:0]            seq_abort_budget;
  logic                                        engine_enable;
  mar_disc_e                                   sched_discipline;
  logic           [           15:0]            prescaler;
  logic                                        time_wr_valid;
  logic           [ MAX_TIME_W-1:0]            time_wr_value;
  logic           [ MAX_TIME_W-1:0]            time_now;
  logic                                        sem_wr_valid;
  logic           [   SEM_ID_W-1:0]            sem_wr_idx;
  logic           [           31:0]            sem_wr_value;
  logic           [           31:0]            sem_value          [    NumSem];
  logic                                        irq_set_valid;
  logic           [   CTX_ID_W-1:0]            irq_set_ctx;
  logic           [ ERR_CAUSES-1:0]            err_set;
  logic           [ ERR_CAUSES-1:0]            cmd_err_set;
  logic                                        engine_busy;

  // scheduler
  logic           [     NumCtx-1:0]            ctx_pending;
  logic           [     NumCtx-1:0]            ctx_queued;
  logic           [     NumCtx-1:0]            ctx_head_ready;
  logic           [     NumCtx-1:0]            ctx_blocked;
  logic           [     NumCtx-1:0]            ctx_follow;
  logic           [     NumCtx-1:0]            ctx_pend_valid;
  logic           [ MAX_TIME_W-1:0]            ctx_pend_time      [    NumCtx];
  logic                                        dispatch_hold;
  logic                                        dispatch_valid;
  logic                                        dispatch_ready;
  logic           [   CTX_ID_W-1:0]            dispatch_ctx;
  logic                                        retire_valid;
  logic           [   CTX_ID_W-1:0]            retire_ctx;
  logic                                        retire_end_of_job;
  logic                                        preempt_req;
  logic                                        tile_boundary;
  logic           [     NumCtx-1:0]            deadline_passed;
  logic                                        release_armed;
  logic           [     NumCtx-1:0]            ctx_issue_eoj;
  logic           [     NumCtx-1:0]            ctx_susp_retire;
  logic           [     NumCtx-1:0]            ctx_release_ok;
  logic                                        overrun_err;
  logic                                        deadline_err;
  logic                                        standby_valid;
  logic           [   CTX_ID_W-1:0]            standby_ctx;
  logic                                        decision_valid;
  logic                                        decision_none;
  logic           [   CTX_ID_W-1:0]            decision_ctx;

  // command processor and sequencer
  logic                                        job_valid;
  logic                                        job_ready;
  mar_gemm_t                                   job;
  logic                                        pool_done_valid;
  mar_job_done_t                               pool_done;
  logic                                        job_done_valid;
  mar_job_done_t                               job_done;
  logic                                        pool_idle;
  logic                                        seq_idle;
  logic                                        seq_free;
  logic                                        job_stop;
  logic                                        cmd_idle;
  logic                                        pre_valid;
  logic                                        pre_ready;
  mar_gemm_t                                   pre_job;
  logic           [     NumCtx-1:0]            pool_ctx_busy;
  logic                                        feed_flush_req;
  logic                                        feed_flush_done;
  logic           [FLUSH_CNT_W-1:0]            feed_flush_dropped;
  logic                                        feed_start_valid;
  logic           [      TAG_W-1:0]            feed_start_tag;

  // DMA
  logic                                        hi_cmd_valid;
  logic                                        hi_cmd_ready;
  mar_dma_cmd_t                                hi_cmd;
  logic                                        hi_done_valid;
  mar_dma_done_t                               hi_done;
  logic                                        desc_beat_valid;
  mar_desc_beat_t                              desc_beat;
  logic                                        lo_cmd_valid;
  logic                                        lo_cmd_ready;
  mar_dma_cmd_t                                lo_cmd;
  logic           [  SEQ_INSTS-1:0]            lo_cancel;
  logic           [  SEQ_INSTS-1:0]            lo_error;
  logic                                        lo_done_valid;
  mar_dma_done_t                               lo_done;
  logic                                        dma_idle;
  logic                                        dma_err_valid;
  logic           [   CTX_ID_W-1:0]            dma_err_ctx;
  logic           [     ADDR_W-1:0]            dma_err_addr;

  // scratchpad ports
  logic           [ SPAD_PORTS-1:0]            spad_req_valid;
  logic           [ SPAD_PORTS-1:0]            spad_req_ready;
  mar_spad_req_t                               spad_req           [SPAD_PORTS];
  // write ports return no data
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [ SPAD_PORTS-1:0]            spad_rsp_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  mar_spad_rsp_t                               spad_rsp           [SPAD_PORTS];
  logic           [            3:0]            feed_req_valid;
  mar_spad_req_t                               feed_req           [         4];
  mar_spad_rsp_t                               feed_rsp           [         4];

  // tiles
  logic                                        tile_valid;
  logic                                        tile_ready;
  mar_tile_cmd_t                               tile;
  logic                                        feed_done_valid;
  logic           [      TAG_W-1:0]            feed_done_tag;
  logic                                        post_cmd_valid;
  logic                                        post_cmd_ready;
  mar_post_cmd_t                               post_cmd;
  logic                                        post_done_valid;
  logic           [      TAG_W-1:0]            post_done_tag;

  // array edges and drain
  mar_mode_e      [        Dim-1:0]            array_mode;
  mar_operand_t   [        Dim-1:0]            a_opd;
  logic           [        Dim-1:0]            a_valid;
  logic           [        Dim-1:0]            a_first;
  logic           [        Dim-1:0]            a_last;
  mar_operand_t   [        Dim-1:0]            b_opd;
  logic           [        Dim-1:0]            b_valid;
  logic                                        drain_valid;
  logic                                        drain_ready;
  logic           [        Dim-1:0][ACC_W-1:0] drain_data;
  logic           [ TILE_CNT_W-1:0]            drain_row;
  logic                                        drain_last;
  logic                                        drain_done;
  logic                                        kstep;
  logic                                        feed_busy;
  logic                                        array_busy;
  logic                                        post_busy;

  // power
  logic           [      QUADS-1:0]            quad_want;
  logic           [      QUADS-1:0]            quad_on;
  logic           [      QUADS-1:0]            quad_busy;
  logic           [      QUADS-1:0]            quad_rst_n;
  logic           [      QUADS-1:0]            quad_iso;
  logic           [      QUADS-1:0]            quad_clk_en;
  logic           [PWR_LIMIT_W-1:0]            pwr_ack_limit;
  logic           [      QUADS-1:0]            quad_failed;
  logic           [      QUADS-1:0]            quad_fail_clear;

  mar_regs #(
      .CFG       (CFG),
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t)
  ) u_regs (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .s_axil_req       (s_axil_req),
      .s_axil_rsp       (s_axil_rsp),
      .axil_hold        (axil_hold),
      .axil_busy        (axil_busy),
      .axil_valid_any   (axil_valid_any),
      .ctx_cfg          (ctx_cfg),
      .prod_idx         (prod_idx),
      .cons_idx         (cons_idx),
      .doorbell_valid   (doorbell_valid),
      .doorbell_ctx     (doorbell_ctx),
      .resume_wr_valid  (resume_wr_valid),
      .resume_wr_ctx    (resume_wr_ctx),
      .resume_wr        (resume_wr),
      .resume_clr_valid (resume_clr_valid),
      .resume_clr_ctx   (resume_clr_ctx),
      .ctx_running      (ctx_running),
      .ctx_ready        (ctx_ready),
      .ctx_pending      (ctx_pending),
      .ctx_blocked      (ctx_blocked),
      .ctx_last_status  (ctx_last_status),
      .ctx_resume       (ctx_resume),
      .abort_valid      (ctx_abort_valid),
      .abort_ctx        (ctx_abort_ctx),
      .engine_enable    (engine_enable),
      .sched_discipline (sched_discipline),
      .prescaler        (prescaler),
      .lead_time        (lead_time),
      .time_wr_valid    (time_wr_valid),
      .time_wr_value    (time_wr_value),
      .time_now         (time_now),
      .sem_wr_valid     (sem_wr_valid),
      .sem_wr_idx       (sem_wr_idx),
      .sem_wr_value     (sem_wr_value),
      .sem_value        (sem_value),
      .irq_set_valid    (irq_set_valid),
      .irq_set_ctx      (irq_set_ctx),
      .err_set          (err_set),
      .retire_valid     (retire_valid),
      .retire_ctx       (retire_ctx),
      .retire_end_of_job(retire_end_of_job),
      .dma_err_valid    (dma_err_valid),
      .dma_err_ctx      (dma_err_ctx),
      .dma_err_addr     (dma_err_addr),
      .engine_busy      (engine_busy),
      .mac_active       (kstep),
      .feed_busy        (feed_busy),
      .drain_valid      (drain_valid),
      .drain_ready      (drain_ready),
      .seq_idle         (seq_idle),
      .dma_idle         (dma_idle),
      .quad_want        (quad_want),
      .quad_on          (quad_on),
      .pwr_ack_limit    (pwr_ack_limit),
      .quad_failed      (quad_failed),
      .quad_fail_clear  (quad_fail_clear),
      .irq              (irq),
      .irq_err          (irq_err)
  );

  assign err_set = cmd_err_set
      | (ERR_CAUSES'(overrun_err) << ERR_BUDGET_OVERRUN)
      | (ERR_CAUSES'(deadline_err) << ERR_DEADLINE);
  assign engine_busy = !seq_idle || !cmd_idle || !dma_idle || feed_busy || array_busy || post_busy;

  logic                seq_job_start_valid;
  logic [CTX_ID_W-1:0] seq_job_start_ctx;
  logic                sched_standby_preempt;

  mar_sched #(
      .CFG(CFG)
  ) u_sched (
      .clk              (clk),
      .rst_n            (rst_sync_n),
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
      .ctx_follow       (ctx_follow),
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
      .job_start_valid  (seq_job_start_valid),
      .job_start_ctx    (seq_job_start_ctx),
      .job_done_valid   (job_done_valid),
      .job_done_ctx     (job_done.ctx),
      .job_suspended    (job_done.suspended),
      .ctx_issue_eoj    (ctx_issue_eoj),
      .ctx_release_ok   (ctx_release_ok),
      .preempt_req      (preempt_req),
      .tile_boundary    (tile_boundary),
      .lead_time        (lead_time),
      .standby_valid    (standby_valid),
      .standby_ctx      (standby_ctx),
      .standby_preempt  (sched_standby_preempt),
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

  mar_cmd #(
      .CFG(CFG)
  ) u_cmd (
      .clk              (clk),
      .rst_n            (rst_sync_n),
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
      .ctx_follow       (ctx_follow),
      .ctx_pend_valid   (ctx_pend_valid),
      .ctx_pend_time    (ctx_pend_time),
      .dispatch_valid   (dispatch_valid),
      .dispatch_ready   (dispatch_ready),
      .dispatch_ctx     (dispatch_ctx),
      .deadline_passed  (deadline_passed),
      .ctx_release_ok   (ctx_release_ok),
      .ctx_issue_eoj    (ctx_issue_eoj),
      .retire_valid     (retire_valid),
      .retire_ctx       (retire_ctx),
      .retire_end_of_job(retire_end_of_job),
      .ctx_susp_retire  (ctx_susp_retire),
      .ctx_resume       (ctx_resume),
      .abort_valid      (ctx_abort_valid),
      .abort_ctx        (ctx_abort_ctx),
      .resume_clr_valid (resume_clr_valid),
      .resume_clr_ctx   (resume_clr_ctx),
      .dma_abort_valid  (dma_abort_valid),
      .dma_abort_ctx    (dma_abort_ctx),
      .overrun_valid    (overrun_valid),
      .overrun_ctx      (overrun_ctx_q),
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
      .done_valid       (job_done_valid),
      .done             (job_done),
      .dma_cmd_valid    (hi_cmd_valid),
      .dma_cmd_ready    (hi_cmd_ready),
      .dma_cmd          (hi_cmd),
      .dma_done_valid   (hi_done_valid),
      .dma_done         (hi_done),
      .desc_beat_valid  (desc_beat_valid),
      .desc_beat        (desc_beat),
      .sem_wr_valid     (sem_wr_valid),
      .sem_wr_idx       (sem_wr_idx),
      .sem_wr_value     (sem_wr_value),
      .sem_value        (sem_value),
      .time_now         (time_now),
      .irq_set_valid    (irq_set_valid),
      .irq_set_ctx      (irq_set_ctx),
      .err_set          (cmd_err_set),
      .idle             (cmd_idle)
  );

  // Aborts stop a dispatched job at its next tile boundary. The request of a context is held
  // from the abort or overrun until its job's done, because a job is on its way to the sequencer
  // for several cycles after its dispatch, and the abort may land in the dispatch cycle itself.
  for (genvar c = 0; c < NumCtx; c++) begin : g_overrun_abort
    assign ctx_overrun_abort[c] = ctx_cfg[c].overrun_abort;
    assign ctx_enable[c] = ctx_cfg[c].enable;
  end

  // The budget charges the job whose first tile started last. overrun_err compares the count of
  // the cycle before, so its context is the one charged in that cycle, and a job whose first tile
  // starts in the overrun's cycle does not take the previous job's overrun.
  logic [CTX_ID_W-1:0] charged_ctx_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      charged_ctx_q <= '0;
      overrun_ctx_q <= '0;
    end else begin
      if (seq_job_start_valid) charged_ctx_q <= seq_job_start_ctx;
      overrun_ctx_q <= charged_ctx_q;
    end
  end

  // OVERRUN_ABORT is sampled at the overrun. mar_cmd keeps the overrun with the job until the
  // job's final done or its retirement, which covers a job that is stopping, draining or
  // suspended when its budget passes.
  assign overrun_onehot = NumCtx'(1) << overrun_ctx_q;
  assign overrun_valid = overrun_err && ((ctx_overrun_abort & overrun_onehot) != '0);
  assign abort_budget_now = {NumCtx{overrun_valid}} & overrun_onehot;
  // mar_cmd decides whether an abort hits the dispatched job, and not while its last record is open
  assign abort_sw_now = {NumCtx{dma_abort_valid}} & (NumCtx'(1) << dma_abort_ctx);
  assign dispatch_onehot = {NumCtx{dispatch_valid && dispatch_ready}} & (NumCtx'(1) << dispatch_ctx);
  assign done_onehot = {NumCtx{job_done_valid}} & (NumCtx'(1) << job_done.ctx);
  assign abort_now = abort_budget_now | abort_sw_now;
  // a decision taken before the overrun can still dispatch the suspended job that owes it
  assign abort_budget_disp = dispatch_onehot & ctx_overrun_owed;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      job_open_q <= '0;
      abort_pend_q <= '0;
      abort_budget_q <= '0;
    end else begin
      job_open_q <= (job_open_q | dispatch_onehot) & ~done_onehot;
      abort_pend_q <= (abort_pend_q | (abort_now & (job_open_q | dispatch_onehot))
          | abort_budget_disp) & ~done_onehot;
      abort_budget_q <= seq_abort_budget | abort_budget_disp;
    end
  end

  // An abort in the dispatch cycle reaches the pool from abort_pend_q one cycle later, which keeps
  // dispatch_ready off the pool's abort inputs. The job is still in mar_cmd in that cycle, and no
  // other job of its context is open. The pool takes an overrun only for a job that still has a
  // tile to start, and mar_cmd retires a job that it lets finish suspended.
  assign seq_abort_pend   = abort_pend_q | (abort_now & job_open_q);
  assign seq_abort_budget = (abort_pend_q & abort_budget_q) | (~abort_pend_q & abort_budget_now);

  // A context that owes an overrun is shown to the pool as disabled, which drops its standby job.
  assign pool_ctx_enable  = ctx_enable & ~ctx_overrun_owed;

  mar_seq_dual #(
      .CFG(CFG)
  ) u_seq (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .job_valid         (job_valid),
      .job_ready         (job_ready),
      .job               (job),
      .done_valid        (pool_done_valid),
      .done              (pool_done),
      .idle              (pool_idle),
      .free              (seq_free),
      .ctx_busy          (pool_ctx_busy),
      .stop_valid        (job_stop),
      .start_valid       (seq_job_start_valid),
      .start_ctx         (seq_job_start_ctx),
      .preempt_req       (preempt_req),
      .abort_pend        (seq_abort_pend),
      .abort_budget      (seq_abort_budget),
      .ctx_abort_valid   (ctx_abort_valid),
      .ctx_abort_ctx     (ctx_abort_ctx),
      .tile_boundary     (tile_boundary),
      .resume_wr_valid   (resume_wr_valid),
      .resume_wr_ctx     (resume_wr_ctx),
      .resume_wr         (resume_wr),
      .standby_valid     (standby_valid),
      .standby_ctx       (standby_ctx),
      .standby_preempt   (sched_standby_preempt),
      .ctx_enable        (pool_ctx_enable),
      .pre_valid         (pre_valid),
      .pre_ready         (pre_ready),
      .pre_job           (pre_job),
      .feed_flush_req    (feed_flush_req),
      .feed_flush_done   (feed_flush_done),
      .feed_flush_dropped(feed_flush_dropped),
      .feed_start_valid  (feed_start_valid),
      .feed_start_tag    (feed_start_tag),
      .dma_cmd_valid     (lo_cmd_valid),
      .dma_cmd_ready     (lo_cmd_ready),
      .dma_cmd           (lo_cmd),
      .dma_cancel        (lo_cancel),
      .dma_done_valid    (lo_done_valid),
      .dma_done          (lo_done),
      .dma_error         (lo_error),
      .tile_valid        (tile_valid),
      .tile_ready        (tile_ready),
      .tile              (tile),
      .feed_done_valid   (feed_done_valid),
      .feed_done_tag     (feed_done_tag),
      .post_valid        (post_cmd_valid),
      .post_ready        (post_cmd_ready),
      .post_cmd          (post_cmd),
      .post_done_valid   (post_done_valid),
      .post_done_tag     (post_done_tag),
      .quad_want         (quad_want),
      .quad_on           (quad_on),
      .quad_failed       (quad_failed)
  );

  // The pool's done is registered before mar_cmd, mar_sched and the abort requests see it,
  // because the END_OF_JOB issue that it triggers in mar_cmd reaches the scheduler's decision in
  // the same cycle. The pool reports idle only once its last done has left the register.
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) job_done_valid <= 1'b0;
    else job_done_valid <= pool_done_valid;
  end

  always_ff @(posedge clk) begin
    if (pool_done_valid) job_done <= pool_done;
  end

  assign seq_idle = pool_idle && !job_done_valid;

  mar_dma #(
      .CFG       (CFG),
      .axi_req_t (axi_req_t),
      .axi_rsp_t (axi_rsp_t),
      .spad_req_t(mar_spad_req_t),
      .spad_rsp_t(mar_spad_rsp_t)
  ) u_dma (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .m_axi_req        (m_axi_req),
      .m_axi_rsp        (m_axi_rsp),
      .hi_cmd_valid     (hi_cmd_valid),
      .hi_cmd_ready     (hi_cmd_ready),
      .hi_cmd           (hi_cmd),
      .hi_done_valid    (hi_done_valid),
      .hi_done          (hi_done),
      .desc_beat_valid  (desc_beat_valid),
      .desc_beat        (desc_beat),
      .lo_cmd_valid     (lo_cmd_valid),
      .lo_cmd_ready     (lo_cmd_ready),
      .lo_cmd           (lo_cmd),
      .lo_done_valid    (lo_done_valid),
      .lo_done          (lo_done),
      .spad_wr_valid    (spad_req_valid[SP_DMA_WR]),
      .spad_wr_ready    (spad_req_ready[SP_DMA_WR]),
      .spad_wr          (spad_req[SP_DMA_WR]),
      .spad_rd_valid    (spad_req_valid[SP_DMA_RD]),
      .spad_rd_ready    (spad_req_ready[SP_DMA_RD]),
      .spad_rd          (spad_req[SP_DMA_RD]),
      .spad_rd_rsp_valid(spad_rsp_valid[SP_DMA_RD]),
      .spad_rd_rsp      (spad_rsp[SP_DMA_RD]),
      .abort_valid      (dma_abort_valid),
      .abort_ctx        (dma_abort_ctx),
      .lo_cancel        (lo_cancel),
      .lo_error         (lo_error),
      .err_valid        (dma_err_valid),
      .err_ctx          (dma_err_ctx),
      .err_addr         (dma_err_addr),
      .idle             (dma_idle)
  );

  mar_spad #(
      .CFG       (CFG),
      .spad_req_t(mar_spad_req_t),
      .spad_rsp_t(mar_spad_rsp_t)
  ) u_spad (
      .clk      (clk),
      .rst_n    (rst_sync_n),
      .req_valid(spad_req_valid),
      .req_ready(spad_req_ready),
      .req      (spad_req),
      .rsp_valid(spad_rsp_valid),
      .rsp      (spad_rsp)
  );

  // feed ports occupy the first four spad requestors
  for (genvar p = 0; p < 4; p++) begin : g_feed_port
    assign spad_req_valid[p] = feed_req_valid[p];
    assign spad_req[p]       = feed_req[p];
    assign feed_rsp[p]       = spad_rsp[p];
  end

  // tiles per quadrant, from the feed to the power control
  logic [QUADS-1:0][FLUSH_CNT_W-1:0] feed_flush_quads;
  logic [QUADS-1:0]                  feed_tile_quads;
  logic [QUADS-1:0]                  feed_drain_quads;

  mar_feed #(
      .CFG       (CFG),
      .spad_req_t(mar_spad_req_t),
      .spad_rsp_t(mar_spad_rsp_t)
  ) u_feed (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .tile_valid    (tile_valid),
      .tile_ready    (tile_ready),
      .tile          (tile),
      .done_valid    (feed_done_valid),
      .done_tag      (feed_done_tag),
      .spad_req_valid(feed_req_valid),
      .spad_req_ready(spad_req_ready[3:0]),
      .spad_req      (feed_req),
      .spad_rsp_valid(spad_rsp_valid[3:0]),
      .spad_rsp      (feed_rsp),
      .a_mode        (array_mode),
      .a_opd         (a_opd),
      .a_valid       (a_valid),
      .a_first       (a_first),
      .a_last        (a_last),
      .b_opd         (b_opd),
      .b_valid       (b_valid),
      .drain_done    (drain_done),
      .flush_req     (feed_flush_req),
      .flush_done    (feed_flush_done),
      .flush_dropped (feed_flush_dropped),
      .flush_quads   (feed_flush_quads),
      .start_valid   (feed_start_valid),
      .start_tag     (feed_start_tag),
      .tile_quads    (feed_tile_quads),
      .drain_quads   (feed_drain_quads),
      .kstep         (kstep),
      .busy          (feed_busy)
  );

  mar_array #(
      .CFG(CFG)
  ) u_array (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .a_mode     (array_mode),
      .a_opd      (a_opd),
      .a_valid    (a_valid),
      .a_first    (a_first),
      .a_last     (a_last),
      .b_opd      (b_opd),
      .b_valid    (b_valid),
      .drain_valid(drain_valid),
      .drain_ready(drain_ready),
      .drain_data (drain_data),
      .drain_row  (drain_row),
      .drain_last (drain_last),
      .drain_done (drain_done),
      .quad_rst_n (quad_rst_n),
      .quad_iso   (quad_iso),
      .quad_clk_en(quad_clk_en),
      .quad_busy  (quad_busy),
      .busy       (array_busy)
  );

  mar_post #(
      .CFG       (CFG),
      .spad_req_t(mar_spad_req_t),
      .spad_rsp_t(mar_spad_rsp_t)
  ) u_post (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .cmd_valid   (post_cmd_valid),
      .cmd_ready   (post_cmd_ready),
      .cmd         (post_cmd),
      .done_valid  (post_done_valid),
      .done_tag    (post_done_tag),
      .drain_valid (drain_valid),
      .drain_ready (drain_ready),
      .drain_data  (drain_data),
      .drain_row   (drain_row),
      .drain_last  (drain_last),
      .rd_valid    (spad_req_valid[SP_POST_RD]),
      .rd_ready    (spad_req_ready[SP_POST_RD]),
      .rd_req      (spad_req[SP_POST_RD]),
      .rd_rsp_valid(spad_rsp_valid[SP_POST_RD]),
      .rd_rsp      (spad_rsp[SP_POST_RD]),
      .wr_valid    (spad_req_valid[SP_POST_WR]),
      .wr_ready    (spad_req_ready[SP_POST_WR]),
      .wr_req      (spad_req[SP_POST_WR]),
      .busy        (post_busy)
  );

  mar_pwr #(
      .CFG(CFG)
  ) u_pwr (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .qreq_n        (qreq_sync_n),
      .qaccept_n     (qaccept_n),
      .qdeny         (qdeny),
      .qactive       (qactive),
      .pwr_req       (pwr_req),
      .pwr_ack       (pwr_ack_sync),
      .quad_want     (quad_want),
      .quad_on       (quad_on),
      .quad_busy     (quad_busy),
      .quad_rst_n    (quad_rst_n),
      .quad_iso      (quad_iso),
      .quad_clk_en   (quad_clk_en),
      .tile_take     (feed_tile_quads),
      .tile_drain    (feed_drain_quads),
      .drop_valid    (feed_flush_done),
      .tile_drop     (feed_flush_quads),
      .ack_limit     (pwr_ack_limit),
      .quad_failed   (quad_failed),
      .fail_clear    (quad_fail_clear),
      .work_pending  (|ctx_pending || !seq_idle),
      .release_armed (release_armed),
      .dma_idle      (dma_idle && cmd_idle),
      .axil_busy     (axil_busy),
      .axil_valid_any(axil_valid_any),
      .axil_hold     (axil_hold),
      .dispatch_hold (dispatch_hold)
  );

  // observation port
  assign trace.decision_valid = decision_valid;
  assign trace.decision_none  = decision_none;
  assign trace.decision_ctx   = decision_ctx;
  assign trace.dispatch_valid = dispatch_valid && dispatch_ready;
  assign trace.dispatch_ctx   = dispatch_ctx;
  assign trace.kstep          = kstep;
  assign trace.tile_start     = a_valid[0] && a_first[0];
  assign trace.tile_end       = a_valid[0] && a_last[0];

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_sync_n) (dispatch_onehot & job_open_q) == '0);
`endif

endmodule
