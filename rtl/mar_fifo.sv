module mar_fifo #(
    parameter type data_t = logic [31:0],
    parameter int unsigned DEPTH = 2,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push_valid,
    output logic               push_ready,
    input  data_t              push_data,
    output logic               pop_valid,
    input  logic               pop_ready,
    output data_t              pop_data,
    output logic  [CountW-1:0] count
);

  localparam int unsigned PtrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  data_t              mem_q    [DEPTH];
  logic  [  PtrW-1:0] wr_ptr_q;
  logic  [  PtrW-1:0] rd_ptr_q;
  logic  [CountW-1:0] count_q;
  logic               push;
  logic               pop;

  assign push_ready = (count_q != CountW'(DEPTH));
  assign pop_valid  = (count_q != '0);
  assign pop_data   = mem_q[rd_ptr_q];
  assign push       = push_valid && push_ready;
  assign pop        = pop_valid && pop_ready;
  assign count      = count_q;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) wr_ptr_q <= next_ptr(wr_ptr_q);
      if (pop) rd_ptr_q <= next_ptr(rd_ptr_q);
      count_q <= count_q + CountW'(push) - CountW'(pop);
    end
  end

  // storage holds data only, so it needs no reset
  always_ff @(posedge clk) begin
    if (push) mem_q[wr_ptr_q] <= push_data;
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count_q) <= DEPTH);
  assert property (@(posedge clk) disable iff (!rst_n) push_valid && !push_ready |=> push_valid);
`endif

endmodule
