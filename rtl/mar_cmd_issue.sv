module mar_cmd_issue
  import mar_pkg::*;
  import mar_cmd_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    localparam int unsigned NumCtx = CFG.NUM_CTX,
    localparam int unsigned NumSem = CFG.NUM_SEM,
    localparam int unsigned CtxW = (NumCtx > 1) ? $clog2(NumCtx) : 1
) (
    input logic clk,
    input logic rst_n,

    // heads offered for local execution
    input  logic          [NumCtx-1:0] req,
    input  mar_cmd_head_t              head      [NumCtx],
    input  logic          [NumCtx-1:0] skip,
    input  logic          [NumCtx-1:0] abort_arm,
    input  logic          [NumCtx-1:0] budget_arm,
    output logic                       sel_valid,
    output logic          [NumCtx-1:0] sel_grant,

    // semaphore counters
    input logic [31:0] sem_value[NumSem],

    // issue stage
    output logic                      issue_valid,
    output logic                      issue_go,
    output logic                      issue_abort,
    output logic                      issue_budget,
    output logic           [CtxW-1:0] issue_ctx,
    output mar_cmd_entry_t            issue_entry,
    output logic                      busy
);

  localparam int unsigned SemW = (NumSem > 1) ? $clog2(NumSem) : 1;

  logic                          h1_valid_q;
  logic           [    CtxW-1:0] h1_ctx_q;
  logic                          h2_valid_q;
  logic           [    CtxW-1:0] h2_ctx_q;
  mar_cmd_kind_e                 h2_kind_q;
  logic                          h2_eoj_q;
  logic                          h2_irq_q;
  logic           [SEM_ID_W-1:0] h2_sem_q;
  logic           [        31:0] h2_target_q;
  logic                          h2_skip_q;
  logic                          h2_abort_q;
  logic                          h2_budget_q;
  logic           [        31:0] h2_sem_value;
  logic                          h2_reached;
  logic                          h2_go;
  mar_status_e                   h2_status;
  logic                          h3_valid_q;
  logic                          h3_go_q;
  logic                          h3_abort_q;
  logic                          h3_budget_q;
  logic           [    CtxW-1:0] h3_ctx_q;
  mar_cmd_entry_t                h3_entry_q;
  logic                          late_abort;
  logic           [    CtxW-1:0] sel_idx;

  // select
  mar_cmd_arbiter #(
      .N(NumCtx)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .accept     (1'b1),
      .grant_valid(sel_valid),
      .grant      (sel_grant),
      .grant_idx  (sel_idx)
  );

  // read head, compare semaphore, issue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h1_valid_q  <= 1'b0;
      h1_ctx_q    <= '0;
      h2_valid_q  <= 1'b0;
      h2_ctx_q    <= '0;
      h2_kind_q   <= HEAD_NOP;
      h2_eoj_q    <= 1'b0;
      h2_irq_q    <= 1'b0;
      h2_sem_q    <= '0;
      h2_target_q <= '0;
      h2_skip_q   <= 1'b0;
      h2_abort_q  <= 1'b0;
      h2_budget_q <= 1'b0;
      h3_valid_q  <= 1'b0;
      h3_go_q     <= 1'b0;
      h3_abort_q  <= 1'b0;
      h3_budget_q <= 1'b0;
      h3_ctx_q    <= '0;
      h3_entry_q  <= '0;
    end else begin
      h1_valid_q <= sel_valid;
      if (sel_valid) h1_ctx_q <= sel_idx;

      h2_valid_q <= h1_valid_q;
      if (h1_valid_q) begin
        h2_ctx_q    <= h1_ctx_q;
        h2_kind_q   <= head[h1_ctx_q].kind;
        h2_eoj_q    <= head[h1_ctx_q].end_of_job;
        h2_irq_q    <= head[h1_ctx_q].irq;
        h2_sem_q    <= head[h1_ctx_q].sem;
        h2_target_q <= head[h1_ctx_q].target;
        h2_skip_q   <= skip[h1_ctx_q];
        h2_abort_q  <= abort_arm[h1_ctx_q];
        h2_budget_q <= budget_arm[h1_ctx_q];
      end

      h3_valid_q <= h2_valid_q;
      if (h2_valid_q) begin
        h3_go_q               <= h2_go;
        h3_abort_q            <= h2_abort_q;
        h3_budget_q           <= h2_budget_q && !h2_abort_q;
        h3_ctx_q              <= h2_ctx_q;
        h3_entry_q.valid      <= 1'b1;
        h3_entry_q.status     <= h2_status;
        h3_entry_q.end_of_job <= h2_eoj_q;
        h3_entry_q.irq        <= h2_irq_q;
        h3_entry_q.signal     <= (h2_kind_q == HEAD_SIGNAL);
        h3_entry_q.sem        <= h2_sem_q;
      end
    end
  end

  // a wait is reached when (counter - target) mod 2^32 is below 2^31
  assign h2_sem_value = sem_value[h2_sem_q[SemW-1:0]];
  assign h2_reached = ((h2_sem_value - h2_target_q) >> 31) == 32'd0;
  assign h2_go = h2_abort_q || h2_skip_q || (h2_kind_q != HEAD_WAIT) || h2_reached;

  // a software abort wins over an overrun owed by the same head
  always_comb begin
    if (h2_abort_q) h2_status = ST_SW_ABORT;
    else if (h2_budget_q) h2_status = ST_BUDGET_ABORT;
    else if (h2_skip_q) h2_status = ST_SKIPPED;
    else if (h2_kind_q == HEAD_BAD) h2_status = ST_DECODE_ERROR;
    else if (h2_kind_q == HEAD_FETCH_ERR) h2_status = ST_DMA_ERROR;
    else h2_status = ST_OK;
  end

  // An ABORT in the read or compare stage arms the head after its flag was read, so the flag is
  // read again at issue, and the head issues as SW_ABORT instead of leaving the flag to the next.
  assign late_abort = h3_valid_q && abort_arm[h3_ctx_q];

  always_comb begin
    issue_entry = h3_entry_q;
    if (late_abort) issue_entry.status = ST_SW_ABORT;
  end

  assign issue_valid = h3_valid_q;
  assign issue_go = h3_go_q || late_abort;
  assign issue_abort = h3_abort_q || late_abort;
  assign issue_budget = h3_budget_q && !late_abort;
  assign issue_ctx = h3_ctx_q;
  assign busy = h1_valid_q || h2_valid_q || h3_valid_q;

`ifndef SYNTHESIS
  // a context is in the pipeline at most once
  assert property (@(posedge clk) disable iff (!rst_n) h1_valid_q && h2_valid_q |-> h1_ctx_q != h2_ctx_q);
  assert property (@(posedge clk) disable iff (!rst_n) h1_valid_q && h3_valid_q |-> h1_ctx_q != h3_ctx_q);
  assert property (@(posedge clk) disable iff (!rst_n) h2_valid_q && h3_valid_q |-> h2_ctx_q != h3_ctx_q);
  assert property (@(posedge clk) disable iff (!rst_n) sel_valid |-> $onehot(sel_grant));
  assert property (@(posedge clk) disable iff (!rst_n) sel_valid |-> (sel_grant & ~req) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) !(issue_abort && issue_budget));
`endif

endmodule
