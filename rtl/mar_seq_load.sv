module mar_seq_load
  import mar_pkg::*;
#(
    parameter int unsigned TRACK_DEPTH = 32,
    parameter logic [1:0] STREAM_A = 2'd0,
    parameter logic [1:0] STREAM_B = 2'd1,
    parameter mar_seq_inst_t INST = '0,
    localparam int unsigned TrackIndexW = $clog2(TRACK_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic halt,

    // a standby job loads only up to its first tile
    input  logic               limit,
    input  logic [BLOCK_W-1:0] limit_mt,
    input  logic [BLOCK_W-1:0] limit_nt,
    output logic               reached,
    output logic               counted,

    // job constants
    input logic [   CTX_ID_W-1:0] ctx,
    input logic [      DIM_W-1:0] m,
    input logic [    BLOCK_W-1:0] mb,
    input logic [    BLOCK_W-1:0] nb,
    input logic [ TILE_CNT_W-1:0] tile_rows,
    input logic [ TILE_CNT_W-1:0] tile_cols,
    input logic [      DIM_W-1:0] mb_rows,
    input logic [      DIM_W-1:0] nb_cols,
    input logic                   trans_a,
    input logic                   trans_b,
    input logic                   a_int4,
    input logic                   b_int4,
    input logic [      DIM_W-1:0] k,
    input logic [      DIM_W-1:0] kc_eff,
    input logic [SPAD_LINE_W-1:0] kc_lines,
    input logic [     ADDR_W-1:0] a_addr,
    input logic [           31:0] a_stride,
    input logic [     ADDR_W-1:0] a_step,
    input logic [     ADDR_W-1:0] a_kstride,
    input logic [           31:0] b_stride,
    input logic [     ADDR_W-1:0] b_step,
    input logic [     ADDR_W-1:0] b_kstride,
    input logic [SPAD_LINE_W-1:0] a_strip_lines,
    input logic [SPAD_LINE_W-1:0] b_strip_lines,
    input logic [SPAD_LINE_W-1:0] a0_line,
    input logic [SPAD_LINE_W-1:0] a1_line,
    input logic [SPAD_LINE_W-1:0] b_line,

    // first visit
    input logic [ DIM_W-1:0] start_nblk,
    input logic [ DIM_W-1:0] start_mblk,
    input logic [ DIM_W-1:0] start_kc,
    input logic [ DIM_W-1:0] start_k_first,
    input logic [ DIM_W-1:0] start_m_rem,
    input logic [ DIM_W-1:0] start_n_rem,
    input logic [ADDR_W-1:0] start_a_ext,
    input logic [ADDR_W-1:0] start_a_kaddr,
    input logic [ADDR_W-1:0] start_b_ext,
    input logic [ADDR_W-1:0] start_b_kaddr,

    // strips freed by feed completions
    input logic [DIM_W-1:0] a_released,
    input logic [DIM_W-1:0] b_released,

    // load completions
    input  logic                   a_done,
    input  logic                   b_done,
    input  logic [TrackIndexW-1:0] done_index,
    output logic [      DIM_W-1:0] a_loaded,
    output logic [      DIM_W-1:0] b_loaded,

    output logic         cmd_valid,
    input  logic         cmd_ready,
    output mar_dma_cmd_t cmd
);

  localparam int unsigned TagIndexW = SEQ_INST_LSB - 2;
  localparam int unsigned GroupLog2 = 4;
  localparam int unsigned GroupMax = 1 << GroupLog2;
  localparam int unsigned LineLog2 = $clog2(LINE_BYTES);

  // position of the next load
  logic                           pos_valid;
  logic         [      DIM_W-1:0] k_first;
  logic         [      DIM_W-1:0] k_len;
  logic                           last_kc;
  logic                           single_kc;
  logic         [    BLOCK_W-1:0] mt;
  logic         [    BLOCK_W-1:0] nt;
  logic         [ TILE_CNT_W-1:0] m_valid;
  logic         [ TILE_CNT_W-1:0] n_valid;
  logic         [      DIM_W-1:0] n_rem;
  logic                           first_mblk;
  logic                           first_nblk;
  logic                           last_mt;
  logic                           last_nt;
  logic                           last_mblk;
  logic                           single_mblk;
  logic                           a_half;
  logic                           first_visit_q;

  // strip sequence
  logic         [      DIM_W-1:0] a_issued;
  logic         [      DIM_W-1:0] b_issued;
  logic                           a_room;
  logic                           b_room;
  logic         [      DIM_W-1:0] a_need_q;
  logic         [      DIM_W-1:0] a_prev_q;
  logic         [      DIM_W-1:0] a_start_q;
  logic         [      DIM_W-1:0] a_slack;
  logic         [      DIM_W-1:0] b_resident;
  logic         [      DIM_W-1:0] b_prev_q;
  logic                           a_free;
  logic                           b_free;

  // B strips stored one row per k, loaded a group of N tiles at a time
  logic                           b_wide;
  logic         [    BLOCK_W-1:0] b_block_left;
  logic         [      DIM_W-1:0] b_cols_left;
  logic         [      DIM_W-1:0] b_n_left;
  logic         [    GroupLog2:0] b_group;
  logic         [      DIM_W-1:0] b_group_cols;
  logic         [    GroupLog2:0] b_group_q;
  logic                           b_group_end_q;
  logic         [      DIM_W-1:0] b_group_bytes_q;
  logic                           b_group_ok_q;
  logic         [    GroupLog2:0] b_cover_q;
  logic         [     ADDR_W-1:0] b_group_step;

  // a group over packed rows is loaded as rows of 2^b_pack k rows each
  logic                           b_packed;
  logic         [            2:0] b_pack_max;
  logic         [            2:0] b_k_zeros;
  logic         [            2:0] b_pack_q;
  logic                           b_covered;

  // addresses
  logic         [     ADDR_W-1:0] a_ext_q;
  logic         [     ADDR_W-1:0] a_mblk_q;
  logic         [     ADDR_W-1:0] a_kaddr_q;
  logic         [     ADDR_W-1:0] a_next;
  logic         [     ADDR_W-1:0] b_ext_q;
  logic         [     ADDR_W-1:0] b_nblk_q;
  logic         [     ADDR_W-1:0] b_kaddr_q;
  logic         [     ADDR_W-1:0] b_next;
  logic         [      DIM_W-1:0] k_end;
  logic         [      DIM_W-1:0] a_k_bytes;
  logic         [      DIM_W-1:0] b_k_bytes;
  logic         [      DIM_W-1:0] a_k_offset;
  logic         [      DIM_W-1:0] b_k_offset;
  logic         [      DIM_W-1:0] m_bytes;
  logic         [      DIM_W-1:0] n_bytes;
  logic         [SPAD_LINE_W-1:0] a_off_q;
  logic         [SPAD_LINE_W-1:0] b_off_q;
  logic         [SPAD_LINE_W-1:0] a_half_line;

  // issue
  logic                           need_a;
  logic                           need_b;
  logic                           a_sent_q;
  logic                           a_pending;
  logic                           can_load;
  logic                           issue_a;
  logic                           issue_b;
  logic                           skip;
  logic                           step;
  logic                           hold;
  logic                           reached_q;
  logic                           cmd_valid_q;
  mar_dma_cmd_t                   cmd_q;
  mar_dma_cmd_t                   a_cmd;
  mar_dma_cmd_t                   b_cmd;

  // the load walk needs no block remainders, chunk index or output halves
  /* verilator lint_off PINCONNECTEMPTY */
  mar_seq_loop u_loop (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (start),
      .stop          (halt),
      .advance       (step),
      .m             (m),
      .mb            (mb),
      .nb            (nb),
      .tile_rows     (tile_rows),
      .tile_cols     (tile_cols),
      .mb_rows       (mb_rows),
      .nb_cols       (nb_cols),
      .k             (k),
      .kc_eff        (kc_eff),
      .start_nblk    (start_nblk),
      .start_mblk    (start_mblk),
      .start_kc      (start_kc),
      .start_k_first (start_k_first),
      .start_m_rem   (start_m_rem),
      .start_n_rem   (start_n_rem),
      .start_out_half(1'b0),
      .valid         (pos_valid),
      .nblk          (),
      .mblk          (),
      .kc            (),
      .k_first       (k_first),
      .k_len         (k_len),
      .first_kc      (),
      .last_kc       (last_kc),
      .single_kc     (single_kc),
      .mt            (mt),
      .nt            (nt),
      .m_valid       (m_valid),
      .n_valid       (n_valid),
      .m_rem_blk     (),
      .n_rem_blk     (),
      .n_rem         (n_rem),
      .first_mblk    (first_mblk),
      .first_nblk    (first_nblk),
      .last_mt       (last_mt),
      .last_nt       (last_nt),
      .last_mblk     (last_mblk),
      .last_nblk     (),
      .single_mblk   (single_mblk),
      .a_half        (a_half),
      .out_half      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // loads of this tile, A strip first
  // panels are reloaded for every K chunk, and in full for the first visit of a resumed job
  assign need_a = pos_valid && (nt == '0)
      && (first_visit_q || !(single_mblk && single_kc) || first_nblk);
  assign b_covered = (b_cover_q != '0);
  assign need_b = pos_valid && (mt == '0) && (first_visit_q || first_mblk || !single_kc)
      && !b_covered;
  assign a_pending = need_a && !a_sent_q;

  // an A slot frees when the visit before last releases its strip there
  assign a_slack = a_released - a_need_q;
  assign a_free = !a_slack[DIM_W-1];

  // a B slot frees when the previous panel releases its strip there
  assign b_resident = b_issued - b_released;
  assign b_free = (b_resident + DIM_W'(b_group_q) <= b_prev_q);

  // A row of a group holds whole lines of every strip but the ragged last one, so groups are
  // formed only where a tile row is one line. A standby job, whose loads stop at its first tile,
  // loads one strip at a time, and still packs the rows of a block of one N tile.
  assign b_wide = !trans_b && !b_int4 && (tile_cols == TILE_CNT_W'(LINE_BYTES));
  assign b_block_left = nb - nt;
  assign b_cols_left = DIM_W'(b_block_left) << LineLog2;
  assign b_n_left = (n_rem >> LineLog2) + DIM_W'(n_rem[LineLog2-1:0] != '0);

  always_comb begin
    b_group = (GroupLog2 + 1)'(1);
    if (b_wide && !limit) begin
      if (b_block_left >= BLOCK_W'(GroupMax) && b_n_left >= DIM_W'(GroupMax)) begin
        b_group = (GroupLog2 + 1)'(GroupMax);
      end else if (b_n_left < DIM_W'(b_block_left)) begin
        b_group = (GroupLog2 + 1)'(b_n_left);
      end else begin
        b_group = (GroupLog2 + 1)'(b_block_left);
      end
    end
    b_group_cols = DIM_W'(b_group) << LineLog2;
  end

  // A group of the whole block over rows that are packed in memory is one run of bytes, which
  // the DMA then splits into long bursts instead of a burst per k row. Up to 1 KiB of it is taken
  // as one row, as many k rows as divide k_len. Longer bursts would not read faster, and an
  // urgent load would wait behind more read data of this job than behind an operand stored
  // N x K.
  assign b_packed = b_wide && (DIM_W'(b_group) == DIM_W'(nb)) && (n_rem >= b_cols_left)
      && (b_stride == 32'(b_cols_left));

  always_comb begin
    if (nb <= BLOCK_W'(1)) b_pack_max = 3'd5;
    else if (nb <= BLOCK_W'(2)) b_pack_max = 3'd4;
    else if (nb <= BLOCK_W'(4)) b_pack_max = 3'd3;
    else if (nb <= BLOCK_W'(8)) b_pack_max = 3'd2;
    else b_pack_max = 3'd1;
    b_k_zeros = 3'd7;
    for (int i = 6; i >= 0; i--) begin
      if (k_len[i]) b_k_zeros = 3'(i);
    end
  end

  // the group is registered and valid from the second cycle at a tile
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_group_q       <= (GroupLog2 + 1)'(1);
      b_group_end_q   <= 1'b0;
      b_group_bytes_q <= '0;
      b_group_ok_q    <= 1'b0;
      b_pack_q        <= '0;
    end else begin
      b_pack_q <= !b_packed ? 3'd0 : (b_k_zeros < b_pack_max) ? b_k_zeros : b_pack_max;
      b_group_q <= b_group;
      b_group_end_q <= b_wide ? (b_cols_left <= b_group_cols) || (n_rem <= b_group_cols) : last_nt;
      b_group_bytes_q <= !b_wide ? n_bytes : (n_rem <= b_group_cols) ? n_rem : b_group_cols;
      b_group_ok_q <= !start && !step;
    end
  end

  assign hold = limit && reached_q;
  assign can_load = !halt && !hold && !cmd_valid_q;
  assign issue_a = can_load && a_pending && a_free && a_room;
  assign issue_b = can_load && !a_pending && need_b && b_free && b_room && b_group_ok_q;
  assign skip = !halt && !hold && pos_valid && !a_pending && !need_b;
  assign step = skip || issue_b || (issue_a && !need_b);

  assign a_half_line = a_half ? a1_line : a0_line;

  // bytes of a stored row, two INT4 elements a byte
  assign k_end = k_first + k_len;
  assign a_k_offset = a_int4 ? k_first >> 1 : k_first;
  assign b_k_offset = b_int4 ? k_first >> 1 : k_first;
  assign a_k_bytes = a_int4 ? ((k_end + 1'b1) >> 1) - a_k_offset : k_len;
  assign b_k_bytes = b_int4 ? ((k_end + 1'b1) >> 1) - b_k_offset : k_len;
  assign m_bytes = a_int4 ? (DIM_W'(m_valid) + 1'b1) >> 1 : DIM_W'(m_valid);
  assign n_bytes = b_int4 ? (DIM_W'(n_valid) + 1'b1) >> 1 : DIM_W'(n_valid);

  always_comb begin
    a_cmd = '0;
    a_cmd.op = DMA_LOAD;
    a_cmd.tag = {INST, STREAM_A, TagIndexW'(a_issued)};
    a_cmd.ctx = ctx;
    a_cmd.ext_addr = a_ext_q + (trans_a ? a_kaddr_q : ADDR_W'(a_k_offset));
    a_cmd.ext_stride = a_stride;
    a_cmd.rows = trans_a ? k_len : DIM_W'(m_valid);
    a_cmd.row_bytes = trans_a ? m_bytes : a_k_bytes;
    a_cmd.spad_addr.half = 1'b0;
    a_cmd.spad_addr.line = a_half_line + a_off_q;
    a_cmd.spad_stride = trans_a ? SPAD_LINE_W'(1) : kc_lines;
  end

  always_comb begin
    b_cmd = '0;
    b_cmd.op = DMA_LOAD;
    b_cmd.tag = {INST, STREAM_B, TagIndexW'(b_issued)};
    b_cmd.ctx = ctx;
    b_cmd.ext_addr = b_ext_q + (trans_b ? ADDR_W'(b_k_offset) : b_kaddr_q);
    b_cmd.ext_stride = b_stride << b_pack_q;
    b_cmd.rows = trans_b ? DIM_W'(n_valid) : k_len >> b_pack_q;
    b_cmd.row_bytes = trans_b ? b_k_bytes : b_group_bytes_q << b_pack_q;
    b_cmd.spad_addr.half = 1'b1;
    b_cmd.spad_addr.line = b_line + b_off_q;
    b_cmd.spad_stride = trans_b ? kc_lines : SPAD_LINE_W'(nb) << b_pack_q;
  end

  // A panel walk and visit thresholds
  assign a_next = a_ext_q + a_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_ext_q   <= '0;
      a_mblk_q  <= '0;
      a_kaddr_q <= '0;
      a_off_q   <= '0;
      a_need_q  <= '0;
      a_prev_q  <= '0;
      a_start_q <= '0;
      a_sent_q  <= 1'b0;
    end else if (start) begin
      a_ext_q   <= start_a_ext;
      a_mblk_q  <= start_a_ext;
      a_kaddr_q <= start_a_kaddr;
      a_off_q   <= '0;
      a_need_q  <= '0;
      a_prev_q  <= '0;
      a_start_q <= '0;
      a_sent_q  <= 1'b0;
    end else begin
      if (issue_a) begin
        a_off_q <= last_mt ? '0 : a_off_q + a_strip_lines;
        if (!last_mt) begin
          a_ext_q <= a_next;
        end else if (!last_kc) begin
          a_ext_q   <= a_mblk_q;
          a_kaddr_q <= a_kaddr_q + a_kstride;
        end else if (!last_mblk) begin
          a_ext_q   <= a_next;
          a_mblk_q  <= a_next;
          a_kaddr_q <= '0;
        end else begin
          a_ext_q   <= a_addr;
          a_mblk_q  <= a_addr;
          a_kaddr_q <= '0;
        end
        if (last_mt) begin
          a_need_q  <= (a_prev_q == a_start_q) ? a_prev_q : a_prev_q + 1'b1;
          a_prev_q  <= a_start_q;
          a_start_q <= a_issued + 1'b1;
        end else if (a_need_q != a_prev_q) begin
          a_need_q <= a_need_q + 1'b1;
        end
      end
      if (step) a_sent_q <= 1'b0;
      else if (issue_a) a_sent_q <= 1'b1;
    end
  end

  // B panel walk, the next chunk or M block reloads the same N tiles
  assign b_group_step = (b_group_q == (GroupLog2 + 1)'(1)) ? b_step : ADDR_W'(b_group_q) << LineLog2;
  assign b_next = b_ext_q + b_group_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_ext_q   <= '0;
      b_nblk_q  <= '0;
      b_kaddr_q <= '0;
      b_off_q   <= '0;
      b_prev_q  <= '0;
    end else if (start) begin
      b_ext_q   <= start_b_ext;
      b_nblk_q  <= start_b_ext;
      b_kaddr_q <= start_b_kaddr;
      b_off_q   <= '0;
      b_prev_q  <= DIM_W'(nb);
    end else if (issue_b && !b_group_end_q) begin
      b_off_q <= b_off_q + (trans_b ? b_strip_lines : SPAD_LINE_W'(b_group_q));
      b_ext_q <= b_next;
    end else if (issue_b) begin
      b_off_q  <= '0;
      b_prev_q <= DIM_W'(nt) + DIM_W'(b_group_q);
      if (!last_kc) begin
        b_ext_q   <= b_nblk_q;
        b_kaddr_q <= b_kaddr_q + b_kstride;
      end else if (!single_kc && !last_mblk) begin
        b_ext_q   <= b_nblk_q;
        b_kaddr_q <= '0;
      end else begin
        b_ext_q   <= b_next;
        b_nblk_q  <= b_next;
        b_kaddr_q <= '0;
      end
    end
  end

  // N tiles of the current M tile whose strips a group load has already issued
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_cover_q <= '0;
    end else if (start) begin
      b_cover_q <= '0;
    end else if (issue_b) begin
      b_cover_q <= b_group_q - 1'b1;
    end else if (step && b_covered) begin
      b_cover_q <= b_cover_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_visit_q <= 1'b0;
    end else if (start) begin
      first_visit_q <= 1'b1;
    end else if (step && last_mt && last_nt) begin
      first_visit_q <= 1'b0;
    end
  end

  // last tile of the first visit that a standby job loads for
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reached_q <= 1'b0;
    end else if (start) begin
      reached_q <= 1'b0;
    end else if (step && first_visit_q && (mt == limit_mt) && (nt == limit_nt)) begin
      reached_q <= 1'b1;
    end
  end

  assign reached = reached_q;
  assign counted = (a_loaded == a_issued) && (b_loaded == b_issued);

  // command register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid_q <= 1'b0;
    end else if (start || halt) begin
      cmd_valid_q <= 1'b0;
    end else if (issue_a || issue_b) begin
      cmd_valid_q <= 1'b1;
    end else if (cmd_ready) begin
      cmd_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_a) cmd_q <= a_cmd;
    else if (issue_b) cmd_q <= b_cmd;
  end

  assign cmd_valid = cmd_valid_q;
  assign cmd = cmd_q;

  // completions in issue order
  mar_seq_track #(
      .DEPTH  (TRACK_DEPTH),
      .COUNT_W(DIM_W),
      .GROUP_W(1)
  ) u_track_a (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (start),
      .issue      (issue_a),
      .issue_count(2'd1),
      .done_valid (a_done),
      .done_index (done_index),
      .issued     (a_issued),
      .count      (a_loaded),
      .room       (a_room)
  );

  mar_seq_track #(
      .DEPTH  (TRACK_DEPTH),
      .COUNT_W(DIM_W),
      .GROUP_W(GroupLog2)
  ) u_track_b (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (start),
      .issue      (issue_b),
      .issue_count(b_group_q),
      .done_valid (b_done),
      .done_index (done_index),
      .issued     (b_issued),
      .count      (b_loaded),
      .room       (b_room)
  );

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !(issue_a && issue_b));
  assert property (@(posedge clk) disable iff (!rst_n) hold |-> !step && !issue_a && !issue_b);
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid_q && !cmd_ready && !halt && !start |=> cmd_valid_q && $stable(
      cmd_q
  ));
  assert property (@(posedge clk) disable iff (!rst_n) !halt |-> b_resident <= DIM_W'(nb));
  assert property (@(posedge clk) disable iff (!rst_n) issue_b |-> b_prev_q <= DIM_W'(nb));
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_b && (b_group_q != (GroupLog2 + 1)'(1)) |-> !trans_b && !b_int4);
  assert property (@(posedge clk) disable iff (!rst_n) b_covered |-> !trans_b && mt == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_b && (b_pack_q != '0) |-> b_cmd.row_bytes <= DIM_W'(1024)
      && (DIM_W'(b_cmd.rows) << b_pack_q) == k_len);
  assert property (@(posedge clk) disable iff (!rst_n) issue_a |-> !a_slack[DIM_W-1]);
  assert property (@(posedge clk) disable iff (!rst_n) $signed(
      a_loaded - a_released
  ) >= 0 && $signed(
      b_loaded - b_released
  ) >= 0);
`endif

endmodule
