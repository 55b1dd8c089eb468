module mar_cmd
  import mar_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    localparam int unsigned NumCtx = CFG.NUM_CTX,
    localparam int unsigned NumSem = CFG.NUM_SEM
) (
    input logic clk,
    input logic rst_n,

    // context table and rings
    input  mar_ctx_cfg_t                  ctx_cfg       [NumCtx],
    input  logic         [RING_IDX_W-1:0] prod_idx      [NumCtx],
    output logic         [RING_IDX_W-1:0] cons_idx      [NumCtx],
    input  logic                          doorbell_valid,
    input  logic         [  CTX_ID_W-1:0] doorbell_ctx,
    output mar_status_e                   ctx_last_status[NumCtx],

    // scheduler
    output logic [  NumCtx-1:0] ctx_pending,
    output logic [  NumCtx-1:0] ctx_head_ready,
    output logic [  NumCtx-1:0] ctx_blocked,
    input  logic                dispatch_valid,
    output logic                dispatch_ready,
    input  logic [CTX_ID_W-1:0] dispatch_ctx,
    input  logic [  NumCtx-1:0] deadline_passed,
    output logic                retire_valid,
    output logic [CTX_ID_W-1:0] retire_ctx,
    output logic                retire_end_of_job,

    // sequencer
    output logic          job_valid,
    input  logic          job_ready,
    output mar_gemm_t     job,
    input  logic          done_valid,
    input  mar_job_done_t done,

    // DMA, high-priority port
    output logic           dma_cmd_valid,
    input  logic           dma_cmd_ready,
    output mar_dma_cmd_t   dma_cmd,
    input  logic           dma_done_valid,
    input  mar_dma_done_t  dma_done,
    input  logic           desc_beat_valid,
    input  mar_desc_beat_t desc_beat,

    // semaphores
    input  logic                sem_wr_valid,
    input  logic [SEM_ID_W-1:0] sem_wr_idx,
    input  logic [        31:0] sem_wr_value,
    output logic [        31:0] sem_value   [NumSem],

    // status
    input  logic [MAX_TIME_W-1:0] time_now,
    output logic                  irq_set_valid,
    output logic [  CTX_ID_W-1:0] irq_set_ctx,
    output logic [ERR_CAUSES-1:0] err_set,
    output logic                  idle
);

endmodule
