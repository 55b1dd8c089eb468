module mar_tb_top;
  import mar_pkg::*;
  import mar_tb_pkg::*;

`ifdef MAR_TB_SMALL
  localparam mar_cfg_t CFG = MAR_CFG_SMALL;
`else
  localparam mar_cfg_t CFG = MAR_CFG_FULL;
`endif
  localparam int unsigned IrqGroups = (CFG.NUM_CTX + 7) / 8;

  // driver operations, shared with the C driver
  localparam int OpEnd = 0;
  localparam int OpWrite = 1;
  localparam int OpRead = 2;
  localparam int OpPoll = 3;
  localparam int OpDoorbell = 4;
  localparam int OpWait = 5;
  localparam int OpCheckMem = 6;
  localparam int OpCheckIrq = 7;
  localparam int OpReset = 8;
  localparam int OpFail = 9;
  localparam int OpAfter = 10;
  localparam int OpDefer = 11;
  localparam int OpQreq = 12;
  localparam int OpQSplitWrite = 13;
  localparam int OpQHeldRead = 14;
  localparam int OpIdle = 15;
  localparam int OpSample = 16;
  localparam int OpAbortAtDispatch = 17;
  localparam int OpWriteBeforeDoorbell = 18;
  localparam int OpQReadDuring = 19;
  localparam int OpDumpMem = 20;
  localparam int OpExpectQactive = 21;

  // trigger events, in the driver's order
  localparam int EvCycle = 0;
  localparam int EvTime = 1;
  localparam int EvTileStart = 2;
  localparam int EvTileEnd = 3;
  localparam int EvDispatch = 4;
  localparam int EvRecord = 5;
  localparam int EvDecision = 6;
  localparam int EvDoorbell = 7;
  localparam int EvRecordIssue = 8;
  localparam int Events = 9;

  // q-channel answers
  localparam int QAccept = 0;
  localparam int QDeny = 1;
  localparam int QEither = 2;
  localparam int QAnswerCycles = 4000;

  // a pending job counts against a q-channel accept once it has been pending this long
  localparam int PendingSettle = 3;

  localparam int unsigned DecisionTarget = 4;
  localparam int unsigned DecisionHistory = 64;

  // acknowledge timeout register, in units of 16 cycles
  localparam logic [AXIL_ADDR_W-1:0] RegPwrTimeout = 12'h08c;
  localparam int unsigned PwrTimeoutReset = 'h400;
  localparam int unsigned PwrTimeoutUnit = 16;

  // cycles from the answer to a Q-channel request to the end of a register read offered while it waited
  localparam int unsigned QReadRelease = 8;

  import "DPI-C" context function int mar_drv_init(input string path);
  import "DPI-C" function int unsigned mar_drv_offset(input string name);
  import "DPI-C" context function int mar_drv_next(
    output int unsigned addr,
    output int unsigned data,
    output int unsigned mask,
    output int unsigned arg
  );
  export "DPI-C" function tb_mem_write32;
  export "DPI-C" function tb_ring;

  logic                          clk;
  logic                          rst_n;
  mar_axil_req_t                 axil_req;
  mar_axil_req_t                 axil_to_dut;
  mar_axil_rsp_t                 axil_rsp;
  mar_axi_req_t                  axi_req;
  mar_axi_rsp_t                  axi_rsp;
  logic          [IrqGroups-1:0] irq;
  logic                          irq_err;
  logic                          qreq_n = 1'b1;
  logic                          qaccept_n;
  logic                          qdeny;
  logic                          qactive;
  logic          [    QUADS-1:0] pwr_req;
  logic          [    QUADS-1:0] pwr_ack;
  mar_trace_t                    trace;

`ifdef MAR_TB_SMALL
  mar_top_small u_dut (
`else
  mar_top #(
      .CFG(CFG)
  ) u_dut (
`endif
      .clk       (clk),
      .rst_n     (rst_n),
      .s_axil_req(axil_to_dut),
      .s_axil_rsp(axil_rsp),
      .m_axi_req (axi_req),
      .m_axi_rsp (axi_rsp),
      .irq       (irq),
      .irq_err   (irq_err),
      .qreq_n    (qreq_n),
      .qaccept_n (qaccept_n),
      .qdeny     (qdeny),
      .qactive   (qactive),
      .pwr_req   (pwr_req),
      .pwr_ack   (pwr_ack),
      .trace     (trace)
  );

  mar_tb_axi_mem u_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (axi_req),
      .rsp  (axi_rsp)
  );

  mar_tb_pwr #(
      .Quads(QUADS)
  ) u_pwr (
      .clk      (clk),
      .rst_n    (rst_n),
      .pwr_req  (pwr_req),
      .pwr_ack  (pwr_ack),
      .qreq_n   (qreq_n),
      .qaccept_n(qaccept_n),
      .qdeny    (qdeny)
  );

  // case settings
  string           name;
  string           case_dir;
  longint unsigned max_cycles = 200000;
  longint unsigned util_macs = 0;
  bit              err_expected = 0;
  // largest delay in cycles before RREADY or BREADY of an AXI4-Lite access, 0 for none
  int unsigned     axil_stall = 0;
  int              failures = 0;
  int              trace_fd;
  string           waiting = "";

  // ring and record tracking
  typedef struct {
    bit    valid;
    addr_t base;
    int    log2;
  } ring_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    addr_t               lo;
    addr_t               hi;
  } open_write_t;

  ring_t                           rings          [CFG.NUM_CTX];
  longint unsigned                 completed      [CFG.NUM_CTX];
  logic            [         15:0] producer       [CFG.NUM_CTX];
  bit                              record_open    [CFG.NUM_CTX];
  bit                              ctx_enabled    [CFG.NUM_CTX];
  open_write_t                     open_writes    [          $];
  bit              [IrqGroups-1:0] irq_allowed;
  bit                              error_seen;
  longint unsigned                 first_doorbell;
  longint unsigned                 last_record;
  longint unsigned                 latency_pending[          $];
  longint unsigned                 decision_cycles[          $];
  longint unsigned                 latency_max;
  int unsigned                     latency_count;
  longint unsigned                 decisions;

  // triggers, time base estimate and bus sharing
  longint unsigned                 event_count    [Events][CFG.NUM_CTX+1];
  int                              background;
  bit                              bus_busy;
  bit                              deferred       [CFG.NUM_CTX];
  int unsigned                     defer_trigger  [CFG.NUM_CTX];
  int unsigned                     defer_count    [CFG.NUM_CTX];
  int unsigned                     defer_delay    [CFG.NUM_CTX];
  longint unsigned                 time_estimate;
  int unsigned                     prescale_count;
  int unsigned                     prescaler;
  int unsigned                     prescaler_next;
  logic            [         15:0] time_hi_staged;

  // bus and work state seen by the q-channel checks
  bit                              axil_open;
  longint unsigned                 q_answer_cycle;
  int                              pending_cycles;
  bit                              idle_open;
  bit                              idle_quiet;
  longint unsigned                 idle_ksteps;
  longint unsigned                 idle_doorbells;
  logic            [    QUADS-1:0] pwr_req_seen;
  logic            [    QUADS-1:0] pwr_ack_seen;
  logic                            q_seen         [3];

  // running descriptors, for the quadrant check on every k-step
  logic            [    QUADS-1:0] quads_now;
  logic            [    QUADS-1:0] quads_next;
  bit                              quads_switch;
  longint unsigned                 dispatch_cycle;

  // an ABORT whose W handshake is timed from a dispatch of its context
  localparam int AbortShift = 8;
  bit                              abort_armed = 1'b0;
  int unsigned                     abort_ctx;
  int unsigned                     abort_count;
  int unsigned                     abort_offset;
  int unsigned                     abort_seen;
  logic            [AbortShift-1:0] abort_pulse = '0;
  logic                            abort_hold = 1'b0;
  logic                            abort_match;
  logic                            abort_fire;

  // a register write placed a set number of idle bus cycles before the next doorbell of a context
  bit                              prewrite_armed [CFG.NUM_CTX];
  logic            [AXIL_ADDR_W-1:0] prewrite_addr  [CFG.NUM_CTX];
  logic            [         31:0] prewrite_data  [CFG.NUM_CTX];
  int unsigned                     prewrite_gap   [CFG.NUM_CTX];

  // the W valid for offset 0 follows the trace port in the same cycle, and it then stays high
  // until its handshake as AXI requires
  always_comb begin
    abort_match = abort_armed && trace.dispatch_valid && int'(trace.dispatch_ctx) == abort_ctx &&
        abort_seen + 1 == abort_count;
    abort_fire = abort_armed && (abort_hold || (abort_offset == 0 ? abort_match :
        abort_pulse[abort_offset-1]));
    axil_to_dut = axil_req;
    if (abort_fire) axil_to_dut.w_valid = 1'b1;
  end

  always @(posedge clk) begin
    abort_pulse <= {abort_pulse[AbortShift-2:0], abort_match};
    abort_hold  <= abort_fire && !axil_rsp.w_ready;
  end

  initial begin
    clk = 1'b0;
    forever #0.938 clk = ~clk;
  end

  function automatic void fail(string text);
    failures++;
    $display("%%Error: test=%s cycle=%0d %s", name, u_mem.cycle, text);
  endfunction

  function automatic void tb_mem_write32(input longint addr, input int data);
    u_mem.write32(addr_t'(addr), data);
  endfunction

  function automatic void tb_ring(input int ctx, input longint base, input int log2);
    rings[ctx].valid = 1'b1;
    rings[ctx].base  = addr_t'(base) & ~addr_t'(127);
    rings[ctx].log2  = log2;
  endfunction

  function automatic logic [31:0] mem_word(addr_t addr);
    logic [LINE_W-1:0] line = u_mem.line_read(addr >> 5);
    return line[8*(addr%LINE_BYTES)+:32];
  endfunction

  function automatic int ring_of(addr_t addr);
    for (int c = 0; c < CFG.NUM_CTX; c++) begin
      if (rings[c].valid && addr >= rings[c].base && addr < rings[c].base + (addr_t'(128) << rings[c].log2))
        return c;
    end
    return -1;
  endfunction

  function automatic void reset_tracking();
    for (int c = 0; c < CFG.NUM_CTX; c++) begin
      rings[c] = '{default: 0};
      completed[c] = 0;
      producer[c] = '0;
      record_open[c] = 1'b0;
      ctx_enabled[c] = 1'b0;
    end
    open_writes.delete();
    irq_allowed = '0;
    error_seen  = 1'b0;
    latency_pending.delete();
    decision_cycles.delete();
    for (int c = 0; c < CFG.NUM_CTX; c++) deferred[c] = 1'b0;
    for (int c = 0; c < CFG.NUM_CTX; c++) prewrite_armed[c] = 1'b0;
    quads_now = '0;
    quads_next = '0;
    quads_switch = 1'b0;
    dispatch_cycle = 0;
  endfunction

  function automatic void note_latency(longint unsigned latency);
    latency_count++;
    if (latency > latency_max) latency_max = latency;
  endfunction

  function automatic int ctx_slot(int ctx);
    return ctx < 0 ? CFG.NUM_CTX : ctx;
  endfunction

  function automatic void count_event(int kind, int ctx);
    event_count[kind][CFG.NUM_CTX]++;
    if (ctx >= 0) event_count[kind][ctx]++;
  endfunction

  function automatic logic [QUADS-1:0] shape_quads(logic [1:0] shape);
    case (shape)
      SHAPE_FULL: return 4'b1111;
      SHAPE_HALF: return 4'b0011;
      default: return 4'b0001;
    endcase
  endfunction

  function automatic bit work_pending();
    for (int c = 0; c < CFG.NUM_CTX; c++) begin
      if (producer[c] != completed[c][15:0]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // record bookkeeping on write bursts, in handshake order
  function automatic void on_write_event(write_event_t ev);
    int ctx = ring_of(ev.addr);
    addr_t slot;
    if (ctx < 0) begin
      if (ev.is_aw) begin
        open_writes.push_back('{id: ev.id, lo: ev.addr, hi: ((ev.addr >> 5) + ev.len + 1) << 5});
      end else begin
        foreach (open_writes[i]) begin
          if (open_writes[i].id == ev.id) begin
            open_writes.delete(i);
            break;
          end
        end
      end
      return;
    end
    slot = rings[ctx].base + ((ev.addr - rings[ctx].base) & ~addr_t'(127));
    if (ev.is_aw) begin
      logic [31:0] word0 = mem_word(slot);
      if (record_open[ctx])
        fail($sformatf("ctx %0d record issued before the previous record's response", ctx));
      record_open[ctx] = 1'b1;
      count_event(EvRecordIssue, ctx);
      $fdisplay(trace_fd, "record_issue %0d %0d", ev.cycle, ctx);
      if (word0[7:0] == DESC_GEMM && mem_word(
              slot + 4
          ) [15:0] != 0 && mem_word(
              slot + 4
          ) [31:16] != 0) begin
        logic [31:0] mn = mem_word(slot + 4);
        addr_t c_lo = addr_t'({mem_word(slot + 52) [7:0], mem_word(slot + 48)});
        addr_t c_hi = c_lo + addr_t'(mn[15:0] - 1) * mem_word(
            slot + 56
        ) + (addr_t'(mn[31:16]) << (word0[26:24] == OUT_INT32 ? 2 : 0));
        foreach (open_writes[i]) begin
          if (open_writes[i].lo < c_hi && c_lo < open_writes[i].hi) begin
            fail($sformatf(
                 "ctx %0d record at %h issued before output write at %h was acknowledged",
                 ctx,
                 ev.addr,
                 open_writes[i].lo
                 ));
          end
        end
      end
    end else begin
      logic [31:0] record = mem_word(slot + RECORD_OFFSET);
      logic [31:0] word0 = mem_word(slot);
      record_open[ctx] = 1'b0;
      if (ev.resp != AXI_RESP_OKAY)
        fail($sformatf("ctx %0d record write got response %0d", ctx, ev.resp));
      if (record[31:16] != completed[ctx][15:0]) begin
        fail($sformatf(
             "ctx %0d record for index %0d, expected %0d", ctx, record[31:16], completed[ctx][15:0]
             ));
      end
      if (slot != rings[ctx].base + 128 * (completed[ctx] & ((64'd1 << rings[ctx].log2) - 1))) begin
        fail($sformatf("ctx %0d record in slot %h out of ring order", ctx, slot));
      end
      completed[ctx]++;
      last_record = ev.cycle;
      if (word0[8+FLAG_IRQ]) irq_allowed[ctx/8] = 1'b1;
      if (record[7:0] == ST_DECODE_ERROR || record[7:0] == ST_DMA_ERROR ||
          record[7:0] == ST_BUDGET_ABORT)
        error_seen = 1'b1;
      count_event(EvRecord, ctx);
      $fdisplay(trace_fd, "record %0d %0d %0d %0d %0d %0d", ev.cycle, ctx, record[31:16],
                record[7:0], record[REC_DEADLINE_MISS], mem_word(slot + RECORD_OFFSET + 4));
    end
  endfunction

  // monitors
  always @(posedge clk) begin
    while (u_mem.events.size() != 0) on_write_event(u_mem.events.pop_front());

    while (u_mem.read_events.size() != 0) begin
      read_event_t beat;
      beat = u_mem.read_events.pop_front();
      $fdisplay(trace_fd, "rbeat %0d %0d", beat.cycle, beat.line);
    end
    if (rst_n && axi_req.ar_valid && axi_rsp.ar_ready)
      $fdisplay(trace_fd, "ar %0d %0d %0d", u_mem.cycle, axi_req.ar.addr, axi_req.ar.len);

    if (rst_n && trace.decision_valid) begin
      decisions++;
      count_event(EvDecision, trace.decision_none ? -1 : int'(trace.decision_ctx));
      foreach (latency_pending[i]) note_latency(u_mem.cycle - latency_pending[i]);
      latency_pending.delete();
      decision_cycles.push_back(u_mem.cycle);
      if (decision_cycles.size() > DecisionHistory) void'(decision_cycles.pop_front());
      if (trace.decision_none) $fdisplay(trace_fd, "decision %0d none", u_mem.cycle);
      else $fdisplay(trace_fd, "decision %0d %0d", u_mem.cycle, trace.decision_ctx);
    end
    if (rst_n && trace.dispatch_valid) begin
      int ctx;
      addr_t slot;
      logic [31:0] word0;
      ctx = int'(trace.dispatch_ctx);
      slot = rings[ctx].base + 128 * (completed[ctx] & ((64'd1 << rings[ctx].log2) - 1));
      word0 = mem_word(slot);
      count_event(EvDispatch, ctx);
      $fdisplay(trace_fd, "dispatch %0d %0d", u_mem.cycle, ctx);
      quads_next = word0[7:0] == DESC_GEMM ? shape_quads(word0[29:28]) : '0;
      // the previous descriptor's record may still be on its way, so the dispatched one is
      // this or the next, and only the quadrants both need are required
      if (producer[ctx] != 16'(completed[ctx] + 1)) begin
        word0 = mem_word(rings[ctx].base + 128 * ((completed[ctx] + 1) & ((64'd1 << rings[ctx].log2) - 1)));
        quads_next &= word0[7:0] == DESC_GEMM ? shape_quads(word0[29:28]) : '0;
      end
      quads_switch = 1'b1;
      dispatch_cycle = u_mem.cycle;
    end

    // the job dispatched owns the k-steps from its first tile on, because the tiles already
    // started by the job before it still enter the array after the dispatch
    if (rst_n && trace.tile_start && quads_switch && u_mem.cycle > dispatch_cycle) begin
      quads_now = quads_next;
      quads_switch = 1'b0;
    end
    if (rst_n && trace.tile_start) begin
      count_event(EvTileStart, -1);
      $fdisplay(trace_fd, "tile_start %0d", u_mem.cycle);
    end
    if (rst_n && trace.tile_end) begin
      count_event(EvTileEnd, -1);
      $fdisplay(trace_fd, "tile_end %0d", u_mem.cycle);
    end

    // a k-step needs the quadrants of its shape powered
    if (rst_n && trace.kstep) begin
      if ((quads_now & ~(pwr_req & pwr_ack)) != '0) begin
        fail($sformatf("k-step with quadrants %b unpowered (pwr_req %b pwr_ack %b)", quads_now, pwr_req,
                       pwr_ack));
      end
      if (idle_open) idle_ksteps++;
      if (!qaccept_n) fail("k-step while the q-channel is stopped");
    end

    if (pwr_req !== pwr_req_seen || pwr_ack !== pwr_ack_seen) begin
      $fdisplay(trace_fd, "pwr %0d %0d %0d", u_mem.cycle, pwr_req, pwr_ack);
      pwr_req_seen = pwr_req;
      pwr_ack_seen = pwr_ack;
    end
    if (qreq_n !== q_seen[0] || qaccept_n !== q_seen[1] || qdeny !== q_seen[2]) begin
      $fdisplay(trace_fd, "q %0d %0d %0d %0d %0d", u_mem.cycle, qreq_n, qaccept_n, qdeny, qactive);
      if (rst_n && q_seen[1] === 1'b1 && qaccept_n === 1'b0) begin
        if (axil_open) fail("q-channel accepted while an AXI4-Lite transaction was open");
        if (pending_cycles >= PendingSettle) fail("q-channel accepted while a job was pending");
      end
      q_seen[0] = qreq_n;
      q_seen[1] = qaccept_n;
      q_seen[2] = qdeny;
    end
    if (rst_n && !qaccept_n && (axi_req.ar_valid || axi_req.aw_valid || axi_req.w_valid))
      fail("AXI4 master valid while the q-channel is stopped");
    pending_cycles = work_pending() ? pending_cycles + 1 : 0;

    if (rst_n) begin
      for (int g = 0; g < IrqGroups; g++) begin
        if (irq[g] === 1'b1 && !irq_allowed[g])
          fail($sformatf("irq[%0d] raised without an IRQ record", g));
      end
      if (irq_err === 1'b1 && !err_expected && !error_seen) fail("irq_err raised without an error");
    end

    if (u_mem.cycle > max_cycles) begin
      $display("FAIL test=%s watchdog at cycle %0d waiting for %s", name, u_mem.cycle, waiting);
      $fatal(1, "watchdog");
    end
  end

  // time base as the testbench expects it, within a few cycles of the engine's
  bit              time_load;
  longint unsigned time_load_value;

  always @(posedge clk) begin
    if (!rst_n) begin
      time_estimate  = 0;
      prescale_count = 0;
      prescaler      = 0;
      prescaler_next = 0;
      time_load      = 1'b0;
    end else if (time_load) begin
      time_estimate  = time_load_value;
      prescale_count = 0;
      time_load      = 1'b0;
    end else if (prescale_count >= prescaler) begin
      time_estimate  = (time_estimate + 1) & ((64'd1 << MAX_TIME_W) - 1);
      prescale_count = 0;
      prescaler      = prescaler_next;
    end else begin
      prescale_count++;
    end
  end

  function automatic void note_write(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] data);
    int ctx_offset = int'(addr) - int'(REG_CTX_BASE);
    if (addr == RegPwrTimeout)
      u_pwr.timeout_cycles = PwrTimeoutUnit * (data[15:0] == 0 ? 1 : longint'(data[15:0]));
    if (addr == REG_PRESCALER) prescaler_next = data[15:0];
    if (ctx_offset >= 0 && ctx_offset < int'(REG_CTX_STRIDE * CFG.NUM_CTX) &&
        ctx_offset % int'(REG_CTX_STRIDE) == int'(CTX_CONTROL))
      ctx_enabled[ctx_offset/int'(REG_CTX_STRIDE)] = data[0];
    if (addr == REG_TIME_HI) time_hi_staged = data[15:0];
    if (addr == REG_TIME_LO) begin
      time_load_value = {time_hi_staged, data};
      time_load = 1'b1;
    end
  endfunction

  task automatic bus_acquire();
    while (bus_busy) @(posedge clk);
    bus_busy = 1'b1;
  endtask

  task automatic bus_release();
    bus_busy = 1'b0;
  endtask

  // AXI4-Lite master
  task automatic axil_write(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data,
                            input bit together, output logic [1:0] resp,
                            output longint unsigned w_cycle);
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    // the second valid follows after a fixed delay and never waits for a ready
    int unsigned order = together ? 0 : $urandom_range(2);
    int unsigned delay = $urandom_range(3, 1);
    bus_acquire();
    axil_req.aw.addr  <= addr;
    axil_req.aw.prot  <= '0;
    axil_req.w.data   <= data;
    axil_req.w.strb   <= 4'hf;
    axil_req.aw_valid <= order != 2;
    axil_req.w_valid  <= order != 1;
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (axil_req.aw_valid && axil_rsp.aw_ready) begin
        aw_done = 1'b1;
        axil_open = 1'b1;
        axil_req.aw_valid <= 1'b0;
      end
      if (axil_req.w_valid && axil_rsp.w_ready) begin
        w_done  = 1'b1;
        w_cycle = u_mem.cycle;
        axil_open = 1'b1;
        axil_req.w_valid <= 1'b0;
      end
      if (delay != 0 && --delay == 0) begin
        if (order == 1 && !w_done) axil_req.w_valid <= 1'b1;
        if (order == 2 && !aw_done) axil_req.aw_valid <= 1'b1;
      end
    end
    if (axil_stall != 0) repeat ($urandom_range(axil_stall)) @(posedge clk);
    axil_req.b_ready <= 1'b1;
    do @(posedge clk); while (!(axil_req.b_ready && axil_rsp.b_valid));
    resp = axil_rsp.b_resp;
    axil_open = 1'b0;
    axil_req.b_ready <= 1'b0;
    note_write(addr, data);
    bus_release();
  endtask

  // AW and W together on a bus already owned, with B taken at once; waits counts the edges at
  // which AW or W was offered and not taken
  task automatic axil_write_owned(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data,
                                  output logic [1:0] resp, output longint unsigned w_cycle,
                                  output int unsigned waits);
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    waits = 0;
    axil_req.aw.addr  <= addr;
    axil_req.aw.prot  <= '0;
    axil_req.w.data   <= data;
    axil_req.w.strb   <= 4'hf;
    axil_req.aw_valid <= 1'b1;
    axil_req.w_valid  <= 1'b1;
    axil_req.b_ready  <= 1'b1;
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (axil_req.aw_valid && axil_rsp.aw_ready) begin
        aw_done = 1'b1;
        axil_open = 1'b1;
        axil_req.aw_valid <= 1'b0;
      end
      if (axil_req.w_valid && axil_rsp.w_ready) begin
        w_done  = 1'b1;
        w_cycle = u_mem.cycle;
        axil_open = 1'b1;
        axil_req.w_valid <= 1'b0;
      end
      if (!(aw_done && w_done)) waits++;
    end
    do @(posedge clk); while (!(axil_req.b_ready && axil_rsp.b_valid));
    resp = axil_rsp.b_resp;
    axil_open = 1'b0;
    axil_req.b_ready <= 1'b0;
    note_write(addr, data);
  endtask

  task automatic axil_read(input logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    longint unsigned ar_cycle;
    axil_read_at(addr, data, resp, ar_cycle);
  endtask

  task automatic axil_read_at(input logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data,
                              output logic [1:0] resp, output longint unsigned ar_cycle);
    bus_acquire();
    axil_req.ar.addr  <= addr;
    axil_req.ar.prot  <= '0;
    axil_req.ar_valid <= 1'b1;
    do @(posedge clk); while (!(axil_req.ar_valid && axil_rsp.ar_ready));
    ar_cycle = u_mem.cycle;
    axil_open = 1'b1;
    axil_req.ar_valid <= 1'b0;
    if (axil_stall != 0) begin
      @(posedge clk);
      repeat ($urandom_range(axil_stall)) @(posedge clk);
    end
    axil_req.r_ready  <= 1'b1;
    do @(posedge clk); while (!(axil_req.r_ready && axil_rsp.r_valid));
    data = axil_rsp.r.data;
    resp = axil_rsp.r.resp;
    axil_open = 1'b0;
    axil_req.r_ready <= 1'b0;
    bus_release();
  endtask

  // reset, with a read and a write presented in the first cycle after it ends
  task automatic reset_and_probe(input int unsigned low_cycles, input bit restart,
                                 input bit reload);
    longint unsigned rise;
    longint unsigned ar_cycle = 0;
    longint unsigned r_cycle = 0;
    longint unsigned aw_cycle = 0;
    longint unsigned w_cycle = 0;
    longint unsigned b_cycle = 0;
    logic [31:0] data;

    @(negedge clk);
    rst_n = 1'b0;
    axil_req = '0;
    u_pwr.timeout_cycles = PwrTimeoutUnit * PwrTimeoutReset;
    if (restart) begin
      reset_tracking();
      if (reload) load_memory();
    end
    repeat (low_cycles) @(negedge clk);
    rst_n = 1'b1;
    rise  = u_mem.cycle;
    $fdisplay(trace_fd, "reset %0d", rise);
    axil_req.ar.addr  = AXIL_ADDR_W'(mar_drv_offset("ID"));
    axil_req.ar_valid = 1'b1;
    axil_req.aw.addr  = AXIL_ADDR_W'(mar_drv_offset("ERR_ENABLE"));
    axil_req.aw_valid = 1'b1;
    axil_req.w.data   = '0;
    axil_req.w.strb   = 4'hf;
    axil_req.w_valid  = 1'b1;
    axil_req.r_ready  = 1'b1;
    axil_req.b_ready  = 1'b1;

    while (b_cycle == 0) begin
      @(posedge clk);
      // edge n after the rise reads the count of edge n-1
      if (u_mem.cycle - rise < 3 && (axil_rsp.ar_ready || axil_rsp.aw_ready || axil_rsp.w_ready || axil_rsp.r_valid ||
                                      axil_rsp.b_valid)) begin
        fail($sformatf(
             "AXI4-Lite handshake signal high at edge %0d after reset", u_mem.cycle - rise + 1));
      end
      if (axil_req.ar_valid && axil_rsp.ar_ready) begin
        ar_cycle = u_mem.cycle;
        axil_req.ar_valid <= 1'b0;
      end
      if (axil_req.aw_valid && axil_rsp.aw_ready) begin
        aw_cycle = u_mem.cycle;
        axil_req.aw_valid <= 1'b0;
      end
      if (axil_req.w_valid && axil_rsp.w_ready) begin
        w_cycle = u_mem.cycle;
        axil_req.w_valid <= 1'b0;
      end
      if (axil_rsp.r_valid && r_cycle == 0) begin
        r_cycle = u_mem.cycle;
        data = axil_rsp.r.data;
        if (data != MAR_ID_VALUE || axil_rsp.r.resp != AXI_RESP_OKAY) begin
          fail($sformatf("ID read after reset returned %h response %0d", data, axil_rsp.r.resp));
        end
      end
      if (axil_rsp.b_valid) b_cycle = u_mem.cycle;
      if (u_mem.cycle - rise > 64) begin
        fail("access presented at reset release did not complete");
        break;
      end
    end
    axil_req <= '0;
    @(posedge clk);
    if (r_cycle == 0) fail("read presented at reset release got no response");
    if (aw_cycle != 0 && aw_cycle <= r_cycle) fail("write accepted while the read was open");
    if (ar_cycle - rise + 1 != 4) begin
      fail($sformatf("read presented at reset release taken at edge %0d, not 4", ar_cycle - rise + 1));
    end
    $display("reset_probe test=%s ar_accept_edge=%0d read_done_edge=%0d write_done_edge=%0d", name,
             ar_cycle - rise + 1, r_cycle - rise + 1, b_cycle - rise + 1);
  endtask

  // scoreboard
  task automatic check_memory();
    int fd = $fopen({case_dir, "/either.hex"}, "r");
    addr_t line;
    logic [LINE_W-1:0] data;
    logic [LINE_BYTES-1:0] compare;
    logic [LINE_BYTES-1:0] writable;
    logic [LINE_BYTES-1:0] allowed[addr_t];
    logic [LINE_W-1:0] earlier[addr_t];
    logic [LINE_BYTES-1:0] either[addr_t];
    int mismatches = 0;
    int lines = 0;

    // bytes of an aborted GEMM's output may also keep their value from before the job
    if (fd == 0) begin
      fail("cannot open either.hex");
      return;
    end
    while ($fscanf(
        fd, "%h %h %h\n", line, data, compare
    ) == 3) begin
      earlier[line] = data;
      either[line]  = compare;
    end
    $fclose(fd);

    fd = $fopen({case_dir, "/expect.hex"}, "r");
    if (fd == 0) begin
      fail("cannot open expect.hex");
      return;
    end
    while ($fscanf(
        fd, "%h %h %h %h\n", line, data, compare, writable
    ) == 4) begin
      logic [LINE_W-1:0] seen = u_mem.line_read(line);
      lines++;
      allowed[line] = writable;
      for (int b = 0; b < LINE_BYTES; b++) begin
        bit kept = either.exists(line) && either[line][b] && seen[8*b+:8] == earlier[line][8*b+:8];
        if (compare[b] && seen[8*b+:8] != data[8*b+:8] && !kept) begin
          mismatches++;
          if (mismatches <= 10) begin
            $display("mismatch at %h: expected %h seen %h", (line << 5) + b, data[8*b+:8],
                     seen[8*b+:8]);
          end
        end
      end
    end
    $fclose(fd);
    foreach (u_mem.written[l]) begin
      logic [LINE_BYTES-1:0] stray = u_mem.written[l] & ~(allowed.exists(l) ? allowed[l] : '0);
      if (stray != '0) begin
        mismatches++;
        if (mismatches <= 10)
          $display("write outside output at line %h, byte mask %h", l << 5, stray);
      end
    end
    if (mismatches != 0)
      fail($sformatf("memory: %0d mismatching bytes or stray lines of %0d", mismatches, lines));
    else $display("memory test=%s lines=%0d match", name, lines);
  endtask

  // every line the engine wrote, with its final data and the bytes written, for a check
  // made after the run
  task automatic dump_memory();
    int fd = $fopen({case_dir, "/memdump.hex"}, "w");
    if (fd == 0) begin
      fail("cannot open memdump.hex");
      return;
    end
    foreach (u_mem.written[l]) $fdisplay(fd, "%h %h %h", l, u_mem.line_read(l), u_mem.written[l]);
    $fclose(fd);
  endtask

  task automatic read_config();
    int fd = $fopen({case_dir, "/tb.cfg"}, "r");
    string key;
    longint unsigned value;
    if (fd == 0) begin
      fail("cannot open tb.cfg");
      return;
    end
    while ($fscanf(
        fd, "%s %d", key, value
    ) == 2) begin
      case (key)
        "max_cycles": max_cycles = value;
        "read_latency": u_mem.read_latency = int'(value);
        "write_latency": u_mem.write_latency = int'(value);
        "backpressure": u_mem.backpressure = int'(value);
        "reorder": u_mem.reorder = value != 0;
        "interleave": u_mem.interleave = value != 0;
        "util_macs": util_macs = value;
        "read_latency_max": u_mem.read_latency_max = int'(value);
        "write_latency_max": u_mem.write_latency_max = int'(value);
        "axil_stall": axil_stall = int'(value);
        "err_expected": err_expected = value != 0;
        "pwr_delay_ps": u_pwr.max_delay_ps = int'(value);
        "pwr_min_delay_ps": u_pwr.min_delay_ps = int'(value);
        "pwr_stuck_rise", "pwr_stuck_fall": begin
          int edge_count;
          void'($fscanf(fd, "%d\n", edge_count));
          if (value >= QUADS || edge_count <= 0) fail({"bad setting ", key});
          else if (key == "pwr_stuck_rise") u_pwr.stuck_rise_at[value] = edge_count;
          else u_pwr.stuck_fall_at[value] = edge_count;
        end
        "error": begin
          error_range_t range;
          longint unsigned hi;
          int on_read;
          int on_write;
          int resp;
          void'($fscanf(fd, "%d %d %d %d\n", hi, on_read, on_write, resp));
          range.lo = value;
          range.hi = hi;
          range.on_read = on_read != 0;
          range.on_write = on_write != 0;
          range.resp = 2'(resp);
          u_mem.errors.push_back(range);
        end
        default: fail({"unknown setting ", key});
      endcase
    end
    $fclose(fd);
  endtask

  task automatic load_memory();
    int fd = $fopen({case_dir, "/init.hex"}, "r");
    addr_t line;
    logic [LINE_W-1:0] data;
    u_mem.mem.delete();
    u_mem.clear_written();
    if (fd == 0) begin
      fail("cannot open init.hex");
      return;
    end
    while ($fscanf(fd, "%h %h\n", line, data) == 2) u_mem.mem[line] = data;
    $fclose(fd);
  endtask

  // triggers
  function automatic bit fired(int unsigned trigger, longint unsigned start, int unsigned count);
    int kind = int'(trigger[7:0]);
    int slot = trigger[16] ? CFG.NUM_CTX : int'(trigger[15:8]);
    if (kind == EvCycle) return 1'b1;
    if (kind == EvTime) return 32'(time_estimate[31:0] - count) < 32'h8000_0000;
    return event_count[kind][slot] - start >= count;
  endfunction

  task automatic wait_trigger(int unsigned trigger, int unsigned count, int unsigned delay);
    int kind = int'(trigger[7:0]);
    int slot = trigger[16] ? CFG.NUM_CTX : int'(trigger[15:8]);
    longint unsigned start = kind == EvCycle || kind == EvTime ? 0 : event_count[kind][slot];
    while (!fired(trigger, start, count)) @(posedge clk);
    repeat (delay) @(posedge clk);
  endtask

  task automatic ring(input logic [AXIL_ADDR_W-1:0] addr, input int unsigned data,
                      input int unsigned ctx);
    logic [1:0] resp;
    longint unsigned w_cycle;
    bit newly_ready;
    // a doorbell of a disabled context makes it ready only once it is enabled, which has no
    // decision bound
    newly_ready = ctx_enabled[ctx] && producer[ctx] == completed[ctx][15:0] &&
        producer[ctx] != data[15:0];
    if (prewrite_armed[ctx]) begin
      prewrite_armed[ctx] = 1'b0;
      write_before_doorbell(ctx, addr, data, resp, w_cycle);
    end else begin
      axil_write(addr, data, 1'b1, resp, w_cycle);
    end
    if (resp != AXI_RESP_OKAY) fail($sformatf("doorbell %h got response %0d", addr, resp));
    producer[ctx] = data[15:0];
    count_event(EvDoorbell, int'(ctx));
    if (idle_open) idle_doorbells++;
    if (first_doorbell == 0) first_doorbell = w_cycle;
    // with BREADY held back, the decision may come before the write task returns
    if (newly_ready) begin
      longint unsigned decided = 0;
      foreach (decision_cycles[i]) begin
        if (decided == 0 && decision_cycles[i] > w_cycle) decided = decision_cycles[i];
      end
      if (decided != 0) note_latency(decided - w_cycle);
      else latency_pending.push_back(w_cycle);
    end
    $fdisplay(trace_fd, "doorbell %0d %0d %0d %0d", w_cycle, ctx, data[15:0], newly_ready);
  endtask

  // The armed write and the doorbell share one bus ownership. The doorbell's AW and W are offered
  // the given number of cycles after the write's B handshake, and both transfers must be taken at
  // the first edge they are offered, or the placement is not the one the case asks for.
  task automatic write_before_doorbell(input int unsigned ctx, input logic [AXIL_ADDR_W-1:0] addr,
                                       input int unsigned data, output logic [1:0] resp,
                                       output longint unsigned w_cycle);
    logic [1:0] write_resp;
    longint unsigned write_cycle;
    int unsigned write_waits;
    int unsigned doorbell_waits;
    bus_acquire();
    axil_write_owned(prewrite_addr[ctx], prewrite_data[ctx], write_resp, write_cycle, write_waits);
    if (write_resp != AXI_RESP_OKAY)
      fail($sformatf("write %h before doorbell got response %0d", prewrite_addr[ctx], write_resp));
    $fdisplay(trace_fd, "write %0d %0d %0d", write_cycle, prewrite_addr[ctx], prewrite_data[ctx]);
    repeat (prewrite_gap[ctx]) @(posedge clk);
    axil_write_owned(addr, data, resp, w_cycle, doorbell_waits);
    bus_release();
    $fdisplay(trace_fd, "write_before_doorbell %0d %0d %0d %0d", w_cycle, ctx, prewrite_gap[ctx],
              w_cycle - write_cycle);
    $display("write_before_doorbell test=%s ctx=%0d idle=%0d w_to_w=%0d", name, ctx,
             prewrite_gap[ctx], w_cycle - write_cycle);
    if (write_waits != 0 || doorbell_waits != 0) begin
      fail($sformatf("write before doorbell of ctx %0d waited %0d and %0d cycles for ready", ctx,
                     write_waits, doorbell_waits));
    end
  endtask

  // q-channel: wait for the device's answer and check it
  task automatic q_answer(input int wanted, input int unsigned stopped_cycles);
    int unsigned waited = 0;
    string answer;
    while (qaccept_n && !qdeny) begin
      @(posedge clk);
      if (++waited > QAnswerCycles) begin
        fail($sformatf("q-channel gave no answer in %0d cycles", QAnswerCycles));
        break;
      end
    end
    answer = !qaccept_n ? "accept" : qdeny ? "deny" : "none";
    q_answer_cycle = u_mem.cycle;
    $display("qchannel test=%s answer=%s after=%0d", name, answer, waited);
    $fdisplay(trace_fd, "qanswer %0d %s", u_mem.cycle, answer);
    if (wanted == QAccept && answer != "accept") fail($sformatf("q-channel %s, expected accept", answer));
    if (wanted == QDeny && answer != "deny") fail($sformatf("q-channel %s, expected deny", answer));
    if (!qaccept_n) begin
      // stopped: the quadrants must go down and stay down
      repeat (stopped_cycles) @(posedge clk);
      if (pwr_req !== '0 || pwr_ack !== '0)
        fail($sformatf("quadrants still powered %b/%b after %0d stopped cycles", pwr_req, pwr_ack,
                       stopped_cycles));
    end
    #($urandom_range(1800, 100) * 1ps);
    qreq_n = 1'b1;
    waited = 0;
    while (!qaccept_n || qdeny) begin
      @(posedge clk);
      if (++waited > QAnswerCycles) begin
        fail("q-channel did not return to run");
        break;
      end
    end
  endtask

  task automatic q_request(input int wanted, input int unsigned stopped_cycles);
    bus_acquire();
    @(posedge clk);
    #($urandom_range(1800, 100) * 1ps);
    qreq_n = 1'b0;
    q_answer(wanted, stopped_cycles);
    bus_release();
  endtask

  // A read offered while a request waits for its answer. It must not be taken before the answer,
  // and after a denial it must end within a few cycles, because the slave is released with qdeny.
  task automatic q_read_during(input int wanted, input logic [AXIL_ADDR_W-1:0] addr,
                               input logic [31:0] mask, input logic [31:0] value,
                               input int unsigned offer_delay);
    longint unsigned ar_cycle = 0;
    longint unsigned r_cycle = 0;
    logic [31:0] rdata;
    logic [1:0] rresp;
    bus_acquire();
    @(posedge clk);
    #($urandom_range(1800, 100) * 1ps);
    qreq_n = 1'b0;
    q_answer_cycle = 0;
    fork
      q_answer(wanted, 0);
      begin
        repeat (offer_delay) @(posedge clk);
        axil_req.ar.addr  <= addr;
        axil_req.ar.prot  <= '0;
        axil_req.ar_valid <= 1'b1;
        axil_req.r_ready  <= 1'b1;
        while (r_cycle == 0) begin
          @(posedge clk);
          if (axil_req.ar_valid && axil_rsp.ar_ready) begin
            ar_cycle = u_mem.cycle;
            axil_open = 1'b1;
            axil_req.ar_valid <= 1'b0;
          end else if (axil_req.r_ready && axil_rsp.r_valid) begin
            r_cycle = u_mem.cycle;
            rdata = axil_rsp.r.data;
            rresp = axil_rsp.r.resp;
            axil_open = 1'b0;
            axil_req.r_ready <= 1'b0;
          end
        end
      end
    join
    $display("q_read test=%s answer_cycle=%0d ar_cycle=%0d r_cycle=%0d", name, q_answer_cycle, ar_cycle,
             r_cycle);
    $fdisplay(trace_fd, "q_read %0d %0d %0d", ar_cycle, r_cycle, q_answer_cycle);
    if (q_answer_cycle == 0 || ar_cycle < q_answer_cycle)
      fail($sformatf("read offered during a q-channel request taken at cycle %0d, before the answer",
                     ar_cycle));
    else if (r_cycle > q_answer_cycle + QReadRelease)
      fail($sformatf("read offered during a q-channel request ended %0d cycles after the answer",
                     r_cycle - q_answer_cycle));
    if (rresp != AXI_RESP_OKAY || ((rdata ^ value) & mask) != 0)
      fail($sformatf("read %h during a q-channel request: %h response %0d, expected %h under mask %h",
                     addr, rdata, rresp, value, mask));
    bus_release();
  endtask

  // a write with AW taken and W held back while qreq_n falls
  task automatic q_split_write(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data,
                               input int unsigned gap);
    bus_acquire();
    axil_req.aw.addr  <= addr;
    axil_req.aw.prot  <= '0;
    axil_req.aw_valid <= 1'b1;
    do @(posedge clk); while (!(axil_req.aw_valid && axil_rsp.aw_ready));
    axil_open = 1'b1;
    axil_req.aw_valid <= 1'b0;
    #($urandom_range(1800, 100) * 1ps);
    qreq_n = 1'b0;
    repeat (gap) begin
      @(posedge clk);
      if (!qaccept_n) fail("q-channel accepted with a write's W outstanding");
    end
    axil_req.w.data  <= data;
    axil_req.w.strb  <= 4'hf;
    axil_req.w_valid <= 1'b1;
    do @(posedge clk); while (!(axil_req.w_valid && axil_rsp.w_ready));
    axil_req.w_valid <= 1'b0;
    axil_req.b_ready <= 1'b1;
    do @(posedge clk); while (!(axil_req.b_ready && axil_rsp.b_valid));
    if (axil_rsp.b_resp != AXI_RESP_OKAY) fail("split write got an error response");
    axil_open = 1'b0;
    axil_req.b_ready <= 1'b0;
    note_write(addr, data);
    $fdisplay(trace_fd, "write %0d %0d %0d", u_mem.cycle, addr, data);
    q_answer(QEither, 400);
    bus_release();
  endtask

  // AW first, then W in the cycle of the count-th dispatch of the context plus the offset
  task automatic abort_at_dispatch(input logic [AXIL_ADDR_W-1:0] addr, input int unsigned ctx,
                                   input int unsigned count, input int unsigned offset);
    longint unsigned w_cycle;
    if (offset >= AbortShift || count == 0) begin
      fail("abort_at_dispatch needs a count above 0 and an offset below 8");
      return;
    end
    bus_acquire();
    axil_req.aw.addr  <= addr;
    axil_req.aw.prot  <= '0;
    axil_req.aw_valid <= 1'b1;
    axil_req.w.data   <= 32'd1;
    axil_req.w.strb   <= 4'hf;
    do @(posedge clk); while (!(axil_req.aw_valid && axil_rsp.aw_ready));
    axil_open = 1'b1;
    axil_req.aw_valid <= 1'b0;
    abort_ctx    = ctx;
    abort_count  = count;
    abort_offset = offset;
    abort_seen   = 0;
    abort_armed  = 1'b1;
    forever begin
      @(posedge clk);
      if (axil_to_dut.w_valid && axil_rsp.w_ready) break;
      if (trace.dispatch_valid && int'(trace.dispatch_ctx) == ctx) abort_seen++;
    end
    w_cycle = u_mem.cycle;
    abort_armed = 1'b0;
    axil_req.b_ready <= 1'b1;
    do @(posedge clk); while (!(axil_req.b_ready && axil_rsp.b_valid));
    if (axil_rsp.b_resp != AXI_RESP_OKAY) fail("timed abort got an error response");
    axil_open = 1'b0;
    axil_req.b_ready <= 1'b0;
    $fdisplay(trace_fd, "write %0d %0d %0d", w_cycle, addr, 1);
    $fdisplay(trace_fd, "abort_at_dispatch %0d %0d %0d", w_cycle, ctx, offset);
    bus_release();
  endtask

  // a read whose data is left waiting with RREADY low while qreq_n falls
  task automatic q_held_read(input logic [AXIL_ADDR_W-1:0] addr, input int unsigned gap);
    bus_acquire();
    axil_req.ar.addr  <= addr;
    axil_req.ar.prot  <= '0;
    axil_req.ar_valid <= 1'b1;
    do @(posedge clk); while (!(axil_req.ar_valid && axil_rsp.ar_ready));
    axil_open = 1'b1;
    axil_req.ar_valid <= 1'b0;
    #($urandom_range(1800, 100) * 1ps);
    qreq_n = 1'b0;
    repeat (gap) begin
      @(posedge clk);
      if (!qaccept_n) fail("q-channel accepted with read data not taken");
    end
    if (!axil_rsp.r_valid) fail("read data not presented while RREADY was low");
    axil_req.r_ready <= 1'b1;
    do @(posedge clk); while (!(axil_req.r_ready && axil_rsp.r_valid));
    axil_open = 1'b0;
    axil_req.r_ready <= 1'b0;
    q_answer(QEither, 400);
    bus_release();
  endtask

  // no flop of the array or post-processing may change in the window; the count is
  // taken from the dump by the discipline model
  task automatic idle_window(input int unsigned cycles, input bit quiet);
    longint unsigned start;
    longint unsigned start_ps;
    logic [QUADS-1:0] powered = pwr_req & pwr_ack;
    idle_ksteps = 0;
    idle_doorbells = 0;
    @(posedge clk);
    $dumpfile({case_dir, "/idle.vcd"});
    $dumpvars(0, u_dut);
    @(posedge clk);
    idle_open = 1'b1;
    start = u_mem.cycle;
    start_ps = longint'($realtime * 1000.0);
    repeat (cycles) begin
      @(posedge clk);
      powered &= pwr_req & pwr_ack;
    end
    idle_open = 1'b0;
    $dumpoff;
    $dumpflush;
    $fdisplay(trace_fd, "idle %0d %0d %0d %0d %0d %0d %0d %0d", start, u_mem.cycle, start_ps,
              longint'($realtime * 1000.0), quiet, powered, idle_ksteps, idle_doorbells);
    $display("idle test=%s cycles=%0d ksteps=%0d doorbells=%0d powered=%b", name, cycles,
             idle_ksteps, idle_doorbells, powered);
    if (quiet && (idle_ksteps != 0 || idle_doorbells != 0))
      fail("idle window overlapped work or a doorbell");
  endtask

  // qactive must be high in every cycle of the window in which work has been pending for a few
  // cycles, as the testbench counts it from its doorbells and record responses
  task automatic expect_qactive(input int unsigned cycles);
    int unsigned pending = 0;
    int unsigned low = 0;
    longint unsigned first_low = 0;
    repeat (cycles) begin
      @(posedge clk);
      if (pending_cycles >= PendingSettle) begin
        pending++;
        if (qactive !== 1'b1) begin
          if (low == 0) first_low = u_mem.cycle;
          low++;
        end
      end
    end
    $display("qactive test=%s end=%0d cycles=%0d pending=%0d low=%0d", name, u_mem.cycle, cycles,
             pending, low);
    if (pending == 0) fail("qactive window saw no pending work");
    if (low != 0)
      fail($sformatf("qactive low in %0d of %0d cycles with work pending, first at cycle %0d", low,
                     pending, first_low));
  endtask

  // one driver operation
  task automatic perform(input int op, input int unsigned addr, input int unsigned data,
                         input int unsigned mask, input int unsigned arg, output bit done);
    logic [31:0] rdata;
    logic [1:0] resp;
    longint unsigned w_cycle;
    done = 1'b0;
    case (op)
      OpWrite: begin
        axil_write(addr[AXIL_ADDR_W-1:0], data, 1'b0, resp, w_cycle);
        $fdisplay(trace_fd, "write %0d %0d %0d", w_cycle, addr, data);
        if (resp != 2'(arg))
          fail($sformatf("write %h got response %0d, expected %0d", addr, resp, arg));
      end
      OpDoorbell: begin
        if (deferred[arg]) begin
          int unsigned ctx = arg;
          // the trigger is copied now, because a later defer_doorbell of the context may
          // overwrite it before the thread starts
          int unsigned trigger = defer_trigger[arg];
          int unsigned count = defer_count[arg];
          int unsigned delay = defer_delay[arg];
          // The thread below must use these copies and never the task's arguments. Verilator
          // keeps the arguments that a fork uses in one object per call site, so background
          // operations in flight together would otherwise read each other's address and data.
          logic [AXIL_ADDR_W-1:0] doorbell_addr = addr[AXIL_ADDR_W-1:0];
          int unsigned doorbell_data = data;
          deferred[ctx] = 1'b0;
          background++;
          fork
            begin
              wait_trigger(trigger, count, delay);
              ring(doorbell_addr, doorbell_data, ctx);
              background--;
            end
          join_none
        end else begin
          ring(addr[AXIL_ADDR_W-1:0], data, arg);
        end
      end
      OpRead: begin
        axil_read(addr[AXIL_ADDR_W-1:0], rdata, resp);
        if (resp != 2'(arg) || ((rdata ^ data) & mask) != 0) begin
          fail($sformatf(
               "read %h: %h response %0d, expected %h under mask %h response %0d",
               addr,
               rdata,
               resp,
               data,
               mask,
               arg
               ));
        end
      end
      OpPoll: begin
        waiting = $sformatf("ctx %0d CONSUMER to reach %0d", arg, data);
        forever begin
          axil_read(addr[AXIL_ADDR_W-1:0], rdata, resp);
          if (16'(completed[arg] - rdata[15:0]) >= 16'h8000) begin
            fail($sformatf(
                 "ctx %0d CONSUMER %0d read before its record's response", arg, rdata[15:0]));
          end
          if ((rdata & mask) == data) break;
          repeat ($urandom_range(24, 8)) @(posedge clk);
        end
        waiting = "";
      end
      OpWait: repeat (data) @(posedge clk);
      OpCheckMem: check_memory();
      OpDumpMem: dump_memory();
      OpExpectQactive: expect_qactive(data);
      OpCheckIrq: begin
        @(posedge clk);
        if (irq !== addr[IrqGroups-1:0])
          fail($sformatf("irq lines %b, expected %b", irq, addr[IrqGroups-1:0]));
        if (mask != 0 && irq_err !== data[0])
          fail($sformatf("irq_err %b, expected %b", irq_err, data[0]));
      end
      OpReset: begin
        repeat (data) @(posedge clk);
        $display("reset test=%s at cycle %0d", name, u_mem.cycle);
        reset_and_probe($urandom_range(10, 2), 1'b1, addr[0] == 1'b0);
      end
      OpDefer: begin
        deferred[arg] = 1'b1;
        defer_trigger[arg] = addr;
        defer_count[arg] = data;
        defer_delay[arg] = mask;
      end
      OpQreq: q_request(int'(addr), mask);
      OpQSplitWrite: q_split_write(addr[AXIL_ADDR_W-1:0], data, mask);
      OpQHeldRead: q_held_read(addr[AXIL_ADDR_W-1:0], mask);
      OpIdle: idle_window(data, arg[0]);
      OpAbortAtDispatch: abort_at_dispatch(addr[AXIL_ADDR_W-1:0], arg, data, mask);
      OpQReadDuring: q_read_during(int'(arg[1:0]), addr[AXIL_ADDR_W-1:0], mask, data, arg >> 2);
      OpWriteBeforeDoorbell: begin
        prewrite_armed[arg] = 1'b1;
        prewrite_addr[arg]  = addr[AXIL_ADDR_W-1:0];
        prewrite_data[arg]  = data;
        prewrite_gap[arg]   = mask;
      end
      OpSample: begin
        longint unsigned ar_cycle;
        axil_read_at(addr[AXIL_ADDR_W-1:0], rdata, resp, ar_cycle);
        if (resp != AXI_RESP_OKAY) fail($sformatf("read %h got response %0d", addr, resp));
        $fdisplay(trace_fd, "regread %0d %0d %0d %0d", ar_cycle, u_mem.cycle, addr, rdata);
      end
      OpEnd: done = 1'b1;
      default: begin
        fail("driver failed");
        done = 1'b1;
      end
    endcase
  endtask

  // driver loop; an 'after' operation runs the next one in the background
  task automatic run_driver();
    int op;
    int unsigned addr;
    int unsigned data;
    int unsigned mask;
    int unsigned arg;
    bit done;
    forever begin
      op = mar_drv_next(addr, data, mask, arg);
      if (op == OpAfter) begin
        int unsigned trigger = addr;
        int unsigned count = data;
        int unsigned delay = mask;
        int action;
        int unsigned action_addr;
        int unsigned action_data;
        int unsigned action_mask;
        int unsigned action_arg;
        action = mar_drv_next(action_addr, action_data, action_mask, action_arg);
        background++;
        fork
          begin
            bit ignored;
            wait_trigger(trigger, count, delay);
            perform(action, action_addr, action_data, action_mask, action_arg, ignored);
            background--;
          end
        join_none
      end else begin
        perform(op, addr, data, mask, arg, done);
        if (done) break;
      end
    end
    waiting = "deferred operations";
    while (background != 0) @(posedge clk);
    waiting = "";
  endtask

  initial begin
    string verdict;
    // give the asynchronous reset an edge before the first clock edge
    rst_n = 1'b1;
    #0.2 rst_n = 1'b0;
    axil_req = '0;
    first_doorbell = 0;
    last_record = 0;
    latency_max = 0;
    latency_count = 0;
    decisions = 0;
    background = 0;
    bus_busy = 1'b0;
    axil_open = 1'b0;
    idle_open = 1'b0;
    pending_cycles = 0;
    time_hi_staged = '0;
    foreach (event_count[k, c]) event_count[k][c] = 0;
    reset_tracking();
    if (!$value$plusargs("name=%s", name)) name = "unnamed";
    if (!$value$plusargs("case_dir=%s", case_dir)) $fatal(1, "+case_dir is required");
    trace_fd = $fopen({case_dir, "/trace.txt"}, "w");
    read_config();
    load_memory();
    if (mar_drv_init({case_dir, "/stim.txt"}) == 0) fail("cannot open stim.txt");
    reset_and_probe(5, 1'b0, 1'b0);
    run_driver();

    if (latency_pending.size() != 0)
      fail($sformatf("%0d doorbells without a decision", latency_pending.size()));
    if (latency_count != 0) begin
      $display("decision_latency test=%s max=%0d target=%0d doorbells=%0d", name, latency_max,
               DecisionTarget, latency_count);
      if (latency_max > DecisionTarget) fail("doorbell to decision latency above target");
    end
    if (util_macs != 0) begin
      real ideal;
      real value;
      ideal = real'(util_macs) / real'(CFG.ARRAY_DIM * CFG.ARRAY_DIM);
      if (last_record <= first_doorbell) last_record = first_doorbell;
      value = last_record > first_doorbell ? ideal / real'(last_record - first_doorbell) : 0.0;
      $display("util test=%s value=%.3f target=0.900 cycles=%0d ideal=%0d", name, value,
               last_record - first_doorbell, longint'(ideal));
      if (value < 0.9) fail("utilization below target");
    end
    failures += u_mem.failures + u_pwr.failures;
    $fclose(trace_fd);
    verdict = failures == 0 ? "PASS" : "FAIL";
    $display("%s test=%s cycles=%0d failures=%0d", verdict, name, u_mem.cycle, failures);
    if (failures != 0) $fatal(1, "test failed");
    $finish;
  end

endmodule
