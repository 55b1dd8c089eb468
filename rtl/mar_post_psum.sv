module mar_post_psum
  import mar_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    localparam int unsigned Dim = CFG.ARRAY_DIM,
    localparam int unsigned RowLines = (Dim * ACC_W / 8 + LINE_BYTES - 1) / LINE_BYTES,
    localparam int unsigned LinesW = $clog2(RowLines + 1),
    localparam int unsigned OffsetW = $clog2(LINE_BYTES)
) (
    input logic clk,
    input logic rst_n,

    // tiles as they are bound, in tile order
    input  logic                             bind_valid,
    output logic                             bind_ready,
    input  logic                             bind_psum_in,
    input  logic                             bind_psum_out,
    input  mar_spad_addr_t                   bind_base,
    input  logic           [SPAD_LINE_W-1:0] bind_row_lines,
    input  logic           [ TILE_CNT_W-1:0] bind_m_valid,
    input  logic           [     LinesW-1:0] bind_lines,
    input  logic           [    OffsetW-1:0] bind_offset,

    // done of a tile with psum_out, in tile order
    input logic spill_done,

    // scratchpad reads
    output logic                        req_valid,
    input  logic                        req_grant,
    output mar_spad_addr_t              req_addr,
    input  logic                        rsp_valid,
    input  logic           [LINE_W-1:0] rsp_data,

    // partial-sum rows for the intake
    output logic                      row_valid,
    input  logic                      row_pop,
    output logic [Dim-1:0][ACC_W-1:0] row_data,

    output logic busy
);

  localparam int unsigned Slots = 2;
  localparam int unsigned Spills = 4;
  localparam int unsigned SpillIdxW = $clog2(Spills);
  localparam int unsigned SpillPtrW = SpillIdxW + 1;
  localparam int unsigned JobDepth = 2;
  localparam int unsigned RangeW = SPAD_LINE_W + 1;
  localparam int unsigned LineSelW = (RowLines > 1) ? $clog2(RowLines) : 1;
  localparam int unsigned LineWords = LINE_BYTES * 8 / ACC_W;

  typedef struct packed {
    logic              half;
    logic [RangeW-1:0] first;
    logic [RangeW-1:0] limit;
  } range_t;

  typedef struct packed {
    range_t                 range;
    logic [SPAD_LINE_W-1:0] row_lines;
    logic [TILE_CNT_W-1:0]  m_valid;
    logic [LinesW-1:0]      lines;
    logic [OffsetW-1:0]     offset;
    logic [SpillPtrW-1:0]   older_end;
  } job_t;

  function automatic range_t tile_range(mar_spad_addr_t base, logic [SPAD_LINE_W-1:0] row_lines);
    range_t range;
    range.half  = base.half;
    range.first = RangeW'(base.line);
    range.limit = RangeW'(base.line) + (RangeW'(row_lines) << $clog2(Dim));
    return range;
  endfunction

  function automatic logic overlap(range_t x, range_t y);
    return (x.half == y.half) && (x.first < y.limit) && (y.first < x.limit);
  endfunction

  // spill ranges of bound tiles with psum_out, oldest at rd_ptr
  range_t                                             spill_q        [Spills];
  logic   [  SpillPtrW-1:0]                           spill_wr_q;
  logic   [  SpillPtrW-1:0]                           spill_rd_q;
  logic                                               spill_full;
  logic                                               job_push_ready;
  job_t                                               job_in;

  // job under read
  logic                                               job_valid;
  job_t                                               job;
  logic                                               job_pop;
  logic                                               hazard;
  logic   [ TILE_CNT_W-1:0]                           row_q;
  logic   [   LineSelW-1:0]                           line_q;
  logic   [SPAD_LINE_W-1:0]                           row_offset_q;
  logic                                               row_end;

  // row slots
  logic   [      Slots-1:0][RowLines-1:0][LINE_W-1:0] slot_q;
  logic   [      Slots-1:0]                           full_q;
  logic   [     LinesW-1:0]                           slot_lines_q   [ Slots];
  logic   [    OffsetW-1:0]                           slot_offset_q  [ Slots];
  logic   [   RowLines-1:0][  LINE_W-1:0]             head_row;
  logic   [      Slots-1:0]                           reserved_q;
  logic                                               issue_slot_q;
  logic                                               fill_slot_q;
  logic   [   LineSelW-1:0]                           fill_line_q;
  logic                                               head_slot_q;

  // binding
  assign spill_full = (spill_wr_q - spill_rd_q) == SpillPtrW'(Spills);
  assign bind_ready = !(bind_psum_out && spill_full) && !(bind_psum_in && !job_push_ready);

  always_comb begin
    job_in.range     = tile_range(bind_base, bind_row_lines);
    job_in.row_lines = bind_row_lines;
    job_in.m_valid   = bind_m_valid;
    job_in.lines     = bind_lines;
    job_in.offset    = bind_offset;
    job_in.older_end = spill_wr_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spill_wr_q <= '0;
      spill_rd_q <= '0;
    end else begin
      if (bind_valid && bind_ready && bind_psum_out) spill_wr_q <= spill_wr_q + 1'b1;
      if (spill_done) spill_rd_q <= spill_rd_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (bind_valid && bind_ready && bind_psum_out) begin
      spill_q[spill_wr_q[SpillIdxW-1:0]] <= tile_range(bind_base, bind_row_lines);
    end
  end

  mar_fifo #(
      .data_t(job_t),
      .DEPTH (JobDepth)
  ) u_jobs (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(bind_valid && bind_ready && bind_psum_in),
      .push_ready(job_push_ready),
      .push_data (job_in),
      .pop_valid (job_valid),
      .pop_ready (job_pop),
      .pop_data  (job),
      /* verilator lint_off PINCONNECTEMPTY */
      // only the valid of the job queue is needed
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // a job waits for older spills into its range to be written
  always_comb begin
    hazard = 1'b0;
    for (int i = 0; i < Spills; i++) begin
      if (SpillPtrW'(i) < job.older_end - spill_rd_q && overlap(
              spill_q[SpillIdxW'(spill_rd_q+SpillPtrW'(i))], job.range
          )) begin
        hazard = 1'b1;
      end
    end
  end

  // read requests, one row into a free slot at a time
  assign req_valid = job_valid && !hazard && (line_q != '0 || !reserved_q[issue_slot_q]);
  assign req_addr.half = job.range.half;
  assign req_addr.line = SPAD_LINE_W'(job.range.first) + row_offset_q + SPAD_LINE_W'(line_q);
  assign row_end = line_q == LineSelW'(job.lines - 1'b1);
  assign job_pop = req_grant && row_end && (row_q == job.m_valid - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_q        <= '0;
      line_q       <= '0;
      row_offset_q <= '0;
      issue_slot_q <= 1'b0;
    end else if (req_grant) begin
      line_q <= row_end ? '0 : line_q + 1'b1;
      if (row_end) begin
        issue_slot_q <= !issue_slot_q;
        row_q        <= job_pop ? '0 : row_q + 1'b1;
        row_offset_q <= job_pop ? '0 : row_offset_q + job.row_lines;
      end
    end
  end

  // slots fill in order from the responses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q  <= '0;
      full_q      <= '0;
      fill_slot_q <= 1'b0;
      fill_line_q <= '0;
      head_slot_q <= 1'b0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (req_grant && line_q == '0 && issue_slot_q == 1'(s)) reserved_q[s] <= 1'b1;
        else if (row_pop && head_slot_q == 1'(s)) reserved_q[s] <= 1'b0;
        if (rsp_valid && fill_slot_q == 1'(s) && fill_line_q == LineSelW'(slot_lines_q[s] - 1'b1))
          full_q[s] <= 1'b1;
        else if (row_pop && head_slot_q == 1'(s)) full_q[s] <= 1'b0;
      end
      if (rsp_valid) begin
        if (fill_line_q == LineSelW'(slot_lines_q[fill_slot_q] - 1'b1)) begin
          fill_line_q <= '0;
          fill_slot_q <= !fill_slot_q;
        end else begin
          fill_line_q <= fill_line_q + 1'b1;
        end
      end
      if (row_pop) head_slot_q <= !head_slot_q;
    end
  end

  always_ff @(posedge clk) begin
    if (req_grant && line_q == '0) begin
      slot_lines_q[issue_slot_q]  <= job.lines;
      slot_offset_q[issue_slot_q] <= job.offset;
    end
    if (rsp_valid) slot_q[fill_slot_q][fill_line_q] <= rsp_data;
  end

  // the row's words start at the tile's byte offset in its first line
  assign head_row = slot_q[head_slot_q] >> (8 * slot_offset_q[head_slot_q]);

  for (genvar j = 0; j < Dim; j++) begin : g_word
    assign row_data[j] = head_row[j/LineWords][ACC_W*(j%LineWords)+:ACC_W];
  end

  assign row_valid = full_q[head_slot_q];
  assign busy = job_valid || (reserved_q != '0) || (spill_wr_q != spill_rd_q);

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) row_pop |-> row_valid);
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> reserved_q[fill_slot_q]);
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> !full_q[fill_slot_q]);
  assert property (@(posedge clk) disable iff (!rst_n) spill_done |-> spill_wr_q != spill_rd_q);
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid |-> job.older_end - spill_rd_q <= SpillPtrW'(Spills));
  assert property (@(posedge clk) disable iff (!rst_n)
      bind_valid && bind_psum_in |-> bind_lines != '0 && bind_m_valid != '0);
`endif

endmodule
