module mar_feed_decode
  import mar_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    localparam int unsigned Dim = CFG.ARRAY_DIM
) (
    input  mar_mode_e                          mode,
    input  logic         [TILE_CNT_W-1:0]      count,
    input  logic         [       Dim-1:0][7:0] data,
    output mar_operand_t [       Dim-1:0]      opd
);

  for (genvar i = 0; i < Dim; i++) begin : g_elem
    logic edge_zero;

    assign edge_zero = TILE_CNT_W'(i) >= count;

    // operand format by mode
    always_comb begin
      opd[i] = '0;
      case (mode)
        MODE_I8I8: begin
          opd[i].zero = edge_zero || (data[i] == '0);
          opd[i].data = {{(OPD_W - 8) {data[i][7]}}, data[i]};
        end
        default: opd[i].zero = 1'b1;
      endcase
    end
  end

endmodule
