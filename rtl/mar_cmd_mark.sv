module mar_cmd_mark
  import mar_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    localparam int unsigned NumCtx = CFG.NUM_CTX,
    localparam int unsigned TimeW = CFG.TIME_W
) (
    input logic clk,
    input logic rst_n,

    input logic [     TimeW-1:0] time_now,
    input logic [RING_IDX_W-1:0] prod_idx [NumCtx],
    input logic [RING_IDX_W-1:0] issue_idx[NumCtx],
    input logic [    NumCtx-1:0] issue_now,

    // time at which the descriptor after the issue index became pending
    output logic [NumCtx-1:0] pend_valid,
    output logic [ TimeW-1:0] pend_time [NumCtx]
);

  localparam int unsigned Marks = PEND_MARKS;
  localparam int unsigned MarkW = $clog2(Marks);
  localparam int unsigned CountW = $clog2(Marks + 1);
  localparam logic [CountW-1:0] MarksFull = CountW'(Marks);

  // the mark positions wrap as a power of two
  if (Marks < 2 || Marks != 2 ** MarkW) begin : g_marks_check
    $error("PEND_MARKS must be a power of two of at least 2");
  end

  typedef logic [RING_IDX_W-1:0] ring_idx_t;
  typedef logic [MarkW-1:0] mark_t;

  // One mark per producer index move: the new producer index and the time base value. The
  // descriptors from the mark before it up to that index became pending at that time.
  ring_idx_t              end_q  [NumCtx] [Marks];
  logic      [ TimeW-1:0] time_q [NumCtx] [Marks];
  mark_t                  first_q[NumCtx];
  logic      [CountW-1:0] count_q[NumCtx];
  ring_idx_t              prod_q [NumCtx];
  logic      [NumCtx-1:0] rung;
  logic      [NumCtx-1:0] passed;
  logic      [NumCtx-1:0] full;
  mark_t                  tail   [NumCtx];

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      rung[c]   = prod_idx[c] != prod_q[c];
      passed[c] = issue_now[c] && count_q[c] != '0 && end_q[c][first_q[c]] == issue_idx[c] + 1'b1;
      full[c]   = count_q[c] == MarksFull && !passed[c];
      tail[c]   = first_q[c] + mark_t'(count_q[c]);
    end
  end

  // marks
  // A move that finds every mark taken joins the newest one, and its descriptors then count as
  // pending from that mark's earlier time.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NumCtx; c++) begin
        first_q[c] <= '0;
        count_q[c] <= '0;
        prod_q[c]  <= '0;
      end
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        prod_q[c] <= prod_idx[c];
        if (passed[c]) first_q[c] <= first_q[c] + 1'b1;
        count_q[c] <= count_q[c] - CountW'(passed[c]) + CountW'(rung[c] && !full[c]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NumCtx; c++) begin
      if (rung[c] && full[c]) begin
        end_q[c][tail[c]-1'b1] <= prod_idx[c];
      end else if (rung[c]) begin
        end_q[c][tail[c]]  <= prod_idx[c];
        time_q[c][tail[c]] <= time_now;
      end
    end
  end

  // The descriptor after the issue index lies in the first mark, in the second when the first
  // ends at it, or else is rung in this cycle. The producer index meets only equality compares,
  // because its path ends at a port of the scheduler.
  logic [NumCtx-1:0] first_ends;
  logic [NumCtx-1:0] rung_two;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      first_ends[c] = end_q[c][first_q[c]] == issue_idx[c] + 1'b1;
      rung_two[c] = prod_idx[c] != issue_idx[c] + 1'b1;
      pend_valid[c] = (count_q[c] != '0 && !first_ends[c]) || count_q[c] > CountW'(1)
          || (rung[c] && (count_q[c] != '0 || rung_two[c]));
      if (count_q[c] != '0 && !first_ends[c]) pend_time[c] = time_q[c][first_q[c]];
      else if (count_q[c] > CountW'(1)) pend_time[c] = time_q[c][first_q[c]+1'b1];
      else pend_time[c] = time_now;
    end
  end

`ifndef SYNTHESIS
  // marks cover exactly the descriptors not yet issued, and the first ends past the issue index
  logic [NumCtx-1:0] cover_bad;
  logic [NumCtx-1:0] first_bad;
  logic [NumCtx-1:0] count_bad;
  logic [NumCtx-1:0] issue_bad;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      cover_bad[c] = (count_q[c] == '0) != (issue_idx[c] == prod_q[c]);
      first_bad[c] = count_q[c] != '0 && (end_q[c][first_q[c]] - issue_idx[c] == '0
          || end_q[c][first_q[c]] - issue_idx[c] > prod_q[c] - issue_idx[c]);
      count_bad[c] = 32'(count_q[c]) > Marks;
      issue_bad[c] = issue_now[c] && count_q[c] == '0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) cover_bad == '0);
  assert property (@(posedge clk) disable iff (!rst_n) first_bad == '0);
  assert property (@(posedge clk) disable iff (!rst_n) issue_bad == '0);
  assert property (@(posedge clk) disable iff (!rst_n) count_bad == '0);
`endif

endmodule
