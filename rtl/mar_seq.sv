module mar_seq
  import mar_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL
) (
    input logic clk,
    input logic rst_n,

    // jobs from mar_cmd
    input  logic          job_valid,
    output logic          job_ready,
    input  mar_gemm_t     job,
    output logic          done_valid,
    output mar_job_done_t done,
    output logic          idle,

    // preemption
    input  logic                preempt_req,
    output logic                tile_boundary,
    output logic                resume_wr_valid,
    output logic [CTX_ID_W-1:0] resume_wr_ctx,
    output mar_resume_t         resume_wr,

    // DMA, low-priority port
    output logic          dma_cmd_valid,
    input  logic          dma_cmd_ready,
    output mar_dma_cmd_t  dma_cmd,
    input  logic          dma_done_valid,
    input  mar_dma_done_t dma_done,

    // operand feed
    output logic                tile_valid,
    input  logic                tile_ready,
    output mar_tile_cmd_t       tile,
    input  logic                feed_done_valid,
    input  logic [   TAG_W-1:0] feed_done_tag,

    // post-processing
    output logic                post_valid,
    input  logic                post_ready,
    output mar_post_cmd_t       post_cmd,
    input  logic                post_done_valid,
    input  logic [   TAG_W-1:0] post_done_tag,

    // quadrant power
    output logic [QUADS-1:0] quad_want,
    input  logic [QUADS-1:0] quad_on
);

endmodule
