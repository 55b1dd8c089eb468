module mar_sched
  import mar_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    localparam int unsigned NumCtx = CFG.NUM_CTX
) (
    input logic clk,
    input logic rst_n,

    // configuration
    input mar_ctx_cfg_t                  ctx_cfg      [NumCtx],
    input mar_disc_e                     discipline,
    input logic                          engine_enable,
    input logic                          dispatch_hold,
    input logic         [          15:0] prescaler,
    input logic                          time_wr_valid,
    input logic         [MAX_TIME_W-1:0] time_wr_value,
    output logic        [MAX_TIME_W-1:0] time_now,

    // work state from mar_cmd
    input logic [NumCtx-1:0] ctx_pending,
    input logic [NumCtx-1:0] ctx_head_ready,
    input logic [NumCtx-1:0] ctx_blocked,

    // dispatch to mar_cmd
    input  logic                seq_idle,
    output logic                dispatch_valid,
    input  logic                dispatch_ready,
    output logic [CTX_ID_W-1:0] dispatch_ctx,

    // retirement from mar_cmd
    input logic                retire_valid,
    input logic [CTX_ID_W-1:0] retire_ctx,
    input logic                retire_end_of_job,

    // job end from mar_seq
    input logic job_done_valid,

    // preemption with mar_seq
    output logic preempt_req,
    input  logic tile_boundary,

    // status
    output logic [NumCtx-1:0] deadline_passed,
    output logic [NumCtx-1:0] ctx_running,
    output logic [NumCtx-1:0] ctx_ready,
    output logic              release_armed,
    output logic              overrun_err,
    output logic              deadline_err,

    // trace
    output logic                decision_valid,
    output logic                decision_none,
    output logic [CTX_ID_W-1:0] decision_ctx
);

endmodule
