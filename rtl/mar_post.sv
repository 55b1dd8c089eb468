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
    input  logic                      cmd_valid,
    output logic                      cmd_ready,
    input  mar_post_cmd_t             cmd,
    output logic                      done_valid,
    output logic          [TAG_W-1:0] done_tag,

    // rows from the array
    input  logic                             drain_valid,
    output logic                             drain_ready,
    input  logic [       Dim-1:0][ACC_W-1:0] drain_data,
    input  logic [TILE_CNT_W-1:0]            drain_row,
    input  logic                             drain_last,

    // spad reads of bias and scale lanes, partial sums and merged lines
    output logic      rd_valid,
    input  logic      rd_ready,
    output spad_req_t rd_req,
    input  logic      rd_rsp_valid,
    input  spad_rsp_t rd_rsp,

    // spad write of outputs and partial sums
    output logic      wr_valid,
    input  logic      wr_ready,
    output spad_req_t wr_req,

    output logic busy
);

  localparam int unsigned LaneSets = 2;
  localparam int unsigned WordBytes = ACC_W / 8;
  localparam int unsigned LineWords = LINE_BYTES / WordBytes;
  localparam int unsigned LaneWords = (Dim < LineWords) ? Dim : LineWords;
  localparam int unsigned VecLines = (Dim * WordBytes + LINE_BYTES - 1) / LINE_BYTES;
  localparam int unsigned LinesW = $clog2(VecLines + 1);
  localparam int unsigned OffsetW = $clog2(LINE_BYTES);
  localparam int unsigned IntStages = 6;
  localparam int unsigned FpStages = 17;
  localparam int unsigned IntScaleStage = 4;
  localparam int unsigned FpBiasStage = 4;
  localparam int unsigned FpScaleStage = 8;
  localparam int unsigned FpClampStage = 13;
  localparam int unsigned FpCvtStage = 14;
  localparam int unsigned RowBufDepth = 20;
  localparam int unsigned LineBufDepth = 32;
  localparam int unsigned LineCountW = $clog2(LineBufDepth + VecLines + 1);
  localparam logic [ACC_W-1:0] FpMinusZero = 32'h8000_0000;
  localparam logic [ACC_W-1:0] FpOne = 32'h3f80_0000;

  typedef struct packed {
    mar_spad_addr_t         out_base;
    logic [SPAD_LINE_W-1:0] out_row_lines;
    logic [TILE_CNT_W-1:0]  m_valid;
    logic [TILE_CNT_W-1:0]  n_valid;
    mar_out_fmt_e           fmt_out;
    logic                   fp;
    logic                   wide;
    logic                   merge;
    logic                   narrow;
    logic                   psum_in;
    logic                   spill;
    logic [LinesW-1:0]      lines;
    logic [OffsetW-1:0]     offset;
    logic                   bias_en;
    logic                   scale_en;
    logic                   set;
    logic [ACC_W-1:0]       limit_lo;
    logic [ACC_W-1:0]       limit_hi;
    logic [TAG_W-1:0]       tag;
  } tile_t;

  typedef struct packed {
    logic                  keep;
    logic                  last;
    logic                  set;
    logic                  bias_en;
    logic                  scale_en;
    logic                  wide;
    logic                  merge;
    logic                  narrow;
    logic                  spill;
    logic [LinesW-1:0]     lines;
    logic [OffsetW-1:0]    offset;
    logic [TILE_CNT_W-1:0] n_valid;
    mar_out_fmt_e          fmt_out;
    logic [ACC_W-1:0]      limit_lo;
    logic [ACC_W-1:0]      limit_hi;
    mar_spad_addr_t        addr;
    logic [TAG_W-1:0]      tag;
  } row_ctrl_t;

  typedef struct packed {
    logic               keep;
    logic               last;
    logic               wide;
    logic               merge;
    logic               narrow;
    logic               spill;
    logic [LinesW-1:0]  lines;
    logic [OffsetW-1:0] offset;
    mar_spad_addr_t     addr;
    logic [TAG_W-1:0]   tag;
  } row_t;

  // loader
  logic                                           bind_valid;
  logic                                           bind_ready;
  tile_t                                          bind_tile;
  mar_spad_addr_t                                 bind_psum_base;
  logic           [SPAD_LINE_W-1:0]               bind_psum_row_lines;
  logic           [     LinesW-1:0]               word_lines;
  logic           [    OffsetW-1:0]               word_offset;
  logic           [    OffsetW-1:0]               lane_offset;
  logic           [  LaneWords-1:0][   ACC_W-1:0] lane_data;
  logic           [   LaneSets-1:0][VecLines-1:0] bias_fill;
  logic           [   LaneSets-1:0][VecLines-1:0] scale_fill;
  logic                                           load_busy;

  // read port
  logic                                           lane_req;
  logic                                           lane_grant;
  mar_spad_addr_t                                 lane_addr;
  logic                                           psum_req;
  logic                                           psum_grant;
  mar_spad_addr_t                                 psum_addr;
  logic                                           merge_req;
  logic                                           merge_grant;
  mar_spad_addr_t                                 merge_addr;
  logic                                           lane_rsp;
  logic                                           psum_rsp;
  logic                                           merge_rsp;
  logic                                           read_busy;

  // partial sums
  logic                                           psum_bind_ready;
  logic                                           psum_row_valid;
  logic                                           psum_pop;
  logic           [        Dim-1:0][   ACC_W-1:0] psum_row;
  logic                                           psum_busy;

  // intake and pipeline control
  logic                                           run_push_ready;
  logic                                           inject_int;
  logic                                           inject_fp;
  logic           [        Dim-1:0]               column_in;
  logic           [        Dim-1:0][   ACC_W-1:0] psum_words;
  logic           [  IntStages-1:0]               int_valid;
  logic           [   FpStages-1:0]               fp_valid;
  row_ctrl_t      [   FpStages-1:0]               ctrl;
  logic           [   LaneSets-1:0]               release_set;
  logic                                           intake_busy;

  // lanes and row buffer
  logic           [        Dim-1:0][   ACC_W-1:0] int_result;
  logic           [        Dim-1:0][   ACC_W-1:0] fp_result;
  logic                                           row_kept;
  logic                                           row_fp;
  logic                                           row_wide;
  logic           [     LinesW-1:0]               row_lines;
  logic           [        Dim-1:0][   ACC_W-1:0] row_data;
  logic                                           buf_valid;
  row_t                                           buf_head;
  logic                                           buf_pop;

  // writer
  logic                                           line_valid;
  logic                                           line_pop;
  logic           [     LINE_W-1:0]               line_data;
  logic           [ LineCountW-1:0]               line_count;
  logic                                           done_spill;
  logic                                           spill_done;
  logic                                           write_busy;

  // command and lane loader
  mar_post_load #(
      .CFG   (CFG),
      .tile_t(tile_t)
  ) u_load (
      .clk                (clk),
      .rst_n              (rst_n),
      .cmd_valid          (cmd_valid),
      .cmd_ready          (cmd_ready),
      .cmd                (cmd),
      .bind_valid         (bind_valid),
      .bind_ready         (bind_ready),
      .bind_tile          (bind_tile),
      .bind_psum_base     (bind_psum_base),
      .bind_psum_row_lines(bind_psum_row_lines),
      .bind_word_lines    (word_lines),
      .bind_word_offset   (word_offset),
      .lane_req           (lane_req),
      .lane_grant         (lane_grant),
      .lane_addr          (lane_addr),
      .lane_rsp           (lane_rsp),
      .lane_offset        (lane_offset),
      .bias_fill          (bias_fill),
      .scale_fill         (scale_fill),
      .release_set        (release_set),
      .busy               (load_busy)
  );

  assign bind_ready = run_push_ready && psum_bind_ready;

  // read port, lane loads first so the next tile is ready before its rows arrive
  mar_post_read #(
      .spad_req_t(spad_req_t)
  ) u_read (
      .clk         (clk),
      .rst_n       (rst_n),
      .lane_req    (lane_req),
      .lane_grant  (lane_grant),
      .lane_addr   (lane_addr),
      .merge_req   (merge_req),
      .merge_grant (merge_grant),
      .merge_addr  (merge_addr),
      .psum_req    (psum_req),
      .psum_grant  (psum_grant),
      .psum_addr   (psum_addr),
      .rd_valid    (rd_valid),
      .rd_ready    (rd_ready),
      .rd_req      (rd_req),
      .rd_rsp_valid(rd_rsp_valid),
      .lane_rsp    (lane_rsp),
      .merge_rsp   (merge_rsp),
      .psum_rsp    (psum_rsp),
      .busy        (read_busy)
  );

  // partial-sum reader
  mar_post_psum #(
      .CFG(CFG)
  ) u_psum (
      .clk           (clk),
      .rst_n         (rst_n),
      .bind_valid    (bind_valid && run_push_ready),
      .bind_ready    (psum_bind_ready),
      .bind_psum_in  (bind_tile.psum_in),
      .bind_psum_out (bind_tile.spill),
      .bind_base     (bind_psum_base),
      .bind_row_lines(bind_psum_row_lines),
      .bind_m_valid  (bind_tile.m_valid),
      .bind_lines    (word_lines),
      .bind_offset   (word_offset),
      .spill_done    (spill_done),
      .req_valid     (psum_req),
      .req_grant     (psum_grant),
      .req_addr      (psum_addr),
      .rsp_valid     (psum_rsp),
      .rsp_data      (rd_rsp.rdata),
      .row_valid     (psum_row_valid),
      .row_pop       (psum_pop),
      .row_data      (psum_row),
      .busy          (psum_busy)
  );

  // run queue, drain intake, stage control and row buffer
  mar_post_intake #(
      .CFG              (CFG),
      .tile_t           (tile_t),
      .ctrl_t           (row_ctrl_t),
      .row_t            (row_t),
      .INT_STAGES       (IntStages),
      .FP_STAGES        (FpStages),
      .INT_RELEASE_STAGE(IntScaleStage),
      .FP_RELEASE_STAGE (FpScaleStage),
      .ROW_DEPTH        (RowBufDepth),
      .LINE_DEPTH       (LineBufDepth)
  ) u_intake (
      .clk        (clk),
      .rst_n      (rst_n),
      .tile_valid (bind_valid && psum_bind_ready),
      .tile_ready (run_push_ready),
      .tile       (bind_tile),
      .drain_valid(drain_valid),
      .drain_ready(drain_ready),
      .drain_row  (drain_row),
      .drain_last (drain_last),
      .psum_valid (psum_row_valid),
      .psum_pop   (psum_pop),
      .psum_row   (psum_row),
      .inject_int (inject_int),
      .inject_fp  (inject_fp),
      .column_in  (column_in),
      .psum_words (psum_words),
      .int_valid  (int_valid),
      .fp_valid   (fp_valid),
      .stage_ctrl (ctrl),
      .release_set(release_set),
      .row_kept   (row_kept),
      .row_fp     (row_fp),
      .row_wide   (row_wide),
      .row_lines  (row_lines),
      .buf_valid  (buf_valid),
      .buf_pop    (buf_pop),
      .buf_head   (buf_head),
      .line_pop   (line_pop),
      .line_count (line_count),
      .busy       (intake_busy)
  );

  // lane words start at the command's byte offset when a tile's words fill less than a line
  assign lane_data = (LaneWords * ACC_W)'(rd_rsp.rdata >> (8 * lane_offset));

  // column lanes
  for (genvar j = 0; j < Dim; j++) begin : g_lane
    logic [IntStages-1:0]            int_on;
    logic [ FpStages-1:0]            fp_on;
    logic [ LaneSets-1:0]            bias_load;
    logic [ LaneSets-1:0]            scale_load;
    logic [ LaneSets-1:0][ACC_W-1:0] bias_sets;
    logic [ LaneSets-1:0][ACC_W-1:0] scale_sets;
    logic [    ACC_W-1:0]            fp_bias;
    logic [    ACC_W-1:0]            fp_scale;

    for (genvar s = 0; s < IntStages; s++) begin : g_int_on
      assign int_on[s] = int_valid[s] && ctrl[s].keep && (TILE_CNT_W'(j) < ctrl[s].n_valid);
    end

    for (genvar s = 0; s < FpStages; s++) begin : g_fp_on
      assign fp_on[s] = fp_valid[s] && ctrl[s].keep && (TILE_CNT_W'(j) < ctrl[s].n_valid);
    end

    for (genvar s = 0; s < LaneSets; s++) begin : g_load
      assign bias_load[s]  = bias_fill[s][j/LineWords];
      assign scale_load[s] = scale_fill[s][j/LineWords];
    end

    mar_post_lane #(
        .CFG(CFG)
    ) u_lane (
        .clk        (clk),
        .bias_load  (bias_load),
        .scale_load (scale_load),
        .load_word  (lane_data[j%LineWords]),
        .bias_sets  (bias_sets),
        .scale_sets (scale_sets),
        .acc_en     (inject_int && column_in[j]),
        .acc_in     (drain_data[j]),
        .psum_in    (psum_words[j]),
        .biased_en  (int_on[0]),
        .biased_set (ctrl[0].set),
        .biased_on  (ctrl[0].bias_en),
        .part_en    (int_on[1]),
        .part_set   (ctrl[1].set),
        .part_on    (ctrl[1].scale_en),
        .product_en (int_on[2]),
        .shifted_en (int_on[3]),
        .shifted_set(ctrl[3].set),
        .shifted_on (ctrl[3].scale_en),
        .scaled_en  (int_on[4]),
        .column_on  (int_on[5]),
        .limit_lo   (ctrl[5].limit_lo),
        .limit_hi   (ctrl[5].limit_hi),
        .result     (int_result[j])
    );

    // a disabled bias adds -0 and a disabled scale multiplies by 1, both exact
    assign fp_bias  = ctrl[FpBiasStage].bias_en ? bias_sets[ctrl[FpBiasStage].set] : FpMinusZero;
    assign fp_scale = ctrl[FpScaleStage].scale_en ? scale_sets[ctrl[FpScaleStage].set] : FpOne;

    mar_post_fp_lane u_fp_lane (
        .clk       (clk),
        .acc_en    (inject_fp && column_in[j]),
        .acc_in    (drain_data[j]),
        .psum_in   (psum_words[j]),
        .column_on (fp_on),
        .bias_word (fp_bias),
        .scale_word(fp_scale),
        .limit_lo  (ctrl[FpClampStage].limit_lo),
        .limit_hi  (ctrl[FpClampStage].limit_hi),
        .fmt_out   (ctrl[FpCvtStage].fmt_out),
        .result    (fp_result[j])
    );
  end

  assign row_data = row_fp ? fp_result : int_result;

  mar_post_line_buf #(
      .CFG  (CFG),
      .DEPTH(LineBufDepth)
  ) u_line_buf (
      .clk       (clk),
      .rst_n     (rst_n),
      .row_valid (row_kept),
      .row_wide  (row_wide),
      .row_lines (row_lines),
      .row_data  (row_data),
      .line_valid(line_valid),
      .line_pop  (line_pop),
      .line_data (line_data),
      .count     (line_count)
  );

  // line writer
  mar_post_write #(
      .CFG       (CFG),
      .spad_req_t(spad_req_t)
  ) u_write (
      .clk            (clk),
      .rst_n          (rst_n),
      .row_valid      (buf_valid),
      .row_pop        (buf_pop),
      .row_keep       (buf_head.keep),
      .row_last       (buf_head.last),
      .row_wide       (buf_head.wide),
      .row_merge      (buf_head.merge),
      .row_narrow     (buf_head.narrow),
      .row_spill      (buf_head.spill),
      .row_lines      (buf_head.lines),
      .row_offset     (buf_head.offset),
      .row_addr       (buf_head.addr),
      .row_tag        (buf_head.tag),
      .line_valid     (line_valid),
      .line_pop       (line_pop),
      .line_data      (line_data),
      .merge_req_valid(merge_req),
      .merge_req_grant(merge_grant),
      .merge_req_addr (merge_addr),
      .merge_rsp_valid(merge_rsp),
      .merge_rsp_data (rd_rsp.rdata),
      .wr_valid       (wr_valid),
      .wr_ready       (wr_ready),
      .wr_req         (wr_req),
      .done_valid     (done_valid),
      .done_tag       (done_tag),
      .done_spill     (done_spill),
      .busy           (write_busy)
  );

  assign spill_done = done_valid && done_spill;

  assign busy = load_busy || intake_busy || read_busy || psum_busy || write_busy;

`ifndef SYNTHESIS
  logic                           drain_stalled_q;
  logic      [Dim-1:0][ACC_W-1:0] drain_held_q;
  logic                           rd_stalled_q;
  logic                           wr_stalled_q;
  spad_req_t                      rd_held_q;
  spad_req_t                      wr_held_q;

  // registered history keeps the checks independent of when inputs are driven
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_stalled_q <= 1'b0;
      rd_stalled_q    <= 1'b0;
      wr_stalled_q    <= 1'b0;
    end else begin
      drain_stalled_q <= drain_valid && !drain_ready;
      rd_stalled_q    <= rd_valid && !rd_ready;
      wr_stalled_q    <= wr_valid && !wr_ready;
    end
  end

  always_ff @(posedge clk) begin
    drain_held_q <= drain_data;
    rd_held_q    <= rd_req;
    wr_held_q    <= wr_req;
  end

  initial begin
    assert (Dim <= LINE_BYTES && Dim % 4 == 0);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      drain_stalled_q |-> drain_valid && drain_data == drain_held_q);
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_stalled_q |-> rd_valid && rd_req == rd_held_q);
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_stalled_q |-> wr_valid && wr_req == wr_held_q);
`endif

endmodule
