module mar_feed
  import mar_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    parameter type spad_req_t = mar_spad_req_t,
    parameter type spad_rsp_t = mar_spad_rsp_t,
    localparam int unsigned Dim = CFG.ARRAY_DIM,
    localparam int unsigned FeedPorts = 4
) (
    input logic clk,
    input logic rst_n,

    // tiles from mar_seq
    input  logic                tile_valid,
    output logic                tile_ready,
    input  mar_tile_cmd_t       tile,
    output logic                done_valid,
    output logic [   TAG_W-1:0] done_tag,

    // spad ports A0, A1, B0, B1
    output logic      [FeedPorts-1:0] spad_req_valid,
    input  logic      [FeedPorts-1:0] spad_req_ready,
    output spad_req_t                 spad_req      [FeedPorts],
    input  logic      [FeedPorts-1:0] spad_rsp_valid,
    input  spad_rsp_t                 spad_rsp      [FeedPorts],

    // array edges
    output mar_mode_e                mode,
    output mar_operand_t [Dim-1:0] a_opd,
    output logic         [Dim-1:0] a_valid,
    output logic         [Dim-1:0] a_first,
    output logic         [Dim-1:0] a_last,
    output mar_operand_t [Dim-1:0] b_opd,
    output logic         [Dim-1:0] b_valid,
    input  logic                   drain_done,

    output logic kstep,
    output logic busy
);

endmodule
