module mar_fp8_mul
  import mar_pkg::*;
(
    // operand special flags are folded into nan and infinity a stage earlier
    /* verilator lint_off UNUSEDSIGNAL */
    input  mar_fp8_dec_t        a,
    input  mar_fp8_dec_t        b,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                nan,
    input  logic                infinity,
    output logic         [15:0] product
);

  // the product is exact in eight significand bits, so it is kept as the upper half of a
  // binary32 value with the low 16 fraction bits zero
  localparam int unsigned SigW = $bits(a.sig);
  localparam int unsigned ExpW = $bits(a.exp);
  localparam int unsigned ProdW = 2 * SigW;
  localparam int unsigned FracW = ProdW - 1;
  localparam int unsigned BiasedW = 8;
  localparam int unsigned SumW = ExpW + 1;
  localparam logic [BiasedW-1:0] Bias = 8'd127;
  localparam logic [15:0] QuietNan = 16'h7fc0;

  logic [  ProdW-1:0] sig_product;
  logic               carry;
  logic [  FracW-1:0] fraction;
  logic [   SumW-1:0] exp_sum;
  logic [BiasedW-1:0] biased;
  logic               sign;

  assign sig_product = a.sig * b.sig;
  assign carry       = sig_product[ProdW-1];
  assign fraction    = carry ? sig_product[FracW-1:0] : {sig_product[FracW-2:0], 1'b0};
  assign exp_sum     = {a.exp[ExpW-1], a.exp} + {b.exp[ExpW-1], b.exp} + SumW'(carry);
  assign biased      = Bias + {{(BiasedW - SumW) {exp_sum[SumW-1]}}, exp_sum};
  assign sign        = a.sign ^ b.sign;

  always_comb begin
    if (nan) product = QuietNan;
    else if (infinity) product = {sign, 8'hff, 7'h00};
    else product = {sign, biased, fraction};
  end

endmodule
