module mar_dma
  import mar_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    parameter type axi_req_t = mar_axi_req_t,
    parameter type axi_rsp_t = mar_axi_rsp_t,
    parameter type spad_req_t = mar_spad_req_t,
    parameter type spad_rsp_t = mar_spad_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // AXI4 master
    output axi_req_t m_axi_req,
    input  axi_rsp_t m_axi_rsp,

    // high-priority commands from mar_cmd
    input  logic           hi_cmd_valid,
    output logic           hi_cmd_ready,
    input  mar_dma_cmd_t   hi_cmd,
    output logic           hi_done_valid,
    output mar_dma_done_t  hi_done,
    output logic           desc_beat_valid,
    output mar_desc_beat_t desc_beat,

    // low-priority commands from mar_seq
    input  logic          lo_cmd_valid,
    output logic          lo_cmd_ready,
    input  mar_dma_cmd_t  lo_cmd,
    output logic          lo_done_valid,
    output mar_dma_done_t lo_done,

    // spad fill
    output logic      spad_wr_valid,
    input  logic      spad_wr_ready,
    output spad_req_t spad_wr,

    // spad read for stores
    output logic      spad_rd_valid,
    input  logic      spad_rd_ready,
    output spad_req_t spad_rd,
    input  logic      spad_rd_rsp_valid,
    input  spad_rsp_t spad_rd_rsp,

    // abort of one context's commands
    input logic                abort_valid,
    input logic [CTX_ID_W-1:0] abort_ctx,

    output logic idle
);

endmodule
