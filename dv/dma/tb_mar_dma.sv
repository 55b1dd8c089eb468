module tb_mar_dma;
  import mar_pkg::*;
  import tb_mar_dma_pkg::*;

  localparam mar_cfg_t CFG = MAR_CFG_FULL;
  localparam longint unsigned Watchdog = 3_000_000;
  // reads and trackers that plain low-port loads leave to urgent loads
  localparam int unsigned UrgentReserve = 2;
  // cycles from the later of acceptance and the previous AR handshake to an urgent burst on AR
  localparam int unsigned UrgentBound = 2;

  logic                           clk = 1'b0;
  logic                           rst_n = 1'b1;
  mar_axi_req_t                   axi_req;
  mar_axi_rsp_t                   axi_rsp;
  logic                           hi_cmd_valid;
  logic                           hi_cmd_ready;
  mar_dma_cmd_t                   hi_cmd;
  logic                           hi_done_valid;
  mar_dma_done_t                  hi_done;
  logic                           desc_beat_valid;
  mar_desc_beat_t                 desc_beat;
  logic                           lo_cmd_valid;
  logic                           lo_cmd_ready;
  mar_dma_cmd_t                   lo_cmd;
  logic                           lo_done_valid;
  mar_dma_done_t                  lo_done;
  logic                           spad_wr_valid;
  logic                           spad_wr_ready;
  mar_spad_req_t                  spad_wr;
  logic                           spad_rd_valid;
  logic                           spad_rd_ready;
  mar_spad_req_t                  spad_rd;
  logic                           spad_rd_rsp_valid;
  mar_spad_rsp_t                  spad_rd_rsp;
  logic                           abort_valid = 1'b0;
  logic            [CTX_ID_W-1:0] abort_ctx = '0;
  logic            [SEQ_INSTS-1:0] lo_cancel = '0;
  logic            [SEQ_INSTS-1:0] lo_error;
  logic                           idle;
  logic                           err_valid;
  logic            [CTX_ID_W-1:0] err_ctx;
  logic            [  ADDR_W-1:0] err_addr;
  logic            [CTX_ID_W-1:0] err_ctx_expect = '0;
  int unsigned                    err_reports = 0;
  // failing low-port command of the phase, and the error notices to its instance
  bit                             err_lo_expect = 0;
  logic            [   TAG_W-1:0] err_tag_expect = '0;
  int unsigned                    lo_error_notices = 0;

  int unsigned                    hi_pct = 70;
  int unsigned                    lo_pct = 70;
  longint unsigned                cycle = 0;
  scoreboard                      sb;
  longint unsigned                first_fill = 0;
  longint unsigned                last_fill = 0;
  localparam logic [CTX_ID_W-1:0] AbortCtx = 5'd7;
  int unsigned     abort_kinds           [  4] = '{0, 0, 0, 0};
  int unsigned     hi_abort_kinds        [  2] = '{0, 0};
  localparam int unsigned CancelInst = 1;
  int unsigned     cancel_kinds          [  5] = '{0, 0, 0, 0, 0};

  // urgent load bookkeeping by low-port tag
  longint unsigned urgent_accept         [256];
  int unsigned     urgent_due            [256];
  int unsigned     accept_seq            [256];
  int unsigned     accept_count = 0;
  bit              urgent_bound_on = 0;
  bit              ar_held = 0;
  longint unsigned ar_shown = 0;
  longint unsigned ar_last_handshake = 0;
  int unsigned     urgent_wait_max = 0;
  int unsigned     urgent_bursts = 0;
  int unsigned     urgent_first_seq = 0;
  int unsigned     overtaken = 0;
  int unsigned     held_behind = 0;
  int unsigned     slots_full = 0;

  // an urgent load the order checks follow, one with an expected error or an abort is left out
  function automatic bit urgent_followed(int tag);
    expect_t e;
    e = sb.expect_q[PortLo][tag];
    return e.live && e.accepted && e.cmd.urgent && e.err == ERR_NONE && !e.abortable;
  endfunction

  // an urgent burst is presented: it keeps the urgent order and meets the bound
  task automatic urgent_burst(int tag);
    int unsigned     wait_cycles;
    longint unsigned since;
    urgent_bursts++;
    if (urgent_due[tag] == 0) $fatal(1, "urgent tag %0d presents more bursts than it has", tag);
    for (int t = 0; t < 256; t++) begin
      if (urgent_followed(t) && urgent_due[t] != 0 && accept_seq[t] < accept_seq[tag])
        $fatal(1, "urgent tag %0d presented a burst before urgent tag %0d ended", tag, t);
    end
    since = (urgent_accept[tag] > ar_last_handshake) ? urgent_accept[tag] : ar_last_handshake;
    wait_cycles = int'(cycle - since);
    if (urgent_bound_on && urgent_followed(tag)) begin
      if (wait_cycles > urgent_wait_max) urgent_wait_max = wait_cycles;
      if (wait_cycles > UrgentBound)
        $fatal(
            1,
            "urgent tag %0d burst at %h presented %0d cycles late",
            tag,
            axi_req.ar.addr,
            wait_cycles
        );
    end
    if (accept_seq[tag] > urgent_first_seq) urgent_first_seq = accept_seq[tag];
    urgent_due[tag]--;
  endtask

  // a plain load burst passes its handshake: it was presented by the acceptance of every urgent
  // load still waiting for a burst
  task automatic plain_handshake(int tag);
    for (int t = 0; t < 256; t++) begin
      if (urgent_followed(t) && urgent_due[t] != 0) begin
        if (ar_shown > urgent_accept[t])
          $fatal(
              1, "plain tag %0d burst at %h issued ahead of urgent tag %0d", tag, axi_req.ar.addr, t
          );
        held_behind++;
      end
    end
  endtask

  // low-port slots of the aborted context
  function automatic logic [7:0] abort_slots();
    logic [7:0] slots;
    for (int s = 0; s < 8; s++) begin
      slots[s] = u_dut.slot_valid_q[s] && u_dut.slot_port_q[s] && u_dut.slot_ctx_q[s] == AbortCtx;
    end
    return slots;
  endfunction

  // low-port slots of the cancelled instance
  function automatic logic [7:0] cancel_slots();
    logic [7:0] slots;
    for (int s = 0; s < 8; s++) begin
      slots[s] = u_dut.slot_valid_q[s] && u_dut.slot_port_q[s]
          && int'(u_dut.slot_tag_q[s][SEQ_INST_LSB+:SEQ_INST_W]) == int'(CancelInst);
    end
    return slots;
  endfunction

  // At a cancel, note which accepted commands of the instance have handed a burst over. One
  // that holds no slot has finished and its done is on the way.
  task automatic start_cancel();
    logic [7:0] slots;
    slots = cancel_slots();
    sb.cancel(CancelInst, cycle);
    for (int t = 0; t < 256; t++) begin
      if (sb.expect_q[PortLo][t].live && sb.expect_q[PortLo][t].cancel)
        sb.expect_q[PortLo][t].issued = 1;
    end
    for (int s = 0; s < 8; s++) begin
      if (slots[s]) begin
        sb.expect_q[PortLo][u_dut.slot_tag_q[s][7:0]].issued = u_dut.slot_issued_q[s]
            || u_dut.rd_issue[s] || u_dut.wr_issue[s];
      end
    end
    lo_cancel[CancelInst] = 1'b1;
  endtask

  // commands of the cancelled instance still open or still to be offered
  function automatic bit cancel_open();
    for (int t = 0; t < 256; t++) begin
      if (sb.expect_q[PortLo][t].live
          && int'(sb.expect_q[PortLo][t].cmd.tag[SEQ_INST_LSB+:SEQ_INST_W]) == int'(CancelInst))
        return 1;
    end
    return 0;
  endfunction

  // high-port commands of the aborted context accepted and not yet handed a burst
  function automatic bit hi_waiting();
    for (int s = 0; s < 8; s++) begin
      if (u_dut.slot_valid_q[s] && !u_dut.slot_port_q[s] && u_dut.slot_ctx_q[s] == AbortCtx
          && !u_dut.slot_issued_q[s] && !u_dut.rd_issue[s] && !u_dut.wr_issue[s])
        return 1;
    end
    return 0;
  endfunction

  // watched commands accepted that have presented no burst yet
  function automatic int unsigned waiting_commands();
    int unsigned count;
    count = 0;
    for (int t = 0; t < 256; t++) begin
      if (sb.expect_q[PortLo][t].live && sb.expect_q[PortLo][t].watch
          && sb.expect_q[PortLo][t].accepted && !sb.expect_q[PortLo][t].on_bus)
        count++;
    end
    return count;
  endfunction

  // a watched command presents its first burst in this cycle
  function automatic bit watched_first_burst();
    for (int t = 0; t < 256; t++) begin
      expect_t e;
      e = sb.expect_q[PortLo][t];
      if (!e.live || !e.watch || e.on_bus) continue;
      for (int r = 0; r < int'(e.cmd.rows); r++) begin
        logic [ADDR_W-1:0] row_first;
        logic [ADDR_W-1:0] row_last;
        row_first = sb.row_addr(e.cmd, r);
        row_last  = row_first + ADDR_W'(e.cmd.row_bytes) - 1;
        if (axi_req.ar_valid && row_first <= axi_req.ar.addr + ADDR_W'(32 * (int'(axi_req.ar.len) + 1) - 1)
            && row_last >= axi_req.ar.addr)
          return 1;
        if (axi_req.aw_valid && row_first <= axi_req.aw.addr + ADDR_W'(32 * (int'(axi_req.aw.len) + 1) - 1)
            && row_last >= axi_req.aw.addr)
          return 1;
      end
    end
    return 0;
  endfunction

  always #1 clk = ~clk;

  mar_dma #(
      .CFG(CFG)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .m_axi_req        (axi_req),
      .m_axi_rsp        (axi_rsp),
      .hi_cmd_valid     (hi_cmd_valid),
      .hi_cmd_ready     (hi_cmd_ready),
      .hi_cmd           (hi_cmd),
      .hi_done_valid    (hi_done_valid),
      .hi_done          (hi_done),
      .desc_beat_valid  (desc_beat_valid),
      .desc_beat        (desc_beat),
      .lo_cmd_valid     (lo_cmd_valid),
      .lo_cmd_ready     (lo_cmd_ready),
      .lo_cmd           (lo_cmd),
      .lo_done_valid    (lo_done_valid),
      .lo_done          (lo_done),
      .spad_wr_valid    (spad_wr_valid),
      .spad_wr_ready    (spad_wr_ready),
      .spad_wr          (spad_wr),
      .spad_rd_valid    (spad_rd_valid),
      .spad_rd_ready    (spad_rd_ready),
      .spad_rd          (spad_rd),
      .spad_rd_rsp_valid(spad_rd_rsp_valid),
      .spad_rd_rsp      (spad_rd_rsp),
      .abort_valid      (abort_valid),
      .abort_ctx        (abort_ctx),
      .lo_cancel        (lo_cancel),
      .lo_error         (lo_error),
      .err_valid        (err_valid),
      .err_ctx          (err_ctx),
      .err_addr         (err_addr),
      .idle             (idle)
  );

  tb_mar_dma_axi #(
      .MAX_RD(CFG.MAX_RD),
      .MAX_WR(CFG.MAX_WR)
  ) u_axi (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (axi_req),
      .rsp  (axi_rsp)
  );

  tb_mar_dma_spad u_spad (
      .clk      (clk),
      .rst_n    (rst_n),
      .wr_valid (spad_wr_valid),
      .wr_ready (spad_wr_ready),
      .wr       (spad_wr),
      .rd_valid (spad_rd_valid),
      .rd_ready (spad_rd_ready),
      .rd       (spad_rd),
      .rsp_valid(spad_rd_rsp_valid),
      .rsp      (spad_rd_rsp)
  );

  // error reports name the address the memory failed, in the order it failed them
  always @(posedge clk) begin
    if (rst_n && err_valid) begin
      err_reports++;
      if (u_axi.err_sent_addr.size() == 0) $fatal(1, "error report at %h with none sent", err_addr);
      if (err_addr != u_axi.err_sent_addr[0])
        $fatal(1, "error report at %h, memory failed %h", err_addr, u_axi.err_sent_addr[0]);
      if (err_ctx != err_ctx_expect)
        $fatal(1, "error report for context %0d, expected %0d", err_ctx, err_ctx_expect);
      void'(u_axi.err_sent_addr.pop_front());
    end
  end

  // An error notice comes with the report of the first error response to a low-port command,
  // names only that command's instance, and comes before the command's done.
  always @(posedge clk) begin
    if (rst_n && err_valid && err_lo_expect
        && lo_error != (SEQ_INSTS'(1) << err_tag_expect[SEQ_INST_LSB+:SEQ_INST_W]))
      $fatal(1, "error notice %b with the report for tag %0h", lo_error, err_tag_expect);
    if (rst_n && lo_error != '0) begin
      lo_error_notices++;
      if (!(err_valid && err_lo_expect))
        $fatal(1, "error notice %b without a low-port error report", lo_error);
      if (!sb.expect_q[PortLo][err_tag_expect[7:0]].live
          || (lo_done_valid && lo_done.tag == err_tag_expect))
        $fatal(1, "error notice for tag %0h at or after its done", err_tag_expect);
    end
  end

  // command drivers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hi_cmd_valid <= 1'b0;
      lo_cmd_valid <= 1'b0;
    end else begin
      if (!hi_cmd_valid || hi_cmd_ready) begin
        if (sb.drive_q[PortHi].size() > 0 && $urandom_range(99) < hi_pct) begin
          hi_cmd       <= sb.drive_q[PortHi].pop_front();
          hi_cmd_valid <= 1'b1;
        end else begin
          hi_cmd_valid <= 1'b0;
        end
      end
      // an urgent load takes the place of a plain command that is waiting, as the pool does
      if (lo_cmd_valid && !lo_cmd_ready && !lo_cmd.urgent && sb.urgent_q.size() > 0) begin
        sb.drive_q[PortLo].push_front(lo_cmd);
        lo_cmd <= sb.urgent_q.pop_front();
      end else if (!lo_cmd_valid || lo_cmd_ready) begin
        if (sb.urgent_q.size() > 0 && $urandom_range(99) < lo_pct) begin
          lo_cmd       <= sb.urgent_q.pop_front();
          lo_cmd_valid <= 1'b1;
        end else if (sb.drive_q[PortLo].size() > 0 && $urandom_range(99) < lo_pct) begin
          lo_cmd       <= sb.drive_q[PortLo].pop_front();
          lo_cmd_valid <= 1'b1;
        end else begin
          lo_cmd_valid <= 1'b0;
        end
      end
    end
  end

  // done and descriptor monitors, reset behaviour
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (cycle > Watchdog) $fatal(1, "watchdog expired");
      if (hi_cmd_valid && hi_cmd_ready) sb.accepted(PortHi, hi_cmd.tag);
      // with one urgent load at a time and no high-port traffic the intake never waits
      if (urgent_bound_on && lo_cmd_valid && lo_cmd.urgent) begin
        if (!lo_cmd_ready) $fatal(1, "urgent tag %0d refused at the low port", lo_cmd.tag);
        if ($countones(u_dut.slot_valid_q) == 7) slots_full++;
      end
      // a discarded command never takes a slot, so it cannot reach the bus or report done
      for (int s = 0; s < 8; s++) begin
        if (u_dut.slot_valid_q[s] && u_dut.slot_port_q[s]
            && sb.expect_q[PortLo][u_dut.slot_tag_q[s][7:0]].discarded)
          $fatal(1, "discarded tag %0d holds a slot", u_dut.slot_tag_q[s]);
      end
      if (lo_cmd_valid && lo_cancel[lo_cmd.tag[SEQ_INST_LSB+:SEQ_INST_W]] && !lo_cmd_ready)
        $fatal(1, "tag %0d of a cancelled instance refused at the low port", lo_cmd.tag);
      if (lo_cmd_valid && lo_cmd_ready && lo_cancel[lo_cmd.tag[SEQ_INST_LSB+:SEQ_INST_W]]) begin
        sb.discard(lo_cmd.tag, cycle);
      end else if (lo_cmd_valid && lo_cmd_ready) begin
        sb.accepted(PortLo, lo_cmd.tag);
        accept_count++;
        accept_seq[lo_cmd.tag[7:0]] = accept_count;
        if (lo_cmd.urgent) begin
          urgent_accept[lo_cmd.tag[7:0]] = cycle;
          urgent_due[lo_cmd.tag[7:0]] = sb.burst_count(lo_cmd);
        end
      end
      if (axi_req.ar_valid) begin
        int tag;
        tag = sb.owner(axi_req.ar);
        if (!ar_held) ar_shown = cycle;
        if (tag >= 0 && !ar_held) begin
          if (sb.expect_q[PortLo][tag].cmd.urgent) urgent_burst(tag);
          else if (accept_seq[tag] < urgent_first_seq) overtaken++;
        end
        if (axi_rsp.ar_ready) begin
          if (tag >= 0 && !sb.expect_q[PortLo][tag].cmd.urgent) plain_handshake(tag);
          ar_last_handshake = cycle;
        end
      end
      ar_held = axi_req.ar_valid && !axi_rsp.ar_ready;
      if (sb.watching && axi_req.ar_valid) sb.bus(axi_req.ar, cycle);
      if (sb.watching && axi_req.aw_valid) sb.bus(axi_req.aw, cycle);
      if (abort_valid) sb.abort(abort_ctx, cycle);
      if (desc_beat_valid) sb.desc_beat(desc_beat);
      if (hi_done_valid) sb.done(PortHi, hi_done);
      if (lo_done_valid) begin
        if (sb.expect_q[PortLo][lo_done.tag[7:0]].cmd.urgent && urgent_followed(
                int'(lo_done.tag[7:0])
            ) && urgent_due[lo_done.tag[7:0]] != 0)
          $fatal(
              1,
              "urgent tag %0d done with %0d bursts never presented",
              lo_done.tag,
              urgent_due[lo_done.tag[7:0]]
          );
        urgent_due[lo_done.tag[7:0]] = 0;
        sb.done(PortLo, lo_done);
      end
      if (spad_wr_valid && spad_wr_ready) begin
        if (first_fill == 0) first_fill = cycle;
        last_fill = cycle;
      end
    end else if (sb != null) begin
      if (axi_req.ar_valid || axi_req.aw_valid || axi_req.w_valid)
        $fatal(1, "AXI valid asserted during reset");
      if (hi_cmd_ready || lo_cmd_ready) $fatal(1, "command ready during reset");
      ar_held = 0;
      if (spad_wr_valid || spad_rd_valid) $fatal(1, "spad request during reset");
    end
  end

  task automatic knobs(int unsigned ready_pct, int unsigned long_pct);
    u_axi.ar_ready_pct = ready_pct;
    u_axi.aw_ready_pct = ready_pct;
    u_axi.w_ready_pct = ready_pct;
    u_axi.r_valid_pct = ready_pct;
    u_axi.b_valid_pct = ready_pct;
    u_axi.long_pct = long_pct;
    u_spad.wr_ready_pct = ready_pct;
    u_spad.rd_ready_pct = ready_pct;
    hi_pct = ready_pct;
    lo_pct = ready_pct;
  endtask

  task automatic wait_done(string name);
    longint unsigned start;
    start = cycle;
    while (sb.live != 0 || !idle) begin
      @(posedge clk);
      if (cycle - start > 400_000) $fatal(1, "%s did not finish, %0d commands open", name, sb.live);
    end
    repeat (4) @(posedge clk);
  endtask

  // directed shapes: rows, bytes, stride, page offset
  int unsigned shapes[13][4] = '{
      '{1, 64, 64, 12'hff0},
      '{4, 1, 3, 5},
      '{3, 5000, 5001, 17},
      '{1, 1024, 1024, 0},
      '{1, 1024, 1024, 9},
      '{5, 100, 4103, 12'hfc3},
      '{2, 96, 4096, 12'hfa0},
      '{2, 32, 33, 0},
      '{2, 32, 32, 31},
      '{3, 33, 45, 12'hfe1},
      '{2, 4096, 4096, 0},
      '{1, 8191, 8191, 1},
      '{6, 7, 4095, 12'hffc}
  };

  localparam int unsigned Phases = 23;

  // plain loads of long bursts, rows of 2 to 3.5 KiB at any offset
  task automatic plain_loads(int unsigned count, logic [CTX_ID_W-1:0] ctx,
                             int unsigned rows_min = 2, int unsigned rows_max = 3);
    mar_dma_cmd_t c;
    for (int n = 0; n < int'(count); n++) begin
      int unsigned rows;
      int unsigned bytes;
      int unsigned stride;
      rows = $urandom_range(rows_max, rows_min);
      bytes = $urandom_range(3500, 2048);
      stride = bytes + $urandom_range(200);
      c = sb.make_2d(DMA_LOAD, rows, bytes, stride, $urandom_range(4095), 0);
      c.ctx = ctx;
      sb.issue(PortLo, c);
    end
  endtask

  function automatic mar_dma_cmd_t urgent_load(int unsigned rows, int unsigned bytes,
                                               int unsigned offset);
    mar_dma_cmd_t c;
    c = sb.make_2d(DMA_LOAD, rows, bytes, bytes + $urandom_range(64), offset, 0);
    c.urgent = 1'b1;
    return c;
  endfunction

  task automatic wait_tag_done(int unsigned tag);
    longint unsigned start;
    start = cycle;
    while (sb.expect_q[PortLo][tag].live) begin
      @(posedge clk);
      if (cycle - start > 50_000) $fatal(1, "urgent tag %0d did not finish", tag);
    end
  endtask

  // wait until plain loads hold every read they may have
  task automatic wait_plain_full();
    longint unsigned start;
    start = cycle;
    while (u_axi.rd_out < CFG.MAX_RD - UrgentReserve) begin
      @(posedge clk);
      if (cycle - start > 20_000) $fatal(1, "plain loads never filled the reads");
    end
  endtask

  initial begin
    int unsigned seed;
    mar_dma_cmd_t c;
    string name;
    int unsigned errors_before;
    int unsigned notices_before;
    int unsigned failing;
    real stream_rate;
    real total_rate;
    longint unsigned start;
    int unsigned cancelled_before;
    int unsigned kept_before;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    #0.5 rst_n = 1'b0;
    sb = new();
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int phase = 0; phase < int'(Phases); phase++) begin
      sb.new_phase();
      u_axi.err_beat.delete();
      u_axi.err_resp.delete();
      u_axi.poison_lo = '1;
      u_axi.poison_hi = '0;
      u_axi.poison_since = 0;
      u_axi.poison_beats = 0;
      u_axi.poison_zero_beats = 0;
      errors_before = sb.errors_seen;
      notices_before = lo_error_notices;
      err_lo_expect = 0;
      case (phase)
        // unaligned 2D loads and stores, 4 KiB crossings and the straddling line
        0, 1: begin
          name = (phase == 0) ? "directed loads" : "directed stores";
          knobs(80, 10);
          foreach (shapes[i]) begin
            sb.issue(PortLo, sb.make_2d(
                     (phase == 0) ? DMA_LOAD : DMA_STORE,
                     shapes[i][0],
                     shapes[i][1],
                     shapes[i][2],
                     shapes[i][3],
                     i % 2
                     ));
          end
        end

        // rows across the carry out of address bit 35
        2: begin
          name = "carry";
          c = sb.make_2d(DMA_LOAD, 3, 300, 301, 0, 0);
          c.ext_addr = 40'h10_0000_0000 - 40'd450;
          sb.issue(PortLo, c);
          c = sb.make_2d(DMA_STORE, 2, 200, 333, 0, 1);
          c.ext_addr = 40'h10_0000_0000 + 40'd4000;
          sb.issue(PortLo, c);
        end

        // random traffic with hi and lo mixed
        3, 4, 5, 6, 7, 8: begin
          name = $sformatf("random %0d", phase - 3);
          knobs((phase % 2 == 0) ? 70 : 95, (phase < 6) ? 10 : 40);
          sb.random_mix(40);
        end

        // one failing burst among many
        9, 10, 11: begin
          mar_dma_op_e op;
          name = $sformatf("error %0d", phase - 9);
          knobs(80, 20);
          op = (phase == 9) ? DMA_LOAD : (phase == 10) ? DMA_STORE : DMA_DESC;

          // slow W data keeps beats owed when the failing response returns
          if (op == DMA_STORE) begin
            u_axi.w_ready_pct = 10;
            u_axi.long_pct = 0;
          end
          failing = $urandom_range(9);
          for (int n = 0; n < 12; n++) begin
            if (n == failing) begin
              c = (op == DMA_DESC) ? sb.make_desc() :
                  sb.make_2d(op, 12, 700, 713, $urandom_range(31), 0);
              if (op == DMA_DESC) sb.err_addr = c.ext_addr + 40'd64;
              else if (op == DMA_STORE) sb.err_addr = {c.ext_addr[ADDR_W-1:5] + 35'd2, 5'b0};
              else sb.err_addr = {c.ext_addr[ADDR_W-1:5] + 35'd50, 5'b0};
              u_axi.err_beat.push_back(sb.err_addr);
              if (op == DMA_STORE) begin
                u_axi.poison_lo = {c.ext_addr[ADDR_W-1:5], 5'b0};
                u_axi.poison_hi = c.ext_addr + ADDR_W'(11 * 713 + 700);
              end
              u_axi.err_resp.push_back((phase == 10) ? AXI_RESP_DECERR : AXI_RESP_SLVERR);
              err_ctx_expect = c.ctx;
              if (op == DMA_DESC) begin
                sb.issue(PortHi, c, ERR_YES);
              end else begin
                sb.issue_inst = (phase == 9) ? 2 : 1;
                sb.issue(PortLo, c, ERR_YES);
                sb.issue_inst = 0;
                err_lo_expect = 1;
                err_tag_expect = sb.drive_q[PortLo][$].tag;
              end
            end else begin
              sb.issue(PortLo, sb.make_random_2d(($urandom_range(1) == 0) ? DMA_LOAD : DMA_STORE));
              if (n % 3 == 0) sb.issue(PortHi, sb.make_desc());
            end
          end
        end

        // aborts of one context under traffic of others: at a random time with every read
        // outstanding, with a command's first burst on the bus, with its first burst entering
        // the address queue, and with its acceptance
        12: begin
          name = "abort";
          sb.watching = 1;
          sb.watch_ctx = AbortCtx;
          for (int round = 0; round < 12; round++) begin
            int unsigned kind;
            int unsigned guard;
            bit          fired;
            kind = round % 4;
            knobs((kind == 0) ? 90 : 70, (kind == 0) ? 100 : 30);
            for (int n = 0; n < 6; n++) begin
              c = sb.make_random_2d((n % 2 == 0) ? DMA_LOAD : DMA_STORE);
              c.ctx = AbortCtx;
              sb.issue(PortLo, c);
              c = sb.make_random_2d((n % 2 == 0) ? DMA_STORE : DMA_LOAD);
              c.ctx = 5'd2;
              sb.issue(PortLo, c);
              if (n % 2 == 0) begin
                c = (n == 2) ? sb.make_record() : sb.make_desc();
                c.ctx = AbortCtx;
                sb.issue(PortHi, c);
              end
            end
            fired = 0;
            guard = 0;
            while (!fired) begin
              @(negedge clk);
              guard++;
              case (kind)
                0: fired = waiting_commands() >= 2 || guard > 600;
                1: fired = watched_first_burst();
                2:
                fired = |((u_dut.rd_issue | u_dut.wr_issue) & ~u_dut.slot_issued_q & abort_slots());
                default: fired = lo_cmd_valid && lo_cmd_ready && lo_cmd.ctx == AbortCtx;
              endcase
              if (guard > 20000) $fatal(1, "abort round %0d never found its moment", round);
            end
            abort_kinds[kind]++;
            abort_ctx   = AbortCtx;
            abort_valid = 1'b1;
            @(negedge clk);
            abort_valid = 1'b0;
            wait_done(name);
            sb.check_abort(name);
          end
          sb.watching = 0;
          $display("abort: %0d cancelled, %0d completed, %0d of them on the bus by the abort",
                   sb.cancelled_total, sb.kept_total, sb.kept_on_bus_total);
          if (sb.cancelled_total == 0) $fatal(1, "no command was cancelled");
          if (sb.kept_on_bus_total == 0) $fatal(1, "no started command outlived an abort");
          for (int k = 0; k < 4; k++) begin
            if (abort_kinds[k] == 0) $fatal(1, "no abort of kind %0d", k);
          end
        end

        // Aborts while a descriptor fetch or record of the same context is accepted in that cycle
        // or waits for its burst behind slow address channels. Those commands must complete.
        19: begin
          name = "abort beside the high port";
          sb.watching = 1;
          sb.watch_ctx = AbortCtx;
          for (int round = 0; round < 16; round++) begin
            int unsigned kind;
            int unsigned guard;
            bit          fired;
            kind = round % 2;
            knobs(70, 20);
            u_axi.ar_ready_pct = 15;
            u_axi.aw_ready_pct = 15;
            for (int n = 0; n < 8; n++) begin
              c = sb.make_random_2d((n % 2 == 0) ? DMA_LOAD : DMA_STORE);
              c.ctx = 5'd2;
              sb.issue(PortLo, c);
              if (n % 4 == 0) begin
                c = sb.make_random_2d((n % 8 == 0) ? DMA_STORE : DMA_LOAD);
                c.ctx = AbortCtx;
                sb.issue(PortLo, c);
              end
              c = (n % 2 == 0) ? sb.make_record() : sb.make_desc();
              c.ctx = AbortCtx;
              sb.issue(PortHi, c);
            end
            fired = 0;
            guard = 0;
            while (!fired && guard < 5000) begin
              @(negedge clk);
              guard++;
              if (kind == 0) fired = hi_cmd_valid && hi_cmd_ready && hi_cmd.ctx == AbortCtx;
              else fired = hi_waiting();
            end
            if (fired) begin
              hi_abort_kinds[kind]++;
              abort_ctx   = AbortCtx;
              abort_valid = 1'b1;
              @(negedge clk);
              abort_valid = 1'b0;
            end
            wait_done(name);
            sb.check_abort(name);
          end
          sb.watching = 0;
          $display(
              "abort beside the high port: %0d at a high-port acceptance, %0d with one waiting",
              hi_abort_kinds[0], hi_abort_kinds[1]);
          if (hi_abort_kinds[0] == 0 || hi_abort_kinds[1] == 0)
            $fatal(1, "no abort met a high-port command of its context in acceptance or waiting");
        end

        // load throughput at 200-cycle latency without backpressure
        13: begin
          name = "throughput";
          knobs(100, 100);
          u_axi.switch_pct = 30;
          u_axi.rd_out_max = 0;
          first_fill = 0;
          start = cycle;
          sb.issue(PortLo, sb.make_2d(DMA_LOAD, 32, 1024, 1024, 0, 0));
        end

        // reset in mid-traffic, then commands in the first cycle after it
        14: begin
          name = "reset";
          knobs(80, 30);
          sb.random_mix(30);
          repeat ($urandom_range(800, 300)) @(posedge clk);
          if (sb.live == 0) $fatal(1, "reset test found no traffic in flight");
          @(negedge clk);
          rst_n = 1'b0;
          sb.forget();
          repeat (4) @(negedge clk);
          sb.resync();
          sb.new_phase(MemBytes / 2);
          hi_pct = 100;
          lo_pct = 100;
          sb.issue(PortLo, sb.make_2d(DMA_LOAD, 2, 77, 90, 5, 0));
          sb.issue(PortHi, sb.make_record());
          rst_n = 1'b1;
          @(posedge clk);
          #0.1;
          if (!hi_cmd_valid || !lo_cmd_valid) $fatal(1, "commands not presented after reset");
        end

        // Urgent loads among 40 queued plain loads at 200-cycle latency, one urgent load at a
        // time, with AR always ready, with a slow AR channel and with backpressure everywhere.
        // Every urgent burst must meet the bound and the plain loads must complete afterwards.
        20: begin
          name = "urgent";
          urgent_wait_max = 0;
          urgent_bursts = 0;
          overtaken = 0;
          held_behind = 0;
          slots_full = 0;
          u_axi.rd_out_max = 0;
          for (int round = 0; round < 3; round++) begin
            sb.new_phase();
            knobs((round == 2) ? 80 : 100, 100);
            if (round == 1) u_axi.ar_ready_pct = 10;
            urgent_bound_on = 1;
            // single-row loads in the last round keep seven slots busy
            if (round == 2) plain_loads(96, 5'd2, 1, 1);
            else plain_loads(40, 5'd2);
            wait_plain_full();
            for (int n = 0; n < 12; n++) begin
              c = urgent_load($urandom_range(2, 1), 1024,
                              (n % 2 == 0) ? 0 : 32 * $urandom_range(31));
              c.ctx = 5'd3;
              sb.issue(PortLo, c);
              wait_tag_done(sb.tag_next[PortLo] - 1);
              repeat ($urandom_range(60)) @(posedge clk);
            end
            if (sb.live == 0) $fatal(1, "urgent round %0d: plain loads ended first", round);
            urgent_bound_on = 0;
            wait_done(name);
            sb.check(name);
          end
          $display(
              "urgent: %0d bursts, %0d cycles at most, %0d plain bursts after a later urgent load",
              urgent_bursts, urgent_wait_max, overtaken);
          $display(
              "urgent: %0d plain bursts in progress at an urgent acceptance, %0d urgent loads offered with seven slots in use",
              held_behind, slots_full);
          if (u_axi.rd_out_max != CFG.MAX_RD) $fatal(1, "%0d reads in flight", u_axi.rd_out_max);
          if (overtaken == 0) $fatal(1, "no urgent load overtook a plain load");
          if (held_behind == 0) $fatal(1, "no urgent load met a plain burst in progress");
          if (slots_full == 0) $fatal(1, "no urgent load was offered with seven slots in use");
        end

        // Urgent loads queued back to back among plain loads and descriptor fetches, one of them
        // failing with SLVERR, then aborts of the urgent loads' context at the acceptance of one
        // and while one is on the bus.
        21: begin
          name = "urgent errors and abort";
          knobs(80, 60);
          plain_loads(32, 5'd2);
          wait_plain_full();
          failing = $urandom_range(5, 1);
          for (int n = 0; n < 8; n++) begin
            if (n == failing) c = urgent_load(3, 1500, $urandom_range(31));
            else
              c = urgent_load($urandom_range(4, 1), $urandom_range(3000, 40), $urandom_range(4095));
            c.ctx = 5'd3;
            if (n == failing) begin
              sb.err_addr = {c.ext_addr[ADDR_W-1:5] + 35'd20, 5'b0};
              u_axi.err_beat.push_back(sb.err_addr);
              u_axi.err_resp.push_back(AXI_RESP_SLVERR);
              err_ctx_expect = c.ctx;
              sb.issue_inst = 2;
              sb.issue(PortLo, c, ERR_YES);
              sb.issue_inst = 0;
              err_lo_expect = 1;
              err_tag_expect = sb.urgent_q[$].tag;
            end else begin
              sb.issue(PortLo, c);
            end
            if (n % 3 == 0) sb.issue(PortHi, sb.make_desc());
          end
          wait_done(name);
          if (u_axi.err_sent_addr.size() != 0) $fatal(1, "%s: error response not reported", name);
          if (lo_error_notices != notices_before + 1)
            $fatal(1, "%s: %0d error notices", name, lo_error_notices - notices_before);
          err_lo_expect = 0;
          sb.check(name);

          u_axi.err_beat.delete();
          u_axi.err_resp.delete();
          sb.watching = 1;
          sb.watch_ctx = AbortCtx;
          cancelled_before = sb.cancelled_total;
          kept_before = sb.kept_on_bus_total;
          for (int round = 0; round < 8; round++) begin
            int unsigned guard;
            bit          fired;
            sb.new_phase();
            knobs(70, 60);
            plain_loads(32, 5'd2);
            wait_plain_full();
            for (int n = 0; n < 4; n++) begin
              c = urgent_load($urandom_range(4, 1), $urandom_range(3000, 40), $urandom_range(4095));
              c.ctx = AbortCtx;
              sb.issue(PortLo, c);
            end
            fired = 0;
            guard = 0;
            while (!fired) begin
              @(negedge clk);
              guard++;
              if (round % 2 == 0) fired = lo_cmd_valid && lo_cmd_ready && lo_cmd.urgent;
              else fired = watched_first_burst();
              if (guard > 20000) $fatal(1, "urgent abort round %0d never found its moment", round);
            end
            abort_ctx   = AbortCtx;
            abort_valid = 1'b1;
            @(negedge clk);
            abort_valid = 1'b0;
            wait_done(name);
            sb.check_abort(name);
            sb.check(name);
          end
          sb.watching = 0;
          $display("urgent abort: %0d cancelled, %0d completed on the bus by the abort",
                   sb.cancelled_total - cancelled_before, sb.kept_on_bus_total - kept_before);
          if (sb.cancelled_total == cancelled_before) $fatal(1, "no urgent load was cancelled");
          if (sb.kept_on_bus_total == kept_before)
            $fatal(1, "no urgent load on the bus outlived an abort");
        end

        // Cancels of one sequencer instance while another instance's loads and stores run: while
        // one of its accepted commands has handed no burst over (slow address channels), in the
        // cycle a command's first burst is presented or enters the address queue, in the cycle a
        // command is taken, and while one waits at the low port.
        // The cancel is held until every command of the instance has been offered and is done.
        22: begin
          name = "cancel";
          sb.watching = 1;
          sb.watch_ctx = AbortCtx;
          cancelled_before = sb.cancelled_total;
          kept_before = sb.kept_on_bus_total;
          for (int round = 0; round < 15; round++) begin
            int unsigned kind;
            int unsigned guard;
            bit          fired;
            kind = round % 5;
            knobs((kind == 0 || kind == 4) ? 90 : 70, (kind == 0 || kind == 4) ? 100 : 30);
            if (kind == 0) begin
              u_axi.ar_ready_pct = 15;
              u_axi.aw_ready_pct = 15;
            end
            for (int n = 0; n < 6; n++) begin
              sb.issue_inst = CancelInst;
              c = sb.make_random_2d((n % 2 == 0) ? DMA_LOAD : DMA_STORE);
              c.ctx = AbortCtx;
              sb.issue(PortLo, c);
              if (n % 2 == 0) begin
                c = (n == 2) ? sb.make_record() : sb.make_desc();
                c.ctx = AbortCtx;
                sb.issue(PortHi, c);
              end
              sb.issue_inst = 0;
              c = sb.make_random_2d((n % 2 == 0) ? DMA_STORE : DMA_LOAD);
              c.ctx = 5'd2;
              sb.issue(PortLo, c);
            end
            fired = 0;
            guard = 0;
            while (!fired) begin
              @(negedge clk);
              guard++;
              case (kind)
                0:
                fired = |(cancel_slots() & ~u_dut.slot_issued_q & ~u_dut.rd_issue & ~u_dut.wr_issue);
                1: fired = watched_first_burst();
                2:
                fired = |((u_dut.rd_issue | u_dut.wr_issue) & ~u_dut.slot_issued_q & cancel_slots());
                3:
                fired = lo_cmd_valid && lo_cmd_ready
                    && int'(lo_cmd.tag[SEQ_INST_LSB+:SEQ_INST_W]) == int'(CancelInst);
                default:
                fired = lo_cmd_valid && !lo_cmd_ready
                    && int'(lo_cmd.tag[SEQ_INST_LSB+:SEQ_INST_W]) == int'(CancelInst);
              endcase
              if (guard > 20000) $fatal(1, "cancel round %0d never found its moment", round);
            end
            cancel_kinds[kind]++;
            start_cancel();
            guard = 0;
            while (cancel_open()) begin
              @(negedge clk);
              guard++;
              if (guard > 400_000) $fatal(1, "cancel round %0d did not finish", round);
            end
            lo_cancel = '0;
            wait_done(name);
            sb.check_abort(name);
            sb.settle();
          end
          sb.watching = 0;
          $display("cancel: %0d discarded at the port, %0d cancelled, %0d on the bus completed",
                   sb.discarded_total, sb.cancelled_total - cancelled_before - sb.discarded_total,
                   sb.kept_on_bus_total - kept_before);
          if (sb.discarded_total == 0) $fatal(1, "no command was discarded at the port");
          if (sb.cancelled_total - cancelled_before == sb.discarded_total)
            $fatal(1, "no accepted command was cancelled");
          if (sb.kept_on_bus_total == kept_before)
            $fatal(1, "no command on the bus outlived a cancel");
        end

        // a small mix with long latency and full backpressure on the spad
        default: begin
          name = $sformatf("tail %0d", phase - 15);
          knobs(60, 50);
          u_spad.wr_ready_pct = 20;
          u_spad.rd_ready_pct = 20;
          sb.random_mix(25);
        end
      endcase

      wait_done(name);
      if (((phase >= 9 && phase <= 11) || phase == 21) && sb.errors_seen != errors_before + 1)
        $fatal(1, "%s: %0d errors reported", name, sb.errors_seen - errors_before);
      if ((phase == 9 || phase == 10) && lo_error_notices != notices_before + 1)
        $fatal(1, "%s: %0d error notices", name, lo_error_notices - notices_before);
      if (phase != 9 && phase != 10 && phase != 21 && lo_error_notices != notices_before)
        $fatal(1, "%s: %0d error notices", name, lo_error_notices - notices_before);
      if (phase == 10) begin
        $display("failing store: %0d owed beats with strobes, %0d with none after the error",
                 u_axi.poison_beats, u_axi.poison_zero_beats);
        if (u_axi.poison_zero_beats == 0) $fatal(1, "no owed W beat followed the store error");
      end
      repeat (2) @(posedge clk);
      if (u_axi.err_sent_addr.size() != 0)
        $fatal(1, "%s: %0d error responses not reported", name, u_axi.err_sent_addr.size());
      if (phase == 13) begin
        stream_rate = 32768.0 / real'(last_fill - first_fill + 1);
        total_rate  = 32768.0 / real'(last_fill - start + 1);
        $display(
            "load throughput: %0.2f bytes per cycle from first to last line, %0.2f from command",
            stream_rate, total_rate);
        $display("reads in flight: %0d at most", u_axi.rd_out_max);
        if (u_axi.rd_out_max != CFG.MAX_RD - UrgentReserve)
          $fatal(1, "%0d reads in flight", u_axi.rd_out_max);
        if (stream_rate < 28.0) $fatal(1, "load throughput %0.2f below 28", stream_rate);
        u_axi.switch_pct = 50;
      end
      sb.check(name);
    end

    if (err_reports == 0) $fatal(1, "no error report seen");
    $display("PASS tb_mar_dma: %0d commands, %0d errors reported, %0d addresses, %0d notices, %0d cycles",
             sb.done_total, sb.errors_seen, err_reports, lo_error_notices, cycle);
    $finish;
  end

endmodule
