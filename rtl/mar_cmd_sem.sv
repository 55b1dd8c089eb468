module mar_cmd_sem
  import mar_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    localparam int unsigned NumSem = CFG.NUM_SEM,
    localparam int unsigned SemW = (NumSem > 1) ? $clog2(NumSem) : 1
) (
    input logic clk,
    input logic rst_n,

    // increment of a SEM_SIGNAL whose record is sent
    input logic                inc_valid,
    input logic [SEM_ID_W-1:0] inc_idx,

    // software writes
    input logic                sem_wr_valid,
    input logic [SEM_ID_W-1:0] sem_wr_idx,
    input logic [        31:0] sem_wr_value,

    output logic [        31:0] value        [NumSem],
    // increment written at the next edge
    output logic                inc_apply,
    output logic [SEM_ID_W-1:0] inc_apply_idx,
    output logic                changed,
    output logic                changed_prev
);

  logic [    31:0] sem_q     [NumSem];
  logic            inc_q;
  logic [SemW-1:0] inc_idx_q;
  logic            changed_q;

  assign changed = sem_wr_valid || inc_q;

  // a software write wins over an increment
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NumSem; s++) sem_q[s] <= '0;
      inc_q     <= 1'b0;
      inc_idx_q <= '0;
      changed_q <= 1'b0;
    end else begin
      inc_q     <= inc_valid;
      inc_idx_q <= inc_idx[SemW-1:0];
      changed_q <= changed;
      for (int s = 0; s < NumSem; s++) begin
        if (sem_wr_valid && (sem_wr_idx == SEM_ID_W'(s))) sem_q[s] <= sem_wr_value;
        else if (inc_q && (inc_idx_q == SemW'(s))) sem_q[s] <= sem_q[s] + 1'b1;
      end
    end
  end

  assign value = sem_q;
  assign inc_apply = inc_q;
  assign inc_apply_idx = SEM_ID_W'(inc_idx_q);
  assign changed_prev = changed_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) inc_valid |-> 32'(inc_idx) < NumSem);
`endif

endmodule
