module mar_seq_track #(
    parameter  int unsigned DEPTH   = 32,
    parameter  int unsigned COUNT_W = 16,
    localparam int unsigned IndexW  = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input logic clear,
    input logic issue,
    input logic done_valid,
    input logic [IndexW-1:0] done_index,

    output logic [COUNT_W-1:0] issued,
    output logic [COUNT_W-1:0] count,
    output logic room
);

  logic [  DEPTH-1:0] done_q;
  logic [COUNT_W-1:0] issued_q;
  logic [COUNT_W-1:0] count_q;
  logic [ IndexW-1:0] head;
  logic [COUNT_W-1:0] in_flight;
  logic [ IndexW-1:0] done_distance;
  logic               retire;

  assign head = count_q[IndexW-1:0];
  assign retire = done_q[head];
  assign in_flight = issued_q - count_q;
  assign done_distance = done_index - head;
  assign issued = issued_q;
  assign count = count_q;
  assign room = (in_flight < COUNT_W'(DEPTH));

  // completions arrive in any order and retire in issue order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q   <= '0;
      issued_q <= '0;
      count_q  <= '0;
    end else if (clear) begin
      done_q   <= '0;
      issued_q <= '0;
      count_q  <= '0;
    end else begin
      if (issue) issued_q <= issued_q + 1'b1;
      if (retire) begin
        done_q[head] <= 1'b0;
        count_q <= count_q + 1'b1;
      end
      if (done_valid) done_q[done_index] <= 1'b1;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> room);
  assert property (@(posedge clk) disable iff (!rst_n) in_flight <= COUNT_W'(DEPTH));
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> !done_q[done_index]);
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid |-> COUNT_W'(done_distance) < in_flight);
`endif

endmodule
