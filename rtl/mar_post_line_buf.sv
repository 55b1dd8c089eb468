module mar_post_line_buf
  import mar_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    parameter int unsigned DEPTH = 32,
    localparam int unsigned Dim = CFG.ARRAY_DIM,
    localparam int unsigned RowLines = (Dim * ACC_W / 8 + LINE_BYTES - 1) / LINE_BYTES,
    localparam int unsigned LinesW = $clog2(RowLines + 1),
    localparam int unsigned CountW = $clog2(DEPTH + RowLines + 1)
) (
    input logic clk,
    input logic rst_n,

    // kept rows leaving the pipelines
    input logic                         row_valid,
    input logic                         row_wide,
    input logic [LinesW-1:0]            row_lines,
    input logic [   Dim-1:0][ACC_W-1:0] row_data,

    // lines in row order, 1-byte rows unshifted
    output logic              line_valid,
    input  logic              line_pop,
    output logic [LINE_W-1:0] line_data,

    output logic [CountW-1:0] count
);

  localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned StoredW = $clog2(DEPTH + 1);
  localparam int unsigned LineWords = LINE_W / ACC_W;
  localparam int unsigned HeldLines = (RowLines > 1) ? RowLines - 1 : 1;
  localparam int unsigned HeldSelW = (HeldLines > 1) ? $clog2(HeldLines) : 1;
  localparam int unsigned StageDepth = 3;
  localparam int unsigned StagePtrW = $clog2(StageDepth);
  localparam int unsigned StagedW = $clog2(StageDepth + 1);

  function automatic logic [LINE_W-1:0] row_line(logic [Dim-1:0][ACC_W-1:0] data, logic wide,
                                                 int unsigned line);
    logic [LINE_W-1:0] packed_line;
    packed_line = '0;
    if (wide) begin
      for (int w = 0; w < LineWords; w++) begin
        if (line * LineWords + w < Dim) packed_line[ACC_W*w+:ACC_W] = data[line*LineWords+w];
      end
    end else begin
      for (int j = 0; j < Dim; j++) packed_line[8*j+:8] = data[j][7:0];
    end
    return packed_line;
  endfunction

  function automatic logic [AddrW-1:0] next_addr(logic [AddrW-1:0] addr);
    return (addr == AddrW'(DEPTH - 1)) ? '0 : addr + 1'b1;
  endfunction

  function automatic logic [StagePtrW-1:0] next_slot(logic [StagePtrW-1:0] slot);
    return (slot == StagePtrW'(StageDepth - 1)) ? '0 : slot + 1'b1;
  endfunction

  // lines 1 and up of a 4-byte row, written one per cycle after line 0
  logic [    LinesW-1:0]             left_q;
  logic [  HeldSelW-1:0]             held_sel_q;
  logic [    LINE_W-1:0]             held_line;
  logic                              push_valid;
  logic [    LINE_W-1:0]             push_data;

  // line store
  logic [     AddrW-1:0]             wr_addr_q;
  logic [     AddrW-1:0]             rd_addr_q;
  logic [   StoredW-1:0]             stored_q;
  logic                              read_q;
  logic                              bypass;
  logic                              ram_wr;
  logic                              ram_rd;
  logic [    LINE_W-1:0]             ram_data;

  // output stage
  logic [StageDepth-1:0][LINE_W-1:0] stage_q;
  logic [ StagePtrW-1:0]             stage_head_q;
  logic [ StagePtrW-1:0]             stage_tail_q;
  logic [   StagedW-1:0]             staged_q;
  logic [ StagePtrW-1:0]             bypass_slot;
  logic                              stage_room;

  // row to lines
  assign push_valid = row_valid || (left_q != '0);
  assign push_data  = row_valid ? row_line(row_data, row_wide, 0) : held_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_q     <= '0;
      held_sel_q <= '0;
    end else if (row_valid) begin
      left_q     <= row_wide ? row_lines - 1'b1 : '0;
      held_sel_q <= '0;
    end else if (left_q != '0) begin
      left_q     <= left_q - 1'b1;
      held_sel_q <= held_sel_q + 1'b1;
    end
  end

  if (RowLines > 1) begin : g_held
    logic [HeldLines-1:0][LINE_W-1:0] held_q;

    always_ff @(posedge clk) begin
      if (row_valid && row_wide) begin
        for (int l = 1; l < RowLines; l++) held_q[l-1] <= row_line(row_data, 1'b1, l);
      end
    end

    assign held_line = held_q[held_sel_q];
  end else begin : g_no_held
    assign held_line = '0;
  end

  // Reads and bypasses are decided without the writer's pop, so the macro enables do not wait
  // for the write port handshake. The third stage register keeps one line per cycle moving.
  assign stage_room = (32'(staged_q) + 32'(read_q)) < StageDepth;
  assign bypass     = push_valid && (stored_q == '0) && stage_room;
  assign ram_wr     = push_valid && !bypass;
  assign ram_rd     = (stored_q != '0) && stage_room;

  mar_ram_1r1w #(
      .WIDTH(LINE_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_wr),
      .wr_addr(wr_addr_q),
      .wr_data(push_data),
      .rd_en  (ram_rd),
      .rd_addr(rd_addr_q),
      .rd_data(ram_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_addr_q <= '0;
      rd_addr_q <= '0;
      stored_q  <= '0;
      read_q    <= 1'b0;
    end else begin
      if (ram_wr) wr_addr_q <= next_addr(wr_addr_q);
      if (ram_rd) rd_addr_q <= next_addr(rd_addr_q);
      stored_q <= stored_q + StoredW'(ram_wr) - StoredW'(ram_rd);
      read_q   <= ram_rd;
    end
  end

  // output stage, read data ahead of a bypassed line of the same cycle
  assign bypass_slot = read_q ? next_slot(stage_tail_q) : stage_tail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_head_q <= '0;
      stage_tail_q <= '0;
      staged_q     <= '0;
    end else begin
      if (line_pop) stage_head_q <= next_slot(stage_head_q);
      if (read_q && bypass) stage_tail_q <= next_slot(next_slot(stage_tail_q));
      else if (read_q || bypass) stage_tail_q <= next_slot(stage_tail_q);
      staged_q <= staged_q + StagedW'(read_q) + StagedW'(bypass) - StagedW'(line_pop);
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < StageDepth; s++) begin
      if (read_q && stage_tail_q == StagePtrW'(s)) stage_q[s] <= ram_data;
      else if (bypass && bypass_slot == StagePtrW'(s)) stage_q[s] <= push_data;
    end
  end

  assign line_valid = staged_q != '0;
  assign line_data = stage_q[stage_head_q];
  assign count = CountW'(stored_q) + CountW'(read_q) + CountW'(staged_q) + CountW'(left_q);

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) row_valid |-> left_q == '0);
  assert property (@(posedge clk) disable iff (!rst_n) row_valid && row_wide |-> row_lines != '0);
  assert property (@(posedge clk) disable iff (!rst_n) 32'(left_q) < RowLines);
  assert property (@(posedge clk) disable iff (!rst_n) ram_wr |-> 32'(stored_q) < DEPTH);
  assert property (@(posedge clk) disable iff (!rst_n) ram_wr && ram_rd |-> wr_addr_q != rd_addr_q);
  assert property (@(posedge clk) disable iff (!rst_n) 32'(staged_q) <= StageDepth);
  assert property (@(posedge clk) disable iff (!rst_n) line_pop |-> line_valid);
`endif

endmodule
