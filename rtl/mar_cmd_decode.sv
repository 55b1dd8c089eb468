module mar_cmd_decode
  import mar_pkg::*;
  import mar_cmd_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    localparam int unsigned NumCtx = CFG.NUM_CTX
) (
    input logic clk,
    input logic rst_n,

    input mar_ctx_cfg_t ctx_cfg[NumCtx],

    // descriptor beats from the DMA
    input logic           beat_valid,
    input mar_desc_beat_t beat,

    // decode requests
    input  logic                req_valid,
    output logic                req_ready,
    input  logic [CTX_ID_W-1:0] req_ctx,
    input  logic                req_slot,
    input  logic                req_fetch_err,

    // decode results
    output logic                         res_valid,
    output logic          [CTX_ID_W-1:0] res_ctx,
    output mar_cmd_head_t                res_head,

    // dispatch
    input  logic                         disp_valid,
    input  logic        [  CTX_ID_W-1:0] disp_ctx,
    input  logic                         disp_slot,
    input  logic        [RING_IDX_W-1:0] disp_idx,
    input  mar_resume_t                  disp_resume,
    output logic                         disp_busy,

    // standby reads
    input  logic                         pre_req_valid,
    output logic                         pre_req_ready,
    input  logic        [  CTX_ID_W-1:0] pre_req_ctx,
    input  logic                         pre_req_slot,
    input  logic        [RING_IDX_W-1:0] pre_req_idx,
    input  mar_resume_t                  pre_req_resume,
    // an ABORT of a context voids its standby read in flight
    input  logic                         abort_valid,
    input  logic        [  CTX_ID_W-1:0] abort_ctx,

    // job to the sequencer
    output logic      job_valid,
    input  logic      job_ready,
    output mar_gemm_t job,

    // standby job
    output logic      pre_valid,
    input  logic      pre_ready,
    output mar_gemm_t pre_job,

    output logic idle
);

  localparam int unsigned CtxW = (NumCtx > 1) ? $clog2(NumCtx) : 1;
  localparam int unsigned BeatW = $clog2(DESC_BEATS);
  localparam int unsigned BufDepth = NumCtx * DESC_SLOTS * DESC_BEATS;
  localparam int unsigned BufAddrW = $clog2(BufDepth);
  localparam logic [BeatW-1:0] LastBeat = BeatW'(DESC_READ_BEATS - 1);
  localparam int unsigned HalfLines = CFG.SPAD_BANKS * CFG.SPAD_BANK_LINES / 2;
  localparam int unsigned SemW = 8;
  localparam int unsigned WinSumW = SPAD_WIN_W + 1;
  localparam mar_shape_e ShapeBad = mar_shape_e'(2'd3);

  // descriptor buffer
  logic                            buf_wr_en;
  logic          [   BufAddrW-1:0] buf_wr_addr;
  logic                            buf_rd_en;
  logic          [   BufAddrW-1:0] buf_rd_addr;
  logic          [     LINE_W-1:0] buf_rd_data;

  // reader
  logic                            rd_active_q;
  logic          [      BeatW-1:0] rd_beat_q;
  logic          [   CTX_ID_W-1:0] rd_ctx_q;
  logic                            rd_slot_q;
  logic                            rd_disp_q;
  logic                            rd_pre_q;
  logic                            rd_fetch_err_q;
  logic          [ RING_IDX_W-1:0] rd_idx_q;
  logic                            can_start;
  logic                            start_disp;
  logic                            start_pre;
  logic                            start_dec;
  logic                            pre_busy;
  logic                            pre_abort;
  logic                            pre_void_q;

  // pending dispatch read
  logic                            disp_pend_q;
  logic          [   CTX_ID_W-1:0] disp_ctx_q;
  logic                            disp_slot_q;
  logic          [ RING_IDX_W-1:0] disp_idx_q;
  mar_resume_t                     disp_resume_q;
  mar_resume_t                     pre_resume_q;

  // read data stage
  logic                            data_valid_q;
  logic          [      BeatW-1:0] data_beat_q;
  logic          [   CTX_ID_W-1:0] data_ctx_q;
  logic                            data_disp_q;
  logic                            data_pre_q;
  logic                            data_fetch_err_q;
  logic          [ RING_IDX_W-1:0] data_idx_q;
  logic          [     LINE_W-1:0] hold_q           [DESC_READ_BEATS-1];
  logic                            desc_valid;
  logic          [DESC_READ_W-1:0] desc;
  mar_gemm_t                       desc_gemm;

  // checks and layout
  logic                            chk_valid_q;
  logic                            wait_valid_q;
  logic          [   CTX_ID_W-1:0] chk_ctx_q;
  logic                            chk_fetch_err_q;
  logic          [            7:0] chk_type_q;
  logic          [            7:0] chk_flags_q;
  logic          [       SemW-1:0] chk_sem_q;
  logic          [           31:0] chk_target_q;
  mar_gemm_t                       chk_gemm_q;
  // only the fit result of the layout is needed here
  /* verilator lint_off UNUSEDSIGNAL */
  mar_layout_t                     layout;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            int_mode;
  logic                            fp_mode;
  logic                            int_out;
  logic                            fp_out;
  logic                            mode_bad;
  logic                            nibble_split;
  logic                            gemm_bad;
  logic                            sem_bad;
  mar_cmd_head_t                   head;

  // result
  logic                            res_valid_q;
  logic          [   CTX_ID_W-1:0] res_ctx_q;
  mar_cmd_head_t                   res_head_q;

  // job and standby job
  logic                            job_valid_q;
  mar_gemm_t                       job_q;
  logic                            pre_valid_q;
  mar_gemm_t                       pre_job_q;

  // descriptor words carry reserved bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic mar_gemm_t gemm_fields(
      logic [DESC_READ_W-1:0] d, logic [SPAD_LINE_W-1:0] win_base, logic [SPAD_WIN_W-1:0] win_lines,
      logic [CTX_ID_W-1:0] ctx, logic [RING_IDX_W-1:0] idx);
    mar_gemm_t       g;
    mar_desc_ctrl_t  ctrl;
    mar_desc_block_t blk;
    ctrl         = mar_desc_ctrl_t'(desc_word(d, DW_CTRL));
    blk          = mar_desc_block_t'(desc_word(d, DW_BLOCK));
    g.ctx        = ctx;
    g.desc_idx   = idx;
    g.fmt_a      = ctrl.fmt_a;
    g.fmt_b      = ctrl.fmt_b;
    g.fmt_out    = ctrl.fmt_out;
    g.shape      = ctrl.shape;
    g.trans_a    = ctrl.trans_a;
    g.trans_b    = ctrl.trans_b;
    g.m          = desc_word(d, DW_MN) [DIM_W-1:0];
    g.n          = desc_word(d, DW_MN) [31-:DIM_W];
    g.k          = desc_word(d, DW_K) [DIM_W-1:0];
    g.kc         = desc_word(d, DW_K) [31-:DIM_W];
    g.mb         = blk.mb;
    g.nb         = blk.nb;
    g.relu       = blk.relu;
    g.bias_en    = blk.bias_en;
    g.scale_en   = blk.scale_en;
    g.clamp_en   = blk.clamp_en;
    g.clamp_min  = desc_word(d, DW_CLAMP_MIN);
    g.clamp_max  = desc_word(d, DW_CLAMP_MAX);
    g.a_addr     = {desc_word(d, DW_A_HI) [ADDR_W-33:0], desc_word(d, DW_A_LO)};
    g.a_stride   = desc_word(d, DW_A_STRIDE);
    g.b_addr     = {desc_word(d, DW_B_HI) [ADDR_W-33:0], desc_word(d, DW_B_LO)};
    g.b_stride   = desc_word(d, DW_B_STRIDE);
    g.c_addr     = {desc_word(d, DW_C_HI) [ADDR_W-33:0], desc_word(d, DW_C_LO)};
    g.c_stride   = desc_word(d, DW_C_STRIDE);
    g.bias_addr  = {desc_word(d, DW_BIAS_HI) [ADDR_W-33:0], desc_word(d, DW_BIAS_LO)};
    g.scale_addr = {desc_word(d, DW_SCALE_HI) [ADDR_W-33:0], desc_word(d, DW_SCALE_LO)};
    g.win_base   = win_base;
    g.win_lines  = win_lines;
    g.resume     = '0;
    return g;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // descriptor buffer
  assign buf_wr_en   = beat_valid;
  assign buf_wr_addr = {beat.tag[TAG_CTX_LSB+:CtxW], beat.tag[TAG_SLOT_BIT], beat.beat};
  assign buf_rd_en   = rd_active_q;
  assign buf_rd_addr = {rd_ctx_q[CtxW-1:0], rd_slot_q, rd_beat_q};

  mar_ram_1r1w #(
      .WIDTH(LINE_W),
      .DEPTH(BufDepth)
  ) u_desc_buf (
      .clk    (clk),
      .wr_en  (buf_wr_en),
      .wr_addr(buf_wr_addr),
      .wr_data(beat.data),
      .rd_en  (buf_rd_en),
      .rd_addr(buf_rd_addr),
      .rd_data(buf_rd_data)
  );

  // reader: dispatch, then standby, then decode
  assign pre_busy = (rd_active_q && rd_pre_q) || (data_valid_q && data_pre_q) || pre_valid_q;
  assign can_start = !rd_active_q || (rd_beat_q == LastBeat);
  assign start_disp = can_start && disp_pend_q;
  assign start_pre = can_start && !disp_pend_q && pre_req_valid && !pre_busy;
  assign start_dec = can_start && !disp_pend_q && !start_pre && req_valid;
  assign req_ready = can_start && !disp_pend_q && !start_pre;
  assign pre_req_ready = start_pre;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_pend_q <= 1'b0;
    end else if (disp_valid) begin
      disp_pend_q <= 1'b1;
    end else if (start_disp) begin
      disp_pend_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (disp_valid) begin
      disp_ctx_q    <= disp_ctx;
      disp_slot_q   <= disp_slot;
      disp_idx_q    <= disp_idx;
      disp_resume_q <= disp_resume;
    end
    if (start_pre) pre_resume_q <= pre_req_resume;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_active_q    <= 1'b0;
      rd_beat_q      <= '0;
      rd_ctx_q       <= '0;
      rd_slot_q      <= 1'b0;
      rd_disp_q      <= 1'b0;
      rd_pre_q       <= 1'b0;
      rd_fetch_err_q <= 1'b0;
      rd_idx_q       <= '0;
    end else if (start_disp) begin
      rd_active_q    <= 1'b1;
      rd_beat_q      <= '0;
      rd_ctx_q       <= disp_ctx_q;
      rd_slot_q      <= disp_slot_q;
      rd_disp_q      <= 1'b1;
      rd_pre_q       <= 1'b0;
      rd_fetch_err_q <= 1'b0;
      rd_idx_q       <= disp_idx_q;
    end else if (start_pre) begin
      rd_active_q    <= 1'b1;
      rd_beat_q      <= '0;
      rd_ctx_q       <= pre_req_ctx;
      rd_slot_q      <= pre_req_slot;
      rd_disp_q      <= 1'b0;
      rd_pre_q       <= 1'b1;
      rd_fetch_err_q <= 1'b0;
      rd_idx_q       <= pre_req_idx;
    end else if (start_dec) begin
      rd_active_q    <= 1'b1;
      rd_beat_q      <= '0;
      rd_ctx_q       <= req_ctx;
      rd_slot_q      <= req_slot;
      rd_disp_q      <= 1'b0;
      rd_pre_q       <= 1'b0;
      rd_fetch_err_q <= req_fetch_err;
      rd_idx_q       <= '0;
    end else if (rd_active_q) begin
      rd_active_q <= (rd_beat_q != LastBeat);
      rd_beat_q   <= rd_beat_q + 1'b1;
    end
  end

  // The pool drops the standby job of a context only in the cycle of its ABORT, so a standby read
  // in flight in that cycle is voided here. Its job would reach the pool after the drop and load
  // operands that software may reuse once the descriptor is retired.
  assign pre_abort = abort_valid && ((start_pre && (abort_ctx == pre_req_ctx))
      || (rd_active_q && rd_pre_q && (abort_ctx == rd_ctx_q))
      || (data_valid_q && data_pre_q && (abort_ctx == data_ctx_q)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pre_void_q <= 1'b0;
    else if (start_pre) pre_void_q <= pre_abort;
    else if (pre_abort) pre_void_q <= 1'b1;
  end

  // read data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_valid_q     <= 1'b0;
      data_beat_q      <= '0;
      data_ctx_q       <= '0;
      data_disp_q      <= 1'b0;
      data_pre_q       <= 1'b0;
      data_fetch_err_q <= 1'b0;
      data_idx_q       <= '0;
    end else begin
      data_valid_q     <= rd_active_q;
      data_beat_q      <= rd_beat_q;
      data_ctx_q       <= rd_ctx_q;
      data_disp_q      <= rd_disp_q;
      data_pre_q       <= rd_pre_q;
      data_fetch_err_q <= rd_fetch_err_q;
      data_idx_q       <= rd_idx_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < DESC_READ_BEATS - 1; b++) begin
      if (data_valid_q && (data_beat_q == BeatW'(b))) hold_q[b] <= buf_rd_data;
    end
  end

  assign desc_valid = data_valid_q && (data_beat_q == LastBeat);
  assign desc = {buf_rd_data, hold_q[1], hold_q[0]};
  assign desc_gemm = gemm_fields(
      desc,
      ctx_cfg[data_ctx_q[CtxW-1:0]].win_base,
      ctx_cfg[data_ctx_q[CtxW-1:0]].win_lines,
      data_ctx_q,
      data_idx_q
  );

  // job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_q <= 1'b0;
    end else if (desc_valid && data_disp_q) begin
      job_valid_q <= 1'b1;
    end else if (job_ready) begin
      job_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (desc_valid && data_disp_q) begin
      job_q        <= desc_gemm;
      job_q.resume <= disp_resume_q;
    end
  end

  assign job_valid = job_valid_q;
  assign job = job_q;

  // standby job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_valid_q <= 1'b0;
    end else if (desc_valid && data_pre_q) begin
      pre_valid_q <= !pre_void_q && !pre_abort;
    end else if (pre_ready) begin
      pre_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (desc_valid && data_pre_q) begin
      pre_job_q        <= desc_gemm;
      pre_job_q.resume <= pre_resume_q;
    end
  end

  assign pre_valid = pre_valid_q;
  assign pre_job   = pre_job_q;

  // decode fields
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_valid_q  <= 1'b0;
      wait_valid_q <= 1'b0;
    end else begin
      chk_valid_q  <= desc_valid && !data_disp_q && !data_pre_q;
      wait_valid_q <= chk_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (desc_valid && !data_disp_q && !data_pre_q) begin
      chk_ctx_q       <= data_ctx_q;
      chk_fetch_err_q <= data_fetch_err_q;
      chk_type_q      <= desc_word(desc, DW_CTRL) [7:0];
      chk_flags_q     <= desc_word(desc, DW_CTRL) [15:8];
      chk_sem_q       <= desc_word(desc, DW_SEM) [SemW-1:0];
      chk_target_q    <= desc_word(desc, DW_SEM_TARGET);
      chk_gemm_q      <= desc_gemm;
    end
  end

  // chk_gemm_q holds for at least three cycles, so the layout path from it to
  // res_head_q is a two-cycle path and carries a multicycle constraint
  assign layout = mar_gemm_layout(chk_gemm_q, CFG.ARRAY_DIM);

  // modes and the output formats each allows
  assign int_mode = ((chk_gemm_q.fmt_a == FMT_INT8) && (chk_gemm_q.fmt_b == FMT_INT8))
      || ((chk_gemm_q.fmt_a == FMT_INT8) && (chk_gemm_q.fmt_b == FMT_INT4))
      || ((chk_gemm_q.fmt_a == FMT_INT4) && (chk_gemm_q.fmt_b == FMT_INT4));
  assign fp_mode = ((chk_gemm_q.fmt_a == FMT_E4M3) || (chk_gemm_q.fmt_a == FMT_E5M2))
      && ((chk_gemm_q.fmt_b == FMT_E4M3) || (chk_gemm_q.fmt_b == FMT_E5M2));
  assign int_out = (chk_gemm_q.fmt_out == OUT_INT8) || (chk_gemm_q.fmt_out == OUT_INT32);
  assign fp_out = (chk_gemm_q.fmt_out == OUT_FP32) || (chk_gemm_q.fmt_out == OUT_E4M3)
      || (chk_gemm_q.fmt_out == OUT_E5M2);
  assign mode_bad = !((int_mode && int_out) || (fp_mode && fp_out));

  // an odd chunk of a K-contiguous INT4 row would start on a high nibble
  assign nibble_split = (chk_gemm_q.kc != '0) && (chk_gemm_q.kc < chk_gemm_q.k) && chk_gemm_q.kc[0]
      && (((chk_gemm_q.fmt_a == FMT_INT4) && !chk_gemm_q.trans_a)
      || ((chk_gemm_q.fmt_b == FMT_INT4) && chk_gemm_q.trans_b));

  assign gemm_bad = (chk_gemm_q.m == '0) || (chk_gemm_q.n == '0) || (chk_gemm_q.k == '0)
      || (chk_gemm_q.mb == '0) || (chk_gemm_q.nb == '0)
      || mode_bad
      || nibble_split
      || (chk_gemm_q.shape == ShapeBad)
      || ((WinSumW'(chk_gemm_q.win_base) + WinSumW'(chk_gemm_q.win_lines)) > WinSumW'(HalfLines))
      || !layout.fits;
  assign sem_bad = (chk_sem_q >= SemW'(CFG.NUM_SEM));

  always_comb begin
    head.end_of_job = chk_flags_q[FLAG_END_OF_JOB];
    head.irq        = chk_flags_q[FLAG_IRQ];
    head.fence      = chk_flags_q[FLAG_FENCE];
    head.sem        = chk_sem_q[SEM_ID_W-1:0];
    head.target     = chk_target_q;
    case (chk_type_q)
      DESC_NOP:        head.kind = HEAD_NOP;
      DESC_GEMM:       head.kind = gemm_bad ? HEAD_BAD : HEAD_GEMM;
      DESC_SEM_SIGNAL: head.kind = sem_bad ? HEAD_BAD : HEAD_SIGNAL;
      DESC_SEM_WAIT:   head.kind = sem_bad ? HEAD_BAD : HEAD_WAIT;
      default:         head.kind = HEAD_BAD;
    endcase

    // a failed fetch leaves the flags unknown, so the descriptor ends its job and interrupts
    if (chk_fetch_err_q) begin
      head.kind       = HEAD_FETCH_ERR;
      head.end_of_job = 1'b1;
      head.irq        = 1'b1;
      head.fence      = 1'b0;
    end
  end

  // result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid_q <= 1'b0;
      res_ctx_q   <= '0;
      res_head_q  <= '0;
    end else begin
      res_valid_q <= wait_valid_q;
      if (wait_valid_q) begin
        res_ctx_q  <= chk_ctx_q;
        res_head_q <= head;
      end
    end
  end

  assign res_valid = res_valid_q;
  assign res_ctx = res_ctx_q;
  assign res_head = res_head_q;

  // status
  assign disp_busy  = disp_pend_q || (rd_active_q && rd_disp_q) || (data_valid_q && data_disp_q)
      || job_valid_q;
  // a standby job waiting for the sequencer is not activity
  assign idle       = !disp_busy && !rd_active_q && !data_valid_q && !chk_valid_q && !wait_valid_q
      && !res_valid_q;

`ifndef SYNTHESIS
  // handshakes
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && !job_ready |=> job_valid);
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && !job_ready |=> $stable(job));
  assert property (@(posedge clk) disable iff (!rst_n) disp_valid |-> !disp_busy);
  assert property (@(posedge clk) disable iff (!rst_n) pre_valid && !pre_ready |=> pre_valid);
  assert property (@(posedge clk) disable iff (!rst_n) pre_valid && !pre_ready |=> $stable(
      pre_job
  ));
  // a standby job never reaches the pool after an ABORT of its context
  assert property (@(posedge clk) disable iff (!rst_n) abort_valid && !pre_valid
                   |=> !(pre_valid && (pre_job.ctx == $past(abort_ctx))));

  // a fetch never lands in the slot that a dispatch or standby read is reading
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && rd_active_q
                   && (rd_disp_q || rd_pre_q) |-> buf_wr_addr[BufAddrW-1:BeatW]
                   != buf_rd_addr[BufAddrW-1:BeatW]);

  // the layout inputs are held for the multicycle path
  assert property (@(posedge clk) disable iff (!rst_n) chk_valid_q |=> !chk_valid_q);
  assert property (@(posedge clk) disable iff (!rst_n) chk_valid_q |=> ##1 !chk_valid_q);
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid
                   |-> 32'(beat.tag[TAG_CTX_LSB+:CTX_ID_W]) < NumCtx);
`endif

endmodule
