module mar_fp32_cvt
  import mar_pkg::*;
#(
    localparam int unsigned Stages = 2
) (
    input logic clk,

    // en[s] loads stage s
    input  logic         [Stages-1:0] en,
    input  mar_out_fmt_e              fmt,
    input  logic         [      31:0] value,
    output logic         [      31:0] result
);

  localparam int unsigned SigW = 24;
  localparam int unsigned CodeW = 12;
  localparam int unsigned MaxShift = SigW + 1;
  localparam logic [31:0] CanonicalNan = 32'h7fc0_0000;
  localparam logic [7:0] E4m3Nan = 8'h7f;
  localparam logic [7:0] E5m2Nan = 8'h7e;
  localparam logic [CodeW-1:0] E4m3Max = CodeW'(8'h7e);
  localparam logic [CodeW-1:0] E5m2Max = CodeW'(8'h7b);

  localparam int unsigned E4m3Man = 3;
  localparam int unsigned E5m2Man = 2;
  localparam int E4m3Bias = 7;
  localparam int E5m2Bias = 15;

  mar_out_fmt_e                     fmt_q;
  logic                             nan_q;
  logic                             infinity_q;
  logic                             sign_q;
  logic                             tiny_q;
  logic         [        CodeW-1:0] code_q;
  logic         [              2:0] round_bits_q;
  logic         [             31:0] word_q;
  logic         [             31:0] result_q;

  logic                             nan;
  logic                             infinity;
  logic         [         SigW-1:0] sig;
  logic signed  [              9:0] unbiased;
  logic signed  [              9:0] below_min;
  logic signed  [              9:0] biased;
  logic         [              5:0] shift;
  logic         [SigW+MaxShift-1:0] shifted;
  logic         [        CodeW-1:0] exp_code;
  logic                             e4m3;

  logic                             round_up;
  logic         [        CodeW-1:0] code;
  logic         [        CodeW-1:0] code_max;
  logic         [              7:0] byte_out;

  // stage 0: keep the output's fraction bits and collect guard and sticky
  assign nan = (value[30:23] == '1) && (value[22:0] != '0);
  assign infinity = (value[30:23] == '1) && (value[22:0] == '0);
  assign e4m3 = fmt == OUT_E4M3;
  assign sig = {1'b1, value[22:0]};
  assign unbiased = $signed({2'b00, value[30:23]}) - 10'sd127;
  assign below_min = (e4m3 ? 10'(1 - E4m3Bias) : 10'(1 - E5m2Bias)) - unbiased;
  assign shift     = (e4m3 ? 6'(SigW - 1 - E4m3Man) : 6'(SigW - 1 - E5m2Man))
      + ((below_min <= 0) ? 6'd0 : (below_min > 10'sd25) ? 6'd25 : 6'(below_min));
  assign shifted = {sig, {MaxShift{1'b0}}} >> shift;
  assign biased = unbiased + (e4m3 ? 10'(E4m3Bias - 1) : 10'(E5m2Bias - 1));
  assign exp_code  = (below_min > 0) ? '0
      : e4m3 ? CodeW'(biased) << E4m3Man : CodeW'(biased) << E5m2Man;

  always_ff @(posedge clk) begin
    if (en[0]) begin
      fmt_q        <= fmt;
      nan_q        <= nan;
      infinity_q   <= infinity;
      sign_q       <= value[31];
      tiny_q       <= value[30:23] == '0;
      word_q       <= nan ? CanonicalNan : value;
      code_q       <= exp_code + CodeW'(shifted[SigW+MaxShift-1:MaxShift]);
      round_bits_q <= {shifted[MaxShift], shifted[MaxShift-1], shifted[MaxShift-2:0] != '0};
    end
  end

  // stage 1: round to nearest even, carry into the exponent, saturate
  assign round_up = round_bits_q[1] && (round_bits_q[2] || round_bits_q[0]);
  assign code     = code_q + CodeW'(round_up);
  assign code_max = (fmt_q == OUT_E4M3) ? E4m3Max : E5m2Max;

  always_comb begin
    if (nan_q) byte_out = (fmt_q == OUT_E4M3) ? E4m3Nan : E5m2Nan;
    else if (infinity_q || code > code_max) byte_out = {sign_q, code_max[6:0]};
    else if (tiny_q) byte_out = {sign_q, 7'd0};
    else byte_out = {sign_q, code[6:0]};
  end

  always_ff @(posedge clk) begin
    if (en[1]) result_q <= (fmt_q == OUT_FP32) ? word_q : {24'd0, byte_out};
  end

  assign result = result_q;

endmodule
