module mar_cell
  import mar_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL
) (
    input logic clk,
    input logic rst_n
);

endmodule
