module mar_regs
  import mar_pkg::*;
  import mar_regs_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    parameter type axil_req_t = mar_axil_req_t,
    parameter type axil_rsp_t = mar_axil_rsp_t,
    localparam int unsigned NumCtx = CFG.NUM_CTX,
    localparam int unsigned NumSem = CFG.NUM_SEM,
    localparam int unsigned IrqGroups = (CFG.NUM_CTX + 7) / 8
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
    input  axil_req_t s_axil_req,
    output axil_rsp_t s_axil_rsp,
    input  logic      axil_hold,
    output logic      axil_busy,
    output logic      axil_valid_any,

    // context table
    output mar_ctx_cfg_t                  ctx_cfg         [NumCtx],
    output logic         [RING_IDX_W-1:0] prod_idx        [NumCtx],
    input  logic         [RING_IDX_W-1:0] cons_idx        [NumCtx],
    output logic                          doorbell_valid,
    output logic         [  CTX_ID_W-1:0] doorbell_ctx,
    input  logic                          resume_wr_valid,
    input  logic         [  CTX_ID_W-1:0] resume_wr_ctx,
    input  mar_resume_t                   resume_wr,
    input  logic                          resume_clr_valid,
    input  logic         [  CTX_ID_W-1:0] resume_clr_ctx,
    input  logic         [    NumCtx-1:0] ctx_running,
    input  logic         [    NumCtx-1:0] ctx_ready,
    input  logic         [    NumCtx-1:0] ctx_pending,
    input  logic         [    NumCtx-1:0] ctx_blocked,
    input  mar_status_e                   ctx_last_status [NumCtx],
    output mar_resume_t                   ctx_resume      [NumCtx],
    output logic                          abort_valid,
    output logic         [  CTX_ID_W-1:0] abort_ctx,

    // global control
    output logic                       engine_enable,
    output mar_disc_e                  sched_discipline,
    output logic      [          15:0] prescaler,
    output logic      [REL_TIME_W-1:0] lead_time,
    output logic                       time_wr_valid,
    output logic      [MAX_TIME_W-1:0] time_wr_value,
    input  logic      [MAX_TIME_W-1:0] time_now,

    // semaphores, stored in mar_cmd
    output logic                sem_wr_valid,
    output logic [SEM_ID_W-1:0] sem_wr_idx,
    output logic [        31:0] sem_wr_value,
    input  logic [        31:0] sem_value   [NumSem],

    // events and counters
    input logic                  irq_set_valid,
    input logic [  CTX_ID_W-1:0] irq_set_ctx,
    input logic [ERR_CAUSES-1:0] err_set,
    input logic                  retire_valid,
    input logic [  CTX_ID_W-1:0] retire_ctx,
    input logic                  retire_end_of_job,
    input logic                  dma_err_valid,
    input logic [  CTX_ID_W-1:0] dma_err_ctx,
    input logic [    ADDR_W-1:0] dma_err_addr,
    input logic                  engine_busy,
    input logic                  mac_active,
    input logic                  feed_busy,
    input logic                  drain_valid,
    input logic                  drain_ready,
    input logic                  seq_idle,
    input logic                  dma_idle,
    input logic [     QUADS-1:0] quad_want,
    input logic [     QUADS-1:0] quad_on,

    // power switch failures
    output logic [PWR_LIMIT_W-1:0] pwr_ack_limit,
    input  logic [      QUADS-1:0] quad_failed,
    output logic [      QUADS-1:0] quad_fail_clear,

    // interrupts
    output logic [IrqGroups-1:0] irq,
    output logic                 irq_err
);

  localparam int unsigned WordW = AXIL_ADDR_W - 2;
  localparam int unsigned PerfW = 64;
  localparam int unsigned CtxIdxW = (NumCtx > 1) ? $clog2(NumCtx) : 1;
  localparam int unsigned SpadKiB = CFG.SPAD_BANKS * CFG.SPAD_BANK_LINES * LINE_BYTES / 1024;

  typedef enum logic [2:0] {
    S_IDLE,
    S_WRITE,
    S_BRESP,
    S_READ,
    S_RRESP
  } state_e;

  typedef struct packed {
    logic                ctx_hit;
    logic [CTX_ID_W-1:0] ctx;
    logic [5:0]          offset;
    logic                mapped;
    logic                writable;
  } decode_t;

  // address decode
  function automatic decode_t decode(logic [WordW-1:0] word);
    decode_t d;
    logic [5:0] offset;
    logic [CTX_ID_W-1:0] ctx;
    logic [AXIL_ADDR_W-1:0] word_addr;
    word_addr = {word, 2'b00};
    offset = word_addr[5:0];
    ctx = word_addr[6+:CTX_ID_W];
    d = '0;
    d.offset = offset;
    d.ctx = ctx;
    if (word_addr[AXIL_ADDR_W-1]) begin
      d.ctx_hit = 32'(ctx) < NumCtx;
      d.mapped = d.ctx_hit;
      d.writable = d.mapped
          && !(offset inside {CTX_CONSUMER, CTX_STATUS, CTX_RESUME, CTX_RESUME_TILE, CTX_JOBS});
    end else if (word_addr >= REG_SEM_BASE
        && word_addr < REG_SEM_BASE + AXIL_ADDR_W'(4 * NumSem)) begin
      d.mapped   = 1'b1;
      d.writable = 1'b1;
    end else if (word_addr >= REG_RUN_CYCLES_BASE
        && word_addr < REG_RUN_CYCLES_BASE + AXIL_ADDR_W'(4 * NumCtx)) begin
      d.mapped = 1'b1;
    end else if (word_addr >= REG_PERF_BASE
        && word_addr < REG_PERF_BASE + AXIL_ADDR_W'(8 * MAR_PERF_COUNTERS)) begin
      d.mapped = 1'b1;
    end else begin
      case (word_addr)
        REG_ID, REG_CONFIG, REG_STATUS, REG_VERSION, REG_FEATURES, REG_SPAD_CONFIG, REG_IRQ_MASKED,
            REG_IRQ_LINES, REG_ERR_MASKED, REG_ERR_ADDR_LO, REG_ERR_ADDR_HI: begin
          d.mapped = 1'b1;
        end
        REG_CTRL, REG_DISCIPLINE, REG_PRESCALER, REG_TIME_LO, REG_TIME_HI, REG_IRQ_STATUS,
            REG_IRQ_ENABLE, REG_ERR_STATUS, REG_ERR_ENABLE, REG_LEAD_TIME, REG_ERR_CAPTURE,
            REG_PWR_TIMEOUT, REG_PWR_FAILED: begin
          d.mapped   = 1'b1;
          d.writable = 1'b1;
        end
        default: ;
      endcase
    end
    return d;
  endfunction

  state_e                         state_q;
  logic                           open_q;
  logic                           aw_have_q;
  logic                           w_have_q;
  logic         [AXIL_ADDR_W-1:0] aw_addr_q;
  logic         [AXIL_DATA_W-1:0] w_data_q;
  logic         [AXIL_ADDR_W-1:0] ar_addr_q;
  logic                           b_err_q;
  logic                           r_err_q;
  logic         [AXIL_DATA_W-1:0] r_data_q;

  logic                           aw_ready;
  logic                           w_ready;
  logic                           ar_ready;
  logic                           aw_take;
  logic                           w_take;
  logic                           ar_take;
  logic                           wr_fire;
  logic         [AXIL_ADDR_W-1:0] wr_addr;
  logic         [AXIL_DATA_W-1:0] wr_data;
  decode_t                        wr_dec;
  /* verilator lint_off UNUSEDSIGNAL */
  // the read path has no use for the writable flag
  decode_t                        rd_dec;
  /* verilator lint_on UNUSEDSIGNAL */

  mar_ctx_cfg_t                   cfg_q           [NumCtx];
  logic         [ RING_IDX_W-1:0] prod_q          [NumCtx];
  mar_resume_t                    resume_q        [NumCtx];
  logic                           enable_q;
  mar_disc_e                      discipline_q;
  logic         [           15:0] prescaler_q;
  logic         [ REL_TIME_W-1:0] lead_time_q;
  logic                           abort_q;
  logic         [   CTX_ID_W-1:0] abort_ctx_q;
  logic         [           15:0] time_hi_stage_q;
  logic         [           15:0] time_hi_latch_q;
  logic         [     NumCtx-1:0] irq_status_q;
  logic         [     NumCtx-1:0] irq_enable_q;
  logic         [           31:0] perf_hi_latch_q;
  logic                           doorbell_q;
  logic         [   CTX_ID_W-1:0] doorbell_ctx_q;
  logic                           time_wr_q;
  logic         [ MAX_TIME_W-1:0] time_wr_value_q;
  logic                           sem_wr_q;
  logic         [   SEM_ID_W-1:0] sem_wr_idx_q;
  logic         [           31:0] sem_wr_value_q;
  logic         [  IrqGroups-1:0] irq_q;
  logic                           irq_err_q;

  // handshakes
  always_comb begin
    aw_ready = 1'b0;
    w_ready  = 1'b0;
    ar_ready = 1'b0;
    if (open_q) begin
      case (state_q)
        S_IDLE: begin
          if (!axil_hold) begin
            ar_ready = 1'b1;
            aw_ready = !s_axil_req.ar_valid;
            w_ready  = !s_axil_req.ar_valid;
          end
        end
        S_WRITE: begin
          aw_ready = !aw_have_q;
          w_ready  = !w_have_q;
        end
        default: ;
      endcase
    end
  end

  assign aw_take = s_axil_req.aw_valid && aw_ready;
  assign w_take  = s_axil_req.w_valid && w_ready;
  assign ar_take = s_axil_req.ar_valid && ar_ready;
  assign wr_fire = (aw_have_q || aw_take) && (w_have_q || w_take);
  assign wr_addr = aw_have_q ? aw_addr_q : s_axil_req.aw.addr;
  assign wr_data = w_have_q ? w_data_q : s_axil_req.w.data;
  assign wr_dec  = decode(wr_addr[AXIL_ADDR_W-1:2]);
  assign rd_dec  = decode(ar_addr_q[AXIL_ADDR_W-1:2]);

  // table index, the upper id bits are zero for every mapped context
  logic [CtxIdxW-1:0] wr_ctx;
  logic [CtxIdxW-1:0] rd_ctx;
  logic [CtxIdxW-1:0] irq_ctx;
  logic [CtxIdxW-1:0] resume_ctx;

  assign wr_ctx = wr_dec.ctx[CtxIdxW-1:0];
  assign rd_ctx = rd_dec.ctx[CtxIdxW-1:0];
  assign irq_ctx = irq_set_ctx[CtxIdxW-1:0];
  assign resume_ctx = resume_wr_ctx[CtxIdxW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= S_IDLE;
      open_q    <= 1'b0;
      aw_have_q <= 1'b0;
      w_have_q  <= 1'b0;
      b_err_q   <= 1'b0;
      r_err_q   <= 1'b0;
    end else begin
      open_q <= 1'b1;
      case (state_q)
        S_IDLE, S_WRITE: begin
          if (ar_take) begin
            state_q <= S_READ;
          end else if (wr_fire) begin
            state_q   <= S_BRESP;
            aw_have_q <= 1'b0;
            w_have_q  <= 1'b0;
            b_err_q   <= !wr_dec.mapped;
          end else if (aw_take || w_take) begin
            state_q   <= S_WRITE;
            aw_have_q <= aw_have_q || aw_take;
            w_have_q  <= w_have_q || w_take;
          end
        end
        S_BRESP: begin
          if (s_axil_req.b_ready) state_q <= S_IDLE;
        end
        S_READ: begin
          state_q <= S_RRESP;
          r_err_q <= !rd_dec.mapped;
        end
        S_RRESP: begin
          if (s_axil_req.r_ready) state_q <= S_IDLE;
        end
        default: state_q <= S_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) aw_addr_q <= s_axil_req.aw.addr;
    if (w_take) w_data_q <= s_axil_req.w.data;
    if (ar_take) ar_addr_q <= s_axil_req.ar.addr;
  end

  always_comb begin
    s_axil_rsp          = '0;
    s_axil_rsp.aw_ready = aw_ready;
    s_axil_rsp.w_ready  = w_ready;
    s_axil_rsp.ar_ready = ar_ready;
    s_axil_rsp.b_valid  = (state_q == S_BRESP);
    s_axil_rsp.b_resp   = b_err_q ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    s_axil_rsp.r_valid  = (state_q == S_RRESP);
    s_axil_rsp.r.resp   = r_err_q ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    s_axil_rsp.r.data   = r_data_q;
  end

  assign axil_busy      = (state_q != S_IDLE);
  assign axil_valid_any = s_axil_req.aw_valid || s_axil_req.w_valid || s_axil_req.ar_valid;

  // error causes and power switch failures
  logic [ERR_ALL_CAUSES-1:0] err_status_q;
  logic [ERR_ALL_CAUSES-1:0] err_enable_q;
  logic [   PWR_LIMIT_W-1:0] ack_limit_q;
  logic [         QUADS-1:0] fail_clear_q;
  logic [         QUADS-1:0] failed_q;

  // register writes
  logic                      glob_we;
  logic                      ctx_we;
  assign glob_we = wr_fire && wr_dec.writable && !wr_dec.ctx_hit;
  assign ctx_we  = wr_fire && wr_dec.writable && wr_dec.ctx_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NumCtx; c++) begin
        cfg_q[c]    <= '0;
        prod_q[c]   <= '0;
        resume_q[c] <= '0;
      end
      enable_q        <= 1'b0;
      discipline_q    <= DISC_FP;
      prescaler_q     <= '0;
      lead_time_q     <= '0;
      abort_q         <= 1'b0;
      abort_ctx_q     <= '0;
      time_hi_stage_q <= '0;
      irq_enable_q    <= '0;
      err_enable_q    <= '0;
      ack_limit_q     <= PWR_TIMEOUT_RESET;
      fail_clear_q    <= '0;
      doorbell_q      <= 1'b0;
      doorbell_ctx_q  <= '0;
      time_wr_q       <= 1'b0;
      time_wr_value_q <= '0;
      sem_wr_q        <= 1'b0;
      sem_wr_idx_q    <= '0;
      sem_wr_value_q  <= '0;
    end else begin
      doorbell_q <= 1'b0;
      abort_q    <= 1'b0;
      time_wr_q  <= 1'b0;
      sem_wr_q   <= 1'b0;
      fail_clear_q <= '0;

      if (ctx_we) begin
        case (wr_dec.offset)
          CTX_RING_BASE_LO: cfg_q[wr_ctx].ring_base[31:7] <= wr_data[31:7];
          CTX_RING_BASE_HI: cfg_q[wr_ctx].ring_base[ADDR_W-1:32] <= wr_data[ADDR_W-33:0];
          CTX_RING_SIZE:    cfg_q[wr_ctx].ring_log2 <= wr_data[RING_LOG2_W-1:0];
          CTX_DOORBELL: begin
            prod_q[wr_ctx] <= wr_data[RING_IDX_W-1:0];
            doorbell_q     <= 1'b1;
            doorbell_ctx_q <= wr_dec.ctx;
          end
          CTX_PRIORITY:     cfg_q[wr_ctx].prio <= wr_data[PRIO_W-1:0];
          CTX_PERIOD:       cfg_q[wr_ctx].period <= wr_data;
          CTX_DEADLINE:     cfg_q[wr_ctx].deadline <= wr_data;
          CTX_BUDGET:       cfg_q[wr_ctx].budget <= wr_data;
          CTX_WINDOW: begin
            cfg_q[wr_ctx].win_base  <= wr_data[SPAD_LINE_W-1:0];
            cfg_q[wr_ctx].win_lines <= wr_data[16+:SPAD_WIN_W];
          end
          CTX_CONTROL: begin
            cfg_q[wr_ctx].enable        <= wr_data[0];
            cfg_q[wr_ctx].periodic      <= wr_data[1];
            cfg_q[wr_ctx].overrun_abort <= wr_data[2];
          end
          CTX_ABORT: begin
            abort_q     <= wr_data[0];
            abort_ctx_q <= wr_dec.ctx;
          end
          default:          ;
        endcase
      end

      if (glob_we) begin
        if (wr_addr >= REG_SEM_BASE && wr_addr[AXIL_ADDR_W-1] == 1'b0
            && wr_addr < REG_SEM_BASE + AXIL_ADDR_W'(4 * NumSem)) begin
          sem_wr_q       <= 1'b1;
          sem_wr_idx_q   <= SEM_ID_W'(wr_addr[AXIL_ADDR_W-1:2] - REG_SEM_BASE[AXIL_ADDR_W-1:2]);
          sem_wr_value_q <= wr_data;
        end
        case ({
          wr_addr[AXIL_ADDR_W-1:2], 2'b00
        })
          REG_CTRL: enable_q <= wr_data[0];
          REG_DISCIPLINE:
          discipline_q <= (wr_data[1:0] == 2'd3) ? DISC_FP : mar_disc_e'(wr_data[1:0]);
          REG_PRESCALER: prescaler_q <= wr_data[15:0];
          REG_LEAD_TIME: lead_time_q <= wr_data[REL_TIME_W-1:0];
          REG_TIME_HI: time_hi_stage_q <= wr_data[15:0];
          REG_TIME_LO: begin
            time_wr_q       <= 1'b1;
            time_wr_value_q <= {time_hi_stage_q, wr_data};
          end
          REG_IRQ_ENABLE: irq_enable_q <= wr_data[NumCtx-1:0];
          REG_ERR_ENABLE: err_enable_q <= wr_data[ERR_ALL_CAUSES-1:0];
          REG_PWR_TIMEOUT: ack_limit_q <= wr_data[PWR_LIMIT_W-1:0];
          // only a failure that is already visible can be cleared
          REG_PWR_FAILED: fail_clear_q <= wr_data[QUADS-1:0] & quad_failed;
          default: ;
        endcase
      end

      if (resume_wr_valid) resume_q[resume_ctx] <= resume_wr;
      // an abort clears the point that a preemption saves in the same cycle
      if (resume_clr_valid) resume_q[resume_clr_ctx[CtxIdxW-1:0]].valid <= 1'b0;
    end
  end

  // write-one-to-clear status, a set in the same cycle wins
  logic [NumCtx-1:0] irq_clear;
  logic [NumCtx-1:0] irq_set;
  logic [ERR_ALL_CAUSES-1:0] err_clear;
  logic [ERR_ALL_CAUSES-1:0] err_raise;

  always_comb begin
    irq_clear = '0;
    err_clear = '0;
    if (glob_we && {wr_addr[AXIL_ADDR_W-1:2], 2'b00} == REG_IRQ_STATUS) begin
      irq_clear = wr_data[NumCtx-1:0];
    end
    if (glob_we && {wr_addr[AXIL_ADDR_W-1:2], 2'b00} == REG_ERR_STATUS) begin
      err_clear = wr_data[ERR_ALL_CAUSES-1:0];
    end
    err_raise = ERR_ALL_CAUSES'(err_set);
    err_raise[ERR_POWER] = |(quad_failed & ~failed_q);
    irq_set = '0;
    if (irq_set_valid) irq_set[irq_ctx] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      err_status_q <= '0;
      irq_q        <= '0;
      irq_err_q    <= 1'b0;
      failed_q     <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      err_status_q <= (err_status_q & ~err_clear) | err_raise;
      failed_q     <= quad_failed;
      for (int g = 0; g < IrqGroups; g++) begin
        irq_q[g] <= |((irq_status_q & irq_enable_q) >> (8 * g) & NumCtx'(8'hff));
      end
      irq_err_q <= |(err_status_q & err_enable_q);
    end
  end

  // counters and error capture
  logic             [PerfW-1:0] perf          [MAR_PERF_COUNTERS];
  logic             [     31:0] run_cycles    [           NumCtx];
  logic             [     31:0] jobs_done     [           NumCtx];
  mar_err_capture_t             capture;
  logic                         capture_clear;

  assign capture_clear = glob_we && {wr_addr[AXIL_ADDR_W-1:2], 2'b00} == REG_ERR_CAPTURE
      && wr_data[31];

  mar_regs_stat #(
      .CFG(CFG)
  ) u_stat (
      .clk              (clk),
      .rst_n            (rst_n),
      .engine_busy      (engine_busy),
      .mac_active       (mac_active),
      .feed_busy        (feed_busy),
      .drain_valid      (drain_valid),
      .drain_ready      (drain_ready),
      .seq_idle         (seq_idle),
      .dma_idle         (dma_idle),
      .quad_want        (quad_want),
      .quad_on          (quad_on),
      .ctx_running      (ctx_running),
      .retire_valid     (retire_valid),
      .retire_ctx       (retire_ctx),
      .retire_end_of_job(retire_end_of_job),
      .cons_idx         (cons_idx),
      .ctx_last_status  (ctx_last_status),
      .dma_err_valid    (dma_err_valid),
      .dma_err_ctx      (dma_err_ctx),
      .dma_err_addr     (dma_err_addr),
      .capture_clear    (capture_clear),
      .perf             (perf),
      .run_cycles       (run_cycles),
      .jobs_done        (jobs_done),
      .capture          (capture)
  );

  // read data
  logic         [AXIL_DATA_W-1:0] ctx_rdata;
  logic         [AXIL_DATA_W-1:0] glob_rdata;
  mar_ctx_cfg_t                   rd_cfg;
  /* verilator lint_off UNUSEDSIGNAL */
  // the loop counters behind the tile count are not visible to software
  mar_resume_t                    rd_resume;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rd_cfg    = cfg_q[rd_ctx];
  assign rd_resume = resume_q[rd_ctx];

  // context state, the first that applies
  mar_ctx_state_e rd_state;

  always_comb begin
    if (ctx_running[rd_ctx]) rd_state = CTX_RUNNING;
    else if (ctx_blocked[rd_ctx]) rd_state = CTX_BLOCKED;
    else if (rd_resume.valid) rd_state = CTX_SUSPENDED;
    else if (ctx_ready[rd_ctx]) rd_state = CTX_READY;
    else if (ctx_pending[rd_ctx]) rd_state = CTX_WAITING;
    else rd_state = CTX_IDLE;
  end

  always_comb begin
    ctx_rdata = '0;
    case (rd_dec.offset)
      CTX_RING_BASE_LO: ctx_rdata = rd_cfg.ring_base[31:0];
      CTX_RING_BASE_HI: ctx_rdata = 32'(rd_cfg.ring_base[ADDR_W-1:32]);
      CTX_RING_SIZE: ctx_rdata = 32'(rd_cfg.ring_log2);
      CTX_DOORBELL: ctx_rdata = 32'(prod_q[rd_ctx]);
      CTX_CONSUMER: ctx_rdata = 32'(cons_idx[rd_ctx]);
      CTX_PRIORITY: ctx_rdata = 32'(rd_cfg.prio);
      CTX_PERIOD: ctx_rdata = rd_cfg.period;
      CTX_DEADLINE: ctx_rdata = rd_cfg.deadline;
      CTX_BUDGET: ctx_rdata = rd_cfg.budget;
      CTX_WINDOW: ctx_rdata = {2'b00, rd_cfg.win_lines, 3'b000, rd_cfg.win_base};
      CTX_CONTROL: ctx_rdata = {29'b0, rd_cfg.overrun_abort, rd_cfg.periodic, rd_cfg.enable};
      CTX_STATUS: begin
        ctx_rdata = {
          cons_idx[rd_ctx],
          ctx_last_status[rd_ctx],
          1'b0,
          rd_state,
          2'b00,
          ctx_ready[rd_ctx],
          ctx_running[rd_ctx]
        };
      end
      CTX_RESUME: ctx_rdata = {rd_resume.valid, 15'b0, rd_resume.desc_idx};
      CTX_RESUME_TILE: ctx_rdata = 32'(rd_resume.tile);
      CTX_JOBS: ctx_rdata = jobs_done[rd_ctx];
      default: ;
    endcase
  end

  localparam int unsigned SemIdxW = (NumSem > 1) ? $clog2(NumSem) : 1;
  localparam int unsigned PerfIdxW = $clog2(MAR_PERF_COUNTERS);

  logic [ SemIdxW-1:0] sem_word;
  logic [ CtxIdxW-1:0] run_word;
  logic [PerfIdxW-1:0] perf_word;
  logic                rd_sem;
  logic                rd_run;
  logic                rd_perf;

  assign sem_word = SemIdxW'(ar_addr_q[AXIL_ADDR_W-1:2] - REG_SEM_BASE[AXIL_ADDR_W-1:2]);
  assign run_word = CtxIdxW'(ar_addr_q[AXIL_ADDR_W-1:2] - REG_RUN_CYCLES_BASE[AXIL_ADDR_W-1:2]);
  assign perf_word = PerfIdxW'(ar_addr_q[AXIL_ADDR_W-1:3] - REG_PERF_BASE[AXIL_ADDR_W-1:3]);
  assign rd_sem    = !ar_addr_q[AXIL_ADDR_W-1] && ar_addr_q >= REG_SEM_BASE
      && ar_addr_q < REG_SEM_BASE + AXIL_ADDR_W'(4 * NumSem);
  assign rd_run    = !ar_addr_q[AXIL_ADDR_W-1] && ar_addr_q >= REG_RUN_CYCLES_BASE
      && ar_addr_q < REG_RUN_CYCLES_BASE + AXIL_ADDR_W'(4 * NumCtx);
  assign rd_perf   = ar_addr_q >= REG_PERF_BASE
      && ar_addr_q < REG_PERF_BASE + AXIL_ADDR_W'(8 * MAR_PERF_COUNTERS);

  always_comb begin
    glob_rdata = '0;
    if (rd_sem) begin
      glob_rdata = sem_value[sem_word];
    end else if (rd_run) begin
      glob_rdata = run_cycles[run_word];
    end else if (rd_perf) begin
      glob_rdata = ar_addr_q[2] ? perf_hi_latch_q : perf[perf_word][31:0];
    end else begin
      case ({
        ar_addr_q[AXIL_ADDR_W-1:2], 2'b00
      })
        REG_ID: glob_rdata = MAR_ID_VALUE;
        REG_CONFIG: glob_rdata = {8'b0, 8'(NumSem), 8'(NumCtx), 8'(CFG.ARRAY_DIM)};
        REG_CTRL: glob_rdata = {31'b0, enable_q};
        REG_DISCIPLINE: glob_rdata = {30'b0, discipline_q};
        REG_PRESCALER: glob_rdata = {16'b0, prescaler_q};
        REG_VERSION: glob_rdata = MAR_VERSION_VALUE;
        REG_FEATURES: glob_rdata = MAR_FEATURES_VALUE;
        REG_SPAD_CONFIG: glob_rdata = {8'b0, 8'(CFG.SPAD_BANKS), 16'(SpadKiB)};
        REG_LEAD_TIME: glob_rdata = 32'(lead_time_q);
        REG_TIME_LO: glob_rdata = time_now[31:0];
        REG_TIME_HI: glob_rdata = {16'b0, time_hi_latch_q};
        REG_STATUS: glob_rdata = {31'b0, engine_busy};
        REG_IRQ_STATUS: glob_rdata = 32'(irq_status_q);
        REG_IRQ_ENABLE: glob_rdata = 32'(irq_enable_q);
        REG_ERR_STATUS: glob_rdata = 32'(err_status_q);
        REG_ERR_ENABLE: glob_rdata = 32'(err_enable_q);
        REG_IRQ_MASKED: glob_rdata = 32'(irq_status_q & irq_enable_q);
        REG_IRQ_LINES: glob_rdata = {15'b0, irq_err_q, 16'(irq_q)};
        REG_ERR_MASKED: glob_rdata = 32'(err_status_q & err_enable_q);
        REG_ERR_CAPTURE: begin
          glob_rdata = {capture.valid, 2'b00, capture.ctx, capture.status, capture.desc_idx};
        end
        REG_ERR_ADDR_LO: glob_rdata = capture.addr[31:0];
        REG_PWR_TIMEOUT: glob_rdata = 32'(ack_limit_q);
        REG_PWR_FAILED: glob_rdata = 32'(quad_failed);
        REG_ERR_ADDR_HI: begin
          glob_rdata = {
            capture.addr_valid, 10'b0, capture.addr_ctx, 8'b0, capture.addr[ADDR_W-1:32]
          };
        end
        default: ;
      endcase
    end
  end

  // low-half reads latch the high half for the following read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_hi_latch_q <= '0;
      perf_hi_latch_q <= '0;
    end else if (state_q == S_READ) begin
      if ({ar_addr_q[AXIL_ADDR_W-1:2], 2'b00} == REG_TIME_LO) time_hi_latch_q <= time_now[47:32];
      if (rd_perf && !ar_addr_q[2]) perf_hi_latch_q <= perf[perf_word][63:32];
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == S_READ) r_data_q <= rd_dec.ctx_hit ? ctx_rdata : glob_rdata;
  end

  // outputs
  assign ctx_cfg          = cfg_q;
  assign prod_idx         = prod_q;
  assign doorbell_valid   = doorbell_q;
  assign doorbell_ctx     = doorbell_ctx_q;
  assign engine_enable    = enable_q;
  assign sched_discipline = discipline_q;
  assign prescaler        = prescaler_q;
  assign lead_time        = lead_time_q;
  assign abort_valid      = abort_q;
  assign abort_ctx        = abort_ctx_q;
  assign ctx_resume       = resume_q;
  assign time_wr_valid    = time_wr_q;
  assign time_wr_value    = time_wr_value_q;
  assign sem_wr_valid     = sem_wr_q;
  assign sem_wr_idx       = sem_wr_idx_q;
  assign sem_wr_value     = sem_wr_value_q;
  assign irq              = irq_q;
  assign irq_err          = irq_err_q;
  assign pwr_ack_limit    = ack_limit_q;
  assign quad_fail_clear  = fail_clear_q;

`ifndef SYNTHESIS
  // event ids name existing contexts
  assert property (@(posedge clk) disable iff (!rst_n) irq_set_valid |-> 32'(irq_set_ctx) < NumCtx);
  assert property (@(posedge clk) disable iff (!rst_n) resume_wr_valid |-> 32'(resume_wr_ctx) < NumCtx);
  assert property (@(posedge clk) disable iff (!rst_n) resume_clr_valid |-> 32'(resume_clr_ctx) < NumCtx);
  // one transaction at a time
  assert property (@(posedge clk) disable iff (!rst_n) !(ar_take && (aw_take || w_take)));
  assert property (@(posedge clk) disable iff (!rst_n) (state_q != S_IDLE && state_q != S_WRITE)
      |-> !(aw_ready || w_ready || ar_ready));
  // nothing accepted before the first cycle out of reset
  assert property (@(posedge clk) !open_q |-> !(aw_ready || w_ready || ar_ready));
  // responses hold until taken
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rsp.b_valid && !s_axil_req.b_ready
      |=> s_axil_rsp.b_valid && $stable(
      s_axil_rsp.b_resp
  ));
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rsp.r_valid && !s_axil_req.r_ready
      |=> s_axil_rsp.r_valid && $stable(
      s_axil_rsp.r
  ));
  assert property (@(posedge clk) disable iff (!rst_n) doorbell_q |-> 32'(doorbell_ctx_q) < NumCtx);
  assert property (@(posedge clk) disable iff (!rst_n) abort_q |-> 32'(abort_ctx_q) < NumCtx);
`endif

endmodule
