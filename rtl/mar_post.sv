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

    // spad read for bias and scale lanes
    output logic      rd_valid,
    input  logic      rd_ready,
    output spad_req_t rd_req,
    input  logic      rd_rsp_valid,
    input  spad_rsp_t rd_rsp,

    // spad write of outputs
    output logic      wr_valid,
    input  logic      wr_ready,
    output spad_req_t wr_req,

    output logic busy
);

  localparam int unsigned LaneSets = 2;
  localparam int unsigned WordBytes = ACC_W / 8;
  localparam int unsigned LineWords = LINE_BYTES / WordBytes;
  localparam int unsigned VecLines = (Dim * WordBytes + LINE_BYTES - 1) / LINE_BYTES;
  localparam int unsigned WideLines = VecLines;
  localparam int unsigned LineSelW = (WideLines > 1) ? $clog2(WideLines) : 1;
  localparam int unsigned Stages = 6;
  localparam int unsigned ShiftedStage = 4;
  localparam int unsigned RowBufDepth = 8;
  localparam int unsigned CreditW = $clog2(RowBufDepth + 1);
  localparam int unsigned UserW = 4;
  localparam int unsigned RunDepth = 2;
  localparam logic [ACC_W-1:0] Int8Min = ACC_W'(-128);
  localparam logic [ACC_W-1:0] Int8Max = ACC_W'(127);
  localparam logic [ACC_W-1:0] Int32Min = {1'b1, {(ACC_W - 1) {1'b0}}};
  localparam logic [ACC_W-1:0] Int32Max = {1'b0, {(ACC_W - 1) {1'b1}}};

  typedef enum logic [2:0] {
    L_IDLE,
    L_LIMIT,
    L_WAIT,
    L_FETCH,
    L_PUSH
  } load_state_e;

  typedef struct packed {
    mar_spad_addr_t         out_base;
    logic [SPAD_LINE_W-1:0] out_row_lines;
    logic [TILE_CNT_W-1:0]  m_valid;
    logic [TILE_CNT_W-1:0]  n_valid;
    mar_out_fmt_e           fmt_out;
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
    logic [TILE_CNT_W-1:0] n_valid;
    mar_out_fmt_e          fmt_out;
    logic [ACC_W-1:0]      limit_lo;
    logic [ACC_W-1:0]      limit_hi;
    mar_spad_addr_t        addr;
    logic [TAG_W-1:0]      tag;
  } row_ctrl_t;

  typedef struct packed {
    logic                      keep;
    logic                      last;
    mar_out_fmt_e              fmt_out;
    mar_spad_addr_t            addr;
    logic [TAG_W-1:0]          tag;
    logic [Dim-1:0][ACC_W-1:0] data;
  } row_t;

  function automatic logic [ACC_W-1:0] saturate_int8(logic [ACC_W-1:0] value);
    if (value[ACC_W-1] && !(&value[ACC_W-2:7])) return Int8Min;
    if (!value[ACC_W-1] && (|value[ACC_W-2:7])) return Int8Max;
    return value;
  endfunction

  function automatic logic wide_format(mar_out_fmt_e fmt);
    return out_bytes_log2(fmt) == 3'd2;
  endfunction

  function automatic logic [LINE_W-1:0] pack_line(logic [Dim-1:0][ACC_W-1:0] data, logic wide,
                                                  logic [LineSelW-1:0] line);
    logic [LINE_W-1:0] packed_line;
    packed_line = '0;
    if (wide) begin
      for (int l = 0; l < WideLines; l++) begin
        for (int w = 0; w < LineWords; w++) begin
          if (l * LineWords + w < Dim && line == LineSelW'(l)) begin
            packed_line[ACC_W*w+:ACC_W] = data[l*LineWords+w];
          end
        end
      end
    end else begin
      for (int j = 0; j < Dim; j++) begin
        packed_line[8*j+:8] = data[j][7:0];
      end
    end
    return packed_line;
  endfunction

  logic                                        live_q;

  // loader
  load_state_e                                 state_q;
  mar_post_cmd_t                               cmd_q;
  logic                                        cur_set_q;
  logic                                        lanes_valid_q;
  logic           [   LaneSets-1:0][UserW-1:0] users_q;
  logic           [      ACC_W-1:0]            floor_lo_q;
  logic           [      ACC_W-1:0]            ceil_hi_q;
  logic                                        lo_open_q;
  logic                                        hi_open_q;
  logic                                        req_scale_q;
  logic           [   LineSelW-1:0]            req_line_q;
  logic                                        req_done_q;
  logic                                        rsp_scale_q;
  logic           [   LineSelW-1:0]            rsp_line_q;
  logic                                        rsp_done_q;
  logic                                        load_set;
  logic                                        bind_set;
  logic                                        bind_valid;
  logic           [      ACC_W-1:0]            clamp_floor;
  logic                                        floor_above;
  tile_t                                       bind_tile;

  // intake
  logic                                        run_push_ready;
  logic                                        run_valid;
  tile_t                                       run;
  logic                                        run_pop;
  logic           [ TILE_CNT_W-1:0]            row_q;
  logic           [SPAD_LINE_W-1:0]            row_offset_q;
  logic           [    CreditW-1:0]            credit_q;
  logic                                        next_keep;
  logic                                        next_last;
  logic                                        accept;
  logic                                        inject;
  row_ctrl_t                                   intake_ctrl;

  // pipeline
  logic           [     Stages-1:0]            valid_q;
  row_ctrl_t                                   ctrl_q         [Stages];
  logic           [   LaneSets-1:0]            release_set;
  logic           [        Dim-1:0][ACC_W-1:0] result;
  row_t                                        row_in;

  // writer
  logic                                        buf_push_ready;
  logic                                        buf_valid;
  row_t                                        buf_head;
  logic                                        buf_pop;
  logic           [    CreditW-1:0]            buf_count;
  logic           [   LineSelW-1:0]            line_q;
  logic                                        head_last_line;
  logic                                        out_valid_q;
  logic                                        out_write_q;
  logic                                        out_done_q;
  logic           [      TAG_W-1:0]            out_tag_q;
  mar_spad_addr_t                              out_addr_q;
  logic           [     LINE_W-1:0]            out_data_q;
  logic                                        out_fire;
  logic                                        out_load;
  logic                                        done_valid_q;
  logic           [      TAG_W-1:0]            done_tag_q;

  // ports stay closed until the first cycle out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  // command and lane loader
  assign cmd_ready   = live_q && (state_q == L_IDLE);
  assign load_set    = !cur_set_q;
  assign bind_set    = cmd_q.lane_load ? load_set : cur_set_q;
  assign bind_valid  = (state_q == L_PUSH);

  assign clamp_floor = (cmd_q.relu && cmd_q.clamp_min[ACC_W-1]) ? '0 : cmd_q.clamp_min;
  assign floor_above = $signed(clamp_floor) > $signed(cmd_q.clamp_max);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= L_IDLE;
      cur_set_q     <= 1'b0;
      lanes_valid_q <= 1'b0;
      req_scale_q   <= 1'b0;
      req_line_q    <= '0;
      req_done_q    <= 1'b0;
      rsp_scale_q   <= 1'b0;
      rsp_line_q    <= '0;
      rsp_done_q    <= 1'b0;
    end else begin
      case (state_q)
        L_IDLE: begin
          if (cmd_valid && cmd_ready) state_q <= L_LIMIT;
        end

        L_LIMIT: begin
          state_q <= cmd_q.lane_load ? L_WAIT : L_PUSH;
        end

        L_WAIT: begin
          if (users_q[load_set] == '0) begin
            req_scale_q <= 1'b0;
            req_line_q  <= '0;
            req_done_q  <= 1'b0;
            rsp_scale_q <= 1'b0;
            rsp_line_q  <= '0;
            rsp_done_q  <= 1'b0;
            state_q     <= L_FETCH;
          end
        end

        L_FETCH: begin
          if (rd_valid && rd_ready) begin
            req_line_q <= (req_line_q == LineSelW'(VecLines - 1)) ? '0 : req_line_q + 1'b1;
            if (req_line_q == LineSelW'(VecLines - 1)) begin
              req_scale_q <= 1'b1;
              req_done_q  <= req_scale_q;
            end
          end
          if (rd_rsp_valid) begin
            rsp_line_q <= (rsp_line_q == LineSelW'(VecLines - 1)) ? '0 : rsp_line_q + 1'b1;
            if (rsp_line_q == LineSelW'(VecLines - 1)) begin
              rsp_scale_q <= 1'b1;
              rsp_done_q  <= rsp_scale_q;
            end
          end
          if (rsp_done_q) state_q <= L_PUSH;
        end

        L_PUSH: begin
          if (run_push_ready) begin
            cur_set_q <= bind_set;
            if (cmd_q.lane_load) lanes_valid_q <= 1'b1;
            state_q <= L_IDLE;
          end
        end

        default: state_q <= L_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_valid && cmd_ready) cmd_q <= cmd;
  end

  // relu, clamp and output range fold into one pair of limits per tile
  always_ff @(posedge clk) begin
    if (state_q == L_LIMIT) begin
      if (cmd_q.clamp_en) begin
        floor_lo_q <= floor_above ? cmd_q.clamp_max : clamp_floor;
        ceil_hi_q  <= cmd_q.clamp_max;
        lo_open_q  <= 1'b0;
        hi_open_q  <= 1'b0;
      end else begin
        floor_lo_q <= '0;
        ceil_hi_q  <= '0;
        lo_open_q  <= !cmd_q.relu;
        hi_open_q  <= 1'b1;
      end
    end
  end

  always_comb begin
    bind_tile.out_base      = cmd_q.out_base;
    bind_tile.out_row_lines = cmd_q.out_row_lines;
    bind_tile.m_valid       = cmd_q.m_valid;
    bind_tile.n_valid       = cmd_q.n_valid;
    bind_tile.fmt_out       = cmd_q.fmt_out;
    bind_tile.bias_en       = cmd_q.bias_en;
    bind_tile.scale_en      = cmd_q.scale_en;
    bind_tile.set           = bind_set;
    bind_tile.tag           = cmd_q.tag;
    if (wide_format(cmd_q.fmt_out)) begin
      bind_tile.limit_lo = lo_open_q ? Int32Min : floor_lo_q;
      bind_tile.limit_hi = hi_open_q ? Int32Max : ceil_hi_q;
    end else begin
      bind_tile.limit_lo = lo_open_q ? Int8Min : saturate_int8(floor_lo_q);
      bind_tile.limit_hi = hi_open_q ? Int8Max : saturate_int8(ceil_hi_q);
    end
  end

  // lane fetch
  assign rd_valid = (state_q == L_FETCH) && !req_done_q;
  assign rd_req.we = 1'b0;
  assign rd_req.addr.half = req_scale_q ? cmd_q.scale_base.half : cmd_q.bias_base.half;
  assign rd_req.addr.line    = (req_scale_q ? cmd_q.scale_base.line : cmd_q.bias_base.line)
      + SPAD_LINE_W'(req_line_q);
  assign rd_req.wdata = '0;

  // tiles bound to each lane set and not yet past the shift stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      users_q <= '0;
    end else begin
      for (int s = 0; s < LaneSets; s++) begin
        users_q[s] <= users_q[s] + UserW'(bind_valid && run_push_ready && bind_set == 1'(s))
            - UserW'(release_set[s]);
      end
    end
  end

  for (genvar s = 0; s < LaneSets; s++) begin : g_release
    assign release_set[s] = valid_q[ShiftedStage] && ctrl_q[ShiftedStage].last
        && (ctrl_q[ShiftedStage].set == 1'(s));
  end

  // tiles ready for their rows
  mar_fifo #(
      .data_t(tile_t),
      .DEPTH (RunDepth)
  ) u_run_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(bind_valid),
      .push_ready(run_push_ready),
      .push_data (bind_tile),
      .pop_valid (run_valid),
      .pop_ready (run_pop),
      .pop_data  (run),
      /* verilator lint_off PINCONNECTEMPTY */
      // the tile count is not needed, only its valid
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // drain intake
  assign next_keep   = row_q < run.m_valid;
  assign next_last   = row_q == TILE_CNT_W'(Dim - 1);
  assign drain_ready = run_valid && ((credit_q != '0) || (!next_keep && !next_last));
  assign accept      = drain_valid && drain_ready;
  assign inject      = accept && (next_keep || next_last);
  assign run_pop     = accept && next_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_q        <= '0;
      row_offset_q <= '0;
    end else if (accept) begin
      row_q        <= next_last ? '0 : row_q + 1'b1;
      row_offset_q <= next_last ? '0 : row_offset_q + run.out_row_lines;
    end
  end

  always_comb begin
    intake_ctrl.keep      = next_keep;
    intake_ctrl.last      = next_last;
    intake_ctrl.set       = run.set;
    intake_ctrl.bias_en   = run.bias_en;
    intake_ctrl.scale_en  = run.scale_en;
    intake_ctrl.n_valid   = run.n_valid;
    intake_ctrl.fmt_out   = run.fmt_out;
    intake_ctrl.limit_lo  = run.limit_lo;
    intake_ctrl.limit_hi  = run.limit_hi;
    intake_ctrl.addr.half = run.out_base.half;
    intake_ctrl.addr.line = run.out_base.line + row_offset_q;
    intake_ctrl.tag       = run.tag;
  end

  // rows in the pipeline plus rows buffered never exceed the row buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) credit_q <= CreditW'(RowBufDepth);
    else credit_q <= credit_q - CreditW'(inject) + CreditW'(buf_pop);
  end

  // row pipeline control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[Stages-2:0], inject};
  end

  always_ff @(posedge clk) begin
    if (inject) ctrl_q[0] <= intake_ctrl;
    for (int s = 1; s < Stages; s++) begin
      if (valid_q[s-1]) ctrl_q[s] <= ctrl_q[s-1];
    end
  end

  // column lanes
  for (genvar j = 0; j < Dim; j++) begin : g_lane
    logic [  Stages-1:0] column_on;
    logic [LaneSets-1:0] bias_load;
    logic [LaneSets-1:0] scale_load;

    for (genvar s = 0; s < Stages; s++) begin : g_on
      assign column_on[s] = valid_q[s] && ctrl_q[s].keep && (TILE_CNT_W'(j) < ctrl_q[s].n_valid);
    end

    for (genvar s = 0; s < LaneSets; s++) begin : g_load
      assign bias_load[s] = rd_rsp_valid && !rsp_scale_q && (rsp_line_q == LineSelW'(j / LineWords))
          && (load_set == 1'(s));
      assign scale_load[s] = rd_rsp_valid && rsp_scale_q && (rsp_line_q == LineSelW'(j / LineWords))
          && (load_set == 1'(s));
    end

    mar_post_lane #(
        .CFG(CFG)
    ) u_lane (
        .clk        (clk),
        .bias_load  (bias_load),
        .scale_load (scale_load),
        .load_word  (rd_rsp.rdata[ACC_W*(j%LineWords)+:ACC_W]),
        .acc_en     (inject && next_keep && (TILE_CNT_W'(j) < run.n_valid)),
        .acc_in     (drain_data[j]),
        .biased_en  (column_on[0]),
        .biased_set (ctrl_q[0].set),
        .biased_on  (ctrl_q[0].bias_en),
        .part_en    (column_on[1]),
        .part_set   (ctrl_q[1].set),
        .part_on    (ctrl_q[1].scale_en),
        .product_en (column_on[2]),
        .shifted_en (column_on[3]),
        .shifted_set(ctrl_q[3].set),
        .shifted_on (ctrl_q[3].scale_en),
        .scaled_en  (column_on[4]),
        .column_on  (column_on[5]),
        .limit_lo   (ctrl_q[5].limit_lo),
        .limit_hi   (ctrl_q[5].limit_hi),
        .result     (result[j])
    );
  end

  // row buffer
  always_comb begin
    row_in.keep    = ctrl_q[Stages-1].keep;
    row_in.last    = ctrl_q[Stages-1].last;
    row_in.fmt_out = ctrl_q[Stages-1].fmt_out;
    row_in.addr    = ctrl_q[Stages-1].addr;
    row_in.tag     = ctrl_q[Stages-1].tag;
    row_in.data    = result;
  end

  mar_fifo #(
      .data_t(row_t),
      .DEPTH (RowBufDepth)
  ) u_row_buf (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(valid_q[Stages-1]),
      .push_ready(buf_push_ready),
      .push_data (row_in),
      .pop_valid (buf_valid),
      .pop_ready (buf_pop),
      .pop_data  (buf_head),
      .count     (buf_count)
  );

  // line writer
  assign head_last_line = !wide_format(buf_head.fmt_out) || (line_q == LineSelW'(WideLines - 1));
  assign out_fire       = out_valid_q && (!out_write_q || wr_ready);
  assign out_load       = buf_valid && (!out_valid_q || out_fire);
  assign buf_pop        = out_load && (!buf_head.keep || head_last_line);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_q       <= '0;
      out_valid_q  <= 1'b0;
      out_write_q  <= 1'b0;
      out_done_q   <= 1'b0;
      done_valid_q <= 1'b0;
    end else begin
      if (out_load) begin
        line_q      <= buf_pop ? '0 : line_q + 1'b1;
        out_valid_q <= 1'b1;
        out_write_q <= buf_head.keep;
        out_done_q  <= buf_head.last && buf_pop;
      end else if (out_fire) begin
        out_valid_q <= 1'b0;
      end
      done_valid_q <= out_fire && out_done_q;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_tag_q       <= buf_head.tag;
      out_addr_q.half <= buf_head.addr.half;
      out_addr_q.line <= buf_head.addr.line + SPAD_LINE_W'(line_q);
    end
    if (out_load && buf_head.keep)
      out_data_q <= pack_line(buf_head.data, wide_format(buf_head.fmt_out), line_q);
    if (out_fire && out_done_q) done_tag_q <= out_tag_q;
  end

  assign wr_valid = out_valid_q && out_write_q;
  assign wr_req.we = 1'b1;
  assign wr_req.addr = out_addr_q;
  assign wr_req.wdata = out_data_q;
  assign done_valid = done_valid_q;
  assign done_tag = done_tag_q;

  assign busy = (state_q != L_IDLE) || run_valid || (valid_q != '0) || buf_valid || out_valid_q
      || done_valid_q;

`ifndef SYNTHESIS
  logic                               cmd_stalled_q;
  mar_post_cmd_t                      cmd_held_q;
  logic                               drain_stalled_q;
  logic          [Dim-1:0][ACC_W-1:0] drain_held_q;
  logic                               rd_stalled_q;
  logic                               wr_stalled_q;
  spad_req_t                          rd_held_q;
  spad_req_t                          wr_held_q;
  logic          [    3:0]            rsp_owed_q;

  // registered history keeps the checks independent of when inputs are driven
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_stalled_q   <= 1'b0;
      drain_stalled_q <= 1'b0;
      rd_stalled_q    <= 1'b0;
      wr_stalled_q    <= 1'b0;
      rsp_owed_q      <= '0;
    end else begin
      cmd_stalled_q   <= cmd_valid && !cmd_ready;
      drain_stalled_q <= drain_valid && !drain_ready;
      rd_stalled_q    <= rd_valid && !rd_ready;
      wr_stalled_q    <= wr_valid && !wr_ready;
      rsp_owed_q      <= rsp_owed_q + 4'(rd_valid && rd_ready) - 4'(rd_rsp_valid);
    end
  end

  always_ff @(posedge clk) begin
    cmd_held_q   <= cmd;
    drain_held_q <= drain_data;
    rd_held_q    <= rd_req;
    wr_held_q    <= wr_req;
  end

  initial begin
    assert (Dim <= LINE_BYTES && Dim % 4 == 0);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_stalled_q |-> cmd_valid && cmd == cmd_held_q);
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_stalled_q |-> drain_valid && drain_data == drain_held_q);
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_stalled_q |-> rd_valid && rd_req == rd_held_q);
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_stalled_q |-> wr_valid && wr_req == wr_held_q);
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_ready |-> cmd.fmt_out inside {OUT_INT8, OUT_INT32});
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_ready && (cmd.bias_en || cmd.scale_en) && !cmd.lane_load |-> lanes_valid_q);
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_valid && run_valid |-> drain_row == row_q && drain_last == next_last);
  assert property (@(posedge clk) disable iff (!rst_n) rd_rsp_valid |-> rsp_owed_q != '0);
  assert property (@(posedge clk) disable iff (!rst_n) credit_q <= CreditW'(RowBufDepth));
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(credit_q) + 32'(buf_count) + 32'($countones(
      valid_q
  )) == RowBufDepth);
  assert property (@(posedge clk) disable iff (!rst_n) valid_q[Stages-1] |-> buf_push_ready);
  for (genvar s = 0; s < LaneSets; s++) begin : g_users_sva
    assert property (@(posedge clk) disable iff (!rst_n) release_set[s] |-> users_q[s] != '0);
    assert property (@(posedge clk) disable iff (!rst_n) users_q[s] != '1);
  end
`endif

endmodule
