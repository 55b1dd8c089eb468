module mar_seq_setup
  import mar_pkg::*;
  import mar_seq_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL
) (
    input logic clk,
    input logic rst_n,

    // job state
    input logic      idle,
    input logic      enter,
    input logic      active,
    input mar_gemm_t job,

    output logic           start,
    output mar_seq_const_t constants,
    output mar_seq_start_t first
);

  localparam int unsigned Dim = CFG.ARRAY_DIM;
  localparam int unsigned DimLog2 = $clog2(Dim);
  localparam int unsigned LineLog2 = $clog2(LINE_BYTES);
  localparam int unsigned ShiftW = $clog2(DimLog2 + 1);
  // constants, then two rounds of serial multiplies, the second only for a resume
  localparam int unsigned MulLoad1 = 3;
  localparam int unsigned MulLoad2 = MulLoad1 + DIM_W + 1;
  localparam int unsigned SetupCycles = MulLoad2;
  localparam int unsigned ResumeCycles = MulLoad2 + DIM_W + 1;
  localparam int unsigned SetupW = $clog2(ResumeCycles + 1);
  localparam int unsigned DivW = BLOCK_W + 1;
  localparam int unsigned Muls = 5;

  logic        [     SetupW-1:0] count_q;
  logic                          resuming;

  // window totals are checked by mar_cmd before the job arrives
  /* verilator lint_off UNUSEDSIGNAL */
  mar_layout_t                   layout_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [     ShiftW-1:0] row_shift_q;
  logic        [     ShiftW-1:0] col_shift_q;
  logic        [ TILE_CNT_W-1:0] tile_rows_q;
  logic        [ TILE_CNT_W-1:0] tile_cols_q;
  logic        [            1:0] out_shift_q;
  logic        [      QUADS-1:0] quad_need_q;
  mar_mode_e                     mode_q;
  logic        [      DIM_W-1:0] mb_rows_q;
  logic        [      DIM_W-1:0] nb_cols_q;
  logic        [SPAD_LINE_W-1:0] kc_lines;
  logic        [SPAD_LINE_W-1:0] out_row_lines;
  logic        [SPAD_LINE_W-1:0] a_strip_q;
  logic        [SPAD_LINE_W-1:0] b_strip_q;
  logic        [SPAD_LINE_W-1:0] out_m_step_q;
  logic        [            7:0] out_n_bytes_q;
  logic        [SPAD_LINE_W-1:0] psum_row_lines;
  logic        [SPAD_LINE_W-1:0] psum_m_step_q;
  logic        [            7:0] vec_n_bytes_q;
  logic                          a_int4_q;
  logic                          b_int4_q;
  logic        [     ADDR_W-1:0] a_step_q;
  logic        [     ADDR_W-1:0] b_step_q;
  logic        [     ADDR_W-1:0] c_step_q;
  logic        [     ADDR_W-1:0] c_col_step_q;
  logic        [     ADDR_W-1:0] vec_ext_step_q;
  logic        [SPAD_LINE_W-1:0] a1_line_q;
  logic        [SPAD_LINE_W-1:0] out0_line_q;
  logic        [SPAD_LINE_W-1:0] out1_line_q;
  logic        [SPAD_LINE_W-1:0] bias_line_q;
  logic        [SPAD_LINE_W-1:0] scale_line_q;
  logic        [SPAD_LINE_W-1:0] psum_line_q;
  logic        [      DIM_W-1:0] m_tiles_q;

  // serial multiplies
  logic                          mul_clear;
  logic                          mul_load1;
  logic                          mul_step1;
  logic                          mul_load2;
  logic                          mul_step2;
  logic        [      DIM_W-1:0] mul1_a         [Muls];
  logic        [     ADDR_W-1:0] mul1_b         [Muls];
  logic        [      DIM_W-1:0] mul1_shift_q   [Muls];
  logic        [     ADDR_W-1:0] mul1_q         [Muls];
  logic        [      DIM_W-1:0] mul2_a         [Muls];
  logic        [     ADDR_W-1:0] mul2_b         [Muls];
  logic        [      DIM_W-1:0] mul2_shift_q   [Muls];
  logic        [     ADDR_W-1:0] mul2_q         [Muls];

  // resume point and the offsets it implies
  logic        [      DIM_W-1:0] m0;
  logic        [      DIM_W-1:0] n0;
  logic        [      DIM_W-1:0] k0;
  logic        [     ADDR_W-1:0] a_row_off;
  logic        [     ADDR_W-1:0] b_row_off;
  logic        [     ADDR_W-1:0] c_row_off;
  logic        [    BLOCK_W-1:0] div_rem_q;
  logic        [      DIM_W-1:0] div_dividend_q;
  logic                          div_trial;
  logic        [       DivW-1:0] div_shifted;
  logic                          mblocks_odd_q;

  // setup cycles
  assign resuming = job.resume.valid;
  assign start = active && (count_q == (resuming ? SetupW'(ResumeCycles) : SetupW'(SetupCycles)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) count_q <= '0;
    else if (enter) count_q <= '0;
    else if (active) count_q <= count_q + 1'b1;
  end


  // job constants settle over the setup cycles
  always_ff @(posedge clk) begin
    if (active) begin
      layout_q <= mar_gemm_layout(job, Dim);
      row_shift_q <= (job.shape == SHAPE_FULL) ? ShiftW'(DimLog2) : ShiftW'(DimLog2 - 1);
      col_shift_q <= (job.shape == SHAPE_QUARTER) ? ShiftW'(DimLog2 - 1) : ShiftW'(DimLog2);
      out_shift_q <= 2'(out_bytes_log2(job.fmt_out));
      quad_need_q <= mar_shape_quads(job.shape);
      case ({
        job.fmt_a, job.fmt_b
      })
        {FMT_INT8, FMT_INT8} : mode_q <= MODE_I8I8;
        {FMT_INT8, FMT_INT4} : mode_q <= MODE_I8I4;
        {FMT_INT4, FMT_INT4} : mode_q <= MODE_I4I4;
        default: mode_q <= MODE_FP8;
      endcase

      m_tiles_q <= (job.m + DIM_W'(tile_rows_q) - 1'b1) >> row_shift_q;
      a_int4_q <= (job.fmt_a == FMT_INT4);
      b_int4_q <= (job.fmt_b == FMT_INT4);

      tile_rows_q <= TILE_CNT_W'(1) << row_shift_q;
      tile_cols_q <= TILE_CNT_W'(1) << col_shift_q;
      mb_rows_q <= DIM_W'(job.mb) << row_shift_q;
      nb_cols_q <= DIM_W'(job.nb) << col_shift_q;
      // An A strip stored one row per k takes a line per k, whatever the tile width. The B
      // strips of such a panel are interleaved, strip s at line s of every group of Nb lines.
      a_strip_q <= job.trans_a ? kc_lines << LineLog2 : kc_lines << row_shift_q;
      b_strip_q <= job.trans_b ? kc_lines << col_shift_q : SPAD_LINE_W'(1);
      out_m_step_q <= out_row_lines << row_shift_q;
      out_n_bytes_q <= 8'(DIM_W'(tile_cols_q) << out_shift_q);
      vec_n_bytes_q <= 8'(DIM_W'(tile_cols_q) << 2);
      psum_m_step_q <= psum_row_lines << row_shift_q;
      a_step_q <= job.trans_a ? ADDR_W'(tile_rows_q) >> a_int4_q
                                : ADDR_W'(job.a_stride) << row_shift_q;
      b_step_q <= job.trans_b ? ADDR_W'(job.b_stride) << col_shift_q
                                : ADDR_W'(tile_cols_q) >> b_int4_q;
      c_step_q <= ADDR_W'(job.c_stride) << row_shift_q;
      c_col_step_q <= ADDR_W'(nb_cols_q) << out_shift_q;
      vec_ext_step_q <= ADDR_W'(nb_cols_q) << 2;

      // window regions in layout order
      a1_line_q <= job.win_base + SPAD_LINE_W'(layout_q.a_half_lines);
      out0_line_q <= a1_line_q + SPAD_LINE_W'(layout_q.a_half_lines);
      out1_line_q <= out0_line_q + SPAD_LINE_W'(layout_q.out_half_lines);
      bias_line_q <= out1_line_q + SPAD_LINE_W'(layout_q.out_half_lines);
      scale_line_q <= bias_line_q + SPAD_LINE_W'(layout_q.vec_lines);
      psum_line_q <= scale_line_q + SPAD_LINE_W'(layout_q.vec_lines);
    end
  end

  // resume point, zero for a fresh job
  assign first.nblk = resuming ? job.resume.n_block : '0;
  assign first.mblk = resuming ? job.resume.m_block : '0;
  assign first.kc = resuming ? job.resume.k_chunk : '0;
  assign first.mt = resuming ? job.resume.m_tile : '0;
  assign first.nt = resuming ? job.resume.n_tile : '0;
  assign first.tiles = resuming ? job.resume.tile : '0;

  // two banks of multiplies, one bit of the first operand per setup cycle
  assign mul_clear = idle;
  assign mul_load1 = active && (count_q == SetupW'(MulLoad1));
  assign mul_step1 = active && (count_q > SetupW'(MulLoad1)) && (count_q < SetupW'(MulLoad2));
  assign mul_load2 = active && (count_q == SetupW'(MulLoad2));
  assign mul_step2 = active && (count_q > SetupW'(MulLoad2));

  always_comb begin
    mul1_a[0] = layout_q.kc_eff;
    mul1_b[0] = ADDR_W'(job.a_stride);
    mul1_a[1] = layout_q.kc_eff;
    mul1_b[1] = ADDR_W'(job.b_stride);
    mul1_a[2] = first.mblk;
    mul1_b[2] = ADDR_W'(mb_rows_q);
    mul1_a[3] = first.nblk;
    mul1_b[3] = ADDR_W'(nb_cols_q);
    mul1_a[4] = first.kc;
    mul1_b[4] = ADDR_W'(layout_q.kc_eff);

    mul2_a[0] = m0;
    mul2_b[0] = ADDR_W'(job.a_stride);
    mul2_a[1] = n0;
    mul2_b[1] = ADDR_W'(job.b_stride);
    mul2_a[2] = m0;
    mul2_b[2] = ADDR_W'(job.c_stride);
    mul2_a[3] = job.trans_a ? k0 : '0;
    mul2_b[3] = ADDR_W'(job.a_stride);
    mul2_a[4] = job.trans_b ? '0 : k0;
    mul2_b[4] = ADDR_W'(job.b_stride);
  end

  // shift and add, products wrap at the address width
  always_ff @(posedge clk) begin
    for (int i = 0; i < Muls; i++) begin
      if (mul_clear || mul_load1) begin
        mul1_shift_q[i] <= mul1_a[i];
        mul1_q[i] <= '0;
      end else if (mul_step1) begin
        mul1_shift_q[i] <= mul1_shift_q[i] << 1;
        mul1_q[i] <= (mul1_q[i] << 1) + (mul1_shift_q[i][DIM_W-1] ? mul1_b[i] : '0);
      end
      if (mul_clear || mul_load2) begin
        mul2_shift_q[i] <= mul2_a[i];
        mul2_q[i] <= '0;
      end else if (mul_step2) begin
        mul2_shift_q[i] <= mul2_shift_q[i] << 1;
        mul2_q[i] <= (mul2_q[i] << 1) + (mul2_shift_q[i][DIM_W-1] ? mul2_b[i] : '0);
      end
    end
  end

  assign m0 = DIM_W'(mul1_q[2]);
  assign n0 = DIM_W'(mul1_q[3]);
  assign k0 = DIM_W'(mul1_q[4]);
  assign a_row_off = mul2_q[0];
  assign b_row_off = mul2_q[1];
  assign c_row_off = mul2_q[2];
  assign first.a_kaddr = mul2_q[3];
  assign first.b_kaddr = mul2_q[4];

  // parity of the number of M blocks, ceil(M tiles / Mb), by restoring division
  assign div_shifted = {div_rem_q, div_dividend_q[DIM_W-1]};
  assign div_trial = (div_shifted >= DivW'(job.mb));

  always_ff @(posedge clk) begin
    if (mul_load1) begin
      div_rem_q <= '0;
      div_dividend_q <= m_tiles_q + DIM_W'(job.mb) - 1'b1;
      mblocks_odd_q <= 1'b0;
    end else if (mul_step1) begin
      div_rem_q <= BLOCK_W'(div_trial ? div_shifted - DivW'(job.mb) : div_shifted);
      div_dividend_q <= div_dividend_q << 1;
      mblocks_odd_q <= div_trial;
    end
  end

  // first visit of the walks
  assign first.m_rem = job.m - m0;
  assign first.n_rem = job.n - n0;
  // formed from the resume point rather than from other fields of first, which Verilator would
  // order as a combinational loop through the structure
  assign first.out_half = resuming
      && (job.resume.m_block[0] ^ (job.resume.n_block[0] & mblocks_odd_q));
  assign first.a_ext = job.a_addr + (job.trans_a ? ADDR_W'(m0) >> a_int4_q : a_row_off);
  assign first.b_ext = job.b_addr + (job.trans_b ? b_row_off : ADDR_W'(n0) >> b_int4_q);
  assign first.c_row = job.c_addr + c_row_off;
  assign first.c_col = ADDR_W'(n0) << out_shift_q;
  assign first.bias = job.bias_addr + (ADDR_W'(n0) << 2);
  assign first.scale = job.scale_addr + (ADDR_W'(n0) << 2);
  assign first.skip = resuming && ((job.resume.m_tile != '0) || (job.resume.n_tile != '0));
  assign first.k_first = k0;

  assign kc_lines = layout_q.kc_lines;
  assign out_row_lines = SPAD_LINE_W'(layout_q.out_row_lines);
  assign psum_row_lines = SPAD_LINE_W'(layout_q.psum_row_lines);

  // constants
  assign constants.tile_rows = tile_rows_q;
  assign constants.tile_cols = tile_cols_q;
  assign constants.out_shift = out_shift_q;
  assign constants.quad_need = quad_need_q;
  assign constants.mode = mode_q;
  assign constants.mb_rows = mb_rows_q;
  assign constants.nb_cols = nb_cols_q;
  assign constants.a_int4 = a_int4_q;
  assign constants.b_int4 = b_int4_q;
  assign constants.kc_eff = layout_q.kc_eff;
  assign constants.kc_lines = kc_lines;
  assign constants.out_row_lines = out_row_lines;
  assign constants.psum_row_lines = psum_row_lines;
  assign constants.a_strip_lines = a_strip_q;
  assign constants.b_strip_lines = b_strip_q;
  assign constants.out_m_step = out_m_step_q;
  assign constants.out_n_bytes = out_n_bytes_q;
  assign constants.psum_m_step = psum_m_step_q;
  assign constants.vec_n_bytes = vec_n_bytes_q;
  assign constants.a_step = a_step_q;
  assign constants.b_step = b_step_q;
  assign constants.a_kstride = mul1_q[0];
  assign constants.b_kstride = mul1_q[1];
  assign constants.c_step = c_step_q;
  assign constants.c_col_step = c_col_step_q;
  assign constants.vec_ext_step = vec_ext_step_q;
  assign constants.a1_line = a1_line_q;
  assign constants.out0_line = out0_line_q;
  assign constants.out1_line = out1_line_q;
  assign constants.bias_line = bias_line_q;
  assign constants.scale_line = scale_line_q;
  assign constants.psum_line = psum_line_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !idle && !active |-> layout_q.fits);
  assert property (@(posedge clk) disable iff (!rst_n) enter |-> idle);
`endif

endmodule
