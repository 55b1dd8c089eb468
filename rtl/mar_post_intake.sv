module mar_post_intake
  import mar_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    parameter type tile_t = logic,
    parameter type ctrl_t = logic,
    parameter type row_t = logic,
    parameter int unsigned INT_STAGES = 6,
    parameter int unsigned FP_STAGES = 17,
    parameter int unsigned INT_RELEASE_STAGE = 4,
    parameter int unsigned FP_RELEASE_STAGE = 8,
    parameter int unsigned ROW_DEPTH = 20,
    parameter int unsigned LINE_DEPTH = 32,
    localparam int unsigned Dim = CFG.ARRAY_DIM,
    localparam int unsigned LaneSets = 2,
    localparam int unsigned VecLines = (Dim * ACC_W / 8 + LINE_BYTES - 1) / LINE_BYTES,
    localparam int unsigned LinesW = $clog2(VecLines + 1),
    localparam int unsigned LineCountW = $clog2(LINE_DEPTH + VecLines + 1)
) (
    input logic clk,
    input logic rst_n,

    // tiles from the loader
    input  logic  tile_valid,
    output logic  tile_ready,
    input  tile_t tile,

    // rows from the array
    input  logic                  drain_valid,
    output logic                  drain_ready,
    input  logic [TILE_CNT_W-1:0] drain_row,
    input  logic                  drain_last,

    // partial-sum rows
    input  logic                      psum_valid,
    output logic                      psum_pop,
    input  logic [Dim-1:0][ACC_W-1:0] psum_row,

    // row entering the lanes
    output logic                      inject_int,
    output logic                      inject_fp,
    output logic [Dim-1:0]            column_in,
    output logic [Dim-1:0][ACC_W-1:0] psum_words,

    // control of every pipeline stage
    output logic  [INT_STAGES-1:0] int_valid,
    output logic  [ FP_STAGES-1:0] fp_valid,
    output ctrl_t [ FP_STAGES-1:0] stage_ctrl,
    output logic  [  LaneSets-1:0] release_set,

    // kept row leaving a pipeline, whose data goes to the line buffer
    output logic              row_kept,
    output logic              row_fp,
    output logic              row_wide,
    output logic [LinesW-1:0] row_lines,

    // row buffer head for the writer
    output logic buf_valid,
    input  logic buf_pop,
    output row_t buf_head,

    // lines leaving the line buffer, and its fill for the credit check
    input logic                  line_pop,
    input logic [LineCountW-1:0] line_count,

    output logic busy
);

  localparam int unsigned CreditW = $clog2(ROW_DEPTH + 1);
  localparam int unsigned LineCreditW = $clog2(LINE_DEPTH + 1);
  localparam int unsigned PortWaitW = $clog2(FP_STAGES + VecLines);
  localparam int unsigned RunDepth = 2;
  localparam logic [ACC_W-1:0] FpMinusZero = 32'h8000_0000;

  logic                    run_valid;
  tile_t                   run;
  logic                    run_pop;
  logic  [ TILE_CNT_W-1:0] row_q;
  logic  [SPAD_LINE_W-1:0] row_offset_q;
  logic  [    CreditW-1:0] credit_q;
  logic  [LineCreditW-1:0] line_credit_q;
  logic  [  PortWaitW-1:0] port_wait_q;
  logic  [     LinesW-1:0] next_lines;
  logic  [     LinesW-1:0] next_slots;
  logic                    next_keep;
  logic                    next_last;
  logic                    port_free;
  logic                    accept;
  logic                    inject;
  ctrl_t                   intake_ctrl;
  logic  [ INT_STAGES-1:0] int_valid_q;
  logic  [  FP_STAGES-1:0] fp_valid_q;
  ctrl_t                   ctrl_q         [FP_STAGES];
  logic                    row_done;
  row_t                    row_out;
  logic                    buf_push_ready;
  logic  [    CreditW-1:0] buf_count;

  // tiles ready for their rows
  mar_fifo #(
      .data_t(tile_t),
      .DEPTH (RunDepth)
  ) u_run_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(tile_valid),
      .push_ready(tile_ready),
      .push_data (tile),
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
  assign port_free = 32'(port_wait_q) <= (run.fp ? FP_STAGES : INT_STAGES);

  assign drain_ready = run_valid && (((credit_q != '0) && (line_credit_q >= LineCreditW'(next_lines))
      && port_free && (!(run.psum_in && next_keep) || psum_valid)) || (!next_keep && !next_last));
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
    intake_ctrl.narrow    = run.narrow;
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

  // columns of the row and the partial sum they add
  for (genvar j = 0; j < Dim; j++) begin : g_column
    assign column_in[j]  = next_keep && (TILE_CNT_W'(j) < run.n_valid);
    assign psum_words[j] = run.psum_in ? psum_row[j] : run.fp ? FpMinusZero : '0;
  end

  // rows and lines in the pipelines plus those buffered never exceed the buffers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q      <= CreditW'(ROW_DEPTH);
      line_credit_q <= LineCreditW'(LINE_DEPTH);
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
      port_wait_q <= PortWaitW'((run.fp ? FP_STAGES : INT_STAGES) + 32'(next_slots) - 1);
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
      int_valid_q <= {int_valid_q[INT_STAGES-2:0], inject_int};
      fp_valid_q  <= {fp_valid_q[FP_STAGES-2:0], inject_fp};
    end
  end

  always_ff @(posedge clk) begin
    if (inject) ctrl_q[0] <= intake_ctrl;
    for (int s = 1; s < FP_STAGES; s++) begin
      if (fp_valid_q[s-1] || (s < INT_STAGES && int_valid_q[s-1])) ctrl_q[s] <= ctrl_q[s-1];
    end
  end

  assign int_valid = int_valid_q;
  assign fp_valid  = fp_valid_q;

  for (genvar s = 0; s < FP_STAGES; s++) begin : g_stage
    assign stage_ctrl[s] = ctrl_q[s];
  end

  for (genvar s = 0; s < LaneSets; s++) begin : g_release
    assign release_set[s] = (int_valid_q[INT_RELEASE_STAGE] && ctrl_q[INT_RELEASE_STAGE].last
        && (ctrl_q[INT_RELEASE_STAGE].set == 1'(s))) || (fp_valid_q[FP_RELEASE_STAGE]
        && ctrl_q[FP_RELEASE_STAGE].last && (ctrl_q[FP_RELEASE_STAGE].set == 1'(s)));
  end

  // row buffer
  assign row_done = int_valid_q[INT_STAGES-1] || fp_valid_q[FP_STAGES-1];
  assign row_fp = fp_valid_q[FP_STAGES-1];

  // only kept rows carry data
  assign row_kept = row_done && row_out.keep;
  assign row_wide = row_out.wide;
  assign row_lines = row_out.lines;

  always_comb begin
    if (fp_valid_q[FP_STAGES-1]) begin
      row_out.keep   = ctrl_q[FP_STAGES-1].keep;
      row_out.last   = ctrl_q[FP_STAGES-1].last;
      row_out.wide   = ctrl_q[FP_STAGES-1].wide;
      row_out.merge  = ctrl_q[FP_STAGES-1].merge;
      row_out.narrow = ctrl_q[FP_STAGES-1].narrow;
      row_out.spill  = ctrl_q[FP_STAGES-1].spill;
      row_out.lines  = ctrl_q[FP_STAGES-1].lines;
      row_out.offset = ctrl_q[FP_STAGES-1].offset;
      row_out.addr   = ctrl_q[FP_STAGES-1].addr;
      row_out.tag    = ctrl_q[FP_STAGES-1].tag;
    end else begin
      row_out.keep   = ctrl_q[INT_STAGES-1].keep;
      row_out.last   = ctrl_q[INT_STAGES-1].last;
      row_out.wide   = ctrl_q[INT_STAGES-1].wide;
      row_out.merge  = ctrl_q[INT_STAGES-1].merge;
      row_out.narrow = ctrl_q[INT_STAGES-1].narrow;
      row_out.spill  = ctrl_q[INT_STAGES-1].spill;
      row_out.lines  = ctrl_q[INT_STAGES-1].lines;
      row_out.offset = ctrl_q[INT_STAGES-1].offset;
      row_out.addr   = ctrl_q[INT_STAGES-1].addr;
      row_out.tag    = ctrl_q[INT_STAGES-1].tag;
    end
  end

  mar_fifo #(
      .data_t(row_t),
      .DEPTH (ROW_DEPTH)
  ) u_row_buf (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(row_done),
      .push_ready(buf_push_ready),
      .push_data (row_out),
      .pop_valid (buf_valid),
      .pop_ready (buf_pop),
      .pop_data  (buf_head),
      .count     (buf_count)
  );

  assign busy = run_valid || (int_valid_q != '0) || (fp_valid_q != '0) || buf_valid;

`ifndef SYNTHESIS
  int unsigned lines_in_flight;

  always_comb begin
    lines_in_flight = 0;
    for (int s = 0; s < FP_STAGES; s++) begin
      if ((fp_valid_q[s] || (s < INT_STAGES && int_valid_q[s])) && ctrl_q[s].keep)
        lines_in_flight += ctrl_q[s].wide ? 32'(ctrl_q[s].lines) : 1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      drain_valid && run_valid |-> drain_row == row_q && drain_last == next_last);
  assert property (@(posedge clk) disable iff (!rst_n) credit_q <= CreditW'(ROW_DEPTH));
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(credit_q) + 32'(buf_count) + 32'($countones(
      int_valid_q
  )) + 32'($countones(
      fp_valid_q
  )) == ROW_DEPTH);
  assert property (@(posedge clk) disable iff (!rst_n) row_done |-> buf_push_ready);
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(line_credit_q) + 32'(line_count) + lines_in_flight == LINE_DEPTH);
  assert property (@(posedge clk) disable iff (!rst_n) port_wait_q <= PortWaitW'(FP_STAGES + VecLines - 1));
  assert property (@(posedge clk) disable iff (!rst_n)
      !(int_valid_q[INT_STAGES-1] && fp_valid_q[FP_STAGES-1]));
`endif

endmodule
