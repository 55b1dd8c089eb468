module mar_sched_budget
  import mar_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    localparam int unsigned NumCtx = CFG.NUM_CTX
) (
    input logic clk,
    input logic rst_n,

    input logic [REL_TIME_W-1:0] budget[NumCtx],

    // dispatch and running job
    input logic                dispatch_valid,
    input logic [CTX_ID_W-1:0] dispatch_ctx,
    input logic                handshake,
    input logic [  NumCtx-1:0] running_q,
    input logic                running_any,
    input logic [CTX_ID_W-1:0] run_ctx_q,
    input logic                counting,
    input logic                job_done,

    // new jobs and passed deadlines per context
    input logic [NumCtx-1:0] arrive,
    input logic [NumCtx-1:0] passed_q,

    output logic overrun_err,
    output logic deadline_err
);

  localparam int unsigned BudgetW = REL_TIME_W;

  typedef logic [CTX_ID_W-1:0] ctx_id_t;

  logic [ NumCtx-1:0] budget_new_q;
  logic               load_q;
  logic               load_new_q;
  logic [BudgetW-1:0] saved_used;
  logic [BudgetW-1:0] used_q;
  logic [BudgetW-1:0] used_base;
  logic [BudgetW-1:0] used_next;
  logic [BudgetW-1:0] run_budget_q;
  logic               dl_reported_q;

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

endmodule
