module mar_sched_budget
  import mar_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    localparam int unsigned NumCtx = CFG.NUM_CTX
) (
    input logic clk,
    input logic rst_n,

    input logic [REL_TIME_W-1:0] budget[NumCtx],

    // dispatch handshake
    input logic                dispatch_valid,
    // only the bits that index a context are read, fewer than CTX_ID_W in the small configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [CTX_ID_W-1:0] dispatch_ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                handshake,

    // first tile of a job, at the port and registered, and the registered done
    input logic                start_port,
    // only the bits that index a context are read, fewer than CTX_ID_W in the small configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [CTX_ID_W-1:0] start_port_ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                start_valid,
    input logic [CTX_ID_W-1:0] start_ctx,
    input logic                done_valid,
    input logic [CTX_ID_W-1:0] done_ctx,
    input logic                done_suspended,
    // suspended jobs retired without a final done
    input logic [  NumCtx-1:0] retire_susp,
    // registered stop of the job that holds the tile channel
    input logic                stop_valid,

    // new jobs and passed deadlines per context
    input logic [NumCtx-1:0] arrive,
    input logic [NumCtx-1:0] passed_q,

    output logic overrun_err,
    output logic deadline_err
);

  localparam int unsigned BudgetW = REL_TIME_W;
  localparam int unsigned CtxIndexW = $clog2(NumCtx);

  typedef logic [CTX_ID_W-1:0] ctx_id_t;

  // The job whose tiles are in the array is charged from its first tile start until the next
  // job's first tile starts or the job ends, at its own final done or at its retirement while
  // suspended, whichever comes first. A suspended done does not end the charge, so a preempted
  // job pays for its drain and for the wait until its preemptor starts a tile. Its count is
  // saved when the charge ends and reloaded when a later dispatch of the same job starts. A job
  // still charged when its own next first tile starts goes on from its running count. A job
  // stays new until its first tile starts, because a dispatch can end without a tile and the
  // saved count then belongs to an earlier job.
  logic                  charge_q;
  ctx_id_t               charge_ctx_q;
  logic                  charging;
  ctx_id_t               charge_ctx;
  logic                  charge_end;
  logic                  done_here;
  logic    [ NumCtx-1:0] budget_new_q;
  logic                  load_q;
  logic    [BudgetW-1:0] next_used_q;
  logic    [BudgetW-1:0] saved_used;
  logic    [BudgetW-1:0] start_used;
  logic    [BudgetW-1:0] used_q;
  logic    [BudgetW-1:0] used_base;
  logic    [BudgetW-1:0] used_next;
  logic    [BudgetW-1:0] run_budget_q;
  logic                  dl_reported_q;
  logic                  dl_live_q;

  // count of the dispatched job, taken when its first tile starts
  always_comb begin
    if (charge_q && charge_ctx_q == start_ctx) start_used = used_q;
    else if (budget_new_q[start_ctx]) start_used = '0;
    else if (load_q) start_used = saved_used;
    else start_used = next_used_q;
  end

  // the cycle of the registered final done or retirement is not charged
  assign done_here = (done_valid && !done_suspended && done_ctx == charge_ctx_q)
      || retire_susp[charge_ctx_q[CtxIndexW-1:0]];
  assign charging = start_valid || (charge_q && !done_here);
  assign charge_ctx = start_valid ? start_ctx : charge_ctx_q;
  assign charge_end = charge_q && (start_valid || done_here);

  // a job that arrives while its context is charged restarts the count
  always_comb begin
    if (arrive[charge_ctx]) used_base = '0;
    else if (start_valid) used_base = start_used;
    else used_base = used_q;
  end

  assign used_next = (&used_base) ? used_base : used_base + 1'b1;

  mar_ram_1r1w #(
      .WIDTH(BudgetW),
      .DEPTH(NumCtx)
  ) u_budget_ram (
      .clk    (clk),
      .wr_en  (charge_end),
      .wr_addr(charge_ctx_q[CtxIndexW-1:0]),
      .wr_data(arrive[charge_ctx_q] ? '0 : used_q),
      .rd_en  (dispatch_valid),
      .rd_addr(dispatch_ctx[CtxIndexW-1:0]),
      .rd_data(saved_used)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_q      <= 1'b0;
      charge_ctx_q  <= '0;
      budget_new_q  <= '0;
      load_q        <= 1'b0;
      next_used_q   <= '0;
      used_q        <= '0;
      run_budget_q  <= '0;
      overrun_err   <= 1'b0;
      deadline_err  <= 1'b0;
      dl_reported_q <= 1'b0;
      dl_live_q     <= 1'b0;
    end else begin
      charge_q     <= charging;
      charge_ctx_q <= charge_ctx;
      for (int c = 0; c < NumCtx; c++) begin
        if (arrive[c]) budget_new_q[c] <= !(charging && charge_ctx == ctx_id_t'(c));
        else if (start_valid && start_ctx == ctx_id_t'(c)) budget_new_q[c] <= 1'b0;
      end
      load_q <= handshake;
      if (load_q) next_used_q <= saved_used;
      if (start_port) run_budget_q <= budget[start_port_ctx];
      else run_budget_q <= budget[charge_ctx];
      if (charging) used_q <= used_next;
      overrun_err <= charging && run_budget_q != '0 && used_base == run_budget_q;
      // The deadline check of a job runs from its first tile start to its stop. A job that is
      // only finishing its last tiles and stores is still charged, but it no longer runs.
      deadline_err <= charging && passed_q[charge_ctx]
          && (start_valid || (dl_live_q && !stop_valid && !dl_reported_q));
      if (start_valid) dl_reported_q <= passed_q[start_ctx];
      else if (charging && passed_q[charge_ctx]) dl_reported_q <= 1'b1;
      if (start_valid) dl_live_q <= !stop_valid;
      else if (stop_valid) dl_live_q <= 1'b0;
    end
  end

`ifndef SYNTHESIS
  // A first tile start always follows a dispatch. A dispatched job can also end without a tile
  // (abort, failed load, preemption before its first tile), and a later dispatch then replaces it.
  logic waiting_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) waiting_q <= 1'b0;
    else if (handshake) waiting_q <= 1'b1;
    else if (start_valid) waiting_q <= 1'b0;
  end

  assert property (@(posedge clk) disable iff (!rst_n) !(start_valid && !waiting_q));
`endif

endmodule
