module tb_mar_regs;
  timeunit 1ns; timeprecision 10ps;

  import mar_pkg::*;

  localparam mar_cfg_t CFG = MAR_CFG_FULL;
  localparam int unsigned NumCtx = CFG.NUM_CTX;
  localparam int unsigned NumSem = CFG.NUM_SEM;
  localparam int unsigned IrqGroups = (NumCtx + 7) / 8;
  localparam int unsigned Watchdog = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  mar_axil_req_t                  req;
  mar_axil_rsp_t                  rsp;
  logic                           axil_hold;
  logic                           axil_busy;
  logic                           axil_valid_any;
  mar_ctx_cfg_t                   ctx_cfg          [NumCtx];
  logic          [RING_IDX_W-1:0] prod_idx         [NumCtx];
  logic          [RING_IDX_W-1:0] cons_idx         [NumCtx];
  logic                           doorbell_valid;
  logic          [  CTX_ID_W-1:0] doorbell_ctx;
  logic                           resume_wr_valid;
  logic          [  CTX_ID_W-1:0] resume_wr_ctx;
  mar_resume_t                    resume_wr;
  logic          [    NumCtx-1:0] ctx_running;
  logic          [    NumCtx-1:0] ctx_ready;
  mar_status_e                    ctx_last_status  [NumCtx];
  mar_resume_t                    ctx_resume       [NumCtx];
  logic                           abort_valid;
  logic          [  CTX_ID_W-1:0] abort_ctx;
  logic          [REL_TIME_W-1:0] lead_time;
  logic                           engine_enable;
  mar_disc_e                      sched_discipline;
  logic          [          15:0] prescaler;
  logic                           time_wr_valid;
  logic          [MAX_TIME_W-1:0] time_wr_value;
  logic          [MAX_TIME_W-1:0] time_now;
  logic                           sem_wr_valid;
  logic          [  SEM_ID_W-1:0] sem_wr_idx;
  logic          [          31:0] sem_wr_value;
  logic          [          31:0] sem_value        [NumSem];
  logic                           irq_set_valid;
  logic          [  CTX_ID_W-1:0] irq_set_ctx;
  logic          [ERR_CAUSES-1:0] err_set;
  logic                           engine_busy;
  logic                           mac_active;
  logic          [ IrqGroups-1:0] irq;
  logic                           irq_err;

  mar_regs #(
      .CFG(CFG)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axil_req      (req),
      .s_axil_rsp      (rsp),
      .axil_hold       (axil_hold),
      .axil_busy       (axil_busy),
      .axil_valid_any  (axil_valid_any),
      .ctx_cfg         (ctx_cfg),
      .prod_idx        (prod_idx),
      .cons_idx        (cons_idx),
      .doorbell_valid  (doorbell_valid),
      .doorbell_ctx    (doorbell_ctx),
      .resume_wr_valid (resume_wr_valid),
      .resume_wr_ctx   (resume_wr_ctx),
      .resume_wr       (resume_wr),
      .ctx_running     (ctx_running),
      .ctx_ready       (ctx_ready),
      .ctx_last_status (ctx_last_status),
      .ctx_resume      (ctx_resume),
      .abort_valid     (abort_valid),
      .abort_ctx       (abort_ctx),
      .engine_enable   (engine_enable),
      .sched_discipline(sched_discipline),
      .prescaler       (prescaler),
      .lead_time       (lead_time),
      .time_wr_valid   (time_wr_valid),
      .time_wr_value   (time_wr_value),
      .time_now        (time_now),
      .sem_wr_valid    (sem_wr_valid),
      .sem_wr_idx      (sem_wr_idx),
      .sem_wr_value    (sem_wr_value),
      .sem_value       (sem_value),
      .irq_set_valid   (irq_set_valid),
      .irq_set_ctx     (irq_set_ctx),
      .err_set         (err_set),
      .engine_busy     (engine_busy),
      .mac_active      (mac_active),
      .irq             (irq),
      .irq_err         (irq_err)
  );

  int errors = 0;
  int checks = 0;
  int cycle = 0;
  int doorbells_seen = 0;
  logic [CTX_ID_W-1:0] last_doorbell_ctx;
  int last_doorbell_cycle;
  int sem_writes_seen = 0;
  int aborts_seen = 0;
  logic [CTX_ID_W-1:0] last_abort_ctx;
  int last_abort_cycle;
  logic [MAX_TIME_W-1:0] last_time_wr;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) $fatal(1, "watchdog: no progress after %0d cycles", Watchdog);
    if (doorbell_valid) begin
      doorbells_seen <= doorbells_seen + 1;
      last_doorbell_ctx <= doorbell_ctx;
      last_doorbell_cycle <= cycle;
    end
    if (sem_wr_valid) sem_writes_seen <= sem_writes_seen + 1;
    if (abort_valid) begin
      aborts_seen <= aborts_seen + 1;
      last_abort_ctx <= abort_ctx;
      last_abort_cycle <= cycle;
    end
    if (time_wr_valid) last_time_wr <= time_wr_value;
  end

  task automatic check(input bit cond, input string what);
    checks++;
    if ($test$plusargs("trace")) $display("check %0d %s", cycle, what);
    if (!cond) begin
      errors++;
      $display("FAIL %s", what);
    end
  endtask

  // driver
  int ready_gap = 0;

  task automatic idle_bus();
    req = '0;
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data, output logic [1:0] resp,
                       input int order = 0, output int handshake_cycle);
    bit aw_done = 0;
    bit w_done = 0;
    #0.1;
    req.aw.addr = addr;
    req.w.data = data;
    req.w.strb = 4'hf;
    req.aw_valid = (order != 2);
    req.w_valid = (order != 1);
    handshake_cycle = -1;
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (req.aw_valid && rsp.aw_ready) aw_done = 1;
      if (req.w_valid && rsp.w_ready) w_done = 1;
      if (aw_done && w_done && handshake_cycle < 0) handshake_cycle = cycle;
      #0.1;
      if (aw_done) req.aw_valid = 0;
      if (w_done) req.w_valid = 0;
      if (aw_done && !w_done) req.w_valid = 1;
      if (w_done && !aw_done) req.aw_valid = 1;
    end
    repeat ($urandom_range(0, ready_gap)) @(posedge clk);
    #0.1;
    req.b_ready = 1;
    do @(posedge clk); while (!rsp.b_valid);
    resp = rsp.b_resp;
    #0.1;
    req.b_ready = 0;
    @(negedge clk);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output logic [1:0] resp);
    #0.1;
    req.ar.addr  = addr;
    req.ar_valid = 1;
    do @(posedge clk); while (!rsp.ar_ready);
    #0.1;
    req.ar_valid = 0;
    repeat ($urandom_range(0, ready_gap)) @(posedge clk);
    #0.1;
    req.r_ready = 1;
    do @(posedge clk); while (!rsp.r_valid);
    data = rsp.r.data;
    resp = rsp.r.resp;
    #0.1;
    req.r_ready = 0;
    @(negedge clk);
  endtask

  function automatic logic [11:0] ctx_reg(int c, logic [5:0] offset);
    return REG_CTX_BASE + 12'(c * REG_CTX_STRIDE) + 12'(offset);
  endfunction

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] value, input string what);
    logic [31:0] data;
    logic [ 1:0] resp;
    read(addr, data, resp);
    check(resp == AXI_RESP_OKAY && data == value, $sformatf(
          "%s: read 0x%03x got %08x/%0d expected %08x", what, addr, data, resp, value));
  endtask

  task automatic expect_write(input logic [11:0] addr, input logic [31:0] value,
                              input logic [1:0] expected_resp, input string what);
    logic [1:0] resp;
    int hs;
    write(addr, value, resp, $urandom_range(0, 2), hs);
    check(resp == expected_resp, $sformatf(
          "%s: write 0x%03x resp %0d expected %0d", what, addr, resp, expected_resp));
  endtask

  task automatic do_reset();
    #0.1;
    rst_n = 0;
    idle_bus();
    repeat (3) @(posedge clk);
    #0.1;
    rst_n = 1;
  endtask

  logic [11:0] unmapped[7] = '{12'h034, 12'h050, 12'h0fc, 12'h180, 12'h7fc, 12'h83c, 12'h87c};

  // software-visible register model
  logic [31:0] rw_expect[logic [11:0]];

  initial begin
    logic [31:0] data;
    logic [1:0] resp;
    int hs;
    int count_before;

    idle_bus();
    axil_hold = 0;
    resume_wr_valid = 0;
    resume_wr_ctx = '0;
    resume_wr = '0;
    ctx_running = '0;
    ctx_ready = '0;
    irq_set_valid = 0;
    irq_set_ctx = '0;
    err_set = '0;
    engine_busy = 0;
    mac_active = 0;
    time_now = 48'h1234_5678_9abc;
    for (int c = 0; c < NumCtx; c++) begin
      cons_idx[c] = 16'(c * 3);
      ctx_last_status[c] = ST_OK;
    end
    for (int s = 0; s < NumSem; s++) sem_value[s] = 32'h5e00_0000 + s;

    // nothing is accepted in reset or in the first cycle after it
    req.aw_valid = 1;
    req.w_valid  = 1;
    req.ar_valid = 1;
    req.aw.addr  = REG_CTRL;
    req.ar.addr  = REG_ID;
    repeat (4) begin
      @(posedge clk);
      check(!rsp.aw_ready && !rsp.w_ready && !rsp.ar_ready && !rsp.b_valid && !rsp.r_valid,
            "no handshake in reset");
    end
    #0.1;
    rst_n = 1;
    @(posedge clk);
    check(!rsp.ar_ready && !rsp.aw_ready, "no handshake in the first cycle out of reset");
    #0.1;
    check(rsp.ar_ready, "read taken in the second cycle out of reset");
    idle_bus();
    @(posedge clk);
    do_reset();

    // identification
    expect_read(REG_ID, MAR_ID_VALUE, "id");
    expect_read(REG_CONFIG, {8'b0, 8'(NumSem), 8'(NumCtx), 8'(CFG.ARRAY_DIM)}, "config");

    // unmapped and read-only
    foreach (unmapped[i]) begin
      logic [11:0] addr;
      addr = unmapped[i];
      read(addr, data, resp);
      check(resp == AXI_RESP_SLVERR, $sformatf("unmapped read 0x%03x", addr));
      expect_write(addr, 32'hffff_ffff, AXI_RESP_SLVERR, "unmapped write");
    end
    expect_write(REG_ID, 32'h0, AXI_RESP_OKAY, "read-only write");
    expect_read(REG_ID, MAR_ID_VALUE, "id after write");
    expect_write(ctx_reg(3, CTX_CONSUMER), 32'h0, AXI_RESP_OKAY, "consumer write");
    expect_read(ctx_reg(3, CTX_CONSUMER), 32'd9, "consumer unchanged");

    // random read-write traffic with response backpressure
    ready_gap = 3;
    for (int n = 0; n < 600; n++) begin
      int c;
      logic [5:0] offset;
      logic [31:0] value;
      logic [31:0] mask;
      logic [11:0] addr;
      c = $urandom_range(0, NumCtx - 1);
      value = $urandom;
      case ($urandom_range(
          0, 9
      ))
        0: begin
          offset = CTX_RING_BASE_LO;
          mask   = 32'hffff_ff80;
        end
        1: begin
          offset = CTX_RING_BASE_HI;
          mask   = 32'h0000_00ff;
        end
        2: begin
          offset = CTX_RING_SIZE;
          mask   = 32'h0000_000f;
        end
        3: begin
          offset = CTX_PRIORITY;
          mask   = 32'h0000_00ff;
        end
        4: begin
          offset = CTX_PERIOD;
          mask   = 32'hffff_ffff;
        end
        5: begin
          offset = CTX_DEADLINE;
          mask   = 32'hffff_ffff;
        end
        6: begin
          offset = CTX_BUDGET;
          mask   = 32'hffff_ffff;
        end
        7: begin
          offset = CTX_WINDOW;
          mask   = 32'h3fff_1fff;
        end
        8: begin
          offset = CTX_CONTROL;
          mask   = 32'h0000_0007;
        end
        default: begin
          offset = CTX_DOORBELL;
          mask   = 32'h0000_ffff;
        end
      endcase
      addr = ctx_reg(c, offset);
      if ($urandom_range(0, 2) == 0 && rw_expect.exists(addr)) begin
        expect_read(addr, rw_expect[addr], "random readback");
      end else begin
        count_before = doorbells_seen;
        write(addr, value, resp, $urandom_range(0, 2), hs);
        check(resp == AXI_RESP_OKAY, "random write okay");
        rw_expect[addr] = value & mask;
        if (offset == CTX_DOORBELL) begin
          check(
              doorbells_seen == count_before + 1 && last_doorbell_ctx == CTX_ID_W'(c)
                && last_doorbell_cycle == hs + 1,
              $sformatf("doorbell event for context %0d one cycle after the handshake", c));
          check(prod_idx[c] == value[15:0], "producer index");
        end else begin
          check(doorbells_seen == count_before, "no doorbell for other registers");
        end
      end
    end
    foreach (rw_expect[addr]) expect_read(addr, rw_expect[addr], "final readback");

    // the context table drives the configuration outputs
    begin
      logic [31:0] window;
      window = rw_expect.exists(ctx_reg(5, CTX_WINDOW)) ? rw_expect[ctx_reg(5, CTX_WINDOW)] : 0;
      check(ctx_cfg[5].win_base == window[12:0] && ctx_cfg[5].win_lines == window[29:16],
            "window fields");
    end

    // read and write presented together: read first
    ready_gap = 0;
    req.ar.addr = REG_PRESCALER;
    req.ar_valid = 1;
    req.aw.addr = REG_PRESCALER;
    req.aw_valid = 1;
    req.w.data = 32'h0000_0042;
    req.w_valid = 1;
    @(posedge clk);
    check(rsp.ar_ready && !rsp.aw_ready && !rsp.w_ready, "read wins over write");
    #0.1;
    req.ar_valid = 0;
    req.r_ready  = 1;
    do @(posedge clk); while (!rsp.r_valid);
    check(rsp.r.data == 32'h0, "read before the write sees the old value");
    #0.1;
    req.r_ready = 0;
    do @(posedge clk); while (!(rsp.aw_ready && rsp.w_ready));
    #0.1;
    req.aw_valid = 0;
    req.w_valid  = 0;
    req.b_ready  = 1;
    do @(posedge clk); while (!rsp.b_valid);
    #0.1;
    req.b_ready = 0;
    expect_read(REG_PRESCALER, 32'h42, "write after the read");
    check(prescaler == 16'h42, "prescaler output");

    // control, sched_discipline
    expect_write(REG_CTRL, 32'h1, AXI_RESP_OKAY, "enable");
    check(engine_enable, "engine enable");
    expect_write(REG_DISCIPLINE, 32'h2, AXI_RESP_OKAY, "edf");
    check(sched_discipline == DISC_EDF, "sched_discipline edf");
    expect_write(REG_DISCIPLINE, 32'h3, AXI_RESP_OKAY, "sched_discipline 3");
    check(sched_discipline == DISC_FP, "sched_discipline 3 acts as fixed priority");

    // time base
    expect_write(REG_TIME_HI, 32'h0000_beef, AXI_RESP_OKAY, "time hi");
    expect_write(REG_TIME_LO, 32'h1357_2468, AXI_RESP_OKAY, "time lo");
    @(posedge clk);
    check(last_time_wr == 48'hbeef_1357_2468, "time write value");
    expect_read(REG_TIME_LO, 32'h5678_9abc, "time lo read");
    time_now = 48'h0;
    expect_read(REG_TIME_HI, 32'h0000_1234, "time hi latched by lo read");

    // semaphores
    count_before = sem_writes_seen;
    expect_write(REG_SEM_BASE + 12'd8, 32'h0000_0007, AXI_RESP_OKAY, "sem write");
    check(sem_writes_seen == count_before + 1 && sem_wr_idx == 2 && sem_wr_value == 7,
          "sem write event");
    expect_read(REG_SEM_BASE + 12'd12, 32'h5e00_0003, "sem read");

    // interrupts: set wins over a clear in the same cycle
    expect_write(REG_IRQ_ENABLE, 32'h0000_0202, AXI_RESP_OKAY, "irq enable");
    @(negedge clk);
    irq_set_valid = 1;
    irq_set_ctx   = 5'd1;
    @(negedge clk);
    irq_set_valid = 0;
    repeat (2) @(posedge clk);
    check(irq[0] && !irq[1], "irq line 0");
    expect_read(REG_IRQ_STATUS, 32'h2, "irq status");
    @(negedge clk);
    irq_set_ctx = 5'd9;
    fork
      begin
        write(REG_IRQ_STATUS, 32'h0000_0202, resp, 0, hs);
        check(resp == AXI_RESP_OKAY, "irq clear");
      end
      begin
        wait (req.aw_valid && req.w_valid);
        irq_set_valid = 1;
        @(posedge clk);
        #0.1;
        irq_set_valid = 0;
      end
    join
    repeat (2) @(posedge clk);
    expect_read(REG_IRQ_STATUS, 32'h200, "set wins over clear");
    check(!irq[0] && irq[1], "irq line 1");

    // errors
    expect_write(REG_ERR_ENABLE, 32'h4, AXI_RESP_OKAY, "err enable");
    @(negedge clk);
    err_set = 4'b0001;
    @(negedge clk);
    err_set = 4'b0;
    repeat (2) @(posedge clk);
    check(!irq_err, "disabled cause leaves the line low");
    @(negedge clk);
    err_set = 4'b0100;
    @(negedge clk);
    err_set = 4'b0;
    repeat (2) @(posedge clk);
    check(irq_err, "enabled cause raises the line");
    expect_write(REG_ERR_STATUS, 32'h4, AXI_RESP_OKAY, "err clear");
    repeat (2) @(posedge clk);
    check(!irq_err, "line falls after the clear");
    expect_read(REG_ERR_STATUS, 32'h1, "other cause stays");

    // status from other units
    ctx_running[7] = 1;
    ctx_ready[7] = 1;
    ctx_last_status[7] = ST_SKIPPED;
    expect_read(ctx_reg(7, CTX_STATUS), 32'h0000_0503, "context status");
    @(negedge clk);
    resume_wr_valid = 1;
    resume_wr_ctx = 5'd7;
    resume_wr = '{valid: 1'b1, desc_idx: 16'h0033, tile: 16'h0004, default: '0};
    @(negedge clk);
    resume_wr_valid = 0;
    expect_read(ctx_reg(7, CTX_RESUME), 32'h8000_0033, "resume point");
    expect_read(ctx_reg(7, CTX_RESUME_TILE), 32'h0000_0004, "resume tile");
    check(ctx_resume[7].valid && ctx_resume[7].desc_idx == 16'h0033 && ctx_resume[7].tile == 16'h4,
          "resume point output");
    expect_write(ctx_reg(7, CTX_RESUME_TILE), 32'hffff, AXI_RESP_OKAY, "resume tile is read-only");
    expect_read(ctx_reg(7, CTX_RESUME_TILE), 32'h0000_0004, "resume tile unchanged");
    @(negedge clk);
    resume_wr_valid = 1;
    resume_wr = '0;
    @(negedge clk);
    resume_wr_valid = 0;
    expect_read(ctx_reg(7, CTX_RESUME), 32'h0, "resume point cleared");
    check(!ctx_resume[7].valid, "resume output cleared");

    // lead time
    expect_write(REG_LEAD_TIME, 32'h8765_4321, AXI_RESP_OKAY, "lead time");
    expect_read(REG_LEAD_TIME, 32'h8765_4321, "lead time readback");
    check(lead_time == 32'h8765_4321, "lead time output");

    // abort: a pulse one cycle after the handshake, only with bit 0 set
    count_before = aborts_seen;
    write(ctx_reg(13, CTX_ABORT), 32'h1, resp, 0, hs);
    check(resp == AXI_RESP_OKAY, "abort write okay");
    check(aborts_seen == count_before + 1 && last_abort_ctx == 5'd13 && last_abort_cycle == hs + 1,
          "abort event for context 13");
    write(ctx_reg(13, CTX_ABORT), 32'hffff_fffe, resp, 1, hs);
    check(resp == AXI_RESP_OKAY && aborts_seen == count_before + 1, "bit 0 clear does not abort");
    expect_read(ctx_reg(13, CTX_ABORT), 32'h0, "abort reads zero");
    write(ctx_reg(13, CTX_PRIORITY), 32'h1, resp, 2, hs);
    check(aborts_seen == count_before + 1, "no abort from other registers");

    // performance counters
    @(negedge clk);
    mac_active  = 1;
    engine_busy = 1;
    repeat (10) @(negedge clk);
    mac_active  = 0;
    engine_busy = 0;
    expect_read(REG_PERF_MAC_LO, 32'd10, "mac counter");
    expect_read(REG_PERF_MAC_HI, 32'd0, "mac counter high");

    // hold keeps new transactions off
    axil_hold = 1;
    req.ar.addr = REG_ID;
    req.ar_valid = 1;
    repeat (5) begin
      @(posedge clk);
      check(!rsp.ar_ready && axil_valid_any, "hold blocks a new read");
    end
    #0.1;
    axil_hold = 0;
    do @(posedge clk); while (!rsp.ar_ready);
    #0.1;
    req.ar_valid = 0;
    req.r_ready  = 1;
    do @(posedge clk); while (!rsp.r_valid);
    #0.1;
    req.r_ready = 0;

    // reset in mid-transaction, then an access right after
    #0.1;
    req.aw.addr  = ctx_reg(0, CTX_PRIORITY);
    req.aw_valid = 1;
    @(posedge clk);
    #0.1;
    req.aw_valid = 0;
    check(axil_busy, "write open");
    do_reset();
    check(!axil_busy, "reset closes the transaction");
    expect_read(ctx_reg(0, CTX_PRIORITY), 32'h0, "reset clears the table");
    expect_read(REG_CTRL, 32'h0, "reset clears control");

    if (errors == 0) $display("PASS tb_mar_regs checks=%0d", checks);
    else $fatal(1, "FAIL tb_mar_regs errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
