module mar_feed_fetch
  import mar_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    parameter type spad_req_t = mar_spad_req_t,
    parameter type spad_rsp_t = mar_spad_rsp_t,
    localparam int unsigned Ports = 2,
    localparam int unsigned KBlock = LINE_BYTES,
    localparam int unsigned SlotW = $clog2(KBlock)
) (
    input logic clk,
    input logic rst_n,

    // one operand's share of a tile command
    input  logic                             cmd_valid,
    output logic                             cmd_ready,
    input  mar_spad_addr_t                   cmd_base,
    input  logic                             cmd_kmajor,
    input  logic           [SPAD_LINE_W-1:0] cmd_row_lines,
    input  logic           [      DIM_W-1:0] cmd_k_len,
    input  logic           [ TILE_CNT_W-1:0] cmd_count,
    input  mar_mode_e                        cmd_mode,
    input  mar_shape_e                       cmd_shape,
    input  logic           [      TAG_W-1:0] cmd_tag,

    // scratchpad read ports
    output logic      [Ports-1:0] spad_req_valid,
    input  logic      [Ports-1:0] spad_req_ready,
    output spad_req_t             spad_req      [Ports],
    input  logic      [Ports-1:0] spad_rsp_valid,
    input  spad_rsp_t             spad_rsp      [Ports],

    // block allocation in the transposer
    output logic                        alloc_valid,
    input  logic                        alloc_ready,
    input  logic                        alloc_half,
    output logic                        alloc_kmajor,
    output logic       [     SlotW-1:0] alloc_last_col,
    output logic       [TILE_CNT_W-1:0] alloc_count,
    output logic                        alloc_first,
    output logic                        alloc_last,
    output mar_mode_e                   alloc_mode,
    output mar_shape_e                  alloc_shape,

    // line writes into the transposer
    output logic [Ports-1:0]             wr_valid,
    output logic [Ports-1:0]             wr_half,
    output logic [Ports-1:0][ SlotW-1:0] wr_slot,
    output logic [Ports-1:0][LINE_W-1:0] wr_data,

    // every read of a tile accepted
    output logic             done_valid,
    output logic [TAG_W-1:0] done_tag,

    output logic busy
);

  localparam int unsigned LinesW = SlotW + 1;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_ALLOC,
    ST_LOAD,
    ST_CLOSE
  } state_e;

  state_e                                                 state_q;

  // staged next tile
  logic                                                   next_valid_q;
  logic                                                   next_take;
  logic                                                   next_half_q;
  logic                                                   next_kmajor_q;
  logic           [SPAD_LINE_W-1:0]                       next_step_q;
  logic           [SPAD_LINE_W-1:0]                       next_line_q;
  logic           [SPAD_LINE_W-1:0]                       next_second_q;
  logic           [      DIM_W-1:0]                       next_k_left_q;
  logic           [ TILE_CNT_W-1:0]                       next_count_q;
  mar_mode_e                                              next_mode_q;
  mar_shape_e                                             next_shape_q;
  logic           [      TAG_W-1:0]                       next_tag_q;
  logic           [SPAD_LINE_W-1:0]                       cmd_step;

  // current tile
  logic                                                   half_q;
  logic                                                   kmajor_q;
  logic           [SPAD_LINE_W-1:0]                       step_q;
  logic           [SPAD_LINE_W-1:0]                       step2;
  logic           [ TILE_CNT_W-1:0]                       count_q;
  mar_mode_e                                              mode_q;
  mar_shape_e                                             shape_q;
  logic           [      TAG_W-1:0]                       tag_q;
  logic           [SPAD_LINE_W-1:0]                       block_line_q;
  logic           [SPAD_LINE_W-1:0]                       block_second_q;
  logic           [SPAD_LINE_W-1:0]                       block_step;
  logic           [      DIM_W-1:0]                       k_left_q;
  logic                                                   first_block_q;
  logic                                                   block_last;
  logic           [      SlotW-1:0]                       block_last_col;

  // current block
  logic                                                   last_block_q;
  logic                                                   buf_half_q;
  logic           [SPAD_LINE_W-1:0]                       line0_q;
  logic           [SPAD_LINE_W-1:0]                       line1_q;
  logic           [SPAD_LINE_W-1:0]                       line_plus_one;
  logic           [SPAD_LINE_W-1:0]                       line_plus_two;
  logic           [      SlotW-1:0]                       slot_q;
  logic           [     LinesW-1:0]                       lines_left_q;

  // ports
  logic           [      Ports-1:0]                       port_free;
  logic           [      Ports-1:0]                       take;
  logic           [     LinesW-1:0]                       take_count;
  logic           [      Ports-1:0]                       accept;
  logic           [      Ports-1:0]                       req_valid_q;
  mar_spad_addr_t [      Ports-1:0]                       req_addr_q;
  logic           [      Ports-1:0]                       req_half_q;
  logic           [      Ports-1:0][SlotW-1:0]            req_slot_q;
  logic                                                   closed;
  logic                                                   alloc_take;

  // read latency pipe
  logic           [SPAD_RD_LAT-1:0][Ports-1:0]            pipe_valid_q;
  logic           [SPAD_RD_LAT-1:0][Ports-1:0]            pipe_half_q;
  logic           [SPAD_RD_LAT-1:0][Ports-1:0][SlotW-1:0] pipe_slot_q;

  logic                                                   done_q;
  logic           [      TAG_W-1:0]                       done_tag_q;

  // next tile staging
  assign cmd_step  = cmd_kmajor ? cmd_row_lines : SPAD_LINE_W'(1);
  assign cmd_ready = !next_valid_q || next_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q <= 1'b0;
    end else if (cmd_ready) begin
      next_valid_q <= cmd_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_valid && cmd_ready) begin
      next_half_q   <= cmd_base.half;
      next_kmajor_q <= cmd_kmajor;
      next_step_q   <= cmd_step;
      next_line_q   <= cmd_base.line;
      next_second_q <= cmd_base.line + cmd_step;
      next_k_left_q <= cmd_k_len - DIM_W'(1);
      next_count_q  <= cmd_count;
      next_mode_q   <= cmd_mode;
      next_shape_q  <= cmd_shape;
      next_tag_q    <= cmd_tag;
    end
  end

  // block shape
  assign step2          = step_q << 1;
  assign line_plus_one  = line1_q + step_q;
  assign line_plus_two  = line1_q + step2;
  assign block_step     = kmajor_q ? SPAD_LINE_W'(1) : SPAD_LINE_W'(KBlock);
  assign block_last     = (k_left_q >> SlotW) == '0;
  assign block_last_col = block_last ? k_left_q[SlotW-1:0] : '1;

  assign alloc_valid    = state_q == ST_ALLOC;
  assign alloc_take     = alloc_valid && alloc_ready;
  assign alloc_kmajor   = kmajor_q;
  assign alloc_last_col = block_last_col;
  assign alloc_count    = count_q;
  assign alloc_first    = first_block_q;
  assign alloc_last     = block_last;
  assign alloc_mode     = mode_q;
  assign alloc_shape    = shape_q;

  // port assignment
  assign port_free      = ~req_valid_q | spad_req_ready;
  assign accept         = req_valid_q & spad_req_ready;

  always_comb begin
    take[0] = (state_q == ST_LOAD) && port_free[0];
    take[1] = (state_q == ST_LOAD) && port_free[1] && (!port_free[0] || lines_left_q > LinesW'(1));
    take_count = LinesW'(take[0]) + LinesW'(take[1]);
  end

  // a new tile waits until every request of the last one is accepted, so done follows tile order
  assign closed = (state_q == ST_CLOSE) && (&port_free);

  always_comb begin
    next_take = 1'b0;
    case (state_q)
      ST_IDLE:  next_take = next_valid_q;
      ST_CLOSE: next_take = next_valid_q && closed;
      default:  next_take = 1'b0;
    endcase
  end

  // sequencing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= ST_IDLE;
      half_q         <= 1'b0;
      kmajor_q       <= 1'b0;
      step_q         <= '0;
      count_q        <= '0;
      mode_q         <= MODE_I8I8;
      shape_q        <= SHAPE_FULL;
      tag_q          <= '0;
      block_line_q   <= '0;
      block_second_q <= '0;
      k_left_q       <= '0;
      first_block_q  <= 1'b0;
      last_block_q   <= 1'b0;
      buf_half_q     <= 1'b0;
      line0_q        <= '0;
      line1_q        <= '0;
      slot_q         <= '0;
      lines_left_q   <= '0;
    end else begin
      if (next_take) begin
        half_q         <= next_half_q;
        kmajor_q       <= next_kmajor_q;
        step_q         <= next_step_q;
        count_q        <= next_count_q;
        mode_q         <= next_mode_q;
        shape_q        <= next_shape_q;
        tag_q          <= next_tag_q;
        block_line_q   <= next_line_q;
        block_second_q <= next_second_q;
        k_left_q       <= next_k_left_q;
        first_block_q  <= 1'b1;
      end

      if (alloc_take) begin
        buf_half_q     <= alloc_half;
        line0_q        <= block_line_q;
        line1_q        <= block_second_q;
        slot_q         <= '0;
        lines_left_q   <= kmajor_q ? LinesW'(count_q) : LinesW'(block_last_col) + LinesW'(1);
        last_block_q   <= block_last;
        first_block_q  <= 1'b0;
        block_line_q   <= block_line_q + block_step;
        block_second_q <= block_second_q + block_step;
        k_left_q       <= k_left_q - DIM_W'(KBlock);
      end else if (take_count != '0) begin
        line0_q      <= (take_count == LinesW'(2)) ? line_plus_one : line1_q;
        line1_q      <= (take_count == LinesW'(2)) ? line_plus_two : line_plus_one;
        slot_q       <= slot_q + SlotW'(take_count);
        lines_left_q <= lines_left_q - take_count;
      end

      case (state_q)
        ST_IDLE:  if (next_take) state_q <= ST_ALLOC;
        ST_ALLOC: if (alloc_take) state_q <= ST_LOAD;
        ST_LOAD: begin
          if (lines_left_q == take_count) state_q <= last_block_q ? ST_CLOSE : ST_ALLOC;
        end
        ST_CLOSE: begin
          if (closed) state_q <= next_valid_q ? ST_ALLOC : ST_IDLE;
        end
        default:  state_q <= ST_IDLE;
      endcase
    end
  end

  // request registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= '0;
    end else begin
      for (int p = 0; p < Ports; p++) begin
        if (port_free[p]) req_valid_q[p] <= take[p];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < Ports; p++) begin
      if (take[p]) begin
        req_addr_q[p].half <= half_q;
        req_half_q[p]      <= buf_half_q;
        if (p == 1 && port_free[0]) begin
          req_addr_q[p].line <= line1_q;
          req_slot_q[p]      <= slot_q + SlotW'(1);
        end else begin
          req_addr_q[p].line <= line0_q;
          req_slot_q[p]      <= slot_q;
        end
      end
    end
  end

  for (genvar p = 0; p < Ports; p++) begin : g_port
    assign spad_req_valid[p] = req_valid_q[p];
    assign spad_req[p].we    = 1'b0;
    assign spad_req[p].addr  = req_addr_q[p];
    assign spad_req[p].wdata = '0;
    assign wr_valid[p]       = pipe_valid_q[SPAD_RD_LAT-1][p];
    assign wr_half[p]        = pipe_half_q[SPAD_RD_LAT-1][p];
    assign wr_slot[p]        = pipe_slot_q[SPAD_RD_LAT-1][p];
    assign wr_data[p]        = spad_rsp[p].rdata;
  end

  // read latency pipe
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[SPAD_RD_LAT-2:0], accept};
    end
  end

  always_ff @(posedge clk) begin
    pipe_half_q <= {pipe_half_q[SPAD_RD_LAT-2:0], req_half_q};
    pipe_slot_q <= {pipe_slot_q[SPAD_RD_LAT-2:0], req_slot_q};
  end

  // done can precede the last read data, which is safe because the spad serves a later
  // write to a line after every read of that line it has already accepted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q     <= 1'b0;
      done_tag_q <= '0;
    end else begin
      done_q <= closed;
      if (closed) done_tag_q <= tag_q;
    end
  end

  assign done_valid = done_q;
  assign done_tag   = done_tag_q;
  assign busy       = (state_q != ST_IDLE) || next_valid_q || (|req_valid_q) || (|pipe_valid_q);

`ifndef SYNTHESIS
  logic [Ports-1:0] req_held;

  assign req_held = spad_req_valid & ~spad_req_ready;

  for (genvar p = 0; p < Ports; p++) begin : g_port_sva
    assert property (@(posedge clk) disable iff (!rst_n) req_held[p] |=> spad_req_valid[p]);
    assert property (@(posedge clk) disable iff (!rst_n) req_held[p] |=> $stable(req_addr_q[p]));
    assert property (@(posedge clk) disable iff (!rst_n) spad_rsp_valid[p] == wr_valid[p]);
  end

  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && !cmd_ready |=> cmd_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_ready |-> cmd_k_len != '0 && cmd_count != '0
      && cmd_count <= TILE_CNT_W'(CFG.ARRAY_DIM));
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == ST_LOAD |-> lines_left_q != '0 && take_count <= lines_left_q);
  assert property (@(posedge clk) disable iff (!rst_n) (state_q == ST_CLOSE || state_q == ST_IDLE)
      |-> take == '0);
`endif

endmodule
