module mar_post_fp_lane
  import mar_pkg::*;
#(
    localparam int unsigned Stages = 17
) (
    input logic clk,

    // row entry
    input logic             acc_en,
    input logic [ACC_W-1:0] acc_in,
    input logic [ACC_W-1:0] psum_in,

    // column_on[s]: a valid row of this column is in stage s
    input logic [Stages-1:0] column_on,

    // per-stage operands
    input logic         [ACC_W-1:0] bias_word,
    input logic         [ACC_W-1:0] scale_word,
    input logic         [ACC_W-1:0] limit_lo,
    input logic         [ACC_W-1:0] limit_hi,
    input mar_out_fmt_e             fmt_out,

    output logic [ACC_W-1:0] result
);

  localparam int unsigned AddStages = 4;
  localparam int unsigned MulStages = 5;
  localparam int unsigned CvtStages = 2;
  localparam int unsigned PsumStage = 1;
  localparam int unsigned BiasStage = PsumStage + AddStages;
  localparam int unsigned ScaleStage = BiasStage + AddStages;
  localparam int unsigned ClampStage = ScaleStage + MulStages;
  localparam int unsigned CvtStage = ClampStage + 1;

  logic [ACC_W-1:0] acc_q;
  logic [ACC_W-1:0] psum_q;
  logic [ACC_W-1:0] combined;
  logic [ACC_W-1:0] biased;
  logic [ACC_W-1:0] scaled;
  logic [ACC_W-1:0] clamped_q;
  logic [ACC_W-1:0] converted;
  logic [ACC_W-1:0] scaled_key;
  logic             scaled_nan;

  // keys order binary32 values as signed integers, -0 just below +0
  function automatic logic [ACC_W-1:0] order_key(logic [ACC_W-1:0] value);
    return value[ACC_W-1] ? value ^ {1'b0, {(ACC_W - 1) {1'b1}}} : value;
  endfunction

  always_ff @(posedge clk) begin
    if (acc_en) begin
      acc_q  <= acc_in;
      psum_q <= psum_in;
    end
  end

  // partial sum, then bias
  mar_fp32_add u_psum_add (
      .clk(clk),
      .en (column_on[PsumStage-1+:AddStages]),
      .a  (psum_q),
      .b  (acc_q),
      .sum(combined)
  );

  mar_fp32_add u_bias_add (
      .clk(clk),
      .en (column_on[BiasStage-1+:AddStages]),
      .a  (combined),
      .b  (bias_word),
      .sum(biased)
  );

  // per-channel scale
  mar_fp32_mul u_scale_mul (
      .clk    (clk),
      .en     (column_on[ScaleStage-1+:MulStages]),
      .a      (biased),
      .b      (scale_word),
      .product(scaled)
  );

  // relu and clamp as one clamp on order keys, NaN passes
  assign scaled_nan = (scaled[30:23] == '1) && (scaled[22:0] != '0);
  assign scaled_key = order_key(scaled);

  always_ff @(posedge clk) begin
    if (column_on[ClampStage-1]) begin
      if (scaled_nan) clamped_q <= scaled;
      else if ($signed(scaled_key) < $signed(limit_lo)) clamped_q <= order_key(limit_lo);
      else if ($signed(scaled_key) > $signed(limit_hi)) clamped_q <= order_key(limit_hi);
      else clamped_q <= scaled;
    end
  end

  // output format
  mar_fp32_cvt u_cvt (
      .clk   (clk),
      .en    (column_on[CvtStage-1+:CvtStages]),
      .fmt   (fmt_out),
      .value (clamped_q),
      .result(converted)
  );

  assign result = column_on[Stages-1] ? converted : '0;

endmodule
