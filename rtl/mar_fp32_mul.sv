module mar_fp32_mul #(
    localparam int unsigned Stages = 5
) (
    input logic clk,

    // en[s] loads stage s
    input  logic [Stages-1:0] en,
    input  logic [      31:0] a,
    input  logic [      31:0] b,
    output logic [      31:0] product
);

  localparam int unsigned SigW = 24;
  localparam int unsigned HalfW = SigW / 2;
  localparam int unsigned PartW = SigW + HalfW;
  localparam int unsigned ProdW = 2 * SigW;
  localparam int unsigned ExpW = 10;
  localparam int unsigned LzW = $clog2(ProdW + 1);
  localparam int unsigned MaxRight = ProdW + 1;
  localparam logic signed [ExpW-1:0] Bias = ExpW'(127);
  localparam logic [31:0] CanonicalNan = 32'h7fc0_0000;

  typedef struct packed {
    logic nan;
    logic infinity;
    logic zero;
  } special_t;

  special_t                         special_q    [  Stages];
  logic                             sign_q       [  Stages];
  logic signed [          ExpW-1:0] exp_q        [Stages-1];
  logic        [         PartW-1:0] part_lo_q;
  logic        [         PartW-1:0] part_hi_q;
  logic        [         ProdW-1:0] prod_q;
  logic signed [          ExpW-1:0] shift_q;
  logic        [         ProdW-1:0] prod_shift_q;
  logic        [         ProdW-1:0] norm_q;
  logic        [              31:0] product_q;

  logic                             a_nan;
  logic                             b_nan;
  logic                             a_inf;
  logic                             b_inf;
  logic                             a_zero;
  logic                             b_zero;
  logic        [          SigW-1:0] a_sig;
  logic        [          SigW-1:0] b_sig;
  special_t                         special_in;

  logic        [           LzW-1:0] lead_zeros;
  logic signed [          ExpW-1:0] lead_shift;
  logic        [         ProdW-1:0] left;
  logic        [ProdW+MaxRight-1:0] right;
  logic        [          ExpW-1:0] right_amount;

  logic                             round_up;
  logic        [            SigW:0] rounded;
  logic signed [          ExpW-1:0] out_exp;

  function automatic logic [LzW-1:0] count_lead_zeros(logic [ProdW-1:0] value);
    for (int i = ProdW - 1; i >= 0; i--) begin
      if (value[i]) return LzW'(ProdW - 1 - i);
    end
    return LzW'(ProdW);
  endfunction

  // stage 0: two 24x12 partial products and the exponent sum
  assign a_nan = (a[30:23] == '1) && (a[22:0] != '0);
  assign b_nan = (b[30:23] == '1) && (b[22:0] != '0);
  assign a_inf = (a[30:23] == '1) && (a[22:0] == '0);
  assign b_inf = (b[30:23] == '1) && (b[22:0] == '0);
  assign a_zero = a[30:0] == '0;
  assign b_zero = b[30:0] == '0;
  assign a_sig = {a[30:23] != '0, a[22:0]};
  assign b_sig = {b[30:23] != '0, b[22:0]};

  assign special_in.nan = a_nan || b_nan || (a_inf && b_zero) || (a_zero && b_inf);
  assign special_in.infinity = a_inf || b_inf;
  assign special_in.zero = a_zero || b_zero;

  always_ff @(posedge clk) begin
    if (en[0]) begin
      special_q[0] <= special_in;
      sign_q[0] <= a[31] ^ b[31];
      exp_q[0] <= $signed(
          ExpW'((a[30:23] == '0) ? 8'd1 : a[30:23])
      ) + $signed(
          ExpW'((b[30:23] == '0) ? 8'd1 : b[30:23])
      ) - Bias;
      part_lo_q <= a_sig * b_sig[HalfW-1:0];
      part_hi_q <= a_sig * b_sig[SigW-1:HalfW];
    end
  end

  // stage 1: full product, its leading one at bit 46 or 47 for normal operands
  always_ff @(posedge clk) begin
    if (en[1]) begin
      special_q[1] <= special_q[0];
      sign_q[1]    <= sign_q[0];
      exp_q[1]     <= exp_q[0];
      prod_q       <= {part_hi_q, {HalfW{1'b0}}} + ProdW'(part_lo_q);
    end
  end

  // stage 2: shift that puts the leading one at bit 47, or stops at the smallest exponent
  assign lead_zeros = count_lead_zeros(prod_q);
  assign lead_shift = $signed(ExpW'(lead_zeros));

  always_ff @(posedge clk) begin
    if (en[2]) begin
      special_q[2] <= special_q[1];
      sign_q[2]    <= sign_q[1];
      prod_shift_q <= prod_q;
      if (lead_shift < exp_q[1]) begin
        shift_q  <= lead_shift;
        exp_q[2] <= exp_q[1] + 1'b1 - lead_shift;
      end else begin
        shift_q  <= exp_q[1];
        exp_q[2] <= ExpW'(1);
      end
    end
  end

  // stage 3: left shift, or right shift with sticky below the smallest exponent
  assign left = prod_shift_q << shift_q;
  assign right_amount = (-shift_q > $signed(ExpW'(MaxRight))) ? ExpW'(MaxRight) : ExpW'(-shift_q);
  assign right = {prod_shift_q, {MaxRight{1'b0}}} >> right_amount;

  always_ff @(posedge clk) begin
    if (en[3]) begin
      special_q[3] <= special_q[2];
      sign_q[3]    <= sign_q[2];
      exp_q[3]     <= exp_q[2];
      if (shift_q < 0) norm_q <= {right[ProdW+MaxRight-1-:ProdW-1], |right[MaxRight:0]};
      else norm_q <= left;
    end
  end

  // stage 4: round to nearest even and pack
  assign round_up = norm_q[ProdW-SigW-1] && (norm_q[ProdW-SigW] || (norm_q[ProdW-SigW-2:0] != '0));
  assign rounded  = {1'b0, norm_q[ProdW-1-:SigW]} + (SigW + 1)'(round_up);
  assign out_exp  = rounded[SigW] ? exp_q[3] + 1'b1 : exp_q[3];

  always_ff @(posedge clk) begin
    if (en[4]) begin
      if (special_q[3].nan) product_q <= CanonicalNan;
      else if (special_q[3].infinity || out_exp >= $signed(ExpW'(255)))
        product_q <= {sign_q[3], 8'hff, 23'd0};
      else if (special_q[3].zero) product_q <= {sign_q[3], 31'd0};
      else if (rounded[SigW]) product_q <= {sign_q[3], out_exp[7:0], 23'd0};
      else if (!rounded[SigW-1]) product_q <= {sign_q[3], 8'd0, rounded[SigW-2:0]};
      else product_q <= {sign_q[3], out_exp[7:0], rounded[SigW-2:0]};
    end
  end

  assign product = product_q;

endmodule
