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
    output mar_mode_e              mode,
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

  localparam int unsigned Ports = 2;
  localparam int unsigned KBlock = LINE_BYTES;
  localparam int unsigned SlotW = $clog2(KBlock);
  localparam int unsigned QueueDepth = 2;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned Credits = 2;
  localparam int unsigned CreditW = $clog2(Credits + 1);
  localparam int unsigned AheadW = 3;
  localparam int unsigned CtrlW = 3;

  typedef enum int unsigned {
    OPD_A = 0,
    OPD_B = 1
  } operand_e;

  localparam int unsigned Operands = 2;

  function automatic logic [Dim-1:0] active_lanes(mar_shape_e shape, logic cut);
    return (shape == SHAPE_FULL || !cut) ? '1 : {(Dim - Dim / 2)'(0), {(Dim / 2) {1'b1}}};
  endfunction

  logic                                                      intake_open_q;
  logic                                                      tile_take;

  // per-operand tile queues
  logic          [Operands-1:0]                              queue_ready;
  logic          [Operands-1:0]                              queue_valid;
  logic          [Operands-1:0]                              queue_pop;
  mar_tile_cmd_t                                             queue_cmd      [Operands];
  logic          [Operands-1:0][QueueCountW-1:0]             queue_count;

  // fetch and transposer wiring
  logic          [Operands-1:0]                              alloc_valid;
  logic          [Operands-1:0]                              alloc_ready;
  logic          [Operands-1:0]                              alloc_half;
  logic          [Operands-1:0]                              alloc_kmajor;
  logic          [Operands-1:0][      SlotW-1:0]             alloc_last_col;
  logic          [Operands-1:0][ TILE_CNT_W-1:0]             alloc_count;
  logic          [Operands-1:0]                              alloc_first;
  logic          [Operands-1:0]                              alloc_last;
  mar_mode_e                                                 alloc_mode     [Operands];
  mar_shape_e                                                alloc_shape    [Operands];
  logic          [Operands-1:0][      Ports-1:0]             wr_valid;
  logic          [Operands-1:0][      Ports-1:0]             wr_half;
  logic          [Operands-1:0][      Ports-1:0][ SlotW-1:0] wr_slot;
  logic          [Operands-1:0][      Ports-1:0][LINE_W-1:0] wr_data;
  logic          [Operands-1:0]                              fetch_done;
  logic          [Operands-1:0][      TAG_W-1:0]             fetch_done_tag;
  logic          [Operands-1:0]                              fetch_busy;
  logic          [Operands-1:0]                              transpose_busy;

  // heads of the two operand streams
  logic          [Operands-1:0]                              head_valid;
  logic          [Operands-1:0][        Dim-1:0][       7:0] head_data;
  logic          [Operands-1:0]                              head_first;
  logic          [Operands-1:0]                              head_last;
  logic          [Operands-1:0][ TILE_CNT_W-1:0]             head_count;
  mar_mode_e                                                 head_mode      [Operands];
  mar_shape_e                                                head_shape     [Operands];

  // issue control
  logic                                                      start_ok;
  logic                                                      issue;
  logic                                                      same_config;
  logic                                                      config_switch;
  logic          [ CreditW-1:0]                              credit_q;
  mar_mode_e                                                 mode_q;
  mar_shape_e                                                shape_q;
  logic          [     Dim-1:0]                              row_on_q;
  logic          [     Dim-1:0]                              col_on_q;

  // read registers
  logic                                                      read_valid_q;
  logic                                                      read_first_q;
  logic                                                      read_last_q;
  logic          [Operands-1:0][        Dim-1:0][       7:0] read_data_q;
  logic          [Operands-1:0][ TILE_CNT_W-1:0]             read_count_q;

  // decode and skew
  mar_operand_t  [Operands-1:0][        Dim-1:0]             dec_opd;
  logic          [     Dim-1:0][      CtrlW-1:0]             a_ctrl;
  logic          [     Dim-1:0][            0:0]             b_ctrl;
  logic          [Operands-1:0]                              skew_busy;

  // tile done pairing
  logic signed   [  AheadW-1:0]                              ahead_q;
  logic                                                      done_q;
  logic          [   TAG_W-1:0]                              done_tag_q;

  // tile intake
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_open_q <= 1'b0;
    end else begin
      intake_open_q <= 1'b1;
    end
  end

  assign tile_ready = intake_open_q && (&queue_ready);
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
      .cmd_ready     (queue_pop[OPD_A]),
      .cmd_base      (queue_cmd[OPD_A].a_base),
      .cmd_kmajor    (queue_cmd[OPD_A].a_kmajor),
      .cmd_row_lines (queue_cmd[OPD_A].a_row_lines),
      .cmd_k_len     (queue_cmd[OPD_A].k_len),
      .cmd_count     (queue_cmd[OPD_A].m_valid),
      .cmd_mode      (queue_cmd[OPD_A].mode),
      .cmd_shape     (queue_cmd[OPD_A].shape),
      .cmd_tag       (queue_cmd[OPD_A].tag),
      .spad_req_valid(spad_req_valid[SP_FEED_A0+:Ports]),
      .spad_req_ready(spad_req_ready[SP_FEED_A0+:Ports]),
      .spad_req      (a_req),
      .spad_rsp_valid(spad_rsp_valid[SP_FEED_A0+:Ports]),
      .spad_rsp      (a_rsp),
      .alloc_valid   (alloc_valid[OPD_A]),
      .alloc_ready   (alloc_ready[OPD_A]),
      .alloc_half    (alloc_half[OPD_A]),
      .alloc_kmajor  (alloc_kmajor[OPD_A]),
      .alloc_last_col(alloc_last_col[OPD_A]),
      .alloc_count   (alloc_count[OPD_A]),
      .alloc_first   (alloc_first[OPD_A]),
      .alloc_last    (alloc_last[OPD_A]),
      .alloc_mode    (alloc_mode[OPD_A]),
      .alloc_shape   (alloc_shape[OPD_A]),
      .wr_valid      (wr_valid[OPD_A]),
      .wr_half       (wr_half[OPD_A]),
      .wr_slot       (wr_slot[OPD_A]),
      .wr_data       (wr_data[OPD_A]),
      .done_valid    (fetch_done[OPD_A]),
      .done_tag      (fetch_done_tag[OPD_A]),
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
      .cmd_ready     (queue_pop[OPD_B]),
      .cmd_base      (queue_cmd[OPD_B].b_base),
      .cmd_kmajor    (queue_cmd[OPD_B].b_kmajor),
      .cmd_row_lines (queue_cmd[OPD_B].b_row_lines),
      .cmd_k_len     (queue_cmd[OPD_B].k_len),
      .cmd_count     (queue_cmd[OPD_B].n_valid),
      .cmd_mode      (queue_cmd[OPD_B].mode),
      .cmd_shape     (queue_cmd[OPD_B].shape),
      .cmd_tag       (queue_cmd[OPD_B].tag),
      .spad_req_valid(spad_req_valid[SP_FEED_B0+:Ports]),
      .spad_req_ready(spad_req_ready[SP_FEED_B0+:Ports]),
      .spad_req      (b_req),
      .spad_rsp_valid(spad_rsp_valid[SP_FEED_B0+:Ports]),
      .spad_rsp      (b_rsp),
      .alloc_valid   (alloc_valid[OPD_B]),
      .alloc_ready   (alloc_ready[OPD_B]),
      .alloc_half    (alloc_half[OPD_B]),
      .alloc_kmajor  (alloc_kmajor[OPD_B]),
      .alloc_last_col(alloc_last_col[OPD_B]),
      .alloc_count   (alloc_count[OPD_B]),
      .alloc_first   (alloc_first[OPD_B]),
      .alloc_last    (alloc_last[OPD_B]),
      .alloc_mode    (alloc_mode[OPD_B]),
      .alloc_shape   (alloc_shape[OPD_B]),
      .wr_valid      (wr_valid[OPD_B]),
      .wr_half       (wr_half[OPD_B]),
      .wr_slot       (wr_slot[OPD_B]),
      .wr_data       (wr_data[OPD_B]),
      .done_valid    (fetch_done[OPD_B]),
      .done_tag      (fetch_done_tag[OPD_B]),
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
        .alloc_half    (alloc_half[o]),
        .alloc_kmajor  (alloc_kmajor[o]),
        .alloc_last_col(alloc_last_col[o]),
        .alloc_count   (alloc_count[o]),
        .alloc_first   (alloc_first[o]),
        .alloc_last    (alloc_last[o]),
        .alloc_mode    (alloc_mode[o]),
        .alloc_shape   (alloc_shape[o]),
        .wr_valid      (wr_valid[o]),
        .wr_half       (wr_half[o]),
        .wr_slot       (wr_slot[o]),
        .wr_data       (wr_data[o]),
        .head_valid    (head_valid[o]),
        .head_pop      (issue),
        .head_data     (head_data[o]),
        .head_first    (head_first[o]),
        .head_last     (head_last[o]),
        .head_count    (head_count[o]),
        .head_mode     (head_mode[o]),
        .head_shape    (head_shape[o]),
        .busy          (transpose_busy[o])
    );
  end

  // k-step issue
  assign same_config = (head_mode[OPD_A] == mode_q) && (head_shape[OPD_A] == shape_q);
  assign start_ok = !head_first[OPD_A] || ((credit_q != '0) && same_config);
  assign issue = (&head_valid) && start_ok;

  // mode and shape change only once every accumulator has drained and the skew is empty
  assign config_switch = head_valid[OPD_A] && head_first[OPD_A] && !same_config
      && (credit_q == CreditW'(Credits)) && !read_valid_q && !(|skew_busy);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= CreditW'(Credits);
      mode_q   <= MODE_I8I8;
      shape_q  <= SHAPE_FULL;
      row_on_q <= '1;
      col_on_q <= '1;
    end else begin
      credit_q <= credit_q - CreditW'(issue && head_first[OPD_A]) + CreditW'(drain_done);
      if (config_switch) begin
        mode_q   <= head_mode[OPD_A];
        shape_q  <= head_shape[OPD_A];
        row_on_q <= active_lanes(head_shape[OPD_A], 1'b1);
        col_on_q <= active_lanes(head_shape[OPD_A], head_shape[OPD_A] == SHAPE_QUARTER);
      end
    end
  end

  // read stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_first_q <= 1'b0;
      read_last_q  <= 1'b0;
    end else begin
      read_valid_q <= issue;
      read_first_q <= issue && head_first[OPD_A];
      read_last_q  <= issue && head_last[OPD_A];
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
        .mode (mode_q),
        .count(read_count_q[o]),
        .data (read_data_q[o]),
        .opd  (dec_opd[o])
    );
  end

  // skew
  mar_feed_skew #(
      .CFG   (CFG),
      .CTRL_W(CtrlW)
  ) u_a_skew (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_ctrl ({read_last_q, read_first_q, read_valid_q}),
      .in_opd  (dec_opd[OPD_A]),
      .row_on  (row_on_q),
      .out_ctrl(a_ctrl),
      .out_opd (a_opd),
      .busy    (skew_busy[OPD_A])
  );

  mar_feed_skew #(
      .CFG   (CFG),
      .CTRL_W(1)
  ) u_b_skew (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_ctrl (read_valid_q),
      .in_opd  (dec_opd[OPD_B]),
      .row_on  (col_on_q),
      .out_ctrl(b_ctrl),
      .out_opd (b_opd),
      .busy    (skew_busy[OPD_B])
  );

  for (genvar i = 0; i < Dim; i++) begin : g_edge
    assign a_valid[i] = a_ctrl[i][0];
    assign a_first[i] = a_ctrl[i][1];
    assign a_last[i]  = a_ctrl[i][2];
    assign b_valid[i] = b_ctrl[i][0];
  end

  assign mode  = mode_q;
  assign kstep = a_valid[0];

  // tile done once both operands have every read accepted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_q    <= '0;
      done_q     <= 1'b0;
      done_tag_q <= '0;
    end else begin
      done_q <= 1'b0;
      case (fetch_done)
        2'b11: begin
          done_q     <= 1'b1;
          done_tag_q <= (ahead_q > 0) ? fetch_done_tag[OPD_B] : fetch_done_tag[OPD_A];
        end
        2'b01: begin
          ahead_q <= ahead_q + AheadW'(1);
          if (ahead_q < 0) begin
            done_q     <= 1'b1;
            done_tag_q <= fetch_done_tag[OPD_A];
          end
        end
        2'b10: begin
          ahead_q <= ahead_q - AheadW'(1);
          if (ahead_q > 0) begin
            done_q     <= 1'b1;
            done_tag_q <= fetch_done_tag[OPD_B];
          end
        end
        default: ;
      endcase
    end
  end

  assign done_valid = done_q;
  assign done_tag = done_tag_q;

  assign busy = (|queue_count) || (|fetch_busy) || (|transpose_busy) || read_valid_q
      || (|skew_busy);

`ifndef SYNTHESIS
  logic credits_full;

  assign credits_full = credit_q == CreditW'(Credits);

  assert property (@(posedge clk) disable iff (!rst_n) tile_valid && !tile_ready |=> tile_valid);
  assert property (@(posedge clk) disable iff (!rst_n) tile_valid && !tile_ready |=> $stable(tile));
  assert property (@(posedge clk) disable iff (!rst_n)
      tile_take |-> tile.mode == MODE_I8I8 && tile.k_len != '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      tile_take |-> tile.m_valid != '0 && tile.m_valid <= TILE_CNT_W'(Dim)
      && tile.n_valid != '0 && tile.n_valid <= TILE_CNT_W'(Dim));

  // both streams walk the same k-steps
  assert property (@(posedge clk) disable iff (!rst_n)
      &head_valid |-> head_first[OPD_A] == head_first[OPD_B]
      && head_last[OPD_A] == head_last[OPD_B]);

  // credits
  assert property (@(posedge clk) disable iff (!rst_n) credit_q <= CreditW'(Credits));
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_done |-> credit_q != CreditW'(Credits) || (issue && head_first[OPD_A]));
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && head_first[OPD_A] |-> credit_q != '0);
  assert property (@(posedge clk) disable iff (!rst_n) $changed(mode_q) |-> $past(credits_full));
  assert property (@(posedge clk) disable iff (!rst_n) $changed(shape_q) |-> $past(credits_full));

  // done pairing stays within the read-ahead of one operand
  assert property (@(posedge clk) disable iff (!rst_n) ahead_q <= 2 && ahead_q >= -2);
  assert property (@(posedge clk) disable iff (!rst_n)
      &fetch_done && ahead_q == 0 |-> fetch_done_tag[OPD_A] == fetch_done_tag[OPD_B]);

  for (genvar i = 0; i < Dim; i++) begin : g_edge_sva
    assert property (@(posedge clk) disable iff (!rst_n) (a_first[i] || a_last[i]) |-> a_valid[i]);
  end
`endif

endmodule
