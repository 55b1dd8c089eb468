module mar_post_lane
  import mar_pkg::*;
#(
    // the lane datapath is the same in every configuration
    /* verilator lint_off UNUSEDPARAM */
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    /* verilator lint_on UNUSEDPARAM */
    localparam int unsigned MultW = 16,
    localparam int unsigned ShiftW = 5,
    localparam int unsigned WideW = ACC_W + MultW,
    localparam int unsigned LaneSets = 2
) (
    input logic clk,

    // lane registers
    input  logic [LaneSets-1:0]            bias_load,
    input  logic [LaneSets-1:0]            scale_load,
    input  logic [   ACC_W-1:0]            load_word,
    output logic [LaneSets-1:0][ACC_W-1:0] bias_sets,
    output logic [LaneSets-1:0][ACC_W-1:0] scale_sets,

    // bias stage
    input logic             acc_en,
    input logic [ACC_W-1:0] acc_in,
    input logic [ACC_W-1:0] psum_in,
    input logic             biased_en,
    input logic             biased_set,
    input logic             biased_on,

    // multiply stages
    input logic part_en,
    input logic part_set,
    input logic part_on,
    input logic product_en,

    // rounding shift stages
    input logic shifted_en,
    input logic shifted_set,
    input logic shifted_on,
    input logic scaled_en,

    // clamp and saturation
    input  logic             column_on,
    input  logic [ACC_W-1:0] limit_lo,
    input  logic [ACC_W-1:0] limit_hi,
    output logic [ACC_W-1:0] result
);

  logic        [ ACC_W-1:0] bias_q    [LaneSets];
  logic        [ ACC_W-1:0] scale_q   [LaneSets];

  logic        [ ACC_W-1:0] acc_q;
  logic        [ ACC_W-1:0] psum_q;
  logic        [ ACC_W-1:0] biased_q;
  logic signed [   ACC_W:0] part_lo_q;
  logic signed [ ACC_W-1:0] part_hi_q;
  logic signed [ WideW-1:0] product_q;
  logic signed [ WideW-1:0] shifted_q;
  logic                     round_q;
  logic signed [ WideW-1:0] scaled_q;

  logic        [ ACC_W-1:0] bias_word;
  logic signed [ MultW-1:0] mult;
  logic        [ShiftW-1:0] shift;
  logic signed [   WideW:0] shift_out;
  logic signed [ WideW-1:0] lo_wide;
  logic signed [ WideW-1:0] hi_wide;

  // lane registers
  always_ff @(posedge clk) begin
    for (int s = 0; s < LaneSets; s++) begin
      if (bias_load[s]) bias_q[s] <= load_word;
      if (scale_load[s]) scale_q[s] <= load_word;
    end
  end

  for (genvar s = 0; s < LaneSets; s++) begin : g_sets
    assign bias_sets[s]  = bias_q[s];
    assign scale_sets[s] = scale_q[s];
  end

  // partial sum and bias in one three-input add
  assign bias_word = biased_on ? bias_q[biased_set] : '0;

  always_ff @(posedge clk) begin
    if (acc_en) begin
      acc_q  <= acc_in;
      psum_q <= psum_in;
    end
    if (biased_en) biased_q <= acc_q + psum_q + bias_word;
  end

  // split 32x16 multiply, recombined in the next stage
  assign mult = part_on ? scale_q[part_set][MultW-1:0] : MultW'(1);

  always_ff @(posedge clk) begin
    if (part_en) begin
      part_lo_q <= $signed({1'b0, biased_q[MultW-1:0]}) * mult;
      part_hi_q <= $signed(biased_q[ACC_W-1:MultW]) * mult;
    end
    if (product_en) begin
      product_q <= {part_hi_q + ACC_W'($signed(part_lo_q[ACC_W:MultW])), part_lo_q[MultW-1:0]};
    end
  end

  // rounding shift: the bit below the cut rounds up, so ties go toward +inf
  assign shift = shifted_on ? scale_q[shifted_set][MultW+:ShiftW] : '0;
  assign shift_out = $signed({product_q, 1'b0}) >>> shift;

  always_ff @(posedge clk) begin
    if (shifted_en) begin
      shifted_q <= shift_out[WideW:1];
      round_q   <= shift_out[0];
    end
    if (scaled_en) scaled_q <= shifted_q + WideW'(round_q);
  end

  // relu, clamp and saturation as one clamp
  assign lo_wide = WideW'($signed(limit_lo));
  assign hi_wide = WideW'($signed(limit_hi));

  always_comb begin
    if (!column_on) result = '0;
    else if (scaled_q < lo_wide) result = limit_lo;
    else if (scaled_q > hi_wide) result = limit_hi;
    else result = scaled_q[ACC_W-1:0];
  end

endmodule
