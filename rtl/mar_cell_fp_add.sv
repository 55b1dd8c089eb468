module mar_cell_fp_add (
    input  logic        clk,
    input  logic        load,
    input  logic [31:0] x,
    input  logic [31:0] y,
    output logic [31:0] sum
);

  localparam int unsigned ExpW = 8;
  localparam int unsigned FracW = 23;
  localparam int unsigned SigW = FracW + 1;
  localparam int unsigned GuardW = 3;
  localparam int unsigned AlignW = SigW + GuardW;
  localparam int unsigned NearW = SigW + 1;
  localparam int unsigned CountW = $clog2(NearW + 1);
  localparam int unsigned ResExpW = ExpW + 2;
  localparam logic [ExpW-1:0] ExpMax = '1;
  localparam logic [31:0] QuietNan = 32'h7fc0_0000;

  typedef struct packed {
    logic            sign;
    logic [ExpW-1:0] exp;
    logic [SigW-1:0] sig;
  } unpacked_t;

  // stage 1: order by magnitude, align, anticipate leading zeros
  logic                     x_denormal;
  logic                     y_denormal;
  unpacked_t                x_unpacked;
  unpacked_t                y_unpacked;
  unpacked_t                larger;
  logic      [    SigW-1:0] smaller_sig;
  logic                     swap;
  logic      [    ExpW-1:0] diff;
  logic      [    ExpW-1:0] diff_xy;
  logic      [    ExpW-1:0] diff_yx;
  logic      [  CountW-1:0] align_shift;
  logic      [2*AlignW-1:0] align_wide;
  logic      [  AlignW-1:0] aligned;
  logic                     subtract;

  assign x_denormal = x[30:23] == '0;
  assign y_denormal = y[30:23] == '0;
  assign x_unpacked.sign = x[31];
  assign x_unpacked.exp = x_denormal ? ExpW'(1) : x[30:23];
  assign x_unpacked.sig = {!x_denormal, x[22:0]};
  assign y_unpacked.sign = y[31];
  assign y_unpacked.exp = y_denormal ? ExpW'(1) : y[30:23];
  assign y_unpacked.sig = {!y_denormal, y[22:0]};
  assign swap = y[30:0] > x[30:0];
  assign larger = swap ? y_unpacked : x_unpacked;
  assign smaller_sig = swap ? x_unpacked.sig : y_unpacked.sig;
  assign subtract = x[31] ^ y[31];

  assign diff_xy = x_unpacked.exp - y_unpacked.exp;
  assign diff_yx = y_unpacked.exp - x_unpacked.exp;
  assign diff = swap ? diff_yx : diff_xy;

  // bits shifted past the guard and round positions collapse into the sticky bit
  assign align_shift = (diff > ExpW'(AlignW)) ? CountW'(AlignW) : CountW'(diff);
  assign align_wide = {smaller_sig, GuardW'(0), AlignW'(0)} >> align_shift;
  assign aligned = {
    align_wide[2*AlignW-1:AlignW+1], align_wide[AlignW] || (|align_wide[AlignW-1:0])
  };

  // leading-zero anticipation for exponents at most one apart. The count is exact or one short,
  // and it is capped so that the result exponent stays at least 1.
  logic [ NearW-1:0] near_larger;
  logic [ NearW-1:0] near_smaller;
  logic [ NearW-1:0] differ;
  logic [ NearW-2:0] borrow;
  logic [ NearW-1:0] indicator;
  logic [ NearW-1:0] limit_mark;
  logic [  ExpW-1:0] limit;
  logic [CountW-1:0] count;

  assign near_larger  = {larger.sig, 1'b0};
  assign near_smaller = diff[0] ? {1'b0, smaller_sig} : {smaller_sig, 1'b0};
  assign differ       = near_larger ^ near_smaller;
  assign borrow       = ~near_larger[NearW-2:0] & near_smaller[NearW-2:0];
  assign indicator    = differ & ~{borrow, 1'b0};
  assign limit        = larger.exp - 1'b1;

  always_comb begin
    limit_mark = '0;
    if (limit < ExpW'(NearW)) limit_mark[NearW-1-int'(limit)] = 1'b1;
  end

  always_comb begin
    count = CountW'(NearW);
    for (int i = 0; i < NearW; i++) begin
      if (indicator[i] || limit_mark[i]) count = CountW'(NearW - 1 - i);
    end
  end

  // specials
  logic nan;
  logic infinity;
  logic infinity_sign;
  logic x_special;
  logic y_special;
  logic x_infinity;
  logic y_infinity;

  assign x_special = x[30:23] == ExpMax;
  assign y_special = y[30:23] == ExpMax;
  assign x_infinity = x_special && x[22:0] == '0;
  assign y_infinity = y_special && y[22:0] == '0;
  assign nan = (x_special && !x_infinity) || (y_special && !y_infinity)
      || (x_infinity && y_infinity && subtract);
  assign infinity = x_infinity || y_infinity;
  assign infinity_sign = x_infinity ? x[31] : y[31];

  // stage register
  logic [  SigW-1:0] larger_sig_q;
  logic [  ExpW-1:0] larger_exp_q;
  logic              larger_sign_q;
  logic [AlignW-1:0] aligned_q;
  logic              subtract_q;
  logic              diff_zero_q;
  logic              diff_one_q;
  logic [CountW-1:0] count_q;
  logic              extra_ok_q;
  logic              nan_q;
  logic              infinity_q;
  logic              infinity_sign_q;

  always_ff @(posedge clk) begin
    if (load) begin
      larger_sig_q    <= larger.sig;
      larger_exp_q    <= larger.exp;
      larger_sign_q   <= larger.sign;
      aligned_q       <= aligned;
      subtract_q      <= subtract;
      diff_zero_q     <= diff == '0;
      diff_one_q      <= diff == ExpW'(1);
      count_q         <= count;
      extra_ok_q      <= ExpW'(count) < limit;
      nan_q           <= nan;
      infinity_q      <= infinity;
      infinity_sign_q <= infinity_sign;
    end
  end

  // stage 2, near path: exact difference, normalized by the anticipated count
  logic [  NearW-1:0] near_diff;
  logic [  NearW-1:0] near_shifted;
  logic [  NearW-2:0] near_norm;
  logic               near_extra;
  logic [ResExpW-1:0] near_exp;
  logic               near_use;

  assign near_diff    = {larger_sig_q, 1'b0} - aligned_q[AlignW-1:GuardW-1];
  assign near_shifted = near_diff << count_q;
  assign near_extra   = !near_shifted[NearW-1] && extra_ok_q;
  assign near_norm    = near_extra ? near_shifted[NearW-2:0] : near_shifted[NearW-1:1];
  assign near_exp     = ResExpW'(larger_exp_q) - ResExpW'(count_q) - ResExpW'(near_extra);

  // one exponent apart without cancellation needs rounding, which the far path does
  assign near_use     = subtract_q && (diff_zero_q || (diff_one_q && !near_diff[NearW-1]));

  // stage 2, far path: compound adder, rounding selects the sum or the sum plus one
  logic [   SigW-1:0] far_addend;
  logic [   SigW+1:0] far_sum;
  logic [   SigW+1:0] far_sum_inc;
  logic [ GuardW-1:0] low;
  logic [ GuardW-1:0] low_neg;
  logic               low_clear;
  logic [   SigW-1:0] sub_high;
  logic [     SigW:0] far_round;
  logic [ResExpW-1:0] far_exp;
  logic               guard;
  logic               sticky;
  logic               lsb;
  logic               round_up;

  assign far_addend  = subtract_q ? ~aligned_q[AlignW-1:GuardW] : aligned_q[AlignW-1:GuardW];
  assign far_sum     = {2'b00, larger_sig_q} + {2'b00, far_addend};
  assign far_sum_inc = {2'b00, larger_sig_q} + {2'b00, far_addend} + 1'b1;
  assign low         = aligned_q[GuardW-1:0];
  assign low_neg     = -low;
  assign low_clear   = low == '0;
  assign sub_high    = low_clear ? far_sum_inc[SigW-1:0] : far_sum[SigW-1:0];

  // rounding up needs nonzero bits below the sum, so the sum plus one is the incremented
  // significand in every case
  always_comb begin
    if (!subtract_q && far_sum[SigW]) begin
      guard     = far_sum[0];
      sticky    = !low_clear;
      lsb       = far_sum[1];
      round_up  = guard && (sticky || lsb);
      far_round = round_up ? far_sum_inc[SigW+1:1] : far_sum[SigW+1:1];
      far_exp   = ResExpW'(larger_exp_q) + 1'b1;
    end else if (!subtract_q) begin
      guard     = low[GuardW-1];
      sticky    = |low[GuardW-2:0];
      lsb       = far_sum[0];
      round_up  = guard && (sticky || lsb);
      far_round = round_up ? far_sum_inc[SigW:0] : far_sum[SigW:0];
      far_exp   = ResExpW'(larger_exp_q);
    end else if (sub_high[SigW-1]) begin
      guard     = low_neg[GuardW-1];
      sticky    = |low_neg[GuardW-2:0];
      lsb       = sub_high[0];
      round_up  = guard && (sticky || lsb);
      far_round = {1'b0, round_up ? far_sum_inc[SigW-1:0] : sub_high};
      far_exp   = ResExpW'(larger_exp_q);
    end else begin
      guard    = low_neg[GuardW-2];
      sticky   = low_neg[0];
      lsb      = low_neg[GuardW-1];
      round_up = guard && (sticky || lsb);
      if (!round_up) far_round = {1'b0, sub_high[SigW-2:0], low_neg[GuardW-1]};
      else if (lsb) far_round = {far_sum_inc[SigW-1:0], 1'b0};
      else far_round = {1'b0, sub_high[SigW-2:0], 1'b1};
      far_exp = ResExpW'(larger_exp_q) - 1'b1;
    end
  end

  // result
  logic [   SigW-1:0] res_sig;
  logic [ResExpW-1:0] res_exp;
  logic               res_sign;

  always_comb begin
    if (near_use) begin
      res_sig  = near_norm;
      res_exp  = near_exp;
      res_sign = larger_sign_q && (near_diff != '0);
    end else if (far_round[SigW]) begin
      res_sig  = far_round[SigW:1];
      res_exp  = far_exp + 1'b1;
      res_sign = larger_sign_q;
    end else begin
      res_sig  = far_round[SigW-1:0];
      res_exp  = far_exp;
      res_sign = larger_sign_q;
    end
  end

  always_comb begin
    if (nan_q) sum = QuietNan;
    else if (infinity_q) sum = {infinity_sign_q, ExpMax, FracW'(0)};
    else if (res_exp >= ResExpW'(ExpMax)) sum = {res_sign, ExpMax, FracW'(0)};
    else if (!res_sig[SigW-1]) sum = {res_sign, ExpW'(0), res_sig[FracW-1:0]};
    else sum = {res_sign, res_exp[ExpW-1:0], res_sig[FracW-1:0]};
  end

endmodule
