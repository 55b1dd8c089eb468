module mar_feed_decode
  import mar_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    localparam int unsigned Dim = CFG.ARRAY_DIM
) (
    input  mar_mode_e                          mode,
    input  mar_fmt_e                           fmt,
    input  logic                               pad,
    input  logic         [TILE_CNT_W-1:0]      count,
    input  logic         [       Dim-1:0][7:0] data,
    output mar_operand_t [       Dim-1:0]      opd
);

  localparam int unsigned ExpW = 6;
  localparam int unsigned E4m3Bias = 7;
  localparam int unsigned E5m2Bias = 15;

  // E4M3 and E5M2 into sign, unbiased exponent and a significand with its leading one at bit 3
  function automatic mar_fp8_dec_t fp8_decode(logic [7:0] value, logic e5m2);
    mar_fp8_dec_t       dec;
    logic         [4:0] exponent;
    logic         [2:0] fraction;
    logic               exp_max;
    int                 bias;

    exponent     = e5m2 ? value[6:2] : {1'b0, value[6:3]};
    fraction     = e5m2 ? {value[1:0], 1'b0} : value[2:0];
    exp_max      = e5m2 ? (exponent == 5'h1f) : (exponent[3:0] == 4'hf);
    bias         = e5m2 ? E5m2Bias : E4m3Bias;

    dec          = '0;
    dec.sign     = value[7];
    dec.nan      = e5m2 ? (exp_max && fraction != '0) : (exp_max && fraction == 3'h7);
    dec.infinity = e5m2 && exp_max && fraction == '0;
    if (exponent != '0) begin
      dec.exp = ExpW'(int'(exponent) - bias);
      dec.sig = {1'b1, fraction};
    end else if (fraction[2]) begin
      dec.exp = ExpW'(-bias);
      dec.sig = {fraction, 1'b0};
    end else if (fraction[1]) begin
      dec.exp = ExpW'(-bias - 1);
      dec.sig = {fraction[1:0], 2'b00};
    end else begin
      dec.exp = ExpW'(-bias - 2);
      dec.sig = {fraction[0], 3'b000};
    end
    if (dec.nan || dec.infinity) begin
      dec.exp = '0;
      dec.sig = '0;
    end
    return dec;
  endfunction

  for (genvar i = 0; i < Dim; i++) begin : g_elem
    logic               edge_zero;
    logic         [7:0] pair;
    mar_fp8_dec_t       fp8;

    assign edge_zero = TILE_CNT_W'(i) >= count;
    assign pair      = {pad ? 4'h0 : data[i][7:4], data[i][3:0]};
    assign fp8       = fp8_decode(data[i], fmt == FMT_E5M2);

    // operand format by mode
    always_comb begin
      opd[i] = '0;
      case (fmt)
        FMT_INT8: begin
          opd[i].zero = data[i] == '0;
          opd[i].data = {{(OPD_W - 8) {data[i][7]}}, data[i]};
        end
        FMT_INT4: begin
          if (mode == MODE_I4I4) begin
            opd[i].zero = pair == '0;
            opd[i].data = OPD_W'(pair);
          end else begin
            opd[i].zero = data[i][3:0] == '0;
            opd[i].data = {{(OPD_W - 4) {data[i][3]}}, data[i][3:0]};
          end
        end
        default: begin
          opd[i].zero = data[i][6:0] == '0;
          opd[i].data = OPD_W'(fp8);
        end
      endcase
      if (edge_zero) opd[i].zero = 1'b1;
    end
  end

endmodule
