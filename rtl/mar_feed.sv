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
    input  logic                      tile_valid,
    output logic                      tile_ready,
    input  mar_tile_cmd_t             tile,
    output logic                      done_valid,
    output logic          [TAG_W-1:0] done_tag,

    // spad ports A0, A1, B0, B1
    output logic      [FeedPorts-1:0] spad_req_valid,
    input  logic      [FeedPorts-1:0] spad_req_ready,
    output spad_req_t                 spad_req      [FeedPorts],
    input  logic      [FeedPorts-1:0] spad_rsp_valid,
    input  spad_rsp_t                 spad_rsp      [FeedPorts],

    // array edges
    output mar_mode_e    [Dim-1:0] a_mode,
    output mar_operand_t [Dim-1:0] a_opd,
    output logic         [Dim-1:0] a_valid,
    output logic         [Dim-1:0] a_first,
    output logic         [Dim-1:0] a_last,
    output mar_operand_t [Dim-1:0] b_opd,
    output logic         [Dim-1:0] b_valid,
    input  logic                   drain_done,

    // preemption: accepted tiles that have not started are dropped
    input  logic                                    flush_req,
    output logic                                    flush_done,
    output logic [FLUSH_CNT_W-1:0]                  flush_dropped,
    output logic [      QUADS-1:0][FLUSH_CNT_W-1:0] flush_quads,

    // tile starts
    output logic             start_valid,
    output logic [TAG_W-1:0] start_tag,

    // quadrants of the tile accepted, and of the tile whose drain ends
    output logic [QUADS-1:0] tile_quads,
    output logic [QUADS-1:0] drain_quads,

    output logic kstep,
    output logic busy
);

  localparam int unsigned Ports = 2;
  localparam int unsigned KBlock = LINE_BYTES;
  localparam int unsigned SlotW = $clog2(KBlock);
  localparam int unsigned QueueDepth = 2;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned Credits = 2;
  localparam int unsigned CreditW = $clog2(Credits + 1);
  localparam int unsigned EndedW = $clog2(Credits);
  localparam int unsigned FoldCycles = 2;
  localparam int unsigned FoldW = $clog2(FoldCycles + 1);
  localparam int unsigned AheadW = 4;
  localparam logic signed [AheadW-1:0] AheadMax = 4;
  localparam int unsigned BufferW = 2;
  localparam int unsigned ModeW = $bits(mar_mode_e);
  localparam int unsigned CtrlW = 4 + ModeW;
  localparam int unsigned DoneDepth = 4;
  localparam int unsigned DoneCountW = $clog2(DoneDepth + 1);
  localparam int unsigned StartedW = 2;
  localparam int unsigned Pending = 1 << FLUSH_CNT_W;

  typedef enum int unsigned {
    OPD_A = 0,
    OPD_B = 1
  } operand_e;

  typedef enum logic [1:0] {
    FL_IDLE,
    FL_FINISH,
    FL_HALT,
    FL_DONE
  } flush_state_e;

  localparam int unsigned Operands = 2;

  // control word of the row skew
  typedef struct packed {
    mar_mode_e mode;
    logic      last;
    logic      first;
    logic      upper;
    logic      valid;
  } row_ctrl_t;

  function automatic int unsigned shape_rows(mar_shape_e shape);
    return (shape == SHAPE_FULL) ? Dim : Dim / 2;
  endfunction

  function automatic int unsigned shape_cols(mar_shape_e shape);
    return (shape == SHAPE_QUARTER) ? Dim / 2 : Dim;
  endfunction

  logic                                                          intake_open_q;
  logic                                                          tile_take;

  // per-operand tile queues
  logic          [   Operands-1:0]                               queue_ready;
  logic          [   Operands-1:0]                               queue_valid;
  logic          [   Operands-1:0]                               fetch_ready;
  mar_tile_cmd_t                                                 queue_cmd         [Operands];
  logic          [   Operands-1:0][QueueCountW-1:0]              queue_count;

  // fetch and transposer wiring
  logic          [   Operands-1:0]                               alloc_valid;
  logic          [   Operands-1:0]                               alloc_ready;
  logic          [   Operands-1:0][    BufferW-1:0]              alloc_buffer;
  logic          [   Operands-1:0]                               alloc_kmajor;
  logic          [   Operands-1:0][      SlotW-1:0]              alloc_last_col;
  logic          [   Operands-1:0]                               alloc_pad;
  logic          [   Operands-1:0][ TILE_CNT_W-1:0]              alloc_count;
  logic          [   Operands-1:0]                               alloc_first;
  logic          [   Operands-1:0]                               alloc_last;
  mar_mode_e                                                     alloc_mode        [Operands];
  mar_fmt_e                                                      alloc_fmt         [Operands];
  mar_shape_e                                                    alloc_shape       [Operands];
  logic          [   Operands-1:0][      Ports-1:0]              wr_valid;
  logic          [   Operands-1:0][      Ports-1:0][BufferW-1:0] wr_buffer;
  logic          [   Operands-1:0][      Ports-1:0][  SlotW-1:0] wr_slot;
  logic          [   Operands-1:0][      Ports-1:0][        1:0] wr_nibbles;
  logic          [   Operands-1:0][      Ports-1:0]              wr_unpack;
  logic          [   Operands-1:0][      Ports-1:0]              wr_upper;
  logic          [   Operands-1:0][      Ports-1:0][ LINE_W-1:0] wr_data;
  logic          [   Operands-1:0]                               fetch_done;
  logic          [   Operands-1:0][      TAG_W-1:0]              fetch_done_tag;
  logic          [   Operands-1:0]                               fetch_busy;
  logic          [   Operands-1:0]                               fetch_quiet;
  logic          [   Operands-1:0]                               transpose_busy;

  // heads of the two operand streams
  logic          [   Operands-1:0]                               head_valid;
  logic          [   Operands-1:0][        Dim-1:0][        7:0] head_data;
  logic          [   Operands-1:0]                               head_first;
  logic          [   Operands-1:0]                               head_last;
  logic          [   Operands-1:0]                               head_pad;
  logic          [   Operands-1:0][ TILE_CNT_W-1:0]              head_count;
  mar_mode_e                                                     head_mode         [Operands];
  mar_fmt_e                                                      head_fmt          [Operands];
  mar_shape_e                                                    head_shape        [Operands];

  // issue control
  logic                                                          end_ok;
  logic                                                          start_ok;
  logic                                                          issue;
  logic                                                          start;
  logic                                                          issue_last;
  logic          [    CreditW-1:0]                               credit_q;
  logic          [      FoldW-1:0]                               fold_q;

  // read registers
  logic                                                          read_valid_q;
  logic                                                          read_first_q;
  logic                                                          read_last_q;
  logic                                                          read_pad_q;
  logic                                                          read_rows_upper_q;
  logic                                                          read_cols_upper_q;
  mar_mode_e                                                     read_mode_q;
  mar_fmt_e                                                      read_fmt_q        [Operands];
  logic          [   Operands-1:0][        Dim-1:0][        7:0] read_data_q;
  logic          [   Operands-1:0][ TILE_CNT_W-1:0]              read_count_q;

  // decode and skew
  mar_operand_t  [   Operands-1:0][        Dim-1:0]              dec_opd;
  row_ctrl_t                                                     read_ctrl;
  row_ctrl_t     [        Dim-1:0]                               a_ctrl;
  logic          [        Dim-1:0][            1:0]              b_ctrl;
  logic          [   Operands-1:0]                               skew_busy;

  // tile done pairing, released once the tile has started
  logic signed   [     AheadW-1:0]                               ahead_q;
  logic                                                          pair_push;
  logic          [      TAG_W-1:0]                               pair_tag;
  logic                                                          pair_ready;
  logic                                                          paired_valid;
  logic                                                          paired_pop;
  logic          [      TAG_W-1:0]                               paired_tag;
  logic          [ DoneCountW-1:0]                               paired_count;
  logic          [   StartedW-1:0]                               started_q;
  logic                                                          done_q;
  logic          [      TAG_W-1:0]                               done_tag_q;

  // flush
  flush_state_e                                                  flush_state_q;
  logic                                                          hold;
  logic                                                          halt;
  logic                                                          flush_clear;
  logic                                                          open_q;
  logic          [FLUSH_CNT_W-1:0]                               pending;
  logic          [      TAG_W-1:0]                               pending_tag_q     [ Pending];
  logic          [FLUSH_CNT_W-1:0]                               tag_wr_ptr_q;
  logic          [FLUSH_CNT_W-1:0]                               tag_rd_ptr_q;
  logic                                                          start_valid_q;
  logic          [      TAG_W-1:0]                               start_tag_q;
  logic                                                          flush_done_q;
  logic          [FLUSH_CNT_W-1:0]                               flush_dropped_q;
  logic          [   Operands-1:0]                               queue_pop;

  // quadrant accounting
  logic          [      QUADS-1:0]                               start_quads;
  logic          [      QUADS-1:0][FLUSH_CNT_W-1:0]              pending_quad_q;
  logic          [      QUADS-1:0][FLUSH_CNT_W-1:0]              quad_dropped_q;
  logic          [      QUADS-1:0]                               ended_quads_q     [ Credits];
  logic          [     EndedW-1:0]                               ended_wr_q;
  logic          [     EndedW-1:0]                               ended_rd_q;

  // tile intake
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_open_q <= 1'b0;
    end else begin
      intake_open_q <= 1'b1;
    end
  end

  assign tile_ready = intake_open_q && (&queue_ready) && !hold;
  assign tile_take  = tile_valid && tile_ready;

  for (genvar o = 0; o < Operands; o++) begin : g_queue
    mar_fifo #(
        .data_t(mar_tile_cmd_t),
        .DEPTH (QueueDepth)
    ) u_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(tile_take),
        .push_ready(queue_ready[o]),
        .push_data (tile),
        .pop_valid (queue_valid[o]),
        .pop_ready (queue_pop[o]),
        .pop_data  (queue_cmd[o]),
        .count     (queue_count[o])
    );

    // a halted flush empties the queues
    assign queue_pop[o] = halt ? queue_valid[o] : fetch_ready[o];
  end

  // operand A
  spad_req_t a_req[Ports];
  spad_rsp_t a_rsp[Ports];
  spad_req_t b_req[Ports];
  spad_rsp_t b_rsp[Ports];

  for (genvar p = 0; p < Ports; p++) begin : g_spad
    assign spad_req[SP_FEED_A0+p] = a_req[p];
    assign spad_req[SP_FEED_B0+p] = b_req[p];
    assign a_rsp[p]               = spad_rsp[SP_FEED_A0+p];
    assign b_rsp[p]               = spad_rsp[SP_FEED_B0+p];
  end

  mar_feed_fetch #(
      .CFG       (CFG),
      .spad_req_t(spad_req_t),
      .spad_rsp_t(spad_rsp_t)
  ) u_a_fetch (
      .clk           (clk),
      .rst_n         (rst_n),
      .cmd_valid     (queue_valid[OPD_A]),
      .cmd_ready     (fetch_ready[OPD_A]),
      .cmd_base      (queue_cmd[OPD_A].a_base),
      .cmd_kmajor    (queue_cmd[OPD_A].a_kmajor),
      .cmd_row_lines (queue_cmd[OPD_A].a_row_lines),
      .cmd_k_len     (queue_cmd[OPD_A].k_len),
      .cmd_count     (queue_cmd[OPD_A].m_valid),
      .cmd_mode      (queue_cmd[OPD_A].mode),
      .cmd_fmt       (queue_cmd[OPD_A].fmt_a),
      .cmd_shape     (queue_cmd[OPD_A].shape),
      .cmd_tag       (queue_cmd[OPD_A].tag),
      .spad_req_valid(spad_req_valid[SP_FEED_A0+:Ports]),
      .spad_req_ready(spad_req_ready[SP_FEED_A0+:Ports]),
      .spad_req      (a_req),
      .spad_rsp_valid(spad_rsp_valid[SP_FEED_A0+:Ports]),
      .spad_rsp      (a_rsp),
      .alloc_valid   (alloc_valid[OPD_A]),
      .alloc_ready   (alloc_ready[OPD_A]),
      .alloc_buffer  (alloc_buffer[OPD_A]),
      .alloc_kmajor  (alloc_kmajor[OPD_A]),
      .alloc_last_col(alloc_last_col[OPD_A]),
      .alloc_pad     (alloc_pad[OPD_A]),
      .alloc_count   (alloc_count[OPD_A]),
      .alloc_first   (alloc_first[OPD_A]),
      .alloc_last    (alloc_last[OPD_A]),
      .alloc_mode    (alloc_mode[OPD_A]),
      .alloc_fmt     (alloc_fmt[OPD_A]),
      .alloc_shape   (alloc_shape[OPD_A]),
      .wr_valid      (wr_valid[OPD_A]),
      .wr_buffer     (wr_buffer[OPD_A]),
      .wr_slot       (wr_slot[OPD_A]),
      .wr_nibbles    (wr_nibbles[OPD_A]),
      .wr_unpack     (wr_unpack[OPD_A]),
      .wr_upper      (wr_upper[OPD_A]),
      .wr_data       (wr_data[OPD_A]),
      .done_valid    (fetch_done[OPD_A]),
      .done_tag      (fetch_done_tag[OPD_A]),
      .halt          (halt),
      .clear         (flush_clear),
      .quiet         (fetch_quiet[OPD_A]),
      .busy          (fetch_busy[OPD_A])
  );

  // operand B
  mar_feed_fetch #(
      .CFG       (CFG),
      .spad_req_t(spad_req_t),
      .spad_rsp_t(spad_rsp_t)
  ) u_b_fetch (
      .clk           (clk),
      .rst_n         (rst_n),
      .cmd_valid     (queue_valid[OPD_B]),
      .cmd_ready     (fetch_ready[OPD_B]),
      .cmd_base      (queue_cmd[OPD_B].b_base),
      .cmd_kmajor    (queue_cmd[OPD_B].b_kmajor),
      .cmd_row_lines (queue_cmd[OPD_B].b_row_lines),
      .cmd_k_len     (queue_cmd[OPD_B].k_len),
      .cmd_count     (queue_cmd[OPD_B].n_valid),
      .cmd_mode      (queue_cmd[OPD_B].mode),
      .cmd_fmt       (queue_cmd[OPD_B].fmt_b),
      .cmd_shape     (queue_cmd[OPD_B].shape),
      .cmd_tag       (queue_cmd[OPD_B].tag),
      .spad_req_valid(spad_req_valid[SP_FEED_B0+:Ports]),
      .spad_req_ready(spad_req_ready[SP_FEED_B0+:Ports]),
      .spad_req      (b_req),
      .spad_rsp_valid(spad_rsp_valid[SP_FEED_B0+:Ports]),
      .spad_rsp      (b_rsp),
      .alloc_valid   (alloc_valid[OPD_B]),
      .alloc_ready   (alloc_ready[OPD_B]),
      .alloc_buffer  (alloc_buffer[OPD_B]),
      .alloc_kmajor  (alloc_kmajor[OPD_B]),
      .alloc_last_col(alloc_last_col[OPD_B]),
      .alloc_pad     (alloc_pad[OPD_B]),
      .alloc_count   (alloc_count[OPD_B]),
      .alloc_first   (alloc_first[OPD_B]),
      .alloc_last    (alloc_last[OPD_B]),
      .alloc_mode    (alloc_mode[OPD_B]),
      .alloc_fmt     (alloc_fmt[OPD_B]),
      .alloc_shape   (alloc_shape[OPD_B]),
      .wr_valid      (wr_valid[OPD_B]),
      .wr_buffer     (wr_buffer[OPD_B]),
      .wr_slot       (wr_slot[OPD_B]),
      .wr_nibbles    (wr_nibbles[OPD_B]),
      .wr_unpack     (wr_unpack[OPD_B]),
      .wr_upper      (wr_upper[OPD_B]),
      .wr_data       (wr_data[OPD_B]),
      .done_valid    (fetch_done[OPD_B]),
      .done_tag      (fetch_done_tag[OPD_B]),
      .halt          (halt),
      .clear         (flush_clear),
      .quiet         (fetch_quiet[OPD_B]),
      .busy          (fetch_busy[OPD_B])
  );

  // transposers
  for (genvar o = 0; o < Operands; o++) begin : g_transpose
    mar_feed_transpose #(
        .CFG(CFG)
    ) u_transpose (
        .clk           (clk),
        .rst_n         (rst_n),
        .alloc_valid   (alloc_valid[o]),
        .alloc_ready   (alloc_ready[o]),
        .alloc_buffer  (alloc_buffer[o]),
        .alloc_kmajor  (alloc_kmajor[o]),
        .alloc_last_col(alloc_last_col[o]),
        .alloc_pad     (alloc_pad[o]),
        .alloc_count   (alloc_count[o]),
        .alloc_first   (alloc_first[o]),
        .alloc_last    (alloc_last[o]),
        .alloc_mode    (alloc_mode[o]),
        .alloc_fmt     (alloc_fmt[o]),
        .alloc_shape   (alloc_shape[o]),
        .wr_valid      (wr_valid[o]),
        .wr_buffer     (wr_buffer[o]),
        .wr_slot       (wr_slot[o]),
        .wr_nibbles    (wr_nibbles[o]),
        .wr_unpack     (wr_unpack[o]),
        .wr_upper      (wr_upper[o]),
        .wr_data       (wr_data[o]),
        .head_valid    (head_valid[o]),
        .head_pop      (issue),
        .head_data     (head_data[o]),
        .head_first    (head_first[o]),
        .head_last     (head_last[o]),
        .head_pad      (head_pad[o]),
        .head_count    (head_count[o]),
        .head_mode     (head_mode[o]),
        .head_fmt      (head_fmt[o]),
        .head_shape    (head_shape[o]),
        .clear         (flush_clear),
        .busy          (transpose_busy[o])
    );
  end

  // k-step issue
  assign end_ok = !head_last[OPD_A] || (credit_q != '0);
  assign start_ok = !head_first[OPD_A] || !hold;
  assign issue = (&head_valid) && end_ok && start_ok && (fold_q == '0);
  assign issue_last = issue && head_last[OPD_A];
  assign start = issue && head_first[OPD_A];

  // drain credits, spent by a tile's last k-step
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= CreditW'(Credits);
    end else begin
      credit_q <= credit_q - CreditW'(issue_last) + CreditW'(drain_done);
    end
  end

  // the cells add the even and odd sums of an FP8 tile in the two cycles after its last k-step
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fold_q <= '0;
    end else if (issue_last && head_mode[OPD_A] == MODE_FP8) begin
      fold_q <= FoldW'(FoldCycles);
    end else if (fold_q != '0) begin
      fold_q <= fold_q - 1'b1;
    end
  end

  // read stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q      <= 1'b0;
      read_first_q      <= 1'b0;
      read_last_q       <= 1'b0;
      read_pad_q        <= 1'b0;
      read_rows_upper_q <= 1'b1;
      read_cols_upper_q <= 1'b1;
      read_mode_q       <= MODE_I8I8;
      read_fmt_q        <= '{default: FMT_INT8};
    end else begin
      read_valid_q <= issue;
      read_first_q <= issue && head_first[OPD_A];
      read_last_q  <= issue && head_last[OPD_A];
      if (issue) begin
        read_pad_q        <= head_pad[OPD_A];
        read_rows_upper_q <= head_shape[OPD_A] == SHAPE_FULL;
        read_cols_upper_q <= head_shape[OPD_A] != SHAPE_QUARTER;
        read_mode_q       <= head_mode[OPD_A];
        read_fmt_q        <= head_fmt;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      read_data_q  <= head_data;
      read_count_q <= head_count;
    end
  end

  // decode
  for (genvar o = 0; o < Operands; o++) begin : g_decode
    mar_feed_decode #(
        .CFG(CFG)
    ) u_decode (
        .mode (read_mode_q),
        .fmt  (read_fmt_q[o]),
        .pad  (read_pad_q),
        .count(read_count_q[o]),
        .data (read_data_q[o]),
        .opd  (dec_opd[o])
    );
  end

  // skew, the mode travels with the row control
  assign read_ctrl.mode  = read_mode_q;
  assign read_ctrl.last  = read_last_q;
  assign read_ctrl.first = read_first_q;
  assign read_ctrl.upper = read_rows_upper_q;
  assign read_ctrl.valid = read_valid_q;

  mar_feed_skew #(
      .CFG   (CFG),
      .CTRL_W(CtrlW)
  ) u_a_skew (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_ctrl (read_ctrl),
      .in_opd  (dec_opd[OPD_A]),
      .out_ctrl(a_ctrl),
      .out_opd (a_opd),
      .busy    (skew_busy[OPD_A])
  );

  mar_feed_skew #(
      .CFG   (CFG),
      .CTRL_W(2)
  ) u_b_skew (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_ctrl ({read_cols_upper_q, read_valid_q}),
      .in_opd  (dec_opd[OPD_B]),
      .out_ctrl(b_ctrl),
      .out_opd (b_opd),
      .busy    (skew_busy[OPD_B])
  );

  for (genvar i = 0; i < Dim; i++) begin : g_edge
    assign a_valid[i] = a_ctrl[i].valid;
    assign a_first[i] = a_ctrl[i].first;
    assign a_last[i]  = a_ctrl[i].last;
    assign a_mode[i]  = a_ctrl[i].mode;
    assign b_valid[i] = b_ctrl[i][0];
  end

  assign kstep = a_valid[0];

  // tile done once both operands have every read accepted
  always_comb begin
    pair_push = 1'b0;
    pair_tag  = fetch_done_tag[OPD_A];
    case (fetch_done)
      2'b11: begin
        pair_push = 1'b1;
        pair_tag  = (ahead_q > 0) ? fetch_done_tag[OPD_B] : fetch_done_tag[OPD_A];
      end
      2'b01:   pair_push = ahead_q < 0;
      2'b10: begin
        pair_push = ahead_q > 0;
        pair_tag  = fetch_done_tag[OPD_B];
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_q <= '0;
    end else if (flush_clear) begin
      ahead_q <= '0;
    end else begin
      case (fetch_done)
        2'b01:   ahead_q <= ahead_q + AheadW'(1);
        2'b10:   ahead_q <= ahead_q - AheadW'(1);
        default: ;
      endcase
    end
  end

  mar_fifo #(
      .data_t(logic [TAG_W-1:0]),
      .DEPTH (DoneDepth)
  ) u_done_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(pair_push),
      .push_ready(pair_ready),
      .push_data (pair_tag),
      .pop_valid (paired_valid),
      .pop_ready (paired_pop),
      .pop_data  (paired_tag),
      .count     (paired_count)
  );

  // hold a done until its tile has started, because a short tile can be read completely while it
  // waits behind another and a flush may still drop it
  assign paired_pop = paired_valid && (halt || started_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q  <= '0;
      done_q     <= 1'b0;
      done_tag_q <= '0;
    end else begin
      started_q <= started_q + StartedW'(start) - StartedW'(paired_pop && !halt);
      done_q    <= paired_pop && !halt;
      if (paired_pop) done_tag_q <= paired_tag;
    end
  end

  assign done_valid = done_q;
  assign done_tag   = done_tag_q;

  // tags of the accepted tiles that have not started, in order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q        <= 1'b0;
      tag_wr_ptr_q  <= '0;
      tag_rd_ptr_q  <= '0;
      start_valid_q <= 1'b0;
      start_tag_q   <= '0;
    end else begin
      if (start && !issue_last) open_q <= 1'b1;
      else if (issue_last) open_q <= 1'b0;

      if (tile_take) tag_wr_ptr_q <= tag_wr_ptr_q + 1'b1;
      if (start) tag_rd_ptr_q <= tag_rd_ptr_q + 1'b1;
      if (flush_clear) tag_rd_ptr_q <= tag_wr_ptr_q;

      start_valid_q <= start;
      if (start) start_tag_q <= pending_tag_q[tag_rd_ptr_q];
    end
  end

  always_ff @(posedge clk) begin
    if (tile_take) pending_tag_q[tag_wr_ptr_q] <= tile.tag;
  end

  assign pending     = tag_wr_ptr_q - tag_rd_ptr_q;
  assign start_valid = start_valid_q;
  assign start_tag   = start_tag_q;

  // accepted tiles that have not started, per quadrant
  assign tile_quads  = tile_take ? mar_shape_quads(tile.shape) : '0;
  assign start_quads = start ? mar_shape_quads(head_shape[OPD_A]) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_quad_q <= '0;
    end else if (flush_clear) begin
      pending_quad_q <= '0;
    end else begin
      for (int q = 0; q < QUADS; q++) begin
        pending_quad_q[q] <= pending_quad_q[q] + FLUSH_CNT_W'(tile_quads[q])
            - FLUSH_CNT_W'(start_quads[q]);
      end
    end
  end

  // tiles waiting to drain, in the order of their last k-steps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ended_wr_q <= '0;
      ended_rd_q <= '0;
    end else begin
      if (issue_last) ended_wr_q <= ended_wr_q + 1'b1;
      if (drain_done) ended_rd_q <= ended_rd_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_last) ended_quads_q[ended_wr_q] <= mar_shape_quads(head_shape[OPD_A]);
  end

  assign drain_quads = drain_done ? ended_quads_q[ended_rd_q] : '0;

  // flush control
  assign hold        = (flush_state_q == FL_FINISH) || (flush_state_q == FL_HALT);
  assign halt        = flush_state_q == FL_HALT;
  assign flush_clear = halt && (&fetch_quiet) && (queue_count == '0) && (paired_count == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_state_q   <= FL_IDLE;
      flush_done_q    <= 1'b0;
      flush_dropped_q <= '0;
      quad_dropped_q  <= '0;
    end else begin
      flush_done_q <= flush_clear;
      if (flush_clear) flush_dropped_q <= pending;
      if (flush_clear) quad_dropped_q <= pending_quad_q;
      case (flush_state_q)
        FL_IDLE:   if (flush_req) flush_state_q <= FL_FINISH;
        FL_FINISH: if (!open_q && started_q == '0) flush_state_q <= FL_HALT;
        FL_HALT:   if (flush_clear) flush_state_q <= FL_DONE;
        FL_DONE:   if (!flush_req) flush_state_q <= FL_IDLE;
        default:   flush_state_q <= FL_IDLE;
      endcase
    end
  end

  assign flush_done = flush_done_q;
  assign flush_dropped = flush_dropped_q;
  assign flush_quads = quad_dropped_q;

  assign busy = (|queue_count) || (|fetch_busy) || (|transpose_busy) || read_valid_q
      || (|skew_busy) || paired_valid;

`ifndef SYNTHESIS
  logic          tile_mode_ok;
  mar_seq_inst_t take_inst_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) take_inst_q <= '0;
    else if (tile_take) take_inst_q <= tile.tag[TAG_W-1:SEQ_INST_LSB];
  end

  always_comb begin
    case (tile.mode)
      MODE_I8I8: tile_mode_ok = tile.fmt_a == FMT_INT8 && tile.fmt_b == FMT_INT8;
      MODE_I8I4: tile_mode_ok = tile.fmt_a == FMT_INT8 && tile.fmt_b == FMT_INT4;
      MODE_I4I4: tile_mode_ok = tile.fmt_a == FMT_INT4 && tile.fmt_b == FMT_INT4;
      MODE_FP8:  tile_mode_ok = tile.fmt_a[1] && tile.fmt_b[1];
      default:   tile_mode_ok = 1'b0;
    endcase
  end

  // a tile command still waiting when a flush is requested may be withdrawn
  assert property (@(posedge clk) disable iff (!rst_n)
      tile_valid && !tile_ready && !flush_req |=> tile_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
      tile_valid && !tile_ready && !flush_req |=> $stable(
      tile
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      tile_take |-> tile_mode_ok && tile.shape != 2'd3 && tile.k_len != '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      tile_take |-> tile.m_valid != '0 && tile.m_valid <= TILE_CNT_W'(shape_rows(
      tile.shape
  )) && tile.n_valid != '0 && tile.n_valid <= TILE_CNT_W'(shape_cols(
      tile.shape
  )));

  // both streams walk the same k-steps of the same tile
  assert property (@(posedge clk) disable iff (!rst_n)
      &head_valid |-> head_first[OPD_A] == head_first[OPD_B]
      && head_last[OPD_A] == head_last[OPD_B] && head_pad[OPD_A] == head_pad[OPD_B]
      && head_mode[OPD_A] == head_mode[OPD_B] && head_shape[OPD_A] == head_shape[OPD_B]);

  // credits
  assert property (@(posedge clk) disable iff (!rst_n) credit_q <= CreditW'(Credits));
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_done |-> credit_q != CreditW'(Credits) || issue_last);
  assert property (@(posedge clk) disable iff (!rst_n) issue_last |-> credit_q != '0);

  // two idle cycles follow the last k-step of an FP8 tile
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_last && head_mode[OPD_A] == MODE_FP8 |=> !issue ##1 !issue);

  // flush
  assert property (@(posedge clk) disable iff (!rst_n) hold |-> flush_req);
  assert property (@(posedge clk) disable iff (!rst_n) flush_done |-> flush_state_q == FL_DONE);
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      hold, 2
  ) |-> !(a_valid[0] && a_first[0]));
  assert property (@(posedge clk) disable iff (!rst_n) halt |-> !issue && !open_q);
  assert property (@(posedge clk) disable iff (!rst_n)
      !(pending == '1 && tile_take && !start) && !(pending == '0 && start && !tile_take));
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !open_q);

  // Tiles of another instance are taken only once every accepted tile has started, so the
  // tiles that a flush drops are all of the instance that requested it.
  assert property (@(posedge clk) disable iff (!rst_n)
      tile_take && tile.tag[TAG_W-1:SEQ_INST_LSB] != take_inst_q
      |-> pending == '0 || (pending == FLUSH_CNT_W'(1) && start));

  // every tile uses quadrant 0, and no quadrant counts more tiles than are waiting
  assert property (@(posedge clk) disable iff (!rst_n) pending_quad_q[0] == pending);
  for (genvar q = 1; q < QUADS; q++) begin : g_quad_sva
    assert property (@(posedge clk) disable iff (!rst_n) pending_quad_q[q] <= pending_quad_q[0]);
  end
  assert property (@(posedge clk) disable iff (!rst_n) drain_done |-> credit_q != CreditW'(Credits));

  assert property (@(posedge clk) disable iff (!rst_n) pair_push |-> pair_ready);
  assert property (@(posedge clk) disable iff (!rst_n) started_q <= StartedW'(2));
  assert property (@(posedge clk) disable iff (!rst_n) paired_pop && !halt |-> started_q != '0);

  // done pairing stays within the read-ahead of one operand, three blocks and the closing tile
  assert property (@(posedge clk) disable iff (!rst_n) ahead_q <= AheadMax && ahead_q >= -AheadMax);
  assert property (@(posedge clk) disable iff (!rst_n)
      &fetch_done && ahead_q == 0 |-> fetch_done_tag[OPD_A] == fetch_done_tag[OPD_B]);
  assert property (@(posedge clk) disable iff (!rst_n) flush_clear |-> fetch_done == '0);

  // the mode changes only at a tile start on every row
  for (genvar i = 0; i < Dim; i++) begin : g_edge_sva
    assert property (@(posedge clk) disable iff (!rst_n) (a_first[i] || a_last[i]) |-> a_valid[i]);
    assert property (@(posedge clk) disable iff (!rst_n)
        a_valid[i] && !a_first[i] |-> a_mode[i] == $past(
        a_mode[i]
    ));
  end
`endif

endmodule
