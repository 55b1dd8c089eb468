module mar_dma_rd
  import mar_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    parameter type spad_req_t = mar_spad_req_t,
    parameter int unsigned SLOTS = 8,
    localparam int unsigned SlotW = $clog2(SLOTS)
) (
    input logic clk,
    input logic rst_n,
    input logic run,

    // command hand-over to split 0 (hi), 1 (lo) or 2 (urgent lo)
    input  logic                           cmd_take,
    input  logic         [DMA_SPLIT_W-1:0] cmd_split,
    // tag, ctx and imm stay in the slot table
    /* verilator lint_off UNUSEDSIGNAL */
    input  mar_dma_cmd_t                   cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [      SlotW-1:0] cmd_slot,
    output logic         [ DMA_SPLITS-1:0] split_free,
    input  logic         [      SLOTS-1:0] slot_error,
    output logic         [      SLOTS-1:0] slot_busy,
    output logic         [      SLOTS-1:0] slot_issue,
    output logic         [      SLOTS-1:0] error_set,
    output logic         [     ADDR_W-1:0] error_addr,

    // AXI read address and data
    output logic        ar_valid,
    input  logic        ar_ready,
    output mar_axi_ax_t ar,
    input  logic        r_valid,
    output logic        r_ready,
    input  mar_axi_r_t  r,

    // spad fill
    output logic      spad_wr_valid,
    input  logic      spad_wr_ready,
    output spad_req_t spad_wr,

    // descriptor beats
    output logic              desc_valid,
    output logic [ SlotW-1:0] desc_slot,
    output logic [       1:0] desc_beat,
    output logic [LINE_W-1:0] desc_data
);

  localparam int unsigned Trackers = CFG.MAX_RD;
  localparam int unsigned TrkW = (Trackers > 1) ? $clog2(Trackers) : 1;
  localparam int unsigned PageW = ADDR_W - 12;
  localparam int unsigned OffsetW = $clog2(LINE_BYTES);
  localparam int unsigned RowLinesW = DIM_W - OffsetW + 1;
  localparam int unsigned BurstW = 7;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned OutQueueDepth = OutDepth - 1;
  localparam int unsigned OutQueueCountW = $clog2(OutQueueDepth + 1);
  localparam int unsigned OpenW = $clog2(Trackers + 1);
  localparam int unsigned Reserve = 2;

  typedef struct packed {
    logic                   active;
    logic                   second;
    logic [TrkW-1:0]        second_trk;
    logic [SlotW-1:0]       slot;
    logic                   desc;
    logic                   half;
    logic [DIM_W-1:0]       rows_left;
    logic [DIM_W-1:0]       bytes_m1;
    logic [RowLinesW-1:0]   row_lines;
    logic [31:0]            ext_stride;
    logic [SPAD_LINE_W-1:0] spad_stride;
    logic [PageW-1:0]       page;
    logic [PageW-1:0]       page_next;
    logic [11:0]            offset;
    logic [DIM_W-1:0]       rem_m1;
    logic [RowLinesW-1:0]   lines_left;
    logic [ADDR_W-1:0]      next_row;
    logic [SPAD_LINE_W-1:0] row_line;
    logic [SPAD_LINE_W-1:0] line;
  } split_t;

  typedef struct packed {
    logic [SlotW-1:0]   slot;
    logic               desc;
    logic               straddle;
    logic               seen;
    logic [OffsetW-1:0] offset;
    logic [BurstW-1:0]  beats_m1;
    logic [BurstW-1:0]  lines_m1;
    logic               ends_row;
    logic               tail_on_last;
    logic [OffsetW-1:0] last_m1;
    mar_spad_addr_t     addr;
  } track_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [LINE_W-1:0]   data;
    logic                error;
    logic                last;
  } beat_t;

  typedef struct packed {
    logic              write;
    logic              desc;
    logic              release_trk;
    logic [TrkW-1:0]   trk;
    logic [SlotW-1:0]  slot;
    mar_spad_addr_t    addr;
    logic [LINE_W-1:0] data;
  } out_t;

  split_t                           split_q         [DMA_SPLITS];
  logic        [   DMA_SPLIT_W-1:0] sel;
  logic                             sel_lo;
  split_t                           st;
  logic        [       OffsetW-1:0] st_offset_low;
  logic        [              11:0] room_m1;
  logic                             ends_row;
  logic                             straddle;
  logic        [               7:0] fit_lines;
  logic        [               7:0] burst_lines;
  logic        [        BurstW-1:0] burst_len;
  logic        [           DIM_W:0] end_sum;
  logic                             stop;
  logic                             step;
  logic                             alloc;
  logic                             ar_push_ready;
  logic        [               1:0] ar_need;
  logic                             ar_room;
  logic                             trk_room;
  logic        [         OpenW-1:0] ar_open_q;
  logic        [         OpenW-1:0] ar_limit;
  logic        [         OpenW-1:0] trk_count_q;
  mar_axi_ax_t                      ar_push;
  logic                             lo_push_ready;
  logic                             pri_push_ready;
  logic                             lo_ar_valid;
  logic                             pri_ar_valid;
  mar_axi_ax_t                      lo_ar;
  mar_axi_ax_t                      pri_ar;
  logic                             ar_pick_lo;
  logic                             ar_lock_q;
  logic        [               1:0] lo_ar_count;
  logic        [               1:0] pri_ar_count;

  logic        [      Trackers-1:0] trk_busy_q;
  track_t                           trk_q           [  Trackers];
  logic        [          TrkW-1:0] free_trk;
  logic                             free_any;
  track_t                           trk_new;
  logic                             release_valid;
  logic        [          TrkW-1:0] release_trk;

  logic                             beat_valid;
  logic                             beat_pop;
  beat_t                            beat_in;
  beat_t                            beat;
  logic        [          TrkW-1:0] beat_trk;
  track_t                           bt;
  logic                             last_beat;
  logic                             pair;
  logic                             tail;
  logic                             split_beat;
  logic                             pair_now;
  logic                             tail_now;
  logic                             emit;
  logic                             drop;
  logic                             a0_go;
  logic                             a0_second_q;
  logic        [    LINE_BYTES-1:0] tail_mask;
  logic                             beat_space;
  logic        [               1:0] beat_count;
  logic                             out_push_ready;
  logic        [     OutCountW-1:0] out_count;

  logic                             a1_valid_q;
  logic                             a1_pair_q;
  logic        [       OffsetW-1:0] a1_shift_q;
  logic        [    LINE_BYTES-1:0] a1_mask_q;
  out_t                             a1_q;
  logic        [        LINE_W-1:0] prev_data;
  logic        [        LINE_W-1:0] align_lo;
  logic        [        LINE_W-1:0] align_hi;
  logic        [        LINE_W-1:0] align_line;
  logic        [        LINE_W-1:0] byte_mask;
  out_t                             out_push;
  out_t                             out_head_q;
  logic                             out_valid_q;
  logic                             out_pop;
  logic                             out_load;
  out_t                             out_queue_head;
  logic                             out_queue_valid;
  logic                             out_queue_push;
  logic        [OutQueueCountW-1:0] out_queue_count;

  // burst split, hi first, then urgent lo, then lo
  always_comb begin
    if (split_q[DMA_SPLIT_HI].active) sel = DMA_SPLIT_W'(DMA_SPLIT_HI);
    else if (split_q[DMA_SPLIT_URGENT].active) sel = DMA_SPLIT_W'(DMA_SPLIT_URGENT);
    else sel = DMA_SPLIT_W'(DMA_SPLIT_LO);
  end

  assign sel_lo = (sel == DMA_SPLIT_W'(DMA_SPLIT_LO));
  assign st = split_q[sel];
  assign st_offset_low = st.offset[OffsetW-1:0];
  assign room_m1 = ~st.offset;
  assign ends_row = (st.rem_m1 <= DIM_W'(room_m1));
  assign straddle = !ends_row && (st.offset[11:OffsetW] == '1) && (st_offset_low != '0);
  assign fit_lines = {1'b0, ~st.offset[11:OffsetW]} + 8'(st_offset_low == '0);
  assign end_sum = (DIM_W + 1)'(st.rem_m1) + (DIM_W + 1)'(st_offset_low);

  always_comb begin
    if (ends_row) begin
      burst_lines = 8'(st.lines_left);
      burst_len   = BurstW'(end_sum >> OffsetW);
    end else if (straddle) begin
      burst_lines = 8'd1;
      burst_len   = BurstW'(1);
    end else begin
      burst_lines = fit_lines;
      burst_len   = ~st.offset[11:OffsetW];
    end
  end

  assign stop = st.active && !st.second && slot_error[st.slot];
  assign ar_need = st.second ? 2'd0 : straddle ? 2'd2 : 2'd1;

  // plain lo bursts leave Reserve reads and trackers to the urgent and hi splits
  assign ar_limit = sel_lo ? OpenW'(Trackers - Reserve) : OpenW'(Trackers);
  assign ar_room = ({1'b0, ar_open_q} + (OpenW + 1)'(ar_need) <= {1'b0, ar_limit});
  assign trk_room = free_any && (!sel_lo || (32'(trk_count_q) < Trackers - Reserve));
  assign ar_push_ready = sel_lo ? lo_push_ready : pri_push_ready;
  assign step = st.active && !stop && run && ar_push_ready && ar_room && (st.second || trk_room);
  assign alloc = step && !st.second;

  // first free tracker
  always_comb begin
    free_any = 1'b0;
    free_trk = '0;
    for (int i = Trackers - 1; i >= 0; i--) begin
      if (!trk_busy_q[i]) begin
        free_any = 1'b1;
        free_trk = TrkW'(i);
      end
    end
  end

  always_comb begin
    ar_push       = '0;
    ar_push.size  = AXI_SIZE_32B;
    ar_push.burst = AXI_BURST_INCR;
    ar_push.cache = 4'b0011;
    ar_push.prot  = 3'b000;
    if (st.second) begin
      ar_push.id   = AXI_ID_W'(st.second_trk);
      ar_push.addr = {st.page_next, 12'h000};
      ar_push.len  = 8'd0;
    end else begin
      ar_push.id   = AXI_ID_W'(free_trk);
      ar_push.addr = {st.page, st.offset[11:OffsetW], OffsetW'(0)};
      ar_push.len  = straddle ? 8'd0 : 8'(burst_len);
    end
  end

  always_comb begin
    trk_new              = '0;
    trk_new.slot         = st.slot;
    trk_new.desc         = st.desc;
    trk_new.straddle     = straddle;
    trk_new.offset       = st_offset_low;
    trk_new.beats_m1     = burst_len;
    trk_new.lines_m1     = BurstW'(burst_lines - 8'd1);
    trk_new.ends_row     = ends_row || (straddle && st.lines_left == RowLinesW'(1));
    trk_new.tail_on_last = (st_offset_low != '0) && (8'(burst_len) + 8'd1 == burst_lines);
    trk_new.last_m1      = st.bytes_m1[OffsetW-1:0];
    trk_new.addr.half    = st.half;
    trk_new.addr.line    = st.line;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < DMA_SPLITS; p++) begin
        split_q[p] <= '0;
      end
    end else begin
      // next position of the selected port
      if (stop) begin
        split_q[sel].active <= 1'b0;
      end else if (step) begin
        if (straddle && !st.second) begin
          split_q[sel].second     <= 1'b1;
          split_q[sel].second_trk <= free_trk;
        end else if (st.second && st.lines_left != RowLinesW'(1)) begin
          split_q[sel].second     <= 1'b0;
          split_q[sel].page       <= st.page_next;
          split_q[sel].page_next  <= st.page_next + 1'b1;
          split_q[sel].offset     <= {{(12 - OffsetW) {1'b0}}, st_offset_low};
          split_q[sel].rem_m1     <= st.rem_m1 - DIM_W'(LINE_BYTES);
          split_q[sel].lines_left <= st.lines_left - 1'b1;
          split_q[sel].line       <= st.line + 1'b1;
        end else if (!ends_row && !st.second) begin
          if (st_offset_low == '0) begin
            split_q[sel].page      <= st.page_next;
            split_q[sel].page_next <= st.page_next + 1'b1;
            split_q[sel].offset    <= '0;
          end else begin
            split_q[sel].offset <= {{(12 - OffsetW) {1'b1}}, st_offset_low};
          end
          split_q[sel].rem_m1     <= st.rem_m1 - DIM_W'({fit_lines, OffsetW'(0)});
          split_q[sel].lines_left <= st.lines_left - RowLinesW'(fit_lines);
          split_q[sel].line       <= st.line + SPAD_LINE_W'(fit_lines);
        end else if (st.rows_left == '0) begin
          split_q[sel].active <= 1'b0;
          split_q[sel].second <= 1'b0;
        end else begin
          split_q[sel].second     <= 1'b0;
          split_q[sel].rows_left  <= st.rows_left - 1'b1;
          split_q[sel].page       <= st.next_row[ADDR_W-1:12];
          split_q[sel].page_next  <= st.next_row[ADDR_W-1:12] + 1'b1;
          split_q[sel].offset     <= st.next_row[11:0];
          split_q[sel].next_row   <= st.next_row + ADDR_W'(st.ext_stride);
          split_q[sel].rem_m1     <= st.bytes_m1;
          split_q[sel].lines_left <= st.row_lines;
          split_q[sel].row_line   <= st.row_line + st.spad_stride;
          split_q[sel].line       <= st.row_line + st.spad_stride;
        end
      end

      // new command
      if (cmd_take) begin
        split_q[cmd_split].active      <= (cmd.rows != '0) && (cmd.row_bytes != '0);
        split_q[cmd_split].second      <= 1'b0;
        split_q[cmd_split].second_trk  <= '0;
        split_q[cmd_split].slot        <= cmd_slot;
        split_q[cmd_split].desc        <= (cmd.op == DMA_DESC);
        split_q[cmd_split].half        <= cmd.spad_addr.half;
        split_q[cmd_split].rows_left   <= cmd.rows - 1'b1;
        split_q[cmd_split].bytes_m1    <= cmd.row_bytes - 1'b1;
        split_q[cmd_split].row_lines   <= RowLinesW'((cmd.row_bytes - 1'b1) >> OffsetW) + 1'b1;
        split_q[cmd_split].ext_stride  <= cmd.ext_stride;
        split_q[cmd_split].spad_stride <= cmd.spad_stride;
        split_q[cmd_split].page        <= cmd.ext_addr[ADDR_W-1:12];
        split_q[cmd_split].page_next   <= cmd.ext_addr[ADDR_W-1:12] + 1'b1;
        split_q[cmd_split].offset      <= cmd.ext_addr[11:0];
        split_q[cmd_split].rem_m1      <= cmd.row_bytes - 1'b1;
        split_q[cmd_split].lines_left  <= RowLinesW'((cmd.row_bytes - 1'b1) >> OffsetW) + 1'b1;
        split_q[cmd_split].next_row    <= cmd.ext_addr + ADDR_W'(cmd.ext_stride);
        split_q[cmd_split].row_line    <= cmd.spad_addr.line;
        split_q[cmd_split].line        <= cmd.spad_addr.line;
      end
    end
  end

  // a straddling line reserves two of the outstanding reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_open_q   <= '0;
      trk_count_q <= '0;
    end else begin
      ar_open_q <= ar_open_q + OpenW'(step ? ar_need : 2'd0) - OpenW'(r_valid && r_ready && r.last);
      trk_count_q <= trk_count_q + OpenW'(alloc) - OpenW'(release_valid);
    end
  end

  for (genvar p = 0; p < DMA_SPLITS; p++) begin : g_split_free
    assign split_free[p] = !split_q[p].active;
  end

  // address queues, hi and urgent bursts apart from plain lo bursts
  mar_fifo #(
      .data_t(mar_axi_ax_t),
      .DEPTH (2)
  ) u_pri_ar_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(step && !sel_lo),
      .push_ready(pri_push_ready),
      .push_data (ar_push),
      .pop_valid (pri_ar_valid),
      .pop_ready (ar_ready && !ar_pick_lo),
      .pop_data  (pri_ar),
      .count     (pri_ar_count)
  );

  mar_fifo #(
      .data_t(mar_axi_ax_t),
      .DEPTH (2)
  ) u_lo_ar_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(step && sel_lo),
      .push_ready(lo_push_ready),
      .push_data (ar_push),
      .pop_valid (lo_ar_valid),
      .pop_ready (ar_ready && ar_pick_lo),
      .pop_data  (lo_ar),
      .count     (lo_ar_count)
  );

  // Plain lo bursts wait while an urgent command is split, even when the urgent split stalls
  // for a tracker, so that none is issued after an urgent command was taken. A plain burst once
  // presented stays on AR until its handshake.
  assign ar_pick_lo = ar_lock_q || (!pri_ar_valid && !split_q[DMA_SPLIT_URGENT].active);
  assign ar_valid   = ar_pick_lo ? lo_ar_valid : pri_ar_valid;
  assign ar         = ar_pick_lo ? lo_ar : pri_ar;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ar_lock_q <= 1'b0;
    else ar_lock_q <= ar_valid && !ar_ready && ar_pick_lo;
  end

  // read data intake
  assign beat_in.id    = r.id;
  assign beat_in.data  = r.data;
  assign beat_in.error = r.resp[1];
  assign beat_in.last  = r.last;

  mar_fifo #(
      .data_t(beat_t),
      .DEPTH (2)
  ) u_beat_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(r_valid && run),
      .push_ready(beat_space),
      .push_data (beat_in),
      .pop_valid (beat_valid),
      .pop_ready (beat_pop),
      .pop_data  (beat),
      .count     (beat_count)
  );

  assign r_ready = beat_space && run;

  // tracker lookup by id
  assign beat_trk = TrkW'(beat.id);
  assign bt = trk_q[beat_trk];
  assign last_beat = (bt.beats_m1 == '0);
  assign pair = (bt.offset != '0) && bt.seen;
  assign tail = (bt.offset == '0) || (last_beat && bt.tail_on_last);
  assign split_beat = pair && tail;
  assign pair_now = pair && !a0_second_q;
  assign tail_now = tail && (a0_second_q || !pair);
  assign emit = pair_now || tail_now;
  assign drop = slot_error[bt.slot] || beat.error;
  assign tail_mask = {LINE_BYTES{1'b1}} >> (OffsetW'(LINE_BYTES - 1) - bt.last_m1);
  assign a0_go = beat_valid && (out_count + OutCountW'(a1_valid_q) < OutCountW'(OutDepth));
  assign beat_pop = a0_go && (!split_beat || a0_second_q);

  always_comb begin
    error_set = '0;
    if (beat_pop && beat.error) error_set[bt.slot] = 1'b1;
  end

  // address of the next beat per tracker, for error reports
  logic [ADDR_W-OffsetW-1:0] trk_beat_addr_q[Trackers];

  always_ff @(posedge clk) begin
    if (beat_pop) trk_beat_addr_q[beat_trk] <= trk_beat_addr_q[beat_trk] + 1'b1;
    if (alloc) trk_beat_addr_q[free_trk] <= ar_push.addr[ADDR_W-1:OffsetW];
  end

  assign error_addr = {trk_beat_addr_q[beat_trk], OffsetW'(0)};

  // trackers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_busy_q  <= '0;
      a0_second_q <= 1'b0;
      for (int i = 0; i < Trackers; i++) begin
        trk_q[i] <= '0;
      end
    end else begin
      if (a0_go && split_beat) a0_second_q <= !a0_second_q;

      if (a0_go) begin
        if (emit) begin
          trk_q[beat_trk].addr.line <= bt.addr.line + 1'b1;
          trk_q[beat_trk].lines_m1  <= bt.lines_m1 - 1'b1;
        end
        if (beat_pop) begin
          trk_q[beat_trk].beats_m1 <= bt.beats_m1 - 1'b1;
          trk_q[beat_trk].seen     <= 1'b1;
        end
      end

      if (release_valid) trk_busy_q[release_trk] <= 1'b0;

      if (alloc) begin
        trk_busy_q[free_trk] <= 1'b1;
        trk_q[free_trk]      <= trk_new;
      end
    end
  end

  // previous beat per tracker
  mar_ram_1r1w #(
      .WIDTH(LINE_W),
      .DEPTH(Trackers)
  ) u_prev_ram (
      .clk    (clk),
      .wr_en  (beat_pop),
      .wr_addr(beat_trk),
      .wr_data(beat.data),
      .rd_en  (a0_go && pair_now),
      .rd_addr(beat_trk),
      .rd_data(prev_data)
  );

  // stage a1 holds the shifter inputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a1_valid_q <= 1'b0;
    end else begin
      a1_valid_q <= a0_go && ((emit && !drop) || (beat_pop && last_beat));
    end
  end

  always_ff @(posedge clk) begin
    if (a0_go) begin
      a1_pair_q        <= pair_now;
      a1_shift_q       <= bt.offset;
      a1_mask_q        <= (bt.lines_m1 == '0 && bt.ends_row) ? tail_mask : '1;
      a1_q.data        <= beat.data;
      a1_q.write       <= emit && !drop && !bt.desc;
      a1_q.desc        <= emit && !drop && bt.desc;
      a1_q.release_trk <= beat_pop && last_beat;
      a1_q.trk         <= beat_trk;
      a1_q.slot        <= bt.slot;
      a1_q.addr        <= bt.addr;
    end
  end

  // realign and pad
  assign align_lo   = a1_pair_q ? prev_data : a1_q.data;
  assign align_hi   = a1_pair_q ? a1_q.data : '0;
  assign align_line = LINE_W'({align_hi, align_lo} >> {a1_shift_q, 3'b000});

  always_comb begin
    for (int b = 0; b < LINE_BYTES; b++) begin
      byte_mask[8*b+:8] = {8{a1_mask_q[b]}};
    end
  end

  always_comb begin
    out_push      = a1_q;
    out_push.data = align_line & byte_mask;
  end

  // Output queue behind a head register. The scratchpad write leaves from the register because
  // in the engine it passes the scratchpad arbiter and a feed port's fetch within the same
  // cycle. A line that finds the head register free goes straight to it.
  assign out_load = !out_valid_q || out_pop;
  assign out_queue_push = a1_valid_q && !(out_load && !out_queue_valid);
  assign out_count = OutCountW'(out_queue_count) + OutCountW'(out_valid_q);

  mar_fifo #(
      .data_t(out_t),
      .DEPTH (OutQueueDepth)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(out_queue_push),
      .push_ready(out_push_ready),
      .push_data (out_push),
      .pop_valid (out_queue_valid),
      .pop_ready (out_load),
      .pop_data  (out_queue_head),
      .count     (out_queue_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_valid_q <= 1'b0;
    else if (out_load) out_valid_q <= out_queue_valid || a1_valid_q;
  end

  always_ff @(posedge clk) begin
    if (out_load && out_queue_valid) out_head_q <= out_queue_head;
    else if (out_load && a1_valid_q) out_head_q <= out_push;
  end

  assign out_pop = out_valid_q && (!out_head_q.write || spad_wr_ready);
  assign spad_wr_valid = out_valid_q && out_head_q.write;

  always_comb begin
    spad_wr       = '0;
    spad_wr.we    = 1'b1;
    spad_wr.addr  = out_head_q.addr;
    spad_wr.wdata = out_head_q.data;
  end

  assign release_valid = out_pop && out_head_q.release_trk;
  assign release_trk   = out_head_q.trk;

  // descriptor beat event
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_valid <= 1'b0;
    end else begin
      desc_valid <= out_pop && out_head_q.desc;
    end
  end

  always_ff @(posedge clk) begin
    if (out_pop && out_head_q.desc) begin
      desc_slot <= out_head_q.slot;
      desc_beat <= out_head_q.addr.line[1:0];
      desc_data <= out_head_q.data;
    end
  end

  // bursts handed to the address queue, by command
  always_comb begin
    slot_issue = '0;
    if (step) slot_issue[st.slot] = 1'b1;
  end

  // commands still owning a split state or a tracker
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_busy[s] = 1'b0;
      for (int p = 0; p < DMA_SPLITS; p++) begin
        if (split_q[p].active && split_q[p].slot == SlotW'(s)) slot_busy[s] = 1'b1;
      end
      for (int i = 0; i < Trackers; i++) begin
        if (trk_busy_q[i] && trk_q[i].slot == SlotW'(s)) slot_busy[s] = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // burst shape
  assert property (@(posedge clk) disable iff (!rst_n)
      step |-> (32'(ar_push.addr[11:0]) + ((32'(ar_push.len) + 1) << OffsetW)) <= 32'd4096);
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !trk_busy_q[free_trk]);
  assert property (@(posedge clk) disable iff (!rst_n) 32'(ar_open_q) <= Trackers);
  assert property (@(posedge clk) disable iff (!rst_n) 32'(trk_count_q) == $countones(trk_busy_q));
  assert property (@(posedge clk) disable iff (!rst_n) ar_lock_q |-> lo_ar_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
      step && !st.second |-> 8'(burst_len) + 8'd1 >= burst_lines);

  // read data belongs to an open tracker and ends where the tracker expects
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> 32'(beat.id) < Trackers && trk_busy_q[beat_trk]);
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_pop |-> beat.last == (last_beat || (bt.straddle && !bt.seen)));
  assert property (@(posedge clk) disable iff (!rst_n) a1_valid_q |-> out_push_ready);
  assert property (@(posedge clk) disable iff (!rst_n) !out_valid_q |-> !out_queue_valid);
  assert property (@(posedge clk) disable iff (!rst_n) !r_ready |-> beat_count == 2'd2 || !run);

  // address queue holds bursts of open trackers only
  logic [Trackers-1:0] trk_straddle;

  always_comb begin
    for (int i = 0; i < Trackers; i++) begin
      trk_straddle[i] = trk_busy_q[i] && trk_q[i].straddle;
    end
  end

  // a straddling tracker owns two queue entries once its second burst is pushed
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(pri_ar_count) + 32'(lo_ar_count) + 32'(split_q[DMA_SPLIT_HI].second)
      + 32'(split_q[DMA_SPLIT_LO].second) + 32'(split_q[DMA_SPLIT_URGENT].second)
      <= $countones(
      trk_busy_q
  ) + $countones(
      trk_straddle
  ));

  assert property (@(posedge clk) disable iff (!rst_n) emit && a0_go |-> 8'(bt.lines_m1) <= 8'(bt.beats_m1) + 8'd1);

  // spad fill handshake
  assert property (@(posedge clk) disable iff (!rst_n)
      spad_wr_valid && !spad_wr_ready |=> spad_wr_valid && $stable(
      spad_wr
  ));
`endif

endmodule
