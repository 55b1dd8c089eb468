module mar_dma_wr
  import mar_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    parameter type spad_req_t = mar_spad_req_t,
    parameter type spad_rsp_t = mar_spad_rsp_t,
    parameter int unsigned SLOTS = 8,
    localparam int unsigned SlotW = $clog2(SLOTS)
) (
    input logic clk,
    input logic rst_n,
    input logic run,

    // command hand-over, index 0 is the hi port
    input  logic                      cmd_take,
    input  logic                      cmd_port,
    // tag and ctx stay in the slot table
    /* verilator lint_off UNUSEDSIGNAL */
    input  mar_dma_cmd_t              cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [ SlotW-1:0] cmd_slot,
    output logic         [       1:0] port_free,
    input  logic         [ SLOTS-1:0] slot_error,
    output logic         [ SLOTS-1:0] slot_busy,
    output logic         [ SLOTS-1:0] slot_issue,
    output logic         [ SLOTS-1:0] error_set,
    output logic         [ADDR_W-1:0] error_addr,

    // AXI write address, data and response
    output logic        aw_valid,
    input  logic        aw_ready,
    output mar_axi_ax_t aw,
    output logic        w_valid,
    input  logic        w_ready,
    output mar_axi_w_t  w,
    input  logic        b_valid,
    output logic        b_ready,
    input  mar_axi_b_t  b,

    // spad read for stores
    output logic      spad_rd_valid,
    input  logic      spad_rd_ready,
    output spad_req_t spad_rd,
    input  logic      spad_rd_rsp_valid,
    input  spad_rsp_t spad_rd_rsp
);

  localparam int unsigned Trackers = CFG.MAX_WR;
  localparam int unsigned TrkW = (Trackers > 1) ? $clog2(Trackers) : 1;
  localparam int unsigned PageW = ADDR_W - 12;
  localparam int unsigned OffsetW = $clog2(LINE_BYTES);
  localparam int unsigned PageBeatW = 12 - OffsetW;
  localparam int unsigned RowBeatW = DIM_W - OffsetW + 1;
  localparam int unsigned ImmW = 8 * RECORD_BYTES;
  localparam int unsigned DataDepth = 6;
  localparam int unsigned PendW = $clog2(DataDepth + 1);
  localparam int unsigned PlanDepth = DataDepth + 2;
  localparam int unsigned PlanCountW = $clog2(PlanDepth + 1);

  typedef struct packed {
    logic                   active;
    logic [SlotW-1:0]       slot;
    logic                   rec;
    logic [ImmW-1:0]        imm;
    logic                   half;
    logic [DIM_W-1:0]       rows_left;
    logic [DIM_W-1:0]       bytes_m1;
    logic [31:0]            ext_stride;
    logic [SPAD_LINE_W-1:0] spad_stride;
    logic [PageW-1:0]       page;
    logic [PageW-1:0]       page_next;
    logic [PageBeatW-1:0]   beat;
    logic [OffsetW-1:0]     offset;
    logic [RowBeatW-1:0]    beats_m1;
    logic [RowBeatW-1:0]    row_beat;
    logic [RowBeatW-1:0]    row_beats_m1;
    logic [ADDR_W-1:0]      next_row;
    logic [SPAD_LINE_W-1:0] row_line;
  } split_t;

  typedef struct packed {
    logic [SlotW-1:0]     slot;
    logic                 rec;
    logic [ImmW-1:0]      imm;
    mar_spad_addr_t       line;
    logic [RowBeatW-1:0]  row_beat;
    logic [RowBeatW-1:0]  row_beats_m1;
    logic [RowBeatW-1:0]  row_lines_m1;
    logic [OffsetW-1:0]   offset;
    logic [OffsetW-1:0]   last_byte;
    logic [PageBeatW-1:0] len;
  } burst_t;

  typedef struct packed {
    mar_axi_ax_t ax;
    burst_t      burst;
  } aw_entry_t;

  typedef struct packed {
    logic [SlotW-1:0]      slot;
    logic                  consume;
    logic                  rec;
    logic [ImmW-1:0]       imm;
    logic                  lo_cur;
    logic [OffsetW-1:0]    shift;
    logic [LINE_BYTES-1:0] strb;
    logic                  last;
  } plan_t;

  split_t                               split_q         [       2];
  logic                                 sel;
  split_t                               st;
  logic       [          PageBeatW-1:0] room_m1;
  logic                                 ends_row;
  logic       [          PageBeatW-1:0] burst_len;
  logic                                 stop;
  logic                                 step;
  logic       [                DIM_W:0] next_beats_sum;
  aw_entry_t                            aw_push;
  logic                                 aw_push_ready;
  aw_entry_t                            aw_head;

  logic       [           Trackers-1:0] trk_busy_q;
  logic       [              SlotW-1:0] trk_slot_q      [Trackers];
  logic       [               TrkW-1:0] free_trk;
  logic                                 free_any;
  logic       [               TrkW-1:0] b_trk;

  logic                                 wq_push;
  logic                                 wq_push_ready;
  logic                                 wq_valid;
  logic                                 wq_pop;
  burst_t                               wq_head;
  logic       [                    1:0] aw_count;
  logic       [ $clog2(Trackers+1)-1:0] wq_count;
  logic       [                    1:0] rd_count;
  logic       [         PlanCountW-1:0] plan_count;
  logic       [$clog2(DataDepth+1)-1:0] data_count;
  logic       [                    1:0] w_count;
  logic                                 data_push_ready;
  logic                                 gen_valid_q;
  burst_t                               gen_q;
  logic                                 gen_consume;
  logic                                 gen_go;
  logic                                 gen_end;
  logic       [         LINE_BYTES-1:0] strb_first;
  logic       [         LINE_BYTES-1:0] strb_last;
  plan_t                                plan_push;
  logic                                 plan_push_ready;
  logic                                 plan_valid;
  logic                                 plan_pop;
  plan_t                                plan;
  spad_req_t                            rd_req;
  logic                                 rd_push_ready;
  logic       [              PendW-1:0] pend_q;

  logic                                 data_valid;
  logic       [             LINE_W-1:0] data_head;
  logic                                 data_pop;
  logic       [             LINE_W-1:0] prev_q;
  logic       [             LINE_W-1:0] cur;
  logic       [             LINE_W-1:0] align_lo;
  logic       [             LINE_W-1:0] align_line;
  mar_axi_w_t                           w_push;
  logic                                 w_push_ready;

  // burst split, the hi port goes first
  assign sel = !split_q[0].active;
  assign st = split_q[sel];
  assign room_m1 = ~st.beat;
  assign ends_row = (st.beats_m1 <= RowBeatW'(room_m1));
  assign burst_len = ends_row ? PageBeatW'(st.beats_m1) : room_m1;
  assign stop = st.active && slot_error[st.slot];
  assign step = st.active && !stop && run && free_any && aw_push_ready;
  assign next_beats_sum = (DIM_W + 1)'(st.next_row[OffsetW-1:0]) + (DIM_W + 1)'(st.bytes_m1);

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
    aw_push                    = '0;
    aw_push.ax.id              = AXI_ID_W'(free_trk);
    aw_push.ax.addr            = {st.page, st.beat, OffsetW'(0)};
    aw_push.ax.len             = 8'(burst_len);
    aw_push.ax.size            = AXI_SIZE_32B;
    aw_push.ax.burst           = AXI_BURST_INCR;
    aw_push.ax.cache           = 4'b0011;
    aw_push.ax.prot            = 3'b000;
    aw_push.burst.slot         = st.slot;
    aw_push.burst.rec          = st.rec;
    aw_push.burst.imm          = st.imm;
    aw_push.burst.line.half    = st.half;
    aw_push.burst.line.line    = st.row_line + SPAD_LINE_W'(st.row_beat);
    aw_push.burst.row_beat     = st.row_beat;
    aw_push.burst.row_beats_m1 = st.row_beats_m1;
    aw_push.burst.row_lines_m1 = RowBeatW'(st.bytes_m1 >> OffsetW);
    aw_push.burst.offset       = st.offset;
    aw_push.burst.last_byte    = st.offset + st.bytes_m1[OffsetW-1:0];
    aw_push.burst.len          = burst_len;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < 2; p++) begin
        split_q[p] <= '0;
      end
    end else begin
      // next position of the selected port
      if (stop) begin
        split_q[sel].active <= 1'b0;
      end else if (step) begin
        if (!ends_row) begin
          split_q[sel].page      <= st.page_next;
          split_q[sel].page_next <= st.page_next + 1'b1;
          split_q[sel].beat      <= '0;
          split_q[sel].beats_m1  <= st.beats_m1 - RowBeatW'(room_m1) - 1'b1;
          split_q[sel].row_beat  <= st.row_beat + RowBeatW'(room_m1) + 1'b1;
        end else if (st.rows_left == '0) begin
          split_q[sel].active <= 1'b0;
        end else begin
          split_q[sel].rows_left    <= st.rows_left - 1'b1;
          split_q[sel].page         <= st.next_row[ADDR_W-1:12];
          split_q[sel].page_next    <= st.next_row[ADDR_W-1:12] + 1'b1;
          split_q[sel].beat         <= st.next_row[11:OffsetW];
          split_q[sel].offset       <= st.next_row[OffsetW-1:0];
          split_q[sel].beats_m1     <= RowBeatW'(next_beats_sum >> OffsetW);
          split_q[sel].row_beat     <= '0;
          split_q[sel].row_beats_m1 <= RowBeatW'(next_beats_sum >> OffsetW);
          split_q[sel].next_row     <= st.next_row + ADDR_W'(st.ext_stride);
          split_q[sel].row_line     <= st.row_line + st.spad_stride;
        end
      end

      // new command
      if (cmd_take) begin
        split_q[cmd_port].active <= (cmd.rows != '0) && (cmd.row_bytes != '0);
        split_q[cmd_port].slot <= cmd_slot;
        split_q[cmd_port].rec <= (cmd.op == DMA_RECORD);
        split_q[cmd_port].imm <= cmd.imm;
        split_q[cmd_port].half <= cmd.spad_addr.half;
        split_q[cmd_port].rows_left <= cmd.rows - 1'b1;
        split_q[cmd_port].bytes_m1 <= cmd.row_bytes - 1'b1;
        split_q[cmd_port].ext_stride <= cmd.ext_stride;
        split_q[cmd_port].spad_stride <= cmd.spad_stride;
        split_q[cmd_port].page <= cmd.ext_addr[ADDR_W-1:12];
        split_q[cmd_port].page_next <= cmd.ext_addr[ADDR_W-1:12] + 1'b1;
        split_q[cmd_port].beat <= cmd.ext_addr[11:OffsetW];
        split_q[cmd_port].offset <= cmd.ext_addr[OffsetW-1:0];
        split_q[cmd_port].beats_m1     <= RowBeatW'(((DIM_W + 1)'(cmd.ext_addr[OffsetW-1:0])
            + (DIM_W + 1)'(cmd.row_bytes - 1'b1)) >> OffsetW);
        split_q[cmd_port].row_beat <= '0;
        split_q[cmd_port].row_beats_m1 <= RowBeatW'(((DIM_W + 1)'(cmd.ext_addr[OffsetW-1:0])
            + (DIM_W + 1)'(cmd.row_bytes - 1'b1)) >> OffsetW);
        split_q[cmd_port].next_row <= cmd.ext_addr + ADDR_W'(cmd.ext_stride);
        split_q[cmd_port].row_line <= cmd.spad_addr.line;
      end
    end
  end

  assign port_free[0] = !split_q[0].active;
  assign port_free[1] = !split_q[1].active;

  mar_fifo #(
      .data_t(aw_entry_t),
      .DEPTH (2)
  ) u_aw_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(step),
      .push_ready(aw_push_ready),
      .push_data (aw_push),
      .pop_valid (aw_valid),
      .pop_ready (aw_ready),
      .pop_data  (aw_head),
      .count     (aw_count)
  );

  assign aw = aw_head.ax;

  // write trackers, one per AWID
  assign b_ready = run;
  assign b_trk = TrkW'(b.id);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_busy_q <= '0;
      for (int i = 0; i < Trackers; i++) begin
        trk_slot_q[i] <= '0;
      end
    end else begin
      if (b_valid && b_ready) trk_busy_q[b_trk] <= 1'b0;
      if (step) begin
        trk_busy_q[free_trk] <= 1'b1;
        trk_slot_q[free_trk] <= st.slot;
      end
    end
  end

  always_comb begin
    error_set = '0;
    if (b_valid && b_ready && b.resp[1]) error_set[trk_slot_q[b_trk]] = 1'b1;
  end

  // burst address per tracker, for error reports
  logic [ADDR_W-1:0] trk_addr_q[Trackers];

  always_ff @(posedge clk) begin
    if (step) trk_addr_q[free_trk] <= aw_push.ax.addr;
  end

  assign error_addr = trk_addr_q[b_trk];

  // bursts whose address is out, in AW order
  assign wq_push = aw_valid && aw_ready;

  mar_fifo #(
      .data_t(burst_t),
      .DEPTH (Trackers)
  ) u_wq_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(wq_push),
      .push_ready(wq_push_ready),
      .push_data (aw_head.burst),
      .pop_valid (wq_valid),
      .pop_ready (wq_pop),
      .pop_data  (wq_head),
      .count     (wq_count)
  );

  // beat plan and spad reads
  assign gen_consume = !gen_q.rec && (gen_q.row_beat <= gen_q.row_lines_m1) && !slot_error[gen_q.slot];
  assign gen_go = gen_valid_q && plan_push_ready
      && (!gen_consume || (rd_push_ready && pend_q < PendW'(DataDepth)));
  assign gen_end = gen_go && (gen_q.len == '0);
  assign wq_pop = wq_valid && (!gen_valid_q || gen_end);
  assign strb_first = {LINE_BYTES{1'b1}} << gen_q.offset;
  assign strb_last = {LINE_BYTES{1'b1}} >> (OffsetW'(LINE_BYTES - 1) - gen_q.last_byte);

  always_comb begin
    plan_push.slot    = gen_q.slot;
    plan_push.consume = gen_consume;
    plan_push.rec     = gen_q.rec;
    plan_push.imm     = gen_q.imm;
    plan_push.lo_cur  = (gen_q.offset == '0);
    plan_push.shift   = OffsetW'(LINE_BYTES) - gen_q.offset;
    plan_push.strb    = '1;
    if (gen_q.row_beat == '0) plan_push.strb &= strb_first;
    if (gen_q.row_beat == gen_q.row_beats_m1) plan_push.strb &= strb_last;
    plan_push.last = (gen_q.len == '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_valid_q <= 1'b0;
    end else if (wq_pop) begin
      gen_valid_q <= 1'b1;
    end else if (gen_end) begin
      gen_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (wq_pop) begin
      gen_q <= wq_head;
    end else if (gen_go) begin
      gen_q.len <= gen_q.len - 1'b1;
      gen_q.row_beat <= gen_q.row_beat + 1'b1;
      gen_q.line.line <= gen_q.line.line + 1'b1;
    end
  end

  always_comb begin
    rd_req           = '0;
    rd_req.we        = 1'b0;
    rd_req.addr.half = gen_q.line.half;
    rd_req.addr.line = gen_q.line.line;
  end

  mar_fifo #(
      .data_t(spad_req_t),
      .DEPTH (2)
  ) u_rd_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(gen_go && gen_consume),
      .push_ready(rd_push_ready),
      .push_data (rd_req),
      .pop_valid (spad_rd_valid),
      .pop_ready (spad_rd_ready),
      .pop_data  (spad_rd),
      .count     (rd_count)
  );

  mar_fifo #(
      .data_t(plan_t),
      .DEPTH (PlanDepth)
  ) u_plan_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(gen_go),
      .push_ready(plan_push_ready),
      .push_data (plan_push),
      .pop_valid (plan_valid),
      .pop_ready (plan_pop),
      .pop_data  (plan),
      .count     (plan_count)
  );

  // line reads in flight or waiting, bounded by the data buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q <= '0;
    end else begin
      pend_q <= pend_q + PendW'(gen_go && gen_consume) - PendW'(data_pop);
    end
  end

  mar_fifo #(
      .data_t(logic [LINE_W-1:0]),
      .DEPTH (DataDepth)
  ) u_data_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(spad_rd_rsp_valid),
      .push_ready(data_push_ready),
      .push_data (spad_rd_rsp.rdata),
      .pop_valid (data_valid),
      .pop_ready (data_pop),
      .pop_data  (data_head),
      .count     (data_count)
  );

  // realign to the external address
  assign plan_pop = plan_valid && (!plan.consume || data_valid) && w_push_ready;
  assign data_pop = plan_pop && plan.consume;

  always_comb begin
    if (plan.rec) cur = LINE_W'(plan.imm);
    else if (plan.consume) cur = data_head;
    else cur = '0;
  end

  assign align_lo   = plan.lo_cur ? cur : prev_q;
  assign align_line = LINE_W'({cur, align_lo} >> {plan.shift, 3'b000});

  always_ff @(posedge clk) begin
    if (data_pop) prev_q <= data_head;
  end

  // a failed command still owes its W beats, sent without strobes
  always_comb begin
    w_push.data = align_line;
    w_push.strb = slot_error[plan.slot] ? '0 : plan.strb;
    w_push.last = plan.last;
  end

  mar_fifo #(
      .data_t(mar_axi_w_t),
      .DEPTH (2)
  ) u_w_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(plan_pop),
      .push_ready(w_push_ready),
      .push_data (w_push),
      .pop_valid (w_valid),
      .pop_ready (w_ready),
      .pop_data  (w),
      .count     (w_count)
  );

  // bursts handed to the address queue, by command
  always_comb begin
    slot_issue = '0;
    if (step) slot_issue[st.slot] = 1'b1;
  end

  // commands still owning a split state or a tracker
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_busy[s] = 1'b0;
      for (int p = 0; p < 2; p++) begin
        if (split_q[p].active && split_q[p].slot == SlotW'(s)) slot_busy[s] = 1'b1;
      end
      for (int i = 0; i < Trackers; i++) begin
        if (trk_busy_q[i] && trk_slot_q[i] == SlotW'(s)) slot_busy[s] = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // burst shape
  assert property (@(posedge clk) disable iff (!rst_n)
      step |-> (32'(aw_push.ax.addr[11:0]) + ((32'(aw_push.ax.len) + 1) << OffsetW)) <= 32'd4096);
  assert property (@(posedge clk) disable iff (!rst_n) step |-> !trk_busy_q[free_trk]);

  // responses match open trackers, queues never overflow
  assert property (@(posedge clk) disable iff (!rst_n)
      b_valid |-> 32'(b.id) < Trackers && trk_busy_q[b_trk]);
  assert property (@(posedge clk) disable iff (!rst_n) wq_push |-> wq_push_ready);
  assert property (@(posedge clk) disable iff (!rst_n) pend_q <= PendW'(DataDepth));
  assert property (@(posedge clk) disable iff (!rst_n) data_pop |-> data_valid);
  assert property (@(posedge clk) disable iff (!rst_n) spad_rd_rsp_valid |-> data_push_ready);
  assert property (@(posedge clk) disable iff (!rst_n) 32'(aw_count) + 32'(wq_count) <= $countones(
      trk_busy_q
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(rd_count) + 32'(data_count) <= 32'(pend_q));
  assert property (@(posedge clk) disable iff (!rst_n) plan_count >= PlanCountW'(data_count));
  assert property (@(posedge clk) disable iff (!rst_n) !w_ready && w_count == 2'd2 |=> !plan_pop);

  // spad read handshake
  assert property (@(posedge clk) disable iff (!rst_n)
      spad_rd_valid && !spad_rd_ready |=> spad_rd_valid && $stable(
      spad_rd
  ));
`endif

endmodule
