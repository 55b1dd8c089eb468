module mar_post
  import mar_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    parameter type spad_req_t = mar_spad_req_t,
    parameter type spad_rsp_t = mar_spad_rsp_t,
    localparam int unsigned Dim = CFG.ARRAY_DIM
) (
    input logic clk,
    input logic rst_n,

    // tile commands from mar_seq
    input  logic                cmd_valid,
    output logic                cmd_ready,
    input  mar_post_cmd_t       cmd,
    output logic                done_valid,
    output logic [   TAG_W-1:0] done_tag,

    // rows from the array
    input  logic                            drain_valid,
    output logic                            drain_ready,
    input  logic [Dim-1:0][      ACC_W-1:0] drain_data,
    input  logic [         TILE_CNT_W-1:0] drain_row,
    input  logic                            drain_last,

    // spad read for bias and scale lanes
    output logic      rd_valid,
    input  logic      rd_ready,
    output spad_req_t rd_req,
    input  logic      rd_rsp_valid,
    input  spad_rsp_t rd_rsp,

    // spad write of outputs
    output logic      wr_valid,
    input  logic      wr_ready,
    output spad_req_t wr_req,

    output logic busy
);

endmodule
