module mar_feed_fetch
  import mar_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    parameter type spad_req_t = mar_spad_req_t,
    parameter type spad_rsp_t = mar_spad_rsp_t,
    localparam int unsigned Ports = 2,
    localparam int unsigned KBlock = LINE_BYTES,
    localparam int unsigned SlotW = $clog2(KBlock),
    localparam int unsigned BufferW = 2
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
    input  mar_fmt_e                         cmd_fmt,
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
    input  logic       [   BufferW-1:0] alloc_buffer,
    output logic                        alloc_kmajor,
    output logic       [     SlotW-1:0] alloc_last_col,
    output logic                        alloc_pad,
    output logic       [TILE_CNT_W-1:0] alloc_count,
    output logic                        alloc_first,
    output logic                        alloc_last,
    output mar_mode_e                   alloc_mode,
    output mar_fmt_e                    alloc_fmt,
    output mar_shape_e                  alloc_shape,

    // line writes into the transposer
    output logic [Ports-1:0]              wr_valid,
    output logic [Ports-1:0][BufferW-1:0] wr_buffer,
    output logic [Ports-1:0][  SlotW-1:0] wr_slot,
    output logic [Ports-1:0][        1:0] wr_nibbles,
    output logic [Ports-1:0]              wr_unpack,
    output logic [Ports-1:0]              wr_upper,
    output logic [Ports-1:0][ LINE_W-1:0] wr_data,

    // every read of a tile accepted
    output logic             done_valid,
    output logic [TAG_W-1:0] done_tag,

    // flush
    input  logic halt,
    input  logic clear,
    output logic quiet,

    output logic busy
);

  localparam int unsigned IndexW = SlotW + 1;
  localparam int unsigned LinesW = SlotW + 2;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_ALLOC,
    ST_LOAD
  } state_e;

  // shape of one block of a tile
  typedef struct packed {
    logic                   last;
    logic [SlotW-1:0]       last_col;
    logic                   pad;
    logic [LinesW-1:0]      lines;
    logic [SPAD_LINE_W-1:0] step;
    logic [DIM_W-1:0]       k;
  } block_t;

  // where a line lands in the transposer
  typedef struct packed {
    logic [BufferW-1:0] buffer;
    logic [SlotW-1:0]   slot;
    logic [1:0]         nibbles;
    logic               unpack;
    logic               upper;
  } dest_t;

  state_e                                      state_q;

  // staged next tile
  logic                                        next_valid_q;
  logic                                        next_take;
  logic                                        next_half_q;
  logic                                        next_kmajor_q;
  logic                                        next_pair_q;
  logic                                        next_unpack_q;
  logic                                        next_split_q;
  logic           [SPAD_LINE_W-1:0]            next_step_q;
  logic           [SPAD_LINE_W-1:0]            next_line_q;
  logic           [SPAD_LINE_W-1:0]            next_second_q;
  logic           [      DIM_W-1:0]            next_k_left_q;
  logic           [ TILE_CNT_W-1:0]            next_count_q;
  mar_mode_e                                   next_mode_q;
  mar_fmt_e                                    next_fmt_q;
  mar_shape_e                                  next_shape_q;
  logic           [      TAG_W-1:0]            next_tag_q;
  logic           [SPAD_LINE_W-1:0]            cmd_step;
  logic                                        cmd_pair;
  logic                                        cmd_nibble;

  // current tile
  logic                                        half_q;
  logic                                        kmajor_q;
  logic                                        pair_q;
  logic                                        unpack_q;
  logic                                        split_q;
  logic           [SPAD_LINE_W-1:0]            step_q;
  logic           [SPAD_LINE_W-1:0]            step2;
  logic           [ TILE_CNT_W-1:0]            count_q;
  mar_mode_e                                   mode_q;
  mar_fmt_e                                    fmt_q;
  mar_shape_e                                  shape_q;
  logic           [      TAG_W-1:0]            tag_q;
  logic           [SPAD_LINE_W-1:0]            block_line_q;
  logic           [SPAD_LINE_W-1:0]            block_second_q;
  logic                                        block_odd_q;
  block_t                                      block;
  block_t                                      first_block;
  logic                                        early_alloc;
  logic           [      DIM_W-1:0]            k_left_q;
  logic                                        first_block_q;

  // current block
  logic                                        last_block_q;
  logic           [    BufferW-1:0]            buffer_q;
  logic                                        buf_pairs_q;
  logic                                        buf_unpack_q;
  logic                                        buf_upper_q;
  logic           [SPAD_LINE_W-1:0]            line0_q;
  logic           [SPAD_LINE_W-1:0]            line1_q;
  logic           [SPAD_LINE_W-1:0]            line_plus_one;
  logic           [SPAD_LINE_W-1:0]            line_plus_two;
  logic           [     IndexW-1:0]            index_q;
  logic           [     LinesW-1:0]            lines_left_q;
  logic                                        block_done;

  // ports
  logic           [      Ports-1:0]            port_free;
  logic           [      Ports-1:0]            take;
  logic           [     LinesW-1:0]            take_count;
  logic           [      Ports-1:0]            accept;
  logic           [      Ports-1:0]            req_valid_q;
  mar_spad_addr_t [      Ports-1:0]            req_addr_q;
  dest_t          [      Ports-1:0]            req_dest_q;
  dest_t          [      Ports-1:0]            take_dest;
  logic                                        tile_end;
  logic                                        closing_q;
  logic                                        closed;
  logic                                        close_wait;
  logic           [      TAG_W-1:0]            closing_tag_q;
  logic                                        alloc_take;

  // read latency pipe
  logic           [SPAD_RD_LAT-1:0][Ports-1:0] pipe_valid_q;
  dest_t          [SPAD_RD_LAT-1:0][Ports-1:0] pipe_dest_q;

  logic                                        done_q;
  logic           [      TAG_W-1:0]            done_tag_q;

  // next tile staging
  assign cmd_step   = cmd_row_lines;
  assign cmd_pair   = cmd_mode == MODE_I4I4;
  assign cmd_nibble = cmd_fmt == FMT_INT4;
  assign cmd_ready  = !halt && (!next_valid_q || next_take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q <= 1'b0;
    end else if (clear) begin
      next_valid_q <= 1'b0;
    end else if (cmd_ready) begin
      next_valid_q <= cmd_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_valid && cmd_ready) begin
      next_half_q   <= cmd_base.half;
      next_kmajor_q <= cmd_kmajor;
      next_pair_q   <= cmd_pair;
      next_unpack_q <= cmd_nibble && !(cmd_pair && cmd_kmajor);
      next_split_q  <= cmd_nibble && !cmd_pair && cmd_kmajor;
      next_step_q   <= cmd_step;
      next_line_q   <= cmd_base.line;
      next_second_q <= cmd_base.line + cmd_step;
      next_k_left_q <= cmd_k_len - DIM_W'(1);
      next_count_q  <= cmd_count;
      next_mode_q   <= cmd_mode;
      next_fmt_q    <= cmd_fmt;
      next_shape_q  <= cmd_shape;
      next_tag_q    <= cmd_tag;
    end
  end

  // block shape, a pair block holds 64 k in 32 steps, and an INT4 row split over two blocks
  // keeps its line for the second one
  function automatic block_t block_shape(logic pair, logic kmajor, logic split, logic odd,
                                         logic [DIM_W-1:0] k_left, logic [TILE_CNT_W-1:0] count,
                                         logic [SPAD_LINE_W-1:0] step);
    block_t b;
    b.last = pair ? (k_left >> (SlotW + 1)) == '0 : (k_left >> SlotW) == '0;
    b.pad = pair && b.last && !k_left[0];
    b.last_col = '1;
    if (b.last) b.last_col = pair ? k_left[SlotW:1] : k_left[SlotW-1:0];
    if (kmajor) b.lines = LinesW'(count);
    else if (pair) b.lines = b.last ? LinesW'(k_left[SlotW:0]) + LinesW'(1) : LinesW'(2 * KBlock);
    else b.lines = LinesW'(b.last_col) + LinesW'(1);
    if (kmajor) b.step = SPAD_LINE_W'(!split || odd);
    else b.step = pair ? step << (SlotW + 1) : step << SlotW;
    b.k = pair ? DIM_W'(2 * KBlock) : DIM_W'(KBlock);
    return b;
  endfunction

  assign block = block_shape(pair_q, kmajor_q, split_q, block_odd_q, k_left_q, count_q, step_q);
  assign first_block = block_shape(
      next_pair_q, next_kmajor_q, next_split_q, 1'b0, next_k_left_q, next_count_q, next_step_q
  );
  assign step2 = step_q << 1;
  assign line_plus_one = line1_q + step_q;
  assign line_plus_two = line1_q + step2;

  // the first block of the staged tile is claimed in the cycle of the last line of a tile
  assign alloc_take = alloc_valid && alloc_ready;
  assign early_alloc = (state_q == ST_LOAD) && tile_end && next_valid_q;
  assign alloc_kmajor = early_alloc ? next_kmajor_q : kmajor_q;
  assign alloc_last_col = early_alloc ? first_block.last_col : block.last_col;
  assign alloc_pad = early_alloc ? first_block.pad : block.pad;
  assign alloc_count = early_alloc ? next_count_q : count_q;
  assign alloc_first = early_alloc || first_block_q;
  assign alloc_last = early_alloc ? first_block.last : block.last;
  assign alloc_mode = early_alloc ? next_mode_q : mode_q;
  assign alloc_fmt = early_alloc ? next_fmt_q : fmt_q;
  assign alloc_shape = early_alloc ? next_shape_q : shape_q;

  // port assignment
  assign port_free = ~req_valid_q | spad_req_ready;
  assign accept = req_valid_q & spad_req_ready;

  // a tile's lines wait until every request of the tile before is accepted, so done follows
  // tile order
  assign closed = closing_q && (&port_free);
  assign close_wait = closing_q && !(&port_free);

  always_comb begin
    take[0] = (state_q == ST_LOAD) && !halt && !close_wait && port_free[0];
    take[1] = (state_q == ST_LOAD) && !halt && !close_wait && port_free[1]
        && (!port_free[0] || lines_left_q > LinesW'(1));
    take_count = LinesW'(take[0]) + LinesW'(take[1]);
  end

  // the next block is claimed in the cycle of the last line of this one, to avoid a gap between
  // blocks of pairs, which need both ports in every cycle
  assign block_done = (state_q == ST_LOAD) && (lines_left_q == take_count);
  assign alloc_valid = !halt && ((state_q == ST_ALLOC) || (block_done && !last_block_q)
      || early_alloc);
  assign tile_end = block_done && last_block_q;

  // the next tile is taken in the cycle of the last line of this one
  always_comb begin
    next_take = 1'b0;
    case (state_q)
      ST_IDLE: next_take = next_valid_q && !halt;
      ST_LOAD: next_take = next_valid_q && tile_end;
      default: next_take = 1'b0;
    endcase
  end

  // sequencing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= ST_IDLE;
      half_q         <= 1'b0;
      kmajor_q       <= 1'b0;
      pair_q         <= 1'b0;
      unpack_q       <= 1'b0;
      split_q        <= 1'b0;
      step_q         <= '0;
      count_q        <= '0;
      mode_q         <= MODE_I8I8;
      fmt_q          <= FMT_INT8;
      shape_q        <= SHAPE_FULL;
      tag_q          <= '0;
      block_line_q   <= '0;
      block_second_q <= '0;
      block_odd_q    <= 1'b0;
      k_left_q       <= '0;
      first_block_q  <= 1'b0;
      last_block_q   <= 1'b0;
      buffer_q       <= '0;
      buf_pairs_q    <= 1'b0;
      buf_unpack_q   <= 1'b0;
      buf_upper_q    <= 1'b0;
      line0_q        <= '0;
      line1_q        <= '0;
      index_q        <= '0;
      lines_left_q   <= '0;
    end else begin
      if (next_take) begin
        half_q         <= next_half_q;
        kmajor_q       <= next_kmajor_q;
        pair_q         <= next_pair_q;
        unpack_q       <= next_unpack_q;
        split_q        <= next_split_q;
        step_q         <= next_step_q;
        count_q        <= next_count_q;
        mode_q         <= next_mode_q;
        fmt_q          <= next_fmt_q;
        shape_q        <= next_shape_q;
        tag_q          <= next_tag_q;
        block_line_q   <= next_line_q;
        block_second_q <= next_second_q;
        block_odd_q    <= 1'b0;
        k_left_q       <= next_k_left_q;
        first_block_q  <= 1'b1;
      end

      if (alloc_take && early_alloc) begin
        buffer_q       <= alloc_buffer;
        buf_pairs_q    <= next_pair_q && !next_kmajor_q;
        buf_unpack_q   <= next_unpack_q;
        buf_upper_q    <= 1'b0;
        line0_q        <= next_line_q;
        line1_q        <= next_second_q;
        index_q        <= '0;
        lines_left_q   <= first_block.lines;
        last_block_q   <= first_block.last;
        first_block_q  <= 1'b0;
        block_line_q   <= next_line_q + first_block.step;
        block_second_q <= next_second_q + first_block.step;
        block_odd_q    <= 1'b1;
        k_left_q       <= next_k_left_q - first_block.k;
      end else if (alloc_take) begin
        buffer_q       <= alloc_buffer;
        buf_pairs_q    <= pair_q && !kmajor_q;
        buf_unpack_q   <= unpack_q;
        buf_upper_q    <= split_q && block_odd_q;
        line0_q        <= block_line_q;
        line1_q        <= block_second_q;
        index_q        <= '0;
        lines_left_q   <= block.lines;
        last_block_q   <= block.last;
        first_block_q  <= 1'b0;
        block_line_q   <= block_line_q + block.step;
        block_second_q <= block_second_q + block.step;
        block_odd_q    <= !block_odd_q;
        k_left_q       <= k_left_q - block.k;
      end else if (take_count != '0) begin
        line0_q      <= (take_count == LinesW'(2)) ? line_plus_one : line1_q;
        line1_q      <= (take_count == LinesW'(2)) ? line_plus_two : line_plus_one;
        index_q      <= index_q + IndexW'(take_count);
        lines_left_q <= lines_left_q - take_count;
      end

      case (state_q)
        ST_IDLE:  if (next_take) state_q <= ST_ALLOC;
        ST_ALLOC: if (alloc_take) state_q <= ST_LOAD;
        ST_LOAD: begin
          if (tile_end) state_q <= !next_valid_q ? ST_IDLE : alloc_take ? ST_LOAD : ST_ALLOC;
          else if (block_done && !alloc_take) state_q <= ST_ALLOC;
        end
        default:  state_q <= ST_IDLE;
      endcase
      if (clear) state_q <= ST_IDLE;
    end
  end

  // destinations, a pair block puts even k lines in the low nibbles and odd k lines in the high
  for (genvar p = 0; p < Ports; p++) begin : g_dest
    logic [IndexW-1:0] index;

    assign index = (p == 1 && port_free[0]) ? index_q + IndexW'(1) : index_q;

    always_comb begin
      take_dest[p].buffer  = buffer_q;
      take_dest[p].slot    = buf_pairs_q ? index[SlotW:1] : index[SlotW-1:0];
      take_dest[p].nibbles = buf_pairs_q ? (index[0] ? 2'b10 : 2'b01) : 2'b11;
      take_dest[p].unpack  = buf_unpack_q;
      take_dest[p].upper   = buf_upper_q;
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
        req_dest_q[p]      <= take_dest[p];
        req_addr_q[p].line <= (p == 1 && port_free[0]) ? line1_q : line0_q;
      end
    end
  end

  for (genvar p = 0; p < Ports; p++) begin : g_port
    assign spad_req_valid[p] = req_valid_q[p];
    assign spad_req[p].we    = 1'b0;
    assign spad_req[p].addr  = req_addr_q[p];
    assign spad_req[p].wdata = '0;
    assign wr_valid[p]       = pipe_valid_q[SPAD_RD_LAT-1][p];
    assign wr_buffer[p]      = pipe_dest_q[SPAD_RD_LAT-1][p].buffer;
    assign wr_slot[p]        = pipe_dest_q[SPAD_RD_LAT-1][p].slot;
    assign wr_nibbles[p]     = pipe_dest_q[SPAD_RD_LAT-1][p].nibbles;
    assign wr_unpack[p]      = pipe_dest_q[SPAD_RD_LAT-1][p].unpack;
    assign wr_upper[p]       = pipe_dest_q[SPAD_RD_LAT-1][p].upper;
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
    pipe_dest_q <= {pipe_dest_q[SPAD_RD_LAT-2:0], req_dest_q};
  end

  // done can precede the last read data, which is safe because the spad serves a later
  // write to a line after every read of that line it has already accepted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closing_q     <= 1'b0;
      closing_tag_q <= '0;
      done_q        <= 1'b0;
      done_tag_q    <= '0;
    end else begin
      if (tile_end) begin
        closing_q     <= 1'b1;
        closing_tag_q <= tag_q;
      end else if (closed) begin
        closing_q <= 1'b0;
      end
      done_q <= closed;
      if (closed) done_tag_q <= closing_tag_q;
    end
  end

  assign done_valid = done_q;
  assign done_tag = done_tag_q;
  assign busy       = (state_q != ST_IDLE) || next_valid_q || closing_q || (|req_valid_q)
      || (|pipe_valid_q);
  assign quiet = !closing_q && !done_q && !(|req_valid_q) && !(|pipe_valid_q);

`ifndef SYNTHESIS
  logic [Ports-1:0] req_held;

  assign req_held = spad_req_valid & ~spad_req_ready;

  for (genvar p = 0; p < Ports; p++) begin : g_port_sva
    assert property (@(posedge clk) disable iff (!rst_n) req_held[p] |=> spad_req_valid[p]);
    assert property (@(posedge clk) disable iff (!rst_n) req_held[p] |=> $stable(req_addr_q[p]));
    assert property (@(posedge clk) disable iff (!rst_n) spad_rsp_valid[p] == wr_valid[p]);
  end

  // the queue in front is emptied while halted
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_ready && !halt |=> cmd_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_ready |-> cmd_k_len != '0 && cmd_count != '0
      && cmd_count <= TILE_CNT_W'(CFG.ARRAY_DIM));
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == ST_LOAD |-> lines_left_q != '0 && take_count <= lines_left_q);
  assert property (@(posedge clk) disable iff (!rst_n) state_q != ST_LOAD |-> take == '0);
  assert property (@(posedge clk) disable iff (!rst_n) tile_end && closing_q |-> closed);
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> halt && quiet);
  assert property (@(posedge clk) disable iff (!rst_n) halt |-> take == '0 && !alloc_valid);

  // a flush withdraws a pending buffer claim
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && !alloc_ready |=> alloc_valid || halt);
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == ST_LOAD && !kmajor_q && !pair_q |-> lines_left_q <= LinesW'(KBlock));
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_take && !early_alloc |-> block.lines != '0 && block.lines <= LinesW'(2 * KBlock));
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_take && early_alloc |-> first_block.lines != '0
      && first_block.lines <= LinesW'(2 * KBlock));
`endif

endmodule
