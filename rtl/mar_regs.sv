module mar_regs
  import mar_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    parameter type axil_req_t = mar_axil_req_t,
    parameter type axil_rsp_t = mar_axil_rsp_t,
    localparam int unsigned NumCtx = CFG.NUM_CTX,
    localparam int unsigned NumSem = CFG.NUM_SEM,
    localparam int unsigned IrqGroups = (CFG.NUM_CTX + 7) / 8
) (
    input  logic clk,
    input  logic rst_n,

    // AXI4-Lite slave
    input  axil_req_t s_axil_req,
    output axil_rsp_t s_axil_rsp,
    input  logic      axil_hold,
    output logic      axil_busy,
    output logic      axil_valid_any,

    // context table
    output mar_ctx_cfg_t                  ctx_cfg  [NumCtx],
    output logic         [RING_IDX_W-1:0] prod_idx [NumCtx],
    input  logic         [RING_IDX_W-1:0] cons_idx [NumCtx],
    output logic                          doorbell_valid,
    output logic         [  CTX_ID_W-1:0] doorbell_ctx,
    input  logic                          resume_wr_valid,
    input  logic         [  CTX_ID_W-1:0] resume_wr_ctx,
    input  mar_resume_t                   resume_wr,
    input  logic         [    NumCtx-1:0] ctx_running,
    input  logic         [    NumCtx-1:0] ctx_ready,
    input  mar_status_e                   ctx_last_status[NumCtx],

    // global control
    output logic                  engine_enable,
    output mar_disc_e             discipline,
    output logic [          15:0] prescaler,
    output logic                  time_wr_valid,
    output logic [MAX_TIME_W-1:0] time_wr_value,
    input  logic [MAX_TIME_W-1:0] time_now,

    // semaphores, stored in mar_cmd
    output logic                sem_wr_valid,
    output logic [SEM_ID_W-1:0] sem_wr_idx,
    output logic [        31:0] sem_wr_value,
    input  logic [        31:0] sem_value   [NumSem],

    // events and counters
    input logic                  irq_set_valid,
    input logic [  CTX_ID_W-1:0] irq_set_ctx,
    input logic [ERR_CAUSES-1:0] err_set,
    input logic                  engine_busy,
    input logic                  mac_active,

    // interrupts
    output logic [IrqGroups-1:0] irq,
    output logic                 irq_err
);

endmodule
