module mar_post_write
  import mar_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    parameter type spad_req_t = mar_spad_req_t,
    localparam int unsigned Dim = CFG.ARRAY_DIM,
    localparam int unsigned RowLines = (Dim * ACC_W / 8 + LINE_BYTES - 1) / LINE_BYTES,
    localparam int unsigned LinesW = $clog2(RowLines + 1),
    localparam int unsigned OffsetW = $clog2(LINE_BYTES)
) (
    input logic clk,
    input logic rst_n,

    // head of the row buffer
    input  logic                         row_valid,
    output logic                         row_pop,
    input  logic                         row_keep,
    input  logic                         row_last,
    input  logic                         row_wide,
    input  logic                         row_merge,
    input  logic                         row_narrow,
    input  logic                         row_spill,
    input  logic           [ LinesW-1:0] row_lines,
    input  logic           [OffsetW-1:0] row_offset,
    input  mar_spad_addr_t               row_addr,
    input  logic           [  TAG_W-1:0] row_tag,

    // lines of kept rows, 1-byte rows unshifted
    input  logic              line_valid,
    output logic              line_pop,
    input  logic [LINE_W-1:0] line_data,

    // line reads for read-modify-write
    output logic                        merge_req_valid,
    input  logic                        merge_req_grant,
    output mar_spad_addr_t              merge_req_addr,
    input  logic                        merge_rsp_valid,
    input  logic           [LINE_W-1:0] merge_rsp_data,

    // spad write port
    output logic      wr_valid,
    input  logic      wr_ready,
    output spad_req_t wr_req,

    output logic             done_valid,
    output logic [TAG_W-1:0] done_tag,
    output logic             done_spill,

    output logic busy
);

  localparam int unsigned OpDepth = 6;
  localparam int unsigned QueueDepth = OpDepth - 1;
  localparam int unsigned OpPtrW = $clog2(QueueDepth);
  localparam int unsigned OpCountW = $clog2(OpDepth + 1);
  localparam int unsigned LineSelW = (RowLines > 1) ? $clog2(RowLines) : 1;
  localparam int unsigned WordBytes = ACC_W / 8;

  typedef struct packed {
    logic               write;
    logic               merge;
    logic               wide;
    logic               narrow;
    logic               done;
    logic               spill;
    logic [TAG_W-1:0]   tag;
    logic [OffsetW-1:0] offset;
    mar_spad_addr_t     addr;
    logic [LINE_W-1:0]  data;
  } op_t;

  // bytes that a row owns, half the columns when n_valid is at most half the array
  function automatic int unsigned row_span(logic wide, logic narrow);
    return (narrow ? Dim / 2 : Dim) * (wide ? WordBytes : 1);
  endfunction

  // a merged row owns the bytes of its span at its offset
  function automatic logic [LINE_W-1:0] merge_mask(logic [OffsetW-1:0] offset, logic wide,
                                                   logic narrow);
    logic [LINE_W-1:0] span_mask;
    span_mask = '0;
    for (int b = 0; b < LINE_BYTES; b++) begin
      if (b < row_span(wide, narrow)) span_mask[8*b+:8] = 8'hff;
    end
    return span_mask << (8 * offset);
  endfunction

  op_t                 op_q             [QueueDepth];
  logic [  OpPtrW-1:0] op_wr_q;
  logic [  OpPtrW-1:0] op_rd_q;
  logic [OpCountW-1:0] queue_count_q;
  logic [OpCountW-1:0] op_count_q;
  logic [  OpPtrW-1:0] age;
  logic [LineSelW-1:0] line_q;
  logic                last_line;
  logic                line_ready;
  logic                hazard;
  logic                issue_ok;
  logic                issue;
  op_t                 op_in;
  op_t                 head_q;
  logic                head_valid_q;
  logic                head_pop;
  logic                head_load;
  logic                queue_push;
  logic                queue_pop;
  logic                merge_data_valid;
  logic [  LINE_W-1:0] merge_data;
  logic [OpCountW-1:0] merge_count;
  logic                done_valid_q;
  logic [   TAG_W-1:0] done_tag_q;
  logic                done_spill_q;

  function automatic logic [OpPtrW-1:0] next_ptr(logic [OpPtrW-1:0] ptr);
    return (ptr == OpPtrW'(QueueDepth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // row to line operations
  assign last_line = !row_keep || !row_wide || (line_q == LineSelW'(row_lines - 1'b1));

  always_comb begin
    op_in.write     = row_keep;
    op_in.merge     = row_keep && row_merge;
    op_in.wide      = row_wide;
    op_in.narrow    = row_narrow;
    op_in.done      = row_last && last_line;
    op_in.spill     = row_spill;
    op_in.tag       = row_tag;
    op_in.offset    = row_offset;
    op_in.addr.half = row_addr.half;
    op_in.addr.line = row_addr.line + SPAD_LINE_W'(line_q);
    op_in.data      = line_data << (8 * row_offset);
  end

  // a merge read waits for every queued write to its line
  always_comb begin
    hazard = head_valid_q && head_q.write && (head_q.addr == op_in.addr);
    for (int i = 0; i < QueueDepth; i++) begin
      age = (OpPtrW'(i) >= op_rd_q) ? OpPtrW'(i) - op_rd_q : OpPtrW'(i + QueueDepth) - op_rd_q;
      if (OpCountW'(age) < queue_count_q && op_q[i].write && op_q[i].addr == op_in.addr) begin
        hazard = 1'b1;
      end
    end
  end

  assign line_ready = !row_keep || line_valid;
  assign merge_req_valid = row_valid && line_ready && op_in.merge && !hazard
      && (op_count_q != OpCountW'(OpDepth));
  assign merge_req_addr = op_in.addr;
  assign issue_ok = op_in.merge ? merge_req_grant : (op_count_q != OpCountW'(OpDepth));
  assign issue = row_valid && line_ready && issue_ok;
  assign row_pop = issue && last_line;
  assign line_pop = issue && row_keep;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) line_q <= '0;
    else if (issue) line_q <= last_line ? '0 : line_q + 1'b1;
  end

  // Operation queue behind a head register. The write request leaves from the register
  // because in the engine it passes the scratchpad arbiter and a feed port's fetch within the
  // same cycle. An operation issued with the head free goes straight to the head register, so
  // the latency is that of the queue alone.
  assign wr_valid   = head_valid_q && head_q.write && (!head_q.merge || merge_data_valid);
  assign head_pop   = head_valid_q && (head_q.write ? wr_valid && wr_ready : 1'b1);
  assign head_load  = !head_valid_q || head_pop;
  assign queue_pop  = head_load && (queue_count_q != '0);
  assign queue_push = issue && !(head_load && (queue_count_q == '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_wr_q       <= '0;
      op_rd_q       <= '0;
      queue_count_q <= '0;
      op_count_q    <= '0;
      head_valid_q  <= 1'b0;
    end else begin
      if (queue_push) op_wr_q <= next_ptr(op_wr_q);
      if (queue_pop) op_rd_q <= next_ptr(op_rd_q);
      queue_count_q <= queue_count_q + OpCountW'(queue_push) - OpCountW'(queue_pop);
      op_count_q    <= op_count_q + OpCountW'(issue) - OpCountW'(head_pop);
      if (head_load) head_valid_q <= queue_pop || issue;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_push) op_q[op_wr_q] <= op_in;
    if (queue_pop) head_q <= op_q[op_rd_q];
    else if (head_load && issue) head_q <= op_in;
  end

  // old line contents, in the order of the merge reads
  mar_fifo #(
      .data_t(logic [LINE_W-1:0]),
      .DEPTH (OpDepth)
  ) u_merge_data (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(merge_rsp_valid),
      /* verilator lint_off PINCONNECTEMPTY */
      // a merge read is issued only with a queue entry, so the data always has room
      .push_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .push_data (merge_rsp_data),
      .pop_valid (merge_data_valid),
      .pop_ready (head_pop && head_q.merge),
      .pop_data  (merge_data),
      .count     (merge_count)
  );

  assign wr_req.we = 1'b1;
  assign wr_req.addr = head_q.addr;
  assign wr_req.wdata = head_q.merge ? (merge_data & ~merge_mask(
      head_q.offset, head_q.wide, head_q.narrow
  )) | (head_q.data & merge_mask(
      head_q.offset, head_q.wide, head_q.narrow
  )) : head_q.data;

  // done one cycle after the tile's last write is accepted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) done_valid_q <= 1'b0;
    else done_valid_q <= head_pop && head_q.done;
  end

  always_ff @(posedge clk) begin
    if (head_pop && head_q.done) begin
      done_tag_q   <= head_q.tag;
      done_spill_q <= head_q.spill;
    end
  end

  assign done_valid = done_valid_q;
  assign done_tag = done_tag_q;
  assign done_spill = done_spill_q;
  assign busy = head_valid_q || done_valid_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) merge_rsp_valid |-> merge_count < OpCountW'(OpDepth));
  assert property (@(posedge clk) disable iff (!rst_n) op_count_q <= OpCountW'(OpDepth));
  assert property (@(posedge clk) disable iff (!rst_n)
      op_count_q == queue_count_q + OpCountW'(head_valid_q));
  assert property (@(posedge clk) disable iff (!rst_n) !head_valid_q |-> queue_count_q == '0);
  assert property (@(posedge clk) disable iff (!rst_n) merge_req_grant |-> merge_req_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && row_keep && row_merge |-> row_span(
      row_wide, row_narrow
  ) < LINE_BYTES && 32'(row_offset) % row_span(
      row_wide, row_narrow
  ) == 0 && 32'(row_offset) + row_span(
      row_wide, row_narrow
  ) <= LINE_BYTES);
  assert property (@(posedge clk) disable iff (!rst_n) row_valid && !row_merge |-> row_offset == '0);
`endif

endmodule
