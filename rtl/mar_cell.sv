module mar_cell
  import mar_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // operands from the left and from above
    input mar_operand_t a_in,
    input logic         a_in_valid,
    input logic         a_in_first,
    input logic         a_in_last,
    input logic         a_in_acc,
    input logic         a_in_slot,
    input mar_mode_e    a_in_mode,
    input mar_operand_t b_in,

    // operands to the right and below
    output mar_operand_t a_out,
    output logic         a_out_valid,
    output logic         a_out_first,
    output logic         a_out_last,
    output logic         a_out_acc,
    output logic         a_out_slot,
    output mar_mode_e    a_out_mode,
    output mar_operand_t b_out,

    // drain chain toward the top edge
    input  logic             drain_shift,
    input  logic             drain_slot,
    input  logic [ACC_W-1:0] drain_in,
    output logic [ACC_W-1:0] drain_out
);

  localparam int unsigned IntW = 8;
  localparam int unsigned NibbleW = 4;
  localparam int unsigned PartialW = 2 * (NibbleW + 1);
  localparam int unsigned ProductW = 2 * IntW;
  localparam int unsigned Accs = 2;
  localparam int unsigned Slots = 2;
  localparam logic [ACC_W-1:0] PlusZero = '0;

  // forwarded operands
  logic      [   OPD_W-1:0] a_data_q;
  logic                     a_zero_q;
  logic                     a_valid_q;
  logic                     a_first_q;
  logic                     a_last_q;
  logic                     a_acc_q;
  logic                     a_slot_q;
  mar_mode_e                a_mode_q;
  logic      [   OPD_W-1:0] b_data_q;
  logic                     b_zero_q;

  // stage M
  logic      [   OPD_W-1:0] mul_a_q;
  logic      [   OPD_W-1:0] mul_b_q;
  logic                     m_valid_q;
  logic                     m_first_q;
  logic                     m_last_q;
  logic                     m_single_q;
  logic                     m_zero_q;
  logic                     m_acc_q;
  logic                     m_slot_q;
  logic                     m_fp_q;
  logic                     m_pair_q;
  logic                     m_nan_q;
  logic                     m_infinity_q;

  // stage A, and the first FP32 adder stage
  logic      [ProductW-1:0] product_q;
  logic                     p_valid_q;
  logic                     p_first_q;
  logic                     p_last_q;
  logic                     p_single_q;
  logic                     p_zero_q;
  logic                     p_acc_q;
  logic                     p_slot_q;
  logic                     p_fp_q;
  logic      [   ACC_W-1:0] acc_q             [ Accs];

  // second FP32 adder stage, then the fold of both accumulators
  logic                     s_write_q;
  logic                     s_zero_q;
  logic                     s_acc_q;
  logic                     s_last_q;
  logic                     s_single_q;
  logic                     s_slot_q;
  logic                     fold_q;
  logic                     fold_single_q;
  logic                     fold_slot_q;
  logic                     fold_write_q;
  logic                     fold_write_slot_q;

  logic      [   ACC_W-1:0] drain_q           [Slots];
  logic                     after_first_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_zero_q  <= 1'b1;
      a_valid_q <= 1'b0;
      a_first_q <= 1'b0;
      a_last_q  <= 1'b0;
      a_acc_q   <= 1'b0;
      a_slot_q  <= 1'b0;
      a_mode_q  <= MODE_I8I8;
      b_zero_q  <= 1'b1;
    end else begin
      a_zero_q  <= a_in.zero;
      a_valid_q <= a_in_valid;
      a_first_q <= a_in_first;
      a_last_q  <= a_in_last;
      a_acc_q   <= a_in_acc;
      a_slot_q  <= a_in_slot;
      a_mode_q  <= a_in_mode;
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

  assign a_out.data  = a_data_q;
  assign a_out.zero  = a_zero_q;
  assign a_out_valid = a_valid_q;
  assign a_out_first = a_first_q;
  assign a_out_last  = a_last_q;
  assign a_out_acc   = a_acc_q;
  assign a_out_slot  = a_slot_q;
  assign a_out_mode  = a_mode_q;
  assign b_out.data  = b_data_q;
  assign b_out.zero  = b_zero_q;

  // zero, NaN and infinity products
  logic         fp_in;
  logic         a_special;
  logic         b_special;
  logic         a_infinity;
  logic         a_nan;
  logic         b_nan;
  logic         b_infinity;
  logic         product_zero;
  logic         product_nan;
  logic         product_infinity;
  logic         acc_first;
  logic         mul_load;

  // the other FP8 fields are first read in stage M
  /* verilator lint_off UNUSEDSIGNAL */
  mar_fp8_dec_t a_fp;
  mar_fp8_dec_t b_fp;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fp_in = (a_in_mode == MODE_FP8);
  assign a_fp = mar_fp8_dec_t'(a_in.data);
  assign b_fp = mar_fp8_dec_t'(b_in.data);
  assign a_infinity = fp_in && !a_in.zero && a_fp.infinity;
  assign b_infinity = fp_in && !b_in.zero && b_fp.infinity;
  assign a_nan = fp_in && !a_in.zero && a_fp.nan;
  assign b_nan = fp_in && !b_in.zero && b_fp.nan;
  assign a_special = a_infinity || a_nan;
  assign b_special = b_infinity || b_nan;

  // in FP8 a zero times an infinity or a NaN is not a zero product
  assign product_zero = (a_in.zero && !b_special) || (b_in.zero && !a_special);
  assign product_nan = a_nan || b_nan || (a_in.zero && b_infinity) || (b_in.zero && a_infinity);
  assign product_infinity = !product_nan && (a_infinity || b_infinity);

  // in FP8 the step after the first is the first one into the odd accumulator
  assign acc_first = a_in_first || (fp_in && after_first_q);
  assign mul_load = a_in_valid && !product_zero;

  always_ff @(posedge clk) begin
    if (mul_load) begin
      mul_a_q <= a_in.data;
      mul_b_q <= b_in.data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      after_first_q <= 1'b0;
      m_valid_q     <= 1'b0;
      m_first_q     <= 1'b0;
      m_last_q      <= 1'b0;
      m_single_q    <= 1'b0;
      m_zero_q      <= 1'b1;
      m_acc_q       <= 1'b0;
      m_slot_q      <= 1'b0;
      m_fp_q        <= 1'b0;
      m_pair_q      <= 1'b0;
      m_nan_q       <= 1'b0;
      m_infinity_q  <= 1'b0;
    end else begin
      if (a_in_valid) after_first_q <= a_in_first;
      m_valid_q    <= a_in_valid;
      m_first_q    <= acc_first;
      m_last_q     <= a_in_last;
      m_single_q   <= a_in_first && a_in_last;
      m_zero_q     <= product_zero;
      m_acc_q      <= a_in_acc;
      m_slot_q     <= a_in_slot;
      m_fp_q       <= fp_in;
      m_pair_q     <= (a_in_mode == MODE_I4I4);
      m_nan_q      <= product_nan;
      m_infinity_q <= product_infinity;
    end
  end

  // stage M, INT4xINT4 packs two signed nibbles per operand and sums both products
  logic signed [   NibbleW:0] a_high;
  logic signed [   NibbleW:0] a_low;
  logic signed [   NibbleW:0] b_high;
  logic signed [   NibbleW:0] b_low;
  logic signed [PartialW-1:0] high_high;
  logic signed [PartialW-1:0] high_low;
  logic signed [PartialW-1:0] low_high;
  logic signed [PartialW-1:0] low_low;
  logic        [ProductW-1:0] int_product;
  logic        [ProductW-1:0] fp_product;
  logic                       product_load;

  assign a_high    = {mul_a_q[IntW-1], mul_a_q[IntW-1:NibbleW]};
  assign a_low     = {m_pair_q && mul_a_q[NibbleW-1], mul_a_q[NibbleW-1:0]};
  assign b_high    = {mul_b_q[IntW-1], mul_b_q[IntW-1:NibbleW]};
  assign b_low     = {m_pair_q && mul_b_q[NibbleW-1], mul_b_q[NibbleW-1:0]};
  assign high_high = a_high * b_high;
  assign high_low  = a_high * b_low;
  assign low_high  = a_low * b_high;
  assign low_low   = a_low * b_low;

  always_comb begin
    if (m_pair_q) begin
      int_product = ProductW'(high_high) + ProductW'(low_low);
    end else begin
      int_product = (ProductW'(high_high) <<< (2 * NibbleW))
          + ((ProductW'(high_low) + ProductW'(low_high)) <<< NibbleW) + ProductW'(low_low);
    end
  end

  mar_fp8_mul u_fp8_mul (
      .a       (mar_fp8_dec_t'(mul_a_q)),
      .b       (mar_fp8_dec_t'(mul_b_q)),
      .nan     (m_nan_q),
      .infinity(m_infinity_q),
      .product (fp_product)
  );

  assign product_load = m_valid_q && !m_zero_q;

  always_ff @(posedge clk) begin
    if (product_load) product_q <= m_fp_q ? fp_product : int_product;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_valid_q  <= 1'b0;
      p_first_q  <= 1'b0;
      p_last_q   <= 1'b0;
      p_single_q <= 1'b0;
      p_zero_q   <= 1'b1;
      p_acc_q    <= 1'b0;
      p_slot_q   <= 1'b0;
      p_fp_q     <= 1'b0;
    end else begin
      p_valid_q  <= m_valid_q;
      p_first_q  <= m_first_q;
      p_last_q   <= m_last_q;
      p_single_q <= m_single_q;
      p_zero_q   <= m_zero_q;
      p_acc_q    <= m_acc_q;
      p_slot_q   <= m_slot_q;
      p_fp_q     <= m_fp_q;
    end
  end

  // stage A, integer: accumulator 0 only, and the last k-step writes a drain register
  logic [ACC_W-1:0] addend;
  logic [ACC_W-1:0] int_sum;
  logic [ACC_W-1:0] int_next;
  logic             int_write;
  logic             int_capture;

  assign addend  = ACC_W'($signed(product_q));
  assign int_sum = acc_q[0] + addend;

  // the first k always writes, so a zero product clears the stale sum
  always_comb begin
    if (p_first_q) int_next = p_zero_q ? PlusZero : addend;
    else if (p_zero_q) int_next = acc_q[0];
    else int_next = int_sum;
  end

  assign int_write   = p_valid_q && !p_fp_q && !p_last_q && (p_first_q || !p_zero_q);
  assign int_capture = p_valid_q && !p_fp_q && p_last_q;

  // FP32 adder, shared by the accumulate loop and the fold
  logic [ACC_W-1:0] fp_x;
  logic [ACC_W-1:0] fp_y;
  logic [ACC_W-1:0] fp_sum;
  logic             fp_add;
  logic             fp_load;

  assign fp_add  = p_valid_q && p_fp_q && !p_zero_q;
  assign fp_load = fp_add || fold_q;

  always_comb begin
    if (fold_q) begin
      fp_x = acc_q[0];
      fp_y = fold_single_q ? PlusZero : acc_q[1];
    end else begin
      fp_x = p_first_q ? PlusZero : acc_q[p_acc_q];
      fp_y = {product_q, (ACC_W - ProductW)'(0)};
    end
  end

  mar_cell_fp_add u_fp32_add (
      .clk (clk),
      .load(fp_load),
      .x   (fp_x),
      .y   (fp_y),
      .sum (fp_sum)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_write_q         <= 1'b0;
      s_zero_q          <= 1'b1;
      s_acc_q           <= 1'b0;
      s_last_q          <= 1'b0;
      s_single_q        <= 1'b0;
      s_slot_q          <= 1'b0;
      fold_q            <= 1'b0;
      fold_single_q     <= 1'b0;
      fold_slot_q       <= 1'b0;
      fold_write_q      <= 1'b0;
      fold_write_slot_q <= 1'b0;
    end else begin
      s_write_q         <= p_valid_q && p_fp_q && (p_first_q || !p_zero_q);
      s_zero_q          <= p_zero_q;
      s_acc_q           <= p_acc_q;
      s_last_q          <= p_valid_q && p_fp_q && p_last_q;
      s_single_q        <= p_single_q;
      s_slot_q          <= p_slot_q;
      fold_q            <= s_last_q;
      fold_single_q     <= s_single_q;
      fold_slot_q       <= s_slot_q;
      fold_write_q      <= fold_q;
      fold_write_slot_q <= fold_slot_q;
    end
  end

  // accumulators
  for (genvar x = 0; x < Accs; x++) begin : g_acc
    always_ff @(posedge clk) begin
      if (s_write_q && s_acc_q == 1'(x)) acc_q[x] <= s_zero_q ? PlusZero : fp_sum;
      else if (int_write && x == 0) acc_q[x] <= int_next;
    end
  end

  // drain registers, one tile each
  for (genvar x = 0; x < Slots; x++) begin : g_drain
    always_ff @(posedge clk) begin
      if (drain_shift && drain_slot == 1'(x)) drain_q[x] <= drain_in;
      else if (int_capture && p_slot_q == 1'(x)) drain_q[x] <= int_next;
      else if (fold_write_q && fold_write_slot_q == 1'(x)) drain_q[x] <= fp_sum;
    end
  end

  assign drain_out = drain_q[drain_slot];

`ifndef SYNTHESIS
  logic [Slots-1:0] capture_pending;

  for (genvar x = 0; x < Slots; x++) begin : g_pending
    assign capture_pending[x] = (a_valid_q && a_last_q && a_slot_q == 1'(x))
        || (m_valid_q && m_last_q && m_slot_q == 1'(x))
        || (p_valid_q && p_last_q && p_slot_q == 1'(x)) || (s_last_q && s_slot_q == 1'(x))
        || (fold_q && fold_slot_q == 1'(x)) || (fold_write_q && fold_write_slot_q == 1'(x));
  end

  assert property (@(posedge clk) disable iff (!rst_n) a_in_valid |-> !$isunknown(
      {a_in.zero, b_in.zero, a_in_first, a_in_last, a_in_acc, a_in_slot, a_in_mode}
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      a_in_valid && a_in_mode != MODE_FP8 |-> !a_in_acc);
  assert property (@(posedge clk) disable iff (!rst_n)
      a_in_valid && a_in_mode == MODE_FP8 && a_in_first |-> !a_in_acc);

  // a tile's sums stay in their drain register until every shift has passed
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_shift |-> !capture_pending[drain_slot]);
  assert property (@(posedge clk) disable iff (!rst_n)
      !(int_capture && fold_write_q && p_slot_q == fold_write_slot_q));

  // the two cycles after an FP8 tile's last step stay free for the fold
  assert property (@(posedge clk) disable iff (!rst_n) s_last_q || fold_q |-> !p_valid_q);
  assert property (@(posedge clk) disable iff (!rst_n) !(s_write_q && int_write));
`endif

endmodule
