module mar_seq_track #(
    parameter  int unsigned DEPTH   = 32,
    parameter  int unsigned COUNT_W = 16,
    parameter  int unsigned GROUP_W = 1,
    localparam int unsigned IndexW  = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input logic clear,
    input logic issue,
    input logic [GROUP_W:0] issue_count,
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

  // strips after the first of a group load
  logic               fill_valid_q;
  logic [ IndexW-1:0] fill_first_q;
  logic [  GROUP_W:0] fill_count_q;
  logic [  DEPTH-1:0] fill_mask;
  logic [ IndexW-1:0] fill_distance [DEPTH];
  logic [  DEPTH-1:0] retire_bit;
  logic [  DEPTH-1:0] done_bit;

  assign head = count_q[IndexW-1:0];
  assign retire = done_q[head];
  assign in_flight = issued_q - count_q;
  assign done_distance = done_index - head;
  assign issued = issued_q;
  assign count = count_q;
  assign room = (in_flight + COUNT_W'(issue_count) <= COUNT_W'(DEPTH));

  // A load of several strips reports done under the tag of its first strip. The others are
  // marked done one cycle after the issue, and the count still stops at the first one until
  // the load completes.
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      fill_distance[i] = IndexW'(i) - fill_first_q;
      fill_mask[i] = fill_valid_q && ({1'b0, fill_distance[i]} < (IndexW + 1)'(fill_count_q));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid_q <= 1'b0;
      fill_first_q <= '0;
      fill_count_q <= '0;
    end else begin
      fill_valid_q <= issue && !clear && (issue_count > (GROUP_W + 1)'(1));
      fill_first_q <= issued_q[IndexW-1:0] + 1'b1;
      fill_count_q <= issue_count - 1'b1;
    end
  end

  // completions arrive in any order and retire in issue order
  assign retire_bit = retire ? DEPTH'(1) << head : '0;
  assign done_bit   = done_valid ? DEPTH'(1) << done_index : '0;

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
      if (issue) issued_q <= issued_q + COUNT_W'(issue_count);
      if (retire) count_q <= count_q + 1'b1;
      done_q <= (done_q & ~retire_bit) | fill_mask | done_bit;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> room && issue_count != '0);
  assert property (@(posedge clk) disable iff (!rst_n) in_flight <= COUNT_W'(DEPTH));
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> !done_q[done_index]);
  assert property (@(posedge clk) disable iff (!rst_n) (done_q & fill_mask) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) !(done_valid && fill_mask[done_index]));
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid |-> COUNT_W'(done_distance) < in_flight);
`endif

endmodule
