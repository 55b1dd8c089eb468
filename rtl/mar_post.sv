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
  localparam int unsigned VecLines = (Dim * WordBytes + LINE_BYTES - 1) / LINE_BYTES;
  localparam int unsigned LinesW = $clog2(VecLines + 1);
  localparam int unsigned LineSelW = (VecLines > 1) ? $clog2(VecLines) : 1;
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
  localparam int unsigned CreditW = $clog2(RowBufDepth + 1);
  localparam int unsigned LineCreditW = $clog2(LineBufDepth + 1);
  localparam int unsigned LineCountW = $clog2(LineBufDepth + VecLines + 1);
  localparam int unsigned PortWaitW = $clog2(FpStages + VecLines);
  localparam int unsigned UserW = 5;
  localparam int unsigned RunDepth = 2;
  localparam logic [ACC_W-1:0] Int8Min = ACC_W'(-128);
  localparam logic [ACC_W-1:0] Int8Max = ACC_W'(127);
  localparam logic [ACC_W-1:0] Int32Min = {1'b1, {(ACC_W - 1) {1'b0}}};
  localparam logic [ACC_W-1:0] Int32Max = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam logic [ACC_W-1:0] FpMinusZero = 32'h8000_0000;
  localparam logic [ACC_W-1:0] FpOne = 32'h3f80_0000;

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
    logic                   fp;
    logic                   wide;
    logic                   merge;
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
    logic               spill;
    logic [LinesW-1:0]  lines;
    logic [OffsetW-1:0] offset;
    mar_spad_addr_t     addr;
    logic [TAG_W-1:0]   tag;
  } row_t;

  typedef logic [Dim-1:0][ACC_W-1:0] row_data_t;

  function automatic logic [ACC_W-1:0] saturate_int8(logic [ACC_W-1:0] value);
    if (value[ACC_W-1] && !(&value[ACC_W-2:7])) return Int8Min;
    if (!value[ACC_W-1] && (|value[ACC_W-2:7])) return Int8Max;
    return value;
  endfunction

  function automatic logic wide_format(mar_out_fmt_e fmt);
    return out_bytes_log2(fmt) == 3'd2;
  endfunction

  function automatic logic fp_nan(logic [ACC_W-2:0] magnitude);
    return (magnitude[30:23] == '1) && (magnitude[22:0] != '0);
  endfunction

  // keys order binary32 values as signed integers, -0 just below +0
  function automatic logic [ACC_W-1:0] order_key(logic [ACC_W-1:0] value);
    return value[ACC_W-1] ? value ^ {1'b0, {(ACC_W - 1) {1'b1}}} : value;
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
  logic                                        bind_ready;
  logic                                        bind_fp;
  logic                                        bind_wide;
  logic           [     LinesW-1:0]            word_lines;
  logic           [     LinesW-1:0]            bind_lines;
  logic           [      ACC_W-1:0]            bound_min;
  logic           [      ACC_W-1:0]            bound_max;
  logic                                        min_on;
  logic                                        max_on;
  logic           [      ACC_W-1:0]            clamp_floor;
  logic                                        floor_above;
  tile_t                                       bind_tile;

  // read port
  logic                                        lane_req;
  logic                                        lane_grant;
  logic                                        psum_req;
  logic                                        psum_grant;
  mar_spad_addr_t                              psum_addr;
  logic                                        merge_req;
  logic                                        merge_grant;
  mar_spad_addr_t                              merge_addr;
  mar_spad_addr_t                              lane_addr;
  logic                                        lane_rsp;
  logic                                        psum_rsp;
  logic                                        read_busy;

  // partial sums
  logic                                        psum_bind_ready;
  logic                                        psum_row_valid;
  logic                                        psum_pop;
  logic           [        Dim-1:0][ACC_W-1:0] psum_row;
  logic                                        psum_busy;

  // intake
  logic                                        run_push_ready;
  logic                                        run_valid;
  tile_t                                       run;
  logic                                        run_pop;
  logic           [ TILE_CNT_W-1:0]            row_q;
  logic           [SPAD_LINE_W-1:0]            row_offset_q;
  logic           [    CreditW-1:0]            credit_q;
  logic           [LineCreditW-1:0]            line_credit_q;
  logic           [  PortWaitW-1:0]            port_wait_q;
  logic           [     LinesW-1:0]            next_lines;
  logic           [     LinesW-1:0]            next_slots;
  logic                                        next_keep;
  logic                                        next_last;
  logic                                        port_free;
  logic                                        accept;
  logic                                        inject;
  logic                                        inject_int;
  logic                                        inject_fp;
  row_ctrl_t                                   intake_ctrl;

  // pipeline
  logic           [  IntStages-1:0]            int_valid_q;
  logic           [   FpStages-1:0]            fp_valid_q;
  row_ctrl_t                                   ctrl_q          [FpStages];
  logic           [   LaneSets-1:0]            release_set;
  logic           [        Dim-1:0][ACC_W-1:0] int_result;
  logic           [        Dim-1:0][ACC_W-1:0] fp_result;
  logic                                        row_done;
  row_t                                        row_in;
  row_data_t                                   row_data;

  // writer
  logic                                        buf_push_ready;
  logic                                        buf_valid;
  row_t                                        buf_head;
  logic                                        buf_pop;
  logic           [    CreditW-1:0]            buf_count;
  logic                                        line_valid;
  logic                                        line_pop;
  logic           [     LINE_W-1:0]            line_data;
  logic           [ LineCountW-1:0]            line_count;
  logic                                        merge_rsp;
  logic                                        done_spill;
  logic                                        spill_done;
  logic                                        write_busy;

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
  assign bind_ready  = run_push_ready && psum_bind_ready;

  // binary32 bounds compare as order keys, and a NaN bound is not applied
  assign bind_fp     = cmd_q.acc_fp;
  assign bound_min   = bind_fp ? order_key(cmd_q.clamp_min) : cmd_q.clamp_min;
  assign bound_max   = bind_fp ? order_key(cmd_q.clamp_max) : cmd_q.clamp_max;
  assign min_on      = cmd_q.clamp_en && !(bind_fp && fp_nan(cmd_q.clamp_min[ACC_W-2:0]));
  assign max_on      = cmd_q.clamp_en && !(bind_fp && fp_nan(cmd_q.clamp_max[ACC_W-2:0]));
  assign clamp_floor = (!min_on || (cmd_q.relu && bound_min[ACC_W-1])) ? '0 : bound_min;
  assign floor_above = $signed(clamp_floor) > $signed(bound_max);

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
  assign bind_wide  = cmd_q.psum_out || wide_format(cmd_q.fmt_out);
  assign word_lines = LinesW'((32'(cmd_q.n_valid) + LineWords - 1) >> $clog2(LineWords));
  assign bind_lines = bind_wide ? word_lines : LinesW'(1);

  always_comb begin
    bind_tile.m_valid = cmd_q.m_valid;
    bind_tile.n_valid = cmd_q.n_valid;
    bind_tile.fp      = bind_fp;
    bind_tile.wide    = bind_wide;
    bind_tile.merge   = !bind_wide && (32'(cmd_q.n_valid) <= Dim / 2);
    bind_tile.psum_in = cmd_q.psum_in;
    bind_tile.spill   = cmd_q.psum_out;
    bind_tile.lines   = bind_lines;
    bind_tile.offset  = bind_wide ? '0 : cmd_q.out_line_offset;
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

  // read port, lane loads first so the next tile is ready before its rows arrive
  assign lane_req = (state_q == L_FETCH) && !req_done_q;
  assign lane_addr.half = req_scale_q ? cmd_q.scale_base.half : cmd_q.bias_base.half;
  assign lane_addr.line = (req_scale_q ? cmd_q.scale_base.line : cmd_q.bias_base.line)
      + SPAD_LINE_W'(req_line_q);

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
      .bind_psum_in  (cmd_q.psum_in),
      .bind_psum_out (cmd_q.psum_out),
      .bind_base     (cmd_q.psum_base),
      .bind_row_lines(cmd_q.psum_row_lines),
      .bind_m_valid  (cmd_q.m_valid),
      .bind_lines    (word_lines),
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

  for (genvar s = 0; s < LaneSets; s++) begin : g_release
    assign release_set[s] = (int_valid_q[IntScaleStage] && ctrl_q[IntScaleStage].last
        && (ctrl_q[IntScaleStage].set == 1'(s))) || (fp_valid_q[FpScaleStage]
        && ctrl_q[FpScaleStage].last && (ctrl_q[FpScaleStage].set == 1'(s)));
  end

  // tiles ready for their rows
  mar_fifo #(
      .data_t(tile_t),
      .DEPTH (RunDepth)
  ) u_run_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(bind_valid && psum_bind_ready),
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
  assign next_keep = row_q < run.m_valid;
  assign next_last = row_q == TILE_CNT_W'(Dim - 1);
  assign next_lines = !next_keep ? '0 : run.wide ? run.lines : LinesW'(1);
  assign next_slots = (next_keep && run.wide) ? run.lines : LinesW'(1);

  // a row leaves its pipeline only after the rows before it have written all their lines
  assign port_free = 32'(port_wait_q) <= (run.fp ? FpStages : IntStages);

  assign drain_ready = run_valid && (((credit_q != '0) && (line_credit_q >= LineCreditW'(next_lines))
      && port_free && (!(run.psum_in && next_keep) || psum_row_valid)) || (!next_keep && !next_last));
  assign accept = drain_valid && drain_ready;
  assign inject = accept && (next_keep || next_last);
  assign inject_int = inject && !run.fp;
  assign inject_fp = inject && run.fp;
  assign run_pop = accept && next_last;
  assign psum_pop = accept && next_keep && run.psum_in;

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
    intake_ctrl.wide      = run.wide;
    intake_ctrl.merge     = run.merge;
    intake_ctrl.spill     = run.spill;
    intake_ctrl.lines     = run.lines;
    intake_ctrl.offset    = run.offset;
    intake_ctrl.n_valid   = run.n_valid;
    intake_ctrl.fmt_out   = run.fmt_out;
    intake_ctrl.limit_lo  = run.limit_lo;
    intake_ctrl.limit_hi  = run.limit_hi;
    intake_ctrl.addr.half = run.out_base.half;
    intake_ctrl.addr.line = run.out_base.line + row_offset_q;
    intake_ctrl.tag       = run.tag;
  end

  // rows and lines in the pipelines plus those buffered never exceed the buffers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q      <= CreditW'(RowBufDepth);
      line_credit_q <= LineCreditW'(LineBufDepth);
    end else begin
      credit_q <= credit_q - CreditW'(inject) + CreditW'(buf_pop);
      line_credit_q <= line_credit_q - (inject ? LineCreditW'(next_lines) : '0)
          + LineCreditW'(line_pop);
    end
  end

  // cycles until the line buffer input is free, counted from the pipeline exits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_wait_q <= '0;
    end else if (inject) begin
      port_wait_q <= PortWaitW'((run.fp ? FpStages : IntStages) + 32'(next_slots) - 1);
    end else if (port_wait_q != '0) begin
      port_wait_q <= port_wait_q - 1'b1;
    end
  end

  // row pipeline control, one control word per stage shared by both paths
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_valid_q <= '0;
      fp_valid_q  <= '0;
    end else begin
      int_valid_q <= {int_valid_q[IntStages-2:0], inject_int};
      fp_valid_q  <= {fp_valid_q[FpStages-2:0], inject_fp};
    end
  end

  always_ff @(posedge clk) begin
    if (inject) ctrl_q[0] <= intake_ctrl;
    for (int s = 1; s < FpStages; s++) begin
      if (fp_valid_q[s-1] || (s < IntStages && int_valid_q[s-1])) ctrl_q[s] <= ctrl_q[s-1];
    end
  end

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
    logic [    ACC_W-1:0]            psum_word;
    logic                            column_in;

    for (genvar s = 0; s < IntStages; s++) begin : g_int_on
      assign int_on[s] = int_valid_q[s] && ctrl_q[s].keep && (TILE_CNT_W'(j) < ctrl_q[s].n_valid);
    end

    for (genvar s = 0; s < FpStages; s++) begin : g_fp_on
      assign fp_on[s] = fp_valid_q[s] && ctrl_q[s].keep && (TILE_CNT_W'(j) < ctrl_q[s].n_valid);
    end

    for (genvar s = 0; s < LaneSets; s++) begin : g_load
      assign bias_load[s] = lane_rsp && !rsp_scale_q && (rsp_line_q == LineSelW'(j / LineWords))
          && (load_set == 1'(s));
      assign scale_load[s] = lane_rsp && rsp_scale_q && (rsp_line_q == LineSelW'(j / LineWords))
          && (load_set == 1'(s));
    end

    assign column_in = next_keep && (TILE_CNT_W'(j) < run.n_valid);
    assign psum_word = run.psum_in ? psum_row[j] : run.fp ? FpMinusZero : '0;

    mar_post_lane #(
        .CFG(CFG)
    ) u_lane (
        .clk        (clk),
        .bias_load  (bias_load),
        .scale_load (scale_load),
        .load_word  (rd_rsp.rdata[ACC_W*(j%LineWords)+:ACC_W]),
        .bias_sets  (bias_sets),
        .scale_sets (scale_sets),
        .acc_en     (inject_int && column_in),
        .acc_in     (drain_data[j]),
        .psum_in    (psum_word),
        .biased_en  (int_on[0]),
        .biased_set (ctrl_q[0].set),
        .biased_on  (ctrl_q[0].bias_en),
        .part_en    (int_on[1]),
        .part_set   (ctrl_q[1].set),
        .part_on    (ctrl_q[1].scale_en),
        .product_en (int_on[2]),
        .shifted_en (int_on[3]),
        .shifted_set(ctrl_q[3].set),
        .shifted_on (ctrl_q[3].scale_en),
        .scaled_en  (int_on[4]),
        .column_on  (int_on[5]),
        .limit_lo   (ctrl_q[5].limit_lo),
        .limit_hi   (ctrl_q[5].limit_hi),
        .result     (int_result[j])
    );

    // a disabled bias adds -0 and a disabled scale multiplies by 1, both exact
    assign fp_bias = ctrl_q[FpBiasStage].bias_en ? bias_sets[ctrl_q[FpBiasStage].set] : FpMinusZero;
    assign fp_scale = ctrl_q[FpScaleStage].scale_en ? scale_sets[ctrl_q[FpScaleStage].set] : FpOne;

    mar_post_fp_lane u_fp_lane (
        .clk       (clk),
        .acc_en    (inject_fp && column_in),
        .acc_in    (drain_data[j]),
        .psum_in   (psum_word),
        .column_on (fp_on),
        .bias_word (fp_bias),
        .scale_word(fp_scale),
        .limit_lo  (ctrl_q[FpClampStage].limit_lo),
        .limit_hi  (ctrl_q[FpClampStage].limit_hi),
        .fmt_out   (ctrl_q[FpCvtStage].fmt_out),
        .result    (fp_result[j])
    );
  end

  // row buffer
  assign row_done = int_valid_q[IntStages-1] || fp_valid_q[FpStages-1];

  always_comb begin
    if (fp_valid_q[FpStages-1]) begin
      row_in.keep   = ctrl_q[FpStages-1].keep;
      row_in.last   = ctrl_q[FpStages-1].last;
      row_in.wide   = ctrl_q[FpStages-1].wide;
      row_in.merge  = ctrl_q[FpStages-1].merge;
      row_in.spill  = ctrl_q[FpStages-1].spill;
      row_in.lines  = ctrl_q[FpStages-1].lines;
      row_in.offset = ctrl_q[FpStages-1].offset;
      row_in.addr   = ctrl_q[FpStages-1].addr;
      row_in.tag    = ctrl_q[FpStages-1].tag;
      row_data      = fp_result;
    end else begin
      row_in.keep   = ctrl_q[IntStages-1].keep;
      row_in.last   = ctrl_q[IntStages-1].last;
      row_in.wide   = ctrl_q[IntStages-1].wide;
      row_in.merge  = ctrl_q[IntStages-1].merge;
      row_in.spill  = ctrl_q[IntStages-1].spill;
      row_in.lines  = ctrl_q[IntStages-1].lines;
      row_in.offset = ctrl_q[IntStages-1].offset;
      row_in.addr   = ctrl_q[IntStages-1].addr;
      row_in.tag    = ctrl_q[IntStages-1].tag;
      row_data      = int_result;
    end
  end

  mar_fifo #(
      .data_t(row_t),
      .DEPTH (RowBufDepth)
  ) u_row_buf (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(row_done),
      .push_ready(buf_push_ready),
      .push_data (row_in),
      .pop_valid (buf_valid),
      .pop_ready (buf_pop),
      .pop_data  (buf_head),
      .count     (buf_count)
  );

  // only kept rows carry data
  mar_post_line_buf #(
      .CFG  (CFG),
      .DEPTH(LineBufDepth)
  ) u_line_buf (
      .clk       (clk),
      .rst_n     (rst_n),
      .row_valid (row_done && row_in.keep),
      .row_wide  (row_in.wide),
      .row_lines (row_in.lines),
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

  assign busy = (state_q != L_IDLE) || run_valid || (int_valid_q != '0) || (fp_valid_q != '0)
      || buf_valid || read_busy || psum_busy || write_busy;

`ifndef SYNTHESIS
  logic                               cmd_stalled_q;
  mar_post_cmd_t                      cmd_held_q;
  logic                               drain_stalled_q;
  logic          [Dim-1:0][ACC_W-1:0] drain_held_q;
  logic                               rd_stalled_q;
  int unsigned                        lines_in_flight;
  logic                               wr_stalled_q;
  spad_req_t                          rd_held_q;
  spad_req_t                          wr_held_q;

  // registered history keeps the checks independent of when inputs are driven
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_stalled_q   <= 1'b0;
      drain_stalled_q <= 1'b0;
      rd_stalled_q    <= 1'b0;
      wr_stalled_q    <= 1'b0;
    end else begin
      cmd_stalled_q   <= cmd_valid && !cmd_ready;
      drain_stalled_q <= drain_valid && !drain_ready;
      rd_stalled_q    <= rd_valid && !rd_ready;
      wr_stalled_q    <= wr_valid && !wr_ready;
    end
  end

  always_comb begin
    lines_in_flight = 0;
    for (int s = 0; s < FpStages; s++) begin
      if ((fp_valid_q[s] || (s < IntStages && int_valid_q[s])) && ctrl_q[s].keep)
        lines_in_flight += ctrl_q[s].wide ? 32'(ctrl_q[s].lines) : 1;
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
      cmd_valid && cmd_ready |-> cmd.acc_fp == (cmd.fmt_out inside {OUT_FP32, OUT_E4M3, OUT_E5M2}));
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_ready |-> cmd.fmt_out inside {OUT_INT8, OUT_INT32, OUT_FP32, OUT_E4M3, OUT_E5M2});
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_ready && !cmd.psum_out && !wide_format(
      cmd.fmt_out
  ) && 32'(cmd.n_valid) <= Dim / 2 |-> 32'(cmd.out_line_offset) % (Dim / 2) == 0 &&
      32'(cmd.out_line_offset) + Dim / 2 <= LINE_BYTES);
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_ready && (cmd.psum_out || wide_format(
      cmd.fmt_out
  ) || 32'(cmd.n_valid) > Dim / 2) |-> cmd.out_line_offset == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_ready && (cmd.bias_en || cmd.scale_en) && !cmd.lane_load |-> lanes_valid_q);
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_valid && run_valid |-> drain_row == row_q && drain_last == next_last);
  assert property (@(posedge clk) disable iff (!rst_n) credit_q <= CreditW'(RowBufDepth));
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(credit_q) + 32'(buf_count) + 32'($countones(
      int_valid_q
  )) + 32'($countones(
      fp_valid_q
  )) == RowBufDepth);
  assert property (@(posedge clk) disable iff (!rst_n) row_done |-> buf_push_ready);
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(line_credit_q) + 32'(line_count) + lines_in_flight == LineBufDepth);
  assert property (@(posedge clk) disable iff (!rst_n) port_wait_q <= PortWaitW'(FpStages + VecLines - 1));
  assert property (@(posedge clk) disable iff (!rst_n)
      !(int_valid_q[IntStages-1] && fp_valid_q[FpStages-1]));
  for (genvar s = 0; s < LaneSets; s++) begin : g_users_sva
    assert property (@(posedge clk) disable iff (!rst_n) release_set[s] |-> users_q[s] != '0);
    assert property (@(posedge clk) disable iff (!rst_n) users_q[s] != '1);
  end
`endif

endmodule
