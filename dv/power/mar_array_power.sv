`ifndef MAR_POWER_DIM
`define MAR_POWER_DIM 8
`endif

module mar_array_power
  import mar_pkg::*;
#(
    parameter int unsigned DIM = `MAR_POWER_DIM
) (
    input logic clk,
    input logic rst_n,

    // a plain vector, so the netlist testbench needs no package
    input logic         [$bits(mar_mode_e)-1:0] mode,
    input mar_operand_t [              DIM-1:0] a_opd,
    input logic         [              DIM-1:0] a_valid,
    input logic         [              DIM-1:0] a_first,
    input logic         [              DIM-1:0] a_last,
    input mar_operand_t [              DIM-1:0] b_opd,
    input logic         [              DIM-1:0] b_valid,

    output logic                             drain_valid,
    input  logic                             drain_ready,
    output logic [       DIM-1:0][ACC_W-1:0] drain_data,
    output logic [TILE_CNT_W-1:0]            drain_row,
    output logic                             drain_last,
    output logic                             drain_done,

    input  logic [QUADS-1:0] quad_rst_n,
    input  logic [QUADS-1:0] quad_iso,
    input  logic [QUADS-1:0] quad_clk_en,
    output logic [QUADS-1:0] quad_busy,

    output logic busy
);

  localparam mar_cfg_t Cfg = '{
      ARRAY_DIM: DIM,
      NUM_CTX: MAR_CFG_FULL.NUM_CTX,
      NUM_SEM: MAR_CFG_FULL.NUM_SEM,
      SPAD_BANKS: MAR_CFG_FULL.SPAD_BANKS,
      SPAD_BANK_LINES: MAR_CFG_FULL.SPAD_BANK_LINES,
      AXI_ADDR_W: MAR_CFG_FULL.AXI_ADDR_W,
      AXI_ID_W: MAR_CFG_FULL.AXI_ID_W,
      MAX_RD: MAR_CFG_FULL.MAX_RD,
      MAX_WR: MAR_CFG_FULL.MAX_WR,
      TIME_W: MAR_CFG_FULL.TIME_W
  };

  mar_array #(
      .CFG(Cfg)
  ) u_array (
      .clk        (clk),
      .rst_n      (rst_n),
      .a_mode     ({DIM{mar_mode_e'(mode)}}),
      .a_opd      (a_opd),
      .a_valid    (a_valid),
      .a_first    (a_first),
      .a_last     (a_last),
      .b_opd      (b_opd),
      .b_valid    (b_valid),
      .drain_valid(drain_valid),
      .drain_ready(drain_ready),
      .drain_data (drain_data),
      .drain_row  (drain_row),
      .drain_last (drain_last),
      .drain_done (drain_done),
      .quad_rst_n (quad_rst_n),
      .quad_iso   (quad_iso),
      .quad_clk_en(quad_clk_en),
      .quad_busy  (quad_busy),
      .busy       (busy)
  );

`ifndef SYNTHESIS
  initial begin
    assert (DIM >= 4 && DIM <= MAX_DIM && (DIM & (DIM - 1)) == 0)
    else $fatal(1, "DIM %0d is not a power of two from 4 to %0d", DIM, MAX_DIM);
  end
`endif

endmodule
