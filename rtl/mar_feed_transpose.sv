module mar_feed_transpose
  import mar_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    localparam int unsigned Dim = CFG.ARRAY_DIM,
    localparam int unsigned Ports = 2,
    localparam int unsigned KBlock = LINE_BYTES,
    localparam int unsigned SlotW = $clog2(KBlock),
    localparam int unsigned Buffers = 3,
    localparam int unsigned BufferW = $clog2(Buffers)
) (
    input logic clk,
    input logic rst_n,

    // block allocation
    input  logic                        alloc_valid,
    output logic                        alloc_ready,
    output logic       [   BufferW-1:0] alloc_buffer,
    input  logic                        alloc_kmajor,
    input  logic       [     SlotW-1:0] alloc_last_col,
    input  logic                        alloc_pad,
    input  logic       [TILE_CNT_W-1:0] alloc_count,
    input  logic                        alloc_first,
    input  logic                        alloc_last,
    input  mar_mode_e                   alloc_mode,
    input  mar_fmt_e                    alloc_fmt,
    input  mar_shape_e                  alloc_shape,

    // line writes
    input logic [Ports-1:0]              wr_valid,
    input logic [Ports-1:0][BufferW-1:0] wr_buffer,
    input logic [Ports-1:0][  SlotW-1:0] wr_slot,
    input logic [Ports-1:0][        1:0] wr_nibbles,
    input logic [Ports-1:0]              wr_unpack,
    input logic [Ports-1:0]              wr_upper,
    input logic [Ports-1:0][ LINE_W-1:0] wr_data,

    // one k-step per pop
    output logic                             head_valid,
    input  logic                             head_pop,
    output logic       [       Dim-1:0][7:0] head_data,
    output logic                             head_first,
    output logic                             head_last,
    output logic                             head_pad,
    output logic       [TILE_CNT_W-1:0]      head_count,
    output mar_mode_e                        head_mode,
    output mar_fmt_e                         head_fmt,
    output mar_shape_e                       head_shape,

    // releases every buffer at a flush
    input logic clear,

    output logic busy
);

  localparam int unsigned HalfLine = LINE_BYTES / 2;

  // operand storage, one line per slot
  logic       [LINE_BYTES-1:0][           7:0]      stored         [Buffers] [KBlock];
  logic       [     Ports-1:0][LINE_BYTES-1:0][7:0] wr_line;

  // per-buffer block state, with the high nibbles of a pair block written on their own
  logic       [   Buffers-1:0]                      held_q;
  logic       [   Buffers-1:0][    KBlock-1:0]      written_q;
  logic       [   Buffers-1:0][    KBlock-1:0]      written_high_q;
  logic       [   Buffers-1:0]                      pad_q;
  logic       [   Buffers-1:0][    KBlock-1:0]      need_q;
  logic       [   Buffers-1:0]                      kmajor_q;
  logic       [   Buffers-1:0][     SlotW-1:0]      last_col_q;
  logic       [   Buffers-1:0][TILE_CNT_W-1:0]      count_q;
  logic       [   Buffers-1:0]                      first_q;
  logic       [   Buffers-1:0]                      last_q;
  mar_mode_e                                        mode_q         [Buffers];
  mar_fmt_e                                         fmt_q          [Buffers];
  mar_shape_e                                       shape_q        [Buffers];

  logic       [   BufferW-1:0]                      wr_ptr_q;
  logic       [   BufferW-1:0]                      rd_ptr_q;
  logic       [     SlotW-1:0]                      col_q;
  logic                                             rows_complete;
  logic                                             block_end;
  logic                                             slot_written;

  // allocation
  assign alloc_ready = !held_q[wr_ptr_q];
  assign alloc_buffer = wr_ptr_q;

  // stream side
  assign rows_complete = &(written_q[rd_ptr_q] | ~need_q[rd_ptr_q]);
  assign slot_written = written_q[rd_ptr_q][col_q] && (written_high_q[rd_ptr_q][col_q] || head_pad);
  assign head_valid = held_q[rd_ptr_q] && (kmajor_q[rd_ptr_q] ? rows_complete : slot_written);
  assign head_first = first_q[rd_ptr_q] && (col_q == '0);
  assign block_end = col_q == last_col_q[rd_ptr_q];
  assign head_last = last_q[rd_ptr_q] && block_end;
  assign head_pad = pad_q[rd_ptr_q] && block_end;
  assign head_count = count_q[rd_ptr_q];
  assign head_mode = mode_q[rd_ptr_q];
  assign head_fmt = fmt_q[rd_ptr_q];
  assign head_shape = shape_q[rd_ptr_q];

  // k-major blocks read column k of every row, the others read row k
  for (genvar i = 0; i < Dim; i++) begin : g_head
    assign head_data[i] = kmajor_q[rd_ptr_q] ? stored[rd_ptr_q][i][col_q]
                                             : stored[rd_ptr_q][col_q][i];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q         <= '0;
      written_q      <= '0;
      written_high_q <= '0;
      pad_q          <= '0;
      need_q         <= '0;
      kmajor_q       <= '0;
      last_col_q     <= '0;
      count_q        <= '0;
      first_q        <= '0;
      last_q         <= '0;
      mode_q         <= '{default: MODE_I8I8};
      fmt_q          <= '{default: FMT_INT8};
      shape_q        <= '{default: SHAPE_FULL};
      wr_ptr_q       <= '0;
      rd_ptr_q       <= '0;
      col_q          <= '0;
    end else begin
      if (alloc_valid && alloc_ready) begin
        held_q[wr_ptr_q]         <= 1'b1;
        written_q[wr_ptr_q]      <= '0;
        written_high_q[wr_ptr_q] <= '0;
        pad_q[wr_ptr_q]          <= alloc_pad;
        kmajor_q[wr_ptr_q]       <= alloc_kmajor;
        last_col_q[wr_ptr_q]     <= alloc_last_col;
        count_q[wr_ptr_q]        <= alloc_count;
        first_q[wr_ptr_q]        <= alloc_first;
        last_q[wr_ptr_q]         <= alloc_last;
        mode_q[wr_ptr_q]         <= alloc_mode;
        fmt_q[wr_ptr_q]          <= alloc_fmt;
        shape_q[wr_ptr_q]        <= alloc_shape;
        for (int s = 0; s < KBlock; s++) begin
          need_q[wr_ptr_q][s] <= TILE_CNT_W'(s) < alloc_count;
        end
        wr_ptr_q <= (wr_ptr_q == BufferW'(Buffers - 1)) ? '0 : wr_ptr_q + BufferW'(1);
      end

      for (int p = 0; p < Ports; p++) begin
        if (wr_valid[p] && wr_nibbles[p][0]) written_q[wr_buffer[p]][wr_slot[p]] <= 1'b1;
        if (wr_valid[p] && wr_nibbles[p][1]) written_high_q[wr_buffer[p]][wr_slot[p]] <= 1'b1;
      end

      if (head_pop) begin
        if (block_end) begin
          held_q[rd_ptr_q] <= 1'b0;
          rd_ptr_q         <= (rd_ptr_q == BufferW'(Buffers - 1)) ? '0 : rd_ptr_q + BufferW'(1);
          col_q            <= '0;
        end else begin
          col_q <= col_q + SlotW'(1);
        end
      end

      if (clear) begin
        held_q   <= '0;
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
        col_q    <= '0;
      end
    end
  end

  // INT4 unpacking, byte c takes element c of the line or of its upper half in both nibbles
  for (genvar p = 0; p < Ports; p++) begin : g_unpack
    for (genvar c = 0; c < LINE_BYTES; c++) begin : g_byte
      logic [3:0] low_source;
      logic [3:0] high_source;
      logic [3:0] element;

      assign low_source    = wr_data[p][4*c+:4];
      assign high_source   = wr_data[p][8*HalfLine+4*c+:4];
      assign element       = wr_upper[p] ? high_source : low_source;
      assign wr_line[p][c] = wr_unpack[p] ? {element, element} : wr_data[p][8*c+:8];
    end
  end

  // slot writes, where the two ports can fill the two nibbles of one pair slot together
  for (genvar b = 0; b < Buffers; b++) begin : g_buffer
    for (genvar s = 0; s < KBlock; s++) begin : g_slot
      logic [     Ports-1:0]      hit;
      logic [     Ports-1:0]      low_hit;
      logic [     Ports-1:0]      high_hit;
      logic [LINE_BYTES-1:0][7:0] slot_q;

      for (genvar p = 0; p < Ports; p++) begin : g_hit
        assign hit[p] = wr_valid[p] && (wr_buffer[p] == BufferW'(b)) && (wr_slot[p] == SlotW'(s));
        assign low_hit[p] = hit[p] && wr_nibbles[p][0];
        assign high_hit[p] = hit[p] && wr_nibbles[p][1];
      end

      always_ff @(posedge clk) begin
        for (int c = 0; c < LINE_BYTES; c++) begin
          if (|low_hit) slot_q[c][3:0] <= low_hit[1] ? wr_line[1][c][3:0] : wr_line[0][c][3:0];
          if (|high_hit) slot_q[c][7:4] <= high_hit[1] ? wr_line[1][c][7:4] : wr_line[0][c][7:4];
        end
      end

      assign stored[b][s] = slot_q;
    end
  end

  assign busy = |held_q;

`ifndef SYNTHESIS
  initial assert (Dim <= KBlock);

  for (genvar p = 0; p < Ports; p++) begin : g_write_sva
    assert property (@(posedge clk) disable iff (!rst_n) wr_valid[p] |-> held_q[wr_buffer[p]]);
    assert property (@(posedge clk) disable iff (!rst_n) wr_valid[p] |-> wr_nibbles[p] != '0);
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_valid[p] && wr_nibbles[p][0] |-> !written_q[wr_buffer[p]][wr_slot[p]]);
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_valid[p] && wr_nibbles[p][1] |-> !written_high_q[wr_buffer[p]][wr_slot[p]]);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      &wr_valid |-> wr_buffer[0] != wr_buffer[1] || wr_slot[0] != wr_slot[1]
      || (wr_nibbles[0] & wr_nibbles[1]) == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && alloc_ready && alloc_pad |-> alloc_last && alloc_mode == MODE_I4I4);
  assert property (@(posedge clk) disable iff (!rst_n) head_pop |-> head_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
      clear |-> !head_pop && !(alloc_valid && alloc_ready) && wr_valid == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      held_q[rd_ptr_q] |-> col_q <= last_col_q[rd_ptr_q]);
`endif

endmodule
