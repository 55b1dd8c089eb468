module mar_spad
  import mar_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    parameter type spad_req_t = mar_spad_req_t,
    parameter type spad_rsp_t = mar_spad_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input  logic      [SPAD_PORTS-1:0] req_valid,
    output logic      [SPAD_PORTS-1:0] req_ready,
    input  spad_req_t                  req      [SPAD_PORTS],
    output logic      [SPAD_PORTS-1:0] rsp_valid,
    output spad_rsp_t                  rsp      [SPAD_PORTS]
);

endmodule
