module mar_feed_tbuf
  import mar_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    localparam int unsigned Dim = CFG.ARRAY_DIM,
    localparam int unsigned Ports = 2,
    localparam int unsigned KBlock = LINE_BYTES,
    localparam int unsigned SlotW = $clog2(KBlock)
) (
    input logic clk,

    // line writes, valid only for this buffer
    input logic [Ports-1:0]                      wr_valid,
    input logic [Ports-1:0][     SlotW-1:0]      wr_slot,
    input logic [Ports-1:0][           1:0]      wr_nibbles,
    input logic [Ports-1:0][LINE_BYTES-1:0][7:0] wr_line,

    // head k-step
    input  logic                  kmajor,
    input  logic [SlotW-1:0]      col,
    output logic [  Dim-1:0][7:0] head_data
);

  logic [LINE_BYTES-1:0][7:0] stored[KBlock];

  // slot writes, where the two ports can fill the two nibbles of one pair slot together
  for (genvar s = 0; s < KBlock; s++) begin : g_slot
    logic [     Ports-1:0]      hit;
    logic [     Ports-1:0]      low_hit;
    logic [     Ports-1:0]      high_hit;
    logic [LINE_BYTES-1:0][7:0] slot_q;

    for (genvar p = 0; p < Ports; p++) begin : g_hit
      assign hit[p] = wr_valid[p] && (wr_slot[p] == SlotW'(s));
      assign low_hit[p] = hit[p] && wr_nibbles[p][0];
      assign high_hit[p] = hit[p] && wr_nibbles[p][1];
    end

    always_ff @(posedge clk) begin
      for (int c = 0; c < LINE_BYTES; c++) begin
        if (|low_hit) slot_q[c][3:0] <= low_hit[1] ? wr_line[1][c][3:0] : wr_line[0][c][3:0];
        if (|high_hit) slot_q[c][7:4] <= high_hit[1] ? wr_line[1][c][7:4] : wr_line[0][c][7:4];
      end
    end

    assign stored[s] = slot_q;
  end

  // k-major blocks read column k of every row, the others read row k
  for (genvar i = 0; i < Dim; i++) begin : g_head
    assign head_data[i] = kmajor ? stored[i][col] : stored[col][i];
  end

`ifndef SYNTHESIS
  initial assert (Dim <= KBlock);
`endif

endmodule
