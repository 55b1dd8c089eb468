module mar_cmd_wait
  import mar_pkg::*;
  import mar_cmd_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    localparam int unsigned NumCtx = CFG.NUM_CTX,
    localparam int unsigned NumSem = CFG.NUM_SEM,
    localparam int unsigned SemW = (NumSem > 1) ? $clog2(NumSem) : 1
) (
    input logic clk,
    input logic rst_n,

    // heads, of which only the semaphore and the target are read
    input logic                         load_valid,
    input logic          [CTX_ID_W-1:0] load_ctx,
    /* verilator lint_off UNUSEDSIGNAL */
    input mar_cmd_head_t                load_head,
    input mar_cmd_head_t                head      [NumCtx],
    /* verilator lint_on UNUSEDSIGNAL */

    // counters and the changes written at the next edge
    input logic [        31:0] sem_value    [NumSem],
    input logic                sem_wr_valid,
    input logic [SEM_ID_W-1:0] sem_wr_idx,
    input logic [        31:0] sem_wr_value,
    input logic                sem_inc_valid,
    input logic [SEM_ID_W-1:0] sem_inc_idx,

    output logic [NumCtx-1:0] reached
);

  logic                wr_valid_q;
  logic [SEM_ID_W-1:0] wr_idx_q;
  logic [        31:0] wr_value_q;
  logic [        31:0] count_q    [NumCtx];
  logic [  NumCtx-1:0] reached_q;
  logic [        31:0] inc_value;
  logic                load_inc;
  logic [        31:0] load_count;
  logic [  NumCtx-1:0] load_here;
  logic [  NumCtx-1:0] wr_hit;
  logic [  NumCtx-1:0] inc_hit;
  logic [        31:0] count_next [NumCtx];
  logic [        31:0] target_next[NumCtx];
  logic [        31:0] count_diff [NumCtx];

  // A software write is applied to the copies a cycle after it reaches the counters, which keeps
  // the write ports off the compare. Its value is then already in sem_value, so a load or an
  // increment of the same semaphore takes the current counter and wins over the delayed write.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q <= 1'b0;
      wr_idx_q   <= '0;
      wr_value_q <= '0;
    end else begin
      wr_valid_q <= sem_wr_valid;
      if (sem_wr_valid) begin
        wr_idx_q   <= sem_wr_idx;
        wr_value_q <= sem_wr_value;
      end
    end
  end

  // counter of a loaded head, as it will be after this edge
  assign inc_value  = sem_value[sem_inc_idx[SemW-1:0]] + 1'b1;
  assign load_inc   = sem_inc_valid && (sem_inc_idx == load_head.sem);
  assign load_count = load_inc ? inc_value : sem_value[load_head.sem[SemW-1:0]];

  // Every context keeps a copy of its head's counter, which follows the increment and write
  // buses, so no context reads the whole counter file.
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      load_here[c] = load_valid && (load_ctx == CTX_ID_W'(c));
      wr_hit[c] = wr_valid_q && (wr_idx_q == head[c].sem);
      inc_hit[c] = sem_inc_valid && (sem_inc_idx == head[c].sem);
      if (load_here[c]) count_next[c] = load_count;
      else if (inc_hit[c]) count_next[c] = inc_value;
      else if (wr_hit[c]) count_next[c] = wr_value_q;
      else count_next[c] = count_q[c];
      target_next[c] = load_here[c] ? load_head.target : head[c].target;
      count_diff[c]  = count_next[c] - target_next[c];
    end
  end

  // Reached when (counter - target) mod 2^32 is below 2^31. The reset head is a NOP with target
  // 0 on a zero counter, which counts as reached.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NumCtx; c++) count_q[c] <= '0;
      reached_q <= '1;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        count_q[c]   <= count_next[c];
        reached_q[c] <= !count_diff[c][31];
      end
    end
  end

  assign reached = reached_q;

`ifndef SYNTHESIS
  // the copy equals the counter of the head, except in the cycle after a write to it
  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx_checks
    assert property (@(posedge clk) disable iff (!rst_n)
                     (count_q[c] == sem_value[head[c].sem[SemW-1:0]])
                     || (wr_valid_q && (wr_idx_q == head[c].sem)));
    assert property (@(posedge clk) disable iff (!rst_n)
                     reached_q[c] == ((count_q[c] - head[c].target) < 32'h8000_0000));
  end
  assert property (@(posedge clk) disable iff (!rst_n) sem_inc_valid |-> 32'(sem_inc_idx) < NumSem);
  assert property (@(posedge clk) disable iff (!rst_n) load_valid |-> 32'(load_ctx) < NumCtx);
`endif

endmodule
