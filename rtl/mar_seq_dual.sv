// Tile sequencers. Two mar_seq instances share the tile, post and DMA channels, so that the next
// job starts its tiles while the previous one drains, and the idle instance loads the first
// strips of a standby job.
//
// This version holds one instance and behaves as a single sequencer: the next job is taken only
// when it is idle, and no standby job is taken.
module mar_seq_dual
  import mar_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    localparam int unsigned NumCtx = CFG.NUM_CTX
) (
    input logic clk,
    input logic rst_n,

    // jobs from mar_cmd
    input  logic          job_valid,
    output logic          job_ready,
    input  mar_gemm_t     job,
    output logic          done_valid,
    output mar_job_done_t done,
    // both instances idle, with no standby job held
    output logic          idle,
    // no job holds the tile channel and an instance can take the next job
    output logic          free,
    // the job that held the tile channel left it and starts no further tile
    output logic          stop_valid,

    // preemption of the job that holds the tile channel
    input  logic                       preempt_req,
    // per context: abort its dispatched job, with BUDGET_ABORT where abort_budget is set, else
    // SW_ABORT; held from the request until the job's done
    input  logic        [  NumCtx-1:0] abort_pend,
    input  logic        [  NumCtx-1:0] abort_budget,
    // a register ABORT of any context, which drops a standby job of that context
    input  logic                       ctx_abort_valid,
    input  logic        [CTX_ID_W-1:0] ctx_abort_ctx,
    output logic                       tile_boundary,
    output logic                       resume_wr_valid,
    output logic        [CTX_ID_W-1:0] resume_wr_ctx,
    output mar_resume_t                resume_wr,

    // the scheduler's standby context, and whether it would preempt the running job
    input  logic                standby_valid,
    input  logic [CTX_ID_W-1:0] standby_ctx,
    input  logic                standby_preempt,

    // standby loads of a would-be preemptor
    input  logic      pre_valid,
    output logic      pre_ready,
    input  mar_gemm_t pre_job,

    // tiles that the feed holds are dropped at a preemption
    output logic                   feed_flush_req,
    input  logic                   feed_flush_done,
    input  logic [FLUSH_CNT_W-1:0] feed_flush_dropped,
    input  logic                   feed_start_valid,
    input  logic [      TAG_W-1:0] feed_start_tag,

    // DMA, low-priority port
    output logic          dma_cmd_valid,
    input  logic          dma_cmd_ready,
    output mar_dma_cmd_t  dma_cmd,
    input  logic          dma_done_valid,
    input  mar_dma_done_t dma_done,

    // operand feed
    output logic                      tile_valid,
    input  logic                      tile_ready,
    output mar_tile_cmd_t             tile,
    input  logic                      feed_done_valid,
    input  logic          [TAG_W-1:0] feed_done_tag,

    // post-processing
    output logic                      post_valid,
    input  logic                      post_ready,
    output mar_post_cmd_t             post_cmd,
    input  logic                      post_done_valid,
    input  logic          [TAG_W-1:0] post_done_tag,

    // quadrant power
    output logic [QUADS-1:0] quad_want,
    input  logic [QUADS-1:0] quad_on
);

  logic                       seq_idle;
  logic                       seq_front;
  logic                       seq_pre_ready;
  logic                       seq_pre_held;
  logic        [CTX_ID_W-1:0] seq_pre_ctx;
  logic                       seq_pre_loaded;
  logic                       seq_abort;
  mar_status_e                seq_abort_status;

  // an overrun once every tile has started lets the job complete
  assign seq_abort = !seq_idle && (|(abort_pend & ~abort_budget)
      || (seq_front && |(abort_pend & abort_budget)));
  assign seq_abort_status = (seq_front && |(abort_pend & abort_budget)) ? ST_BUDGET_ABORT
      : ST_SW_ABORT;

  mar_seq #(
      .CFG (CFG),
      .INST(mar_seq_inst_t'(0))
  ) u_seq0 (
      .clk               (clk),
      .rst_n             (rst_n),
      .job_valid         (job_valid),
      .job_ready         (job_ready),
      .job               (job),
      .done_valid        (done_valid),
      .done              (done),
      .idle              (seq_idle),
      .front             (seq_front),
      .preempt_req       (preempt_req),
      .abort_req         (seq_abort),
      .abort_status      (seq_abort_status),
      .tile_boundary     (tile_boundary),
      .resume_wr_valid   (resume_wr_valid),
      .resume_wr_ctx     (resume_wr_ctx),
      .resume_wr         (resume_wr),
      .pre_valid         (1'b0),
      .pre_ready         (seq_pre_ready),
      .pre_job           (pre_job),
      .pre_drop          (1'b0),
      .pre_held          (seq_pre_held),
      .pre_ctx           (seq_pre_ctx),
      .pre_loaded        (seq_pre_loaded),
      .feed_flush_req    (feed_flush_req),
      .feed_flush_done   (feed_flush_done),
      .feed_flush_dropped(feed_flush_dropped),
      .feed_start_valid  (feed_start_valid),
      .feed_start_tag    (feed_start_tag),
      .dma_cmd_valid     (dma_cmd_valid),
      .dma_cmd_ready     (dma_cmd_ready),
      .dma_cmd           (dma_cmd),
      .dma_done_valid    (dma_done_valid),
      .dma_done          (dma_done),
      .tile_valid        (tile_valid),
      .tile_ready        (tile_ready),
      .tile              (tile),
      .feed_done_valid   (feed_done_valid),
      .feed_done_tag     (feed_done_tag),
      .post_valid        (post_valid),
      .post_ready        (post_ready),
      .post_cmd          (post_cmd),
      .post_done_valid   (post_done_valid),
      .post_done_tag     (post_done_tag),
      .quad_want         (quad_want),
      .quad_on           (quad_on)
  );

  assign idle       = seq_idle;
  assign free       = seq_idle;
  assign stop_valid = done_valid;
  assign pre_ready  = 1'b0;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = pre_valid || standby_valid || (|standby_ctx) || standby_preempt || ctx_abort_valid || (|ctx_abort_ctx)
      || seq_pre_ready || seq_pre_held || (|seq_pre_ctx) || seq_pre_loaded;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
