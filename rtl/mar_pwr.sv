module mar_pwr
  import mar_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL
) (
    input logic clk,
    input logic rst_n,

    // Q-channel, qreq_n already synchronized
    input  logic qreq_n,
    output logic qaccept_n,
    output logic qdeny,
    output logic qactive,

    // power switches, pwr_ack already synchronized
    output logic [QUADS-1:0] pwr_req,
    input  logic [QUADS-1:0] pwr_ack,

    // quadrant control
    input  logic [QUADS-1:0] quad_want,
    output logic [QUADS-1:0] quad_on,
    input  logic [QUADS-1:0] quad_busy,
    output logic [QUADS-1:0] quad_rst_n,
    output logic [QUADS-1:0] quad_iso,
    output logic [QUADS-1:0] quad_clk_en,

    // quiescence
    input  logic work_pending,
    input  logic release_armed,
    input  logic dma_idle,
    input  logic axil_busy,
    input  logic axil_valid_any,
    output logic axil_hold,
    output logic dispatch_hold
);

endmodule
