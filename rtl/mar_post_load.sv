module mar_post_load
  import mar_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    parameter type tile_t = logic,
    localparam int unsigned Dim = CFG.ARRAY_DIM,
    localparam int unsigned LaneSets = 2,
    localparam int unsigned WordBytes = ACC_W / 8,
    localparam int unsigned VecLines = (Dim * WordBytes + LINE_BYTES - 1) / LINE_BYTES,
    localparam int unsigned LinesW = $clog2(VecLines + 1),
    localparam int unsigned OffsetW = $clog2(LINE_BYTES)
) (
    input logic clk,
    input logic rst_n,

    // tile commands from mar_seq
    input  logic          cmd_valid,
    output logic          cmd_ready,
    input  mar_post_cmd_t cmd,

    // tile entry, and the partial-sum place that only the reader takes
    output logic                             bind_valid,
    input  logic                             bind_ready,
    output tile_t                            bind_tile,
    output mar_spad_addr_t                   bind_psum_base,
    output logic           [SPAD_LINE_W-1:0] bind_psum_row_lines,
    output logic           [     LinesW-1:0] bind_word_lines,
    output logic           [    OffsetW-1:0] bind_word_offset,

    // lane vector reads
    output logic                                        lane_req,
    input  logic                                        lane_grant,
    output mar_spad_addr_t                              lane_addr,
    input  logic                                        lane_rsp,
    output logic           [ OffsetW-1:0]               lane_offset,
    output logic           [LaneSets-1:0][VecLines-1:0] bias_fill,
    output logic           [LaneSets-1:0][VecLines-1:0] scale_fill,

    // lane sets whose last tile has passed the last stage that reads them
    input logic [LaneSets-1:0] release_set,

    output logic busy
);

  localparam int unsigned LineWords = LINE_BYTES / WordBytes;
  localparam int unsigned LineSelW = (VecLines > 1) ? $clog2(VecLines) : 1;
  localparam int unsigned UserW = 5;
  // the words of a tile fill less than a line only in arrays under 8 columns
  localparam bit PartLine = Dim * WordBytes < LINE_BYTES;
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

  function automatic logic [ACC_W-1:0] saturate_int8(logic [ACC_W-1:0] value);
    if (value[ACC_W-1] && !(&value[ACC_W-2:7])) return Int8Min;
    if (!value[ACC_W-1] && (|value[ACC_W-2:7])) return Int8Max;
    return value;
  endfunction

  function automatic logic wide_format(mar_out_fmt_e fmt);
    return out_bytes_log2(fmt) == 3'd2;
  endfunction

  // bytes of the line or lines that a row owns, whatever its n_valid
  function automatic int unsigned row_span(logic wide, logic narrow);
    return (narrow ? Dim / 2 : Dim) * (wide ? WordBytes : 1);
  endfunction

  function automatic logic fp_nan(logic [ACC_W-2:0] magnitude);
    return (magnitude[30:23] == '1) && (magnitude[22:0] != '0);
  endfunction

  // keys order binary32 values as signed integers, -0 just below +0
  function automatic logic [ACC_W-1:0] order_key(logic [ACC_W-1:0] value);
    return value[ACC_W-1] ? value ^ {1'b0, {(ACC_W - 1) {1'b1}}} : value;
  endfunction

  logic                                    live_q;
  load_state_e                             state_q;
  mar_post_cmd_t                           cmd_q;
  logic                                    cur_set_q;
  logic                                    lanes_valid_q;
  logic          [LaneSets-1:0][UserW-1:0] users_q;
  logic          [   ACC_W-1:0]            floor_lo_q;
  logic          [   ACC_W-1:0]            ceil_hi_q;
  logic                                    lo_open_q;
  logic                                    hi_open_q;
  logic                                    req_scale_q;
  logic          [LineSelW-1:0]            req_line_q;
  logic                                    req_done_q;
  logic                                    rsp_scale_q;
  logic          [LineSelW-1:0]            rsp_line_q;
  logic                                    rsp_done_q;
  logic                                    load_set;
  logic                                    bind_set;
  logic                                    bind_fp;
  logic                                    bind_wide;
  logic          [  LinesW-1:0]            bind_lines;
  logic                                    bind_narrow;
  logic                                    bind_merge;
  logic          [ OffsetW-1:0]            bind_offset;
  logic          [   ACC_W-1:0]            bound_min;
  logic          [   ACC_W-1:0]            bound_max;
  logic                                    min_on;
  logic                                    max_on;
  logic          [   ACC_W-1:0]            clamp_floor;
  logic                                    floor_above;

  // ports stay closed until the first cycle out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  // command and lane loader
  assign cmd_ready           = live_q && (state_q == L_IDLE);
  assign load_set            = !cur_set_q;
  assign bind_set            = cmd_q.lane_load ? load_set : cur_set_q;
  assign bind_valid          = (state_q == L_PUSH);
  assign bind_psum_base      = cmd_q.psum_base;
  assign bind_psum_row_lines = cmd_q.psum_row_lines;

  // binary32 bounds compare as order keys, and a NaN bound is not applied
  assign bind_fp             = cmd_q.acc_fp;
  assign bound_min           = bind_fp ? order_key(cmd_q.clamp_min) : cmd_q.clamp_min;
  assign bound_max           = bind_fp ? order_key(cmd_q.clamp_max) : cmd_q.clamp_max;
  assign min_on              = cmd_q.clamp_en && !(bind_fp && fp_nan(cmd_q.clamp_min[ACC_W-2:0]));
  assign max_on              = cmd_q.clamp_en && !(bind_fp && fp_nan(cmd_q.clamp_max[ACC_W-2:0]));
  assign clamp_floor         = (!min_on || (cmd_q.relu && bound_min[ACC_W-1])) ? '0 : bound_min;
  assign floor_above         = $signed(clamp_floor) > $signed(bound_max);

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
          if (lane_grant) begin
            req_line_q <= (req_line_q == LineSelW'(VecLines - 1)) ? '0 : req_line_q + 1'b1;
            if (req_line_q == LineSelW'(VecLines - 1)) begin
              req_scale_q <= 1'b1;
              req_done_q  <= req_scale_q;
            end
          end
          if (lane_rsp) begin
            rsp_line_q <= (rsp_line_q == LineSelW'(VecLines - 1)) ? '0 : rsp_line_q + 1'b1;
            if (rsp_line_q == LineSelW'(VecLines - 1)) begin
              rsp_scale_q <= 1'b1;
              rsp_done_q  <= rsp_scale_q;
            end
          end
          if (rsp_done_q) state_q <= L_PUSH;
        end

        L_PUSH: begin
          if (bind_ready) begin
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
      floor_lo_q <= (max_on && floor_above) ? bound_max : clamp_floor;
      ceil_hi_q  <= bound_max;
      lo_open_q  <= !min_on && !cmd_q.relu;
      hi_open_q  <= !max_on;
    end
  end

  // a spill writes the combined row as 4-byte words and stops there
  assign bind_wide = cmd_q.psum_out || wide_format(cmd_q.fmt_out);
  assign bind_word_lines = LinesW'((32'(cmd_q.n_valid) + LineWords - 1) >> $clog2(LineWords));
  assign bind_lines = bind_wide ? bind_word_lines : LinesW'(1);

  // a row that owns less than a line is merged at its offset
  assign bind_word_offset = PartLine ? cmd_q.vec_line_offset : '0;
  assign bind_narrow = 32'(cmd_q.n_valid) <= Dim / 2;
  assign bind_merge = row_span(bind_wide, bind_narrow) < LINE_BYTES;
  assign bind_offset = !bind_merge ? '0 : cmd_q.psum_out ? bind_word_offset : cmd_q.out_line_offset;

  always_comb begin
    bind_tile.m_valid = cmd_q.m_valid;
    bind_tile.n_valid = cmd_q.n_valid;
    bind_tile.fp      = bind_fp;
    bind_tile.wide    = bind_wide;
    bind_tile.merge   = bind_merge;
    bind_tile.narrow  = bind_narrow;
    bind_tile.psum_in = cmd_q.psum_in;
    bind_tile.spill   = cmd_q.psum_out;
    bind_tile.lines   = bind_lines;
    bind_tile.offset  = bind_offset;
    bind_tile.set     = bind_set;
    bind_tile.tag     = cmd_q.tag;
    if (cmd_q.psum_out) begin
      bind_tile.out_base      = cmd_q.psum_base;
      bind_tile.out_row_lines = cmd_q.psum_row_lines;
      bind_tile.fmt_out       = bind_fp ? OUT_FP32 : OUT_INT32;
      bind_tile.bias_en       = 1'b0;
      bind_tile.scale_en      = 1'b0;
      bind_tile.limit_lo      = Int32Min;
      bind_tile.limit_hi      = Int32Max;
    end else begin
      bind_tile.out_base      = cmd_q.out_base;
      bind_tile.out_row_lines = cmd_q.out_row_lines;
      bind_tile.fmt_out       = cmd_q.fmt_out;
      bind_tile.bias_en       = cmd_q.bias_en;
      bind_tile.scale_en      = cmd_q.scale_en;
      if (bind_fp || wide_format(cmd_q.fmt_out)) begin
        bind_tile.limit_lo = lo_open_q ? Int32Min : floor_lo_q;
        bind_tile.limit_hi = hi_open_q ? Int32Max : ceil_hi_q;
      end else begin
        bind_tile.limit_lo = lo_open_q ? Int8Min : saturate_int8(floor_lo_q);
        bind_tile.limit_hi = hi_open_q ? Int8Max : saturate_int8(ceil_hi_q);
      end
    end
  end

  // lane reads, bias lines first and then scale lines
  assign lane_req = (state_q == L_FETCH) && !req_done_q;
  assign lane_addr.half = req_scale_q ? cmd_q.scale_base.half : cmd_q.bias_base.half;
  assign lane_addr.line = (req_scale_q ? cmd_q.scale_base.line : cmd_q.bias_base.line)
      + SPAD_LINE_W'(req_line_q);
  assign lane_offset = bind_word_offset;

  for (genvar s = 0; s < LaneSets; s++) begin : g_fill_set
    for (genvar l = 0; l < VecLines; l++) begin : g_fill_line
      assign bias_fill[s][l] = lane_rsp && !rsp_scale_q && (rsp_line_q == LineSelW'(l))
          && (load_set == 1'(s));
      assign scale_fill[s][l] = lane_rsp && rsp_scale_q && (rsp_line_q == LineSelW'(l))
          && (load_set == 1'(s));
    end
  end

  // tiles bound to each lane set and not yet past the last stage that reads it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      users_q <= '0;
    end else begin
      for (int s = 0; s < LaneSets; s++) begin
        users_q[s] <= users_q[s] + UserW'(bind_valid && bind_ready && bind_set == 1'(s))
            - UserW'(release_set[s]);
      end
    end
  end

  assign busy = (state_q != L_IDLE);

`ifndef SYNTHESIS
  logic          cmd_stalled_q;
  mar_post_cmd_t cmd_held_q;

  // registered history keeps the checks independent of when inputs are driven
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cmd_stalled_q <= 1'b0;
    else cmd_stalled_q <= cmd_valid && !cmd_ready;
  end

  always_ff @(posedge clk) begin
    cmd_held_q <= cmd;
  end

  // a row that owns whole lines starts a line, and a merged row starts at a multiple of its size
  function automatic logic offset_fits(logic [OffsetW-1:0] offset, logic wide, logic narrow);
    int unsigned span = row_span(wide, narrow);
    if (span >= LINE_BYTES) return offset == '0;
    return (32'(offset) % span == 0) && (32'(offset) + span <= LINE_BYTES);
  endfunction

  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_stalled_q |-> cmd_valid && cmd == cmd_held_q);
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_ready |-> cmd.acc_fp == (cmd.fmt_out inside {OUT_FP32, OUT_E4M3, OUT_E5M2}));
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_ready |-> cmd.fmt_out inside {OUT_INT8, OUT_INT32, OUT_FP32, OUT_E4M3, OUT_E5M2});
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_ready && !cmd.psum_out |-> offset_fits(
      cmd.out_line_offset, wide_format(cmd.fmt_out), 32'(cmd.n_valid) <= Dim / 2
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_ready && (cmd.psum_in || cmd.psum_out || cmd.lane_load) |-> offset_fits(
      cmd.vec_line_offset, 1'b1, 32'(cmd.n_valid) <= Dim / 2
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_ready && (cmd.bias_en || cmd.scale_en) && !cmd.lane_load |-> lanes_valid_q);
  for (genvar s = 0; s < LaneSets; s++) begin : g_users_sva
    assert property (@(posedge clk) disable iff (!rst_n) release_set[s] |-> users_q[s] != '0);
    assert property (@(posedge clk) disable iff (!rst_n) users_q[s] != '1);
  end
`endif

endmodule
