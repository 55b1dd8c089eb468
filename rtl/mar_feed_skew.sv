module mar_feed_skew
  import mar_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    parameter int unsigned CTRL_W = 2,
    localparam int unsigned Dim = CFG.ARRAY_DIM
) (
    input logic clk,
    input logic rst_n,

    // bit 0 of the control word is the valid bit, bit 1 enables the upper half of the rows
    input  logic         [CTRL_W-1:0]             in_ctrl,
    input  mar_operand_t [   Dim-1:0]             in_opd,
    output logic         [   Dim-1:0][CTRL_W-1:0] out_ctrl,
    output mar_operand_t [   Dim-1:0]             out_opd,

    output logic busy
);

  // one control chain shared by all rows, tapped at row i
  logic [Dim-1:0][CTRL_W-1:0] ctrl_q;
  logic [Dim-1:0]             stage_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q <= '0;
    end else begin
      ctrl_q <= {ctrl_q[Dim-2:0], in_ctrl};
    end
  end

  for (genvar d = 0; d < Dim; d++) begin : g_tap
    assign stage_valid[d] = ctrl_q[d][0];
  end

  assign busy = |stage_valid;

  // row i is delayed by i + 1 cycles
  for (genvar i = 0; i < Dim; i++) begin : g_row
    mar_operand_t row_q  [i+1];
    logic         row_on;

    // a zero operand leaves the data bits alone to save toggles
    for (genvar d = 0; d <= i; d++) begin : g_stage
      logic         load;
      mar_operand_t src;

      if (d == 0) begin : g_first
        assign load = in_ctrl[0];
        assign src  = in_opd[i];
      end else begin : g_next
        assign load = stage_valid[d-1];
        assign src  = row_q[d-1];
      end

      always_ff @(posedge clk) begin
        if (load) begin
          row_q[d].zero <= src.zero;
          if (!src.zero) row_q[d].data <= src.data;
        end
      end
    end

    // rows outside the shape carry the zero flags of the edge mask and no control
    assign row_on      = (i < Dim / 2) || ctrl_q[i][1];
    assign out_opd[i]  = row_q[i];
    assign out_ctrl[i] = row_on ? ctrl_q[i] : '0;
  end

endmodule
