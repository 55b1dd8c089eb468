module mar_dma
  import mar_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    parameter type axi_req_t = mar_axi_req_t,
    parameter type axi_rsp_t = mar_axi_rsp_t,
    parameter type spad_req_t = mar_spad_req_t,
    parameter type spad_rsp_t = mar_spad_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // AXI4 master
    output axi_req_t m_axi_req,
    input  axi_rsp_t m_axi_rsp,

    // high-priority commands from mar_cmd
    input  logic           hi_cmd_valid,
    output logic           hi_cmd_ready,
    input  mar_dma_cmd_t   hi_cmd,
    output logic           hi_done_valid,
    output mar_dma_done_t  hi_done,
    output logic           desc_beat_valid,
    output mar_desc_beat_t desc_beat,

    // low-priority commands from mar_seq
    input  logic          lo_cmd_valid,
    output logic          lo_cmd_ready,
    input  mar_dma_cmd_t  lo_cmd,
    output logic          lo_done_valid,
    output mar_dma_done_t lo_done,

    // spad fill
    output logic      spad_wr_valid,
    input  logic      spad_wr_ready,
    output spad_req_t spad_wr,

    // spad read for stores
    output logic      spad_rd_valid,
    input  logic      spad_rd_ready,
    output spad_req_t spad_rd,
    input  logic      spad_rd_rsp_valid,
    input  spad_rsp_t spad_rd_rsp,

    // abort of one context's commands
    input logic                 abort_valid,
    input logic [ CTX_ID_W-1:0] abort_ctx,
    // per sequencer instance, named in tag[SEQ_INST_LSB], a cancel of its low-port commands
    input logic [SEQ_INSTS-1:0] lo_cancel,

    // per sequencer instance, the cycle after an error response to one of its low-port commands
    output logic [SEQ_INSTS-1:0] lo_error,

    // error responses
    output logic                err_valid,
    output logic [CTX_ID_W-1:0] err_ctx,
    output logic [  ADDR_W-1:0] err_addr,

    output logic idle
);

  localparam int unsigned Slots = 8;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned PortHi = 0;
  localparam int unsigned PortLo = 1;

  logic                           run_q;
  logic         [      Slots-1:0] slot_valid_q;
  logic         [      Slots-1:0] slot_port_q;
  logic         [      Slots-1:0] slot_error_q;
  logic         [      TAG_W-1:0] slot_tag_q    [Slots];
  logic         [   CTX_ID_W-1:0] slot_ctx_q    [Slots];
  logic         [      SlotW-1:0] free_slot;
  logic                           free_any;
  logic         [      Slots-1:0] free_mask;
  logic                           free_two;
  logic         [ DMA_SPLITS-1:0] rd_split_free;
  logic         [            1:0] wr_port_free;
  logic                           hi_is_read;
  logic                           lo_is_read;
  logic                           lo_urgent;
  logic         [DMA_SPLIT_W-1:0] take_split;
  logic                           take;
  logic                           take_port;
  logic                           take_read;
  mar_dma_cmd_t                   take_cmd;
  mar_dma_cmd_t                   engine_cmd;
  logic         [      Slots-1:0] rd_busy;
  logic         [      Slots-1:0] wr_busy;
  logic         [      Slots-1:0] rd_issue;
  logic         [      Slots-1:0] wr_issue;
  logic         [      Slots-1:0] slot_issued_q;
  logic         [      Slots-1:0] rd_error_set;
  logic         [      Slots-1:0] wr_error_set;
  logic         [     ADDR_W-1:0] rd_error_addr;
  logic         [     ADDR_W-1:0] wr_error_addr;
  logic         [      Slots-1:0] abort_hit;
  logic         [      Slots-1:0] cancel_hit;
  logic                           lo_discard;
  logic         [      Slots-1:0] finished;
  logic         [      Slots-1:0] hi_finished;
  logic         [      Slots-1:0] lo_finished;
  logic         [      SlotW-1:0] hi_pick;
  logic         [      SlotW-1:0] lo_pick;
  logic                           desc_valid;
  logic         [      SlotW-1:0] desc_slot;
  logic         [            1:0] desc_index;
  logic         [     LINE_W-1:0] desc_data;

  // intake, the hi port wins
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) run_q <= 1'b0;
    else run_q <= 1'b1;
  end

  always_comb begin
    free_any  = 1'b0;
    free_slot = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (!slot_valid_q[s]) begin
        free_any  = 1'b1;
        free_slot = SlotW'(s);
      end
    end
  end

  function automatic logic cancelled(mar_seq_inst_t inst);
    logic hit;
    hit = 1'b0;
    for (int i = 0; i < SEQ_INSTS; i++) begin
      if (inst == mar_seq_inst_t'(i)) hit = lo_cancel[i];
    end
    return hit;
  endfunction

  // the last free slot is kept for an urgent load
  assign free_mask = ~slot_valid_q;
  assign free_two = |(free_mask & (free_mask - 1'b1));

  assign hi_is_read = (hi_cmd.op == DMA_LOAD) || (hi_cmd.op == DMA_DESC);
  assign lo_is_read = (lo_cmd.op == DMA_LOAD) || (lo_cmd.op == DMA_DESC);
  assign lo_urgent = lo_cmd.urgent && (lo_cmd.op == DMA_LOAD);
  assign hi_cmd_ready = run_q && free_any
      && (hi_is_read ? rd_split_free[DMA_SPLIT_HI] : wr_port_free[PortHi]);
  // a cancelled command is taken without a slot and dropped, and reports no done
  assign lo_discard = cancelled(lo_cmd.tag[SEQ_INST_LSB+:SEQ_INST_W]);
  assign lo_cmd_ready = run_q && (lo_discard || (!hi_cmd_valid
      && (lo_urgent ? free_any : free_two)
      && (lo_urgent ? rd_split_free[DMA_SPLIT_URGENT]
                    : lo_is_read ? rd_split_free[DMA_SPLIT_LO] : wr_port_free[PortLo])));

  assign take = (hi_cmd_valid && hi_cmd_ready) || (lo_cmd_valid && lo_cmd_ready && !lo_discard);
  // lo is never taken while hi is valid, so hi_cmd_valid alone selects the command and keeps
  // the ready logic out of the select of the split register inputs
  assign take_port = !hi_cmd_valid;
  assign take_cmd = take_port ? lo_cmd : hi_cmd;
  assign take_read = take_port ? lo_is_read : hi_is_read;
  assign take_split = !take_port ? DMA_SPLIT_W'(DMA_SPLIT_HI)
      : lo_urgent ? DMA_SPLIT_W'(DMA_SPLIT_URGENT) : DMA_SPLIT_W'(DMA_SPLIT_LO);

  // descriptor fetch is one 128-byte row, a record one 8-byte row
  always_comb begin
    engine_cmd = take_cmd;
    if (take_cmd.op == DMA_DESC) begin
      engine_cmd.rows      = DIM_W'(1);
      engine_cmd.row_bytes = DIM_W'(DESC_BYTES);
      engine_cmd.spad_addr = '0;
    end else if (take_cmd.op == DMA_RECORD) begin
      engine_cmd.rows      = DIM_W'(1);
      engine_cmd.row_bytes = DIM_W'(RECORD_BYTES);
    end
  end

  mar_dma_rd #(
      .CFG       (CFG),
      .spad_req_t(spad_req_t),
      .SLOTS     (Slots)
  ) u_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .run          (run_q),
      .cmd_take     (take && take_read),
      .cmd_split    (take_split),
      .cmd          (engine_cmd),
      .cmd_slot     (free_slot),
      .split_free   (rd_split_free),
      .slot_error   (slot_error_q),
      .slot_busy    (rd_busy),
      .slot_issue   (rd_issue),
      .error_set    (rd_error_set),
      .error_addr   (rd_error_addr),
      .ar_valid     (m_axi_req.ar_valid),
      .ar_ready     (m_axi_rsp.ar_ready),
      .ar           (m_axi_req.ar),
      .r_valid      (m_axi_rsp.r_valid),
      .r_ready      (m_axi_req.r_ready),
      .r            (m_axi_rsp.r),
      .spad_wr_valid(spad_wr_valid),
      .spad_wr_ready(spad_wr_ready),
      .spad_wr      (spad_wr),
      .desc_valid   (desc_valid),
      .desc_slot    (desc_slot),
      .desc_beat    (desc_index),
      .desc_data    (desc_data)
  );

  mar_dma_wr #(
      .CFG       (CFG),
      .spad_req_t(spad_req_t),
      .spad_rsp_t(spad_rsp_t),
      .SLOTS     (Slots)
  ) u_wr (
      .clk              (clk),
      .rst_n            (rst_n),
      .run              (run_q),
      .cmd_take         (take && !take_read),
      .cmd_port         (take_port),
      .cmd              (engine_cmd),
      .cmd_slot         (free_slot),
      .port_free        (wr_port_free),
      .slot_error       (slot_error_q),
      .slot_busy        (wr_busy),
      .slot_issue       (wr_issue),
      .error_set        (wr_error_set),
      .error_addr       (wr_error_addr),
      .aw_valid         (m_axi_req.aw_valid),
      .aw_ready         (m_axi_rsp.aw_ready),
      .aw               (m_axi_req.aw),
      .w_valid          (m_axi_req.w_valid),
      .w_ready          (m_axi_rsp.w_ready),
      .w                (m_axi_req.w),
      .b_valid          (m_axi_rsp.b_valid),
      .b_ready          (m_axi_req.b_ready),
      .b                (m_axi_rsp.b),
      .spad_rd_valid    (spad_rd_valid),
      .spad_rd_ready    (spad_rd_ready),
      .spad_rd          (spad_rd),
      .spad_rd_rsp_valid(spad_rd_rsp_valid),
      .spad_rd_rsp      (spad_rd_rsp)
  );

  // an abort cancels the low-port commands of its context that have handed no burst to an
  // address queue, including one that is accepted in the abort cycle, and leaves the rest alone
  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      abort_hit[s] = abort_valid && slot_valid_q[s] && (slot_port_q[s] == 1'(PortLo))
          && !slot_issued_q[s] && !rd_issue[s] && !wr_issue[s] && (slot_ctx_q[s] == abort_ctx);
      cancel_hit[s] = slot_valid_q[s] && (slot_port_q[s] == 1'(PortLo)) && !slot_issued_q[s]
          && !rd_issue[s] && !wr_issue[s] && cancelled(slot_tag_q[s][SEQ_INST_LSB+:SEQ_INST_W]);
    end
  end

  assign finished = slot_valid_q & ~rd_busy & ~wr_busy;
  assign hi_finished = finished & ~slot_port_q;
  assign lo_finished = finished & slot_port_q;

  always_comb begin
    hi_pick = '0;
    lo_pick = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (hi_finished[s]) hi_pick = SlotW'(s);
      if (lo_finished[s]) lo_pick = SlotW'(s);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q  <= '0;
      slot_port_q   <= '0;
      slot_error_q  <= '0;
      slot_issued_q <= '0;
      hi_done_valid <= 1'b0;
      lo_done_valid <= 1'b0;
      for (int s = 0; s < Slots; s++) begin
        slot_tag_q[s] <= '0;
        slot_ctx_q[s] <= '0;
      end
    end else begin
      slot_error_q  <= slot_error_q | rd_error_set | wr_error_set | abort_hit | cancel_hit;
      slot_issued_q <= slot_issued_q | rd_issue | wr_issue;

      // done, one per port and cycle
      hi_done_valid <= |hi_finished;
      lo_done_valid <= |lo_finished;
      if (|hi_finished) slot_valid_q[hi_pick] <= 1'b0;
      if (|lo_finished) slot_valid_q[lo_pick] <= 1'b0;

      if (take) begin
        slot_valid_q[free_slot] <= 1'b1;
        slot_port_q[free_slot] <= take_port;
        slot_error_q[free_slot] <= abort_valid && take_port && (abort_ctx == take_cmd.ctx);
        slot_issued_q[free_slot] <= 1'b0;
        slot_tag_q[free_slot] <= take_cmd.tag;
        slot_ctx_q[free_slot] <= take_cmd.ctx;
      end
    end
  end

  always_ff @(posedge clk) begin
    hi_done.tag   <= slot_tag_q[hi_pick];
    hi_done.error <= slot_error_q[hi_pick];
    lo_done.tag   <= slot_tag_q[lo_pick];
    lo_done.error <= slot_error_q[lo_pick];
  end

  // descriptor beats carry the command tag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) desc_beat_valid <= 1'b0;
    else desc_beat_valid <= desc_valid;
  end

  always_ff @(posedge clk) begin
    desc_beat.tag  <= slot_tag_q[desc_slot];
    desc_beat.beat <= desc_index;
    desc_beat.data <= desc_data;
  end

  assign idle = !(|slot_valid_q);

  // error report, a read error first when both come in one cycle
  logic                err_valid_q;
  logic [CTX_ID_W-1:0] err_ctx_q;
  logic [  ADDR_W-1:0] err_addr_q;
  logic [   SlotW-1:0] err_slot;
  logic                err_read;

  assign err_read = |rd_error_set;

  always_comb begin
    err_slot = '0;
    for (int s = 0; s < Slots; s++) begin
      if (err_read ? rd_error_set[s] : wr_error_set[s]) err_slot |= SlotW'(s);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
      err_ctx_q   <= '0;
    end else begin
      err_valid_q <= err_read || |wr_error_set;
      err_ctx_q   <= slot_ctx_q[err_slot];
    end
  end

  always_ff @(posedge clk) begin
    err_addr_q <= err_read ? rd_error_addr : wr_error_addr;
  end

  assign err_valid = err_valid_q;
  assign err_ctx   = err_ctx_q;
  assign err_addr  = err_addr_q;

  // Error notice per instance. The sequencer stops its job on it rather than on the done, which
  // waits until every burst of the failing command has returned.
  logic [SEQ_INSTS-1:0] lo_error_q;
  logic [    Slots-1:0] lo_error_set;

  assign lo_error_set = (rd_error_set | wr_error_set) & slot_valid_q & slot_port_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lo_error_q <= '0;
    end else begin
      lo_error_q <= '0;
      for (int s = 0; s < Slots; s++) begin
        for (int i = 0; i < SEQ_INSTS; i++) begin
          if (lo_error_set[s] && (slot_tag_q[s][SEQ_INST_LSB+:SEQ_INST_W] == mar_seq_inst_t'(i))) begin
            lo_error_q[i] <= 1'b1;
          end
        end
      end
    end
  end

  assign lo_error = lo_error_q;

`ifndef SYNTHESIS
  // one error per engine and cycle
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rd_error_set));
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wr_error_set));
  // an error notice comes before the done of the failing command
  assert property (@(posedge clk) disable iff (!rst_n)
      !(|((rd_error_set | wr_error_set) & ~(rd_busy | wr_busy))));
  logic [7:0] aw_len_fifo[$];
  logic [7:0] w_count_q;
  int unsigned rd_out_q;
  int unsigned wr_out_q;

  // outstanding bursts and W beats per AW
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_len_fifo.delete();
      w_count_q <= '0;
      rd_out_q  <= 0;
      wr_out_q  <= 0;
    end else begin
      rd_out_q <= rd_out_q + 32'(m_axi_req.ar_valid && m_axi_rsp.ar_ready)
          - 32'(m_axi_rsp.r_valid && m_axi_req.r_ready && m_axi_rsp.r.last);
      wr_out_q <= wr_out_q + 32'(m_axi_req.aw_valid && m_axi_rsp.aw_ready)
          - 32'(m_axi_rsp.b_valid && m_axi_req.b_ready);
      if (m_axi_req.aw_valid && m_axi_rsp.aw_ready) aw_len_fifo.push_back(m_axi_req.aw.len);
      if (m_axi_req.w_valid && m_axi_rsp.w_ready) begin
        if (m_axi_req.w.last) begin
          w_count_q <= '0;
          void'(aw_len_fifo.pop_front());
        end else begin
          w_count_q <= w_count_q + 1'b1;
        end
      end
    end
  end

  // AXI valid stability
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_req.ar_valid && !m_axi_rsp.ar_ready |=> m_axi_req.ar_valid && $stable(
      m_axi_req.ar
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_req.aw_valid && !m_axi_rsp.aw_ready |=> m_axi_req.aw_valid && $stable(
      m_axi_req.aw
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_req.w_valid && !m_axi_rsp.w_ready |=> m_axi_req.w_valid && $stable(
      m_axi_req.w
  ));

  // burst shape and 4 KiB pages
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_req.ar_valid |-> m_axi_req.ar.size == AXI_SIZE_32B
      && (32'(m_axi_req.ar.addr[11:0]) + ((32'(m_axi_req.ar.len) + 1) << 5)) <= 32'd4096);
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_req.aw_valid |-> m_axi_req.aw.size == AXI_SIZE_32B
      && (32'(m_axi_req.aw.addr[11:0]) + ((32'(m_axi_req.aw.len) + 1) << 5)) <= 32'd4096);

  // outstanding limits
  assert property (@(posedge clk) disable iff (!rst_n) rd_out_q <= CFG.MAX_RD);
  assert property (@(posedge clk) disable iff (!rst_n) wr_out_q <= CFG.MAX_WR);

  // W beats follow AW order and match each AW len
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_req.w_valid |-> aw_len_fifo.size() > 0);
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_req.w_valid && aw_len_fifo.size() > 0
      |-> m_axi_req.w.last == (w_count_q == aw_len_fifo[0]));

  // command ports and done events
  assert property (@(posedge clk) disable iff (!rst_n)
      hi_cmd_valid && !hi_cmd_ready |=> hi_cmd_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
      lo_cmd_valid && !lo_cmd_ready |=> lo_cmd_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
      lo_cmd_valid && lo_cmd.urgent |-> lo_cmd.op == DMA_LOAD);
  assert property (@(posedge clk) disable iff (!rst_n)
      take && take_port && !lo_urgent |-> $countones(
      free_mask
  ) >= 2);
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !slot_valid_q[free_slot]);
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> take_port == !(hi_cmd_valid && hi_cmd_ready));
  assert property (@(posedge clk) disable iff (!rst_n) !(|((rd_busy | wr_busy) & ~slot_valid_q)));

  // a cancelled command never reaches the bus, and the high port is never cancelled
  assert property (@(posedge clk) disable iff (!rst_n) !(|((rd_issue | wr_issue) & ~slot_valid_q)));
  assert property (@(posedge clk) disable iff (!rst_n) !(|(abort_hit & ~slot_port_q)));
  assert property (@(posedge clk) disable iff (!rst_n) !(|(cancel_hit & ~slot_port_q)));
  assert property (@(posedge clk) disable iff (!rst_n)
      lo_cmd_valid && lo_discard |-> lo_cmd_ready && !(take && take_port));
  assert property (@(posedge clk) disable iff (!rst_n)
      !(|(slot_error_q & ~slot_issued_q & (rd_issue | wr_issue))));
`endif

endmodule
