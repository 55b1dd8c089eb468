module mar_array
  import mar_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    localparam int unsigned Dim = CFG.ARRAY_DIM
) (
    input logic clk,
    input logic rst_n,

    // operands
    input mar_mode_e                mode,
    input mar_operand_t [Dim-1:0] a_opd,
    input logic         [Dim-1:0] a_valid,
    input logic         [Dim-1:0] a_first,
    input logic         [Dim-1:0] a_last,
    input mar_operand_t [Dim-1:0] b_opd,
    input logic         [Dim-1:0] b_valid,

    // drain out of the top edge
    output logic                             drain_valid,
    input  logic                             drain_ready,
    output logic [Dim-1:0][       ACC_W-1:0] drain_data,
    output logic [          TILE_CNT_W-1:0] drain_row,
    output logic                             drain_last,
    output logic                             drain_done,

    // quadrant power
    input  logic [QUADS-1:0] quad_rst_n,
    input  logic [QUADS-1:0] quad_iso,
    input  logic [QUADS-1:0] quad_clk_en,
    output logic [QUADS-1:0] quad_busy,

    output logic busy
);

endmodule
