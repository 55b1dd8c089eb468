module mar_cell
  import mar_pkg::*;
#(
    // the cell is the same in every configuration
    /* verilator lint_off UNUSEDPARAM */
    parameter mar_cfg_t CFG = MAR_CFG_FULL
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk,
    input logic rst_n,

    input mar_mode_e mode,

    // operands from the left and from above
    input mar_operand_t a_in,
    input logic         a_in_valid,
    input logic         a_in_first,
    input logic         a_in_last,
    input logic         a_in_acc,
    input mar_operand_t b_in,

    // operands to the right and below
    output mar_operand_t a_out,
    output logic         a_out_valid,
    output logic         a_out_first,
    output logic         a_out_last,
    output logic         a_out_acc,
    output mar_operand_t b_out,

    // drain chain toward the top edge
    input  logic             drain_shift,
    input  logic             drain_acc,
    input  logic [ACC_W-1:0] drain_in,
    output logic [ACC_W-1:0] drain_out
);

  localparam int unsigned IntW = 8;
  localparam int unsigned NibbleW = 4;
  localparam int unsigned PartialW = 2 * (NibbleW + 1);
  localparam int unsigned ProductW = 2 * IntW;
  localparam int unsigned Accs = 2;

  // forwarded operands
  logic [   OPD_W-1:0] a_data_q;
  logic                a_zero_q;
  logic                a_valid_q;
  logic                a_first_q;
  logic                a_last_q;
  logic                a_acc_q;
  logic [   OPD_W-1:0] b_data_q;
  logic                b_zero_q;

  // stage M
  logic [    IntW-1:0] mul_a_q;
  logic [    IntW-1:0] mul_b_q;
  logic                m_valid_q;
  logic                m_first_q;
  logic                m_zero_q;
  logic                m_acc_q;

  // stage A
  logic [ProductW-1:0] product_q;
  logic                p_valid_q;
  logic                p_first_q;
  logic                p_zero_q;
  logic                p_acc_q;
  logic [   ACC_W-1:0] acc_q        [Accs];

  logic                product_zero;
  logic                mul_load;
  logic [ProductW-1:0] product;
  logic                product_load;
  logic [   ACC_W-1:0] addend;
  logic [   ACC_W-1:0] acc_sum;
  logic [   ACC_W-1:0] acc_next;
  logic                acc_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_zero_q  <= 1'b1;
      a_valid_q <= 1'b0;
      a_first_q <= 1'b0;
      a_last_q  <= 1'b0;
      a_acc_q   <= 1'b0;
      b_zero_q  <= 1'b1;
    end else begin
      a_zero_q  <= a_in.zero;
      a_valid_q <= a_in_valid;
      a_first_q <= a_in_first;
      a_last_q  <= a_in_last;
      a_acc_q   <= a_in_acc;
      b_zero_q  <= b_in.zero;
    end
  end

  // a zero operand leaves its data register untouched, only the flag moves
  always_ff @(posedge clk) begin
    if (!a_in.zero) a_data_q <= a_in.data;
  end

  always_ff @(posedge clk) begin
    if (!b_in.zero) b_data_q <= b_in.data;
  end

  assign a_out.data   = a_data_q;
  assign a_out.zero   = a_zero_q;
  assign a_out_valid  = a_valid_q;
  assign a_out_first  = a_first_q;
  assign a_out_last   = a_last_q;
  assign a_out_acc    = a_acc_q;
  assign b_out.data   = b_data_q;
  assign b_out.zero   = b_zero_q;

  // multiplier inputs
  assign product_zero = a_in.zero || b_in.zero;
  assign mul_load     = a_in_valid && !product_zero;

  always_ff @(posedge clk) begin
    if (mul_load) begin
      mul_a_q <= a_in.data[IntW-1:0];
      mul_b_q <= b_in.data[IntW-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_valid_q <= 1'b0;
      m_first_q <= 1'b0;
      m_zero_q  <= 1'b1;
      m_acc_q   <= 1'b0;
    end else begin
      m_valid_q <= a_in_valid;
      m_first_q <= a_in_first;
      m_zero_q  <= product_zero;
      m_acc_q   <= a_in_acc;
    end
  end

  // stage M, INT4xINT4 packs two signed nibbles per operand and sums both products
  logic                       pair_mode;
  logic signed [   NibbleW:0] a_high;
  logic signed [   NibbleW:0] a_low;
  logic signed [   NibbleW:0] b_high;
  logic signed [   NibbleW:0] b_low;
  logic signed [PartialW-1:0] high_high;
  logic signed [PartialW-1:0] high_low;
  logic signed [PartialW-1:0] low_high;
  logic signed [PartialW-1:0] low_low;

  assign pair_mode = (mode == MODE_I4I4);
  assign a_high    = {mul_a_q[IntW-1], mul_a_q[IntW-1:NibbleW]};
  assign a_low     = {pair_mode && mul_a_q[NibbleW-1], mul_a_q[NibbleW-1:0]};
  assign b_high    = {mul_b_q[IntW-1], mul_b_q[IntW-1:NibbleW]};
  assign b_low     = {pair_mode && mul_b_q[NibbleW-1], mul_b_q[NibbleW-1:0]};
  assign high_high = a_high * b_high;
  assign high_low  = a_high * b_low;
  assign low_high  = a_low * b_high;
  assign low_low   = a_low * b_low;

  always_comb begin
    if (pair_mode) begin
      product = ProductW'(high_high) + ProductW'(low_low);
    end else begin
      product = (ProductW'(high_high) <<< (2 * NibbleW))
          + ((ProductW'(high_low) + ProductW'(low_high)) <<< NibbleW) + ProductW'(low_low);
    end
  end

  assign product_load = m_valid_q && !m_zero_q;

  always_ff @(posedge clk) begin
    if (product_load) product_q <= product;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_valid_q <= 1'b0;
      p_first_q <= 1'b0;
      p_zero_q  <= 1'b1;
      p_acc_q   <= 1'b0;
    end else begin
      p_valid_q <= m_valid_q;
      p_first_q <= m_first_q;
      p_zero_q  <= m_zero_q;
      p_acc_q   <= m_acc_q;
    end
  end

  // stage A
  assign addend  = ACC_W'($signed(product_q));
  assign acc_sum = acc_q[p_acc_q] + addend;

  // the first k always writes, so a zero product clears the stale sum
  always_comb begin
    if (!p_first_q) acc_next = acc_sum;
    else if (p_zero_q) acc_next = '0;
    else acc_next = addend;
  end

  assign acc_write = p_valid_q && (p_first_q || !p_zero_q);

  for (genvar x = 0; x < Accs; x++) begin : g_acc
    always_ff @(posedge clk) begin
      if (drain_shift && drain_acc == 1'(x)) acc_q[x] <= drain_in;
      else if (acc_write && p_acc_q == 1'(x)) acc_q[x] <= acc_next;
    end
  end

  assign drain_out = acc_q[drain_acc];

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_shift && acc_write |-> drain_acc != p_acc_q);
  assert property (@(posedge clk) disable iff (!rst_n) a_in_valid |-> !$isunknown(
      {a_in.zero, b_in.zero, a_in_first, a_in_acc}
  ));
`endif

endmodule
