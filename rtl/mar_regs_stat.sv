module mar_regs_stat
  import mar_pkg::*;
  import mar_regs_pkg::*;
#(
    parameter  mar_cfg_t    CFG = MAR_CFG_FULL,
    localparam int unsigned NumCtx = CFG.NUM_CTX,
    localparam int unsigned PerfW = 64
) (
    input logic clk,
    input logic rst_n,

    // activity
    input logic              engine_busy,
    input logic              mac_active,
    input logic              feed_busy,
    input logic              drain_valid,
    input logic              drain_ready,
    input logic              seq_idle,
    input logic              dma_idle,
    input logic [ QUADS-1:0] quad_want,
    input logic [ QUADS-1:0] quad_on,
    input logic [NumCtx-1:0] ctx_running,

    // retirements
    input logic                         retire_valid,
    input logic        [  CTX_ID_W-1:0] retire_ctx,
    input logic                         retire_end_of_job,
    input logic        [RING_IDX_W-1:0] cons_idx         [NumCtx],
    input mar_status_e                  ctx_last_status  [NumCtx],

    // AXI errors
    input logic                dma_err_valid,
    input logic [CTX_ID_W-1:0] dma_err_ctx,
    input logic [  ADDR_W-1:0] dma_err_addr,

    input logic capture_clear,

    output logic             [PerfW-1:0] perf      [MAR_PERF_COUNTERS],
    output logic             [     31:0] run_cycles[           NumCtx],
    output logic             [     31:0] jobs_done [           NumCtx],
    output mar_err_capture_t             capture
);

  localparam int unsigned CtxIdxW = (NumCtx > 1) ? $clog2(NumCtx) : 1;

  // activity, registered before counting
  logic [MAR_PERF_COUNTERS-1:0] count_q;
  logic                         power_wait;

  assign power_wait = |(quad_want & ~quad_on);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q[PERF_BUSY]          <= engine_busy;
      count_q[PERF_MAC]           <= mac_active;
      count_q[PERF_STALL_OPERAND] <= feed_busy && !mac_active;
      count_q[PERF_STALL_DRAIN]   <= drain_valid && !drain_ready;
      count_q[PERF_STALL_DMA]     <= !seq_idle && !feed_busy && !dma_idle && !power_wait;
      count_q[PERF_STALL_POWER]   <= !seq_idle && power_wait;
    end
  end

  // global counters
  logic [PerfW-1:0] perf_q[MAR_PERF_COUNTERS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < MAR_PERF_COUNTERS; p++) perf_q[p] <= '0;
    end else begin
      for (int p = 0; p < MAR_PERF_COUNTERS; p++) begin
        if (count_q[p]) perf_q[p] <= perf_q[p] + 1'b1;
      end
    end
  end

  // running context, one-hot to index
  logic               run_any_q;
  logic [CtxIdxW-1:0] run_idx_q;
  logic [CtxIdxW-1:0] run_idx;

  always_comb begin
    run_idx = '0;
    for (int c = 0; c < NumCtx; c++) begin
      if (ctx_running[c]) run_idx |= CtxIdxW'(c);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_any_q <= 1'b0;
      run_idx_q <= '0;
    end else begin
      run_any_q <= |ctx_running;
      run_idx_q <= run_idx;
    end
  end

  // retirement event with its record fields
  logic                         retire_q;
  logic                         retire_eoj_q;
  logic        [   CtxIdxW-1:0] retire_idx_q;
  logic        [RING_IDX_W-1:0] retire_desc_q;
  mar_status_e                  retire_status_q;
  logic        [   CtxIdxW-1:0] retire_idx;

  assign retire_idx = retire_ctx[CtxIdxW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_q        <= 1'b0;
      retire_eoj_q    <= 1'b0;
      retire_idx_q    <= '0;
      retire_desc_q   <= '0;
      retire_status_q <= ST_OK;
    end else begin
      retire_q <= retire_valid;
      if (retire_valid) begin
        retire_eoj_q    <= retire_end_of_job;
        retire_idx_q    <= retire_idx;
        retire_desc_q   <= cons_idx[retire_idx] - 1'b1;
        retire_status_q <= ctx_last_status[retire_idx];
      end
    end
  end

  // per-context counters
  logic [31:0] run_q [NumCtx];
  logic [31:0] jobs_q[NumCtx];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NumCtx; c++) begin
        run_q[c]  <= '0;
        jobs_q[c] <= '0;
      end
    end else begin
      if (run_any_q) run_q[run_idx_q] <= run_q[run_idx_q] + 1'b1;
      if (retire_q && retire_eoj_q) jobs_q[retire_idx_q] <= jobs_q[retire_idx_q] + 1'b1;
    end
  end

  // first failing descriptor and first AXI error, held until cleared, a failure beats a clear
  logic             record_fail;
  mar_err_capture_t capture_q;

  assign record_fail = retire_q
      && (retire_status_q inside {ST_DECODE_ERROR, ST_DMA_ERROR, ST_BUDGET_ABORT});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_q <= '0;
    end else begin
      if (capture_clear) capture_q <= '0;
      if (record_fail && (!capture_q.valid || capture_clear)) begin
        capture_q.valid    <= 1'b1;
        capture_q.ctx      <= CTX_ID_W'(retire_idx_q);
        capture_q.desc_idx <= retire_desc_q;
        capture_q.status   <= retire_status_q;
      end
      if (dma_err_valid && (!capture_q.addr_valid || capture_clear)) begin
        capture_q.addr_valid <= 1'b1;
        capture_q.addr_ctx   <= dma_err_ctx;
        capture_q.addr       <= dma_err_addr;
      end
    end
  end

  assign perf       = perf_q;
  assign run_cycles = run_q;
  assign jobs_done  = jobs_q;
  assign capture    = capture_q;

`ifndef SYNTHESIS
  // one running context at a time
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ctx_running));
  assert property (@(posedge clk) disable iff (!rst_n) retire_valid |-> 32'(retire_ctx) < NumCtx);
  assert property (@(posedge clk) disable iff (!rst_n) dma_err_valid |-> 32'(dma_err_ctx) < NumCtx);
`endif

endmodule
