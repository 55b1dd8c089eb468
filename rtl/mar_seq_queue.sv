module mar_seq_queue #(
    parameter type data_t = logic [31:0],
    parameter int unsigned DEPTH = 4,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic  push_valid,
    output logic  push_ready,
    input  data_t push_data,

    output logic               pop_valid,
    input  logic               pop_ready,
    output data_t              pop_data,
    output logic  [CountW-1:0] count,

    // remove the youngest entries; trim_data is the oldest of them
    input  logic               trim_valid,
    input  logic  [CountW-1:0] trim_count,
    output data_t              trim_data
);

  localparam int unsigned PtrW = $clog2(DEPTH);

  data_t              mem_q    [DEPTH];
  logic  [  PtrW-1:0] wr_ptr_q;
  logic  [  PtrW-1:0] rd_ptr_q;
  logic  [CountW-1:0] count_q;
  logic  [  PtrW-1:0] trim_ptr;
  logic               push;
  logic               pop;
  logic               trim;

  assign push_ready = (count_q != CountW'(DEPTH));
  assign pop_valid = (count_q != '0);
  assign pop_data = mem_q[rd_ptr_q];
  assign push = push_valid && push_ready;
  assign pop = pop_valid && pop_ready;
  assign trim = trim_valid && (trim_count != '0);
  assign count = count_q;

  // pointers wrap at a power of two
  assign trim_ptr = wr_ptr_q - PtrW'(trim_count);
  assign trim_data = mem_q[trim_ptr];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (trim) wr_ptr_q <= trim_ptr;
      else if (push) wr_ptr_q <= wr_ptr_q + 1'b1;
      if (pop) rd_ptr_q <= rd_ptr_q + 1'b1;
      count_q <= count_q + CountW'(push) - CountW'(pop) - (trim ? trim_count : '0);
    end
  end

  // storage holds data only, so it needs no reset
  always_ff @(posedge clk) begin
    if (push) mem_q[wr_ptr_q] <= push_data;
  end

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2 && (DEPTH & (DEPTH - 1)) == 0);
  end

  assert property (@(posedge clk) disable iff (!rst_n) count_q <= CountW'(DEPTH));
  assert property (@(posedge clk) disable iff (!rst_n) push_valid && !push_ready |=> push_valid);
  assert property (@(posedge clk) disable iff (!rst_n) !(trim && push));
  assert property (@(posedge clk) disable iff (!rst_n)
      trim |-> 32'(trim_count) + 32'(pop) <= 32'(count_q));
`endif

endmodule
