module mar_fp32_add #(
    localparam int unsigned Stages = 4
) (
    input logic clk,

    // en[s] loads stage s
    input  logic [Stages-1:0] en,
    input  logic [      31:0] a,
    input  logic [      31:0] b,
    output logic [      31:0] sum
);

  localparam int unsigned SigW = 24;
  localparam int unsigned ExtW = SigW + 3;
  localparam int unsigned ExpW = 8;
  localparam int unsigned AlignW = 2 * ExtW - 3;
  localparam int unsigned MaxAlign = AlignW - 1;
  localparam int unsigned LzW = $clog2(ExtW + 1);
  localparam logic [31:0] CanonicalNan = 32'h7fc0_0000;

  typedef struct packed {
    logic nan;
    logic infinity;
    logic sign;
  } special_t;

  // stage registers
  special_t              special_q  [  Stages];
  logic                  sign_q     [Stages-1];
  logic                  zero_sign_q[Stages-1];
  logic                  subtract_q;
  logic     [  ExpW-1:0] exp_q      [Stages-1];
  logic     [  ExtW-1:0] big_q;
  logic     [  ExtW-1:0] small_q;
  logic     [    ExtW:0] raw_q;
  logic     [  ExtW-1:0] norm_q;
  logic     [      31:0] sum_q;

  // operand decode
  logic                  a_nan;
  logic                  b_nan;
  logic                  a_inf;
  logic                  b_inf;
  logic                  a_larger;
  logic     [      30:0] big_mag;
  logic     [      30:0] small_mag;
  logic     [  ExpW-1:0] big_exp;
  logic     [  ExpW-1:0] small_exp;
  logic     [  ExpW-1:0] exp_gap;
  logic     [  SigW-1:0] small_sig;
  logic     [AlignW-1:0] aligned;
  special_t              special_in;

  // normalize
  logic     [   LzW-1:0] lead_zeros;
  logic     [  ExpW-1:0] norm_shift;
  logic     [  ExtW-1:0] shifted;

  // round
  logic                  round_up;
  logic     [    SigW:0] rounded;
  logic     [    ExpW:0] out_exp;
  logic                  overflow;

  function automatic logic [ExpW-1:0] effective_exp(logic [ExpW-1:0] field);
    return (field == '0) ? ExpW'(1) : field;
  endfunction

  function automatic logic [LzW-1:0] count_lead_zeros(logic [ExtW-1:0] value);
    for (int i = ExtW - 1; i >= 0; i--) begin
      if (value[i]) return LzW'(ExtW - 1 - i);
    end
    return LzW'(ExtW);
  endfunction

  // stage 0: order by magnitude and align the smaller operand
  assign a_nan = (a[30:23] == '1) && (a[22:0] != '0);
  assign b_nan = (b[30:23] == '1) && (b[22:0] != '0);
  assign a_inf = (a[30:23] == '1) && (a[22:0] == '0);
  assign b_inf = (b[30:23] == '1) && (b[22:0] == '0);
  assign a_larger = a[30:0] >= b[30:0];
  assign big_mag = a_larger ? a[30:0] : b[30:0];
  assign small_mag = a_larger ? b[30:0] : a[30:0];
  assign big_exp = effective_exp(big_mag[30:23]);
  assign small_exp = effective_exp(small_mag[30:23]);
  assign exp_gap = big_exp - small_exp;
  assign small_sig = {small_mag[30:23] != '0, small_mag[22:0]};
  assign aligned    = {small_sig, {(AlignW - SigW) {1'b0}}}
      >> ((exp_gap > ExpW'(MaxAlign)) ? ExpW'(MaxAlign) : exp_gap);

  assign special_in.nan = a_nan || b_nan || (a_inf && b_inf && (a[31] != b[31]));
  assign special_in.infinity = a_inf || b_inf;
  assign special_in.sign = a_inf ? a[31] : b[31];

  always_ff @(posedge clk) begin
    if (en[0]) begin
      special_q[0]   <= special_in;
      sign_q[0]      <= a_larger ? a[31] : b[31];
      zero_sign_q[0] <= a[31] && b[31];
      subtract_q     <= a[31] != b[31];
      exp_q[0]       <= big_exp;
      big_q          <= {big_mag[30:23] != '0, big_mag[22:0], 3'b000};
      small_q        <= {aligned[AlignW-1-:ExtW-1], |aligned[AlignW-ExtW:0]};
    end
  end

  // stage 1: add or subtract, the larger magnitude first so the result is never negative
  always_ff @(posedge clk) begin
    if (en[1]) begin
      special_q[1] <= special_q[0];
      sign_q[1] <= sign_q[0];
      zero_sign_q[1] <= zero_sign_q[0];
      exp_q[1] <= exp_q[0];
      raw_q <= subtract_q ? {1'b0, big_q} - {1'b0, small_q} : {1'b0, big_q} + {1'b0, small_q};
    end
  end

  // stage 2: normalize, stopping at the smallest exponent so subnormals come out denormal
  assign lead_zeros = count_lead_zeros(raw_q[ExtW-1:0]);
  assign norm_shift = (ExpW'(lead_zeros) < exp_q[1]) ? ExpW'(lead_zeros) : exp_q[1] - 1'b1;
  assign shifted    = raw_q[ExtW-1:0] << norm_shift;

  always_ff @(posedge clk) begin
    if (en[2]) begin
      special_q[2] <= special_q[1];
      sign_q[2]    <= (raw_q == '0) ? zero_sign_q[1] : sign_q[1];
      if (raw_q[ExtW]) begin
        exp_q[2] <= exp_q[1] + 1'b1;
        norm_q   <= {raw_q[ExtW:2], |raw_q[1:0]};
      end else begin
        exp_q[2] <= exp_q[1] - norm_shift;
        norm_q   <= shifted;
      end
    end
  end

  // stage 3: round to nearest even and pack
  assign round_up = norm_q[2] && (norm_q[3] || norm_q[1] || norm_q[0]);
  assign rounded  = {1'b0, norm_q[ExtW-1:3]} + (SigW + 1)'(round_up);
  assign out_exp  = rounded[SigW] ? {1'b0, exp_q[2]} + 1'b1 : {1'b0, exp_q[2]};
  assign overflow = (out_exp >= (ExpW + 1)'(255)) || (exp_q[2] == '1);

  always_ff @(posedge clk) begin
    if (en[3]) begin
      if (special_q[2].nan) sum_q <= CanonicalNan;
      else if (special_q[2].infinity) sum_q <= {special_q[2].sign, 8'hff, 23'd0};
      else if (overflow) sum_q <= {sign_q[2], 8'hff, 23'd0};
      else if (rounded[SigW]) sum_q <= {sign_q[2], out_exp[ExpW-1:0], 23'd0};
      else if (!rounded[SigW-1]) sum_q <= {sign_q[2], 8'd0, rounded[SigW-2:0]};
      else sum_q <= {sign_q[2], out_exp[ExpW-1:0], rounded[SigW-2:0]};
    end
  end

  assign sum = sum_q;

endmodule
