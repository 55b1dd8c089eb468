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
  mar_ctx_cfg_t                   ctx_cfg           [NumCtx];
  logic          [RING_IDX_W-1:0] prod_idx          [NumCtx];
  logic          [RING_IDX_W-1:0] cons_idx          [NumCtx];
  logic                           doorbell_valid;
  logic          [  CTX_ID_W-1:0] doorbell_ctx;
  logic                           resume_wr_valid;
  logic          [  CTX_ID_W-1:0] resume_wr_ctx;
  mar_resume_t                    resume_wr;
  logic                           resume_clr_valid;
  logic          [  CTX_ID_W-1:0] resume_clr_ctx;
  logic          [    NumCtx-1:0] ctx_running;
  logic          [    NumCtx-1:0] ctx_ready;
  logic          [    NumCtx-1:0] ctx_pending;
  logic          [    NumCtx-1:0] ctx_blocked;
  mar_status_e                    ctx_last_status   [NumCtx];
  mar_resume_t                    ctx_resume        [NumCtx];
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
  logic          [          31:0] sem_value         [NumSem];
  logic                           irq_set_valid;
  logic          [  CTX_ID_W-1:0] irq_set_ctx;
  logic          [ERR_CAUSES-1:0] err_set;
  logic                           retire_valid;
  logic          [  CTX_ID_W-1:0] retire_ctx;
  logic                           retire_end_of_job;
  logic                           dma_err_valid;
  logic          [  CTX_ID_W-1:0] dma_err_ctx;
  logic          [    ADDR_W-1:0] dma_err_addr;
  logic                           engine_busy;
  logic                           mac_active;
  logic                           feed_busy;
  logic                           drain_valid;
  logic                           drain_ready;
  logic                           seq_idle;
  logic                           dma_idle;
  logic          [     QUADS-1:0] quad_want;
  logic          [     QUADS-1:0] quad_on;
  logic          [ IrqGroups-1:0] irq;
  logic                           irq_err;
  logic          [          15:0] pwr_ack_limit;
  logic          [     QUADS-1:0] quad_failed;
  logic          [     QUADS-1:0] quad_fail_clear;

  mar_regs #(
      .CFG(CFG)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axil_req       (req),
      .s_axil_rsp       (rsp),
      .axil_hold        (axil_hold),
      .axil_busy        (axil_busy),
      .axil_valid_any   (axil_valid_any),
      .ctx_cfg          (ctx_cfg),
      .prod_idx         (prod_idx),
      .cons_idx         (cons_idx),
      .doorbell_valid   (doorbell_valid),
      .doorbell_ctx     (doorbell_ctx),
      .resume_wr_valid  (resume_wr_valid),
      .resume_wr_ctx    (resume_wr_ctx),
      .resume_wr        (resume_wr),
      .resume_clr_valid (resume_clr_valid),
      .resume_clr_ctx   (resume_clr_ctx),
      .ctx_running      (ctx_running),
      .ctx_ready        (ctx_ready),
      .ctx_pending      (ctx_pending),
      .ctx_blocked      (ctx_blocked),
      .ctx_last_status  (ctx_last_status),
      .ctx_resume       (ctx_resume),
      .abort_valid      (abort_valid),
      .abort_ctx        (abort_ctx),
      .engine_enable    (engine_enable),
      .sched_discipline (sched_discipline),
      .prescaler        (prescaler),
      .lead_time        (lead_time),
      .time_wr_valid    (time_wr_valid),
      .time_wr_value    (time_wr_value),
      .time_now         (time_now),
      .sem_wr_valid     (sem_wr_valid),
      .sem_wr_idx       (sem_wr_idx),
      .sem_wr_value     (sem_wr_value),
      .sem_value        (sem_value),
      .irq_set_valid    (irq_set_valid),
      .irq_set_ctx      (irq_set_ctx),
      .err_set          (err_set),
      .retire_valid     (retire_valid),
      .retire_ctx       (retire_ctx),
      .retire_end_of_job(retire_end_of_job),
      .dma_err_valid    (dma_err_valid),
      .dma_err_ctx      (dma_err_ctx),
      .dma_err_addr     (dma_err_addr),
      .engine_busy      (engine_busy),
      .mac_active       (mac_active),
      .feed_busy        (feed_busy),
      .drain_valid      (drain_valid),
      .drain_ready      (drain_ready),
      .seq_idle         (seq_idle),
      .dma_idle         (dma_idle),
      .quad_want        (quad_want),
      .quad_on          (quad_on),
      .pwr_ack_limit    (pwr_ack_limit),
      .quad_failed      (quad_failed),
      .quad_fail_clear  (quad_fail_clear),
      .irq              (irq),
      .irq_err          (irq_err)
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
  int fail_clears_seen = 0;
  logic [QUADS-1:0] last_fail_clear;
  int last_fail_clear_cycle;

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
    if (quad_fail_clear != '0) begin
      fail_clears_seen <= fail_clears_seen + 1;
      last_fail_clear <= quad_fail_clear;
      last_fail_clear_cycle <= cycle;
    end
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

  logic [11:0] unmapped[8] = '{
      12'h07c,
      12'h094,
      12'h0fc,
      12'h180,
      12'h1fc,
      12'h280,
      12'h7fc,
      12'h3f0
  };

  // addresses and codes as the register map gives them
  localparam logic [11:0] Version = 12'h034;
  localparam logic [11:0] Features = 12'h038;
  localparam logic [11:0] SpadConfig = 12'h03c;
  localparam logic [11:0] PerfBase = 12'h040;
  localparam logic [11:0] IrqMasked = 12'h070;
  localparam logic [11:0] IrqLines = 12'h074;
  localparam logic [11:0] ErrMasked = 12'h078;
  localparam logic [11:0] ErrCapture = 12'h080;
  localparam logic [11:0] ErrAddrLo = 12'h084;
  localparam logic [11:0] ErrAddrHi = 12'h088;
  localparam logic [11:0] PwrTimeout = 12'h08c;
  localparam logic [11:0] PwrFailed = 12'h090;
  localparam logic [11:0] RunCycles = 12'h200;
  localparam logic [5:0] CtxJobs = 6'h3c;
  localparam int unsigned Counters = 6;

  // context state from the inputs, in the order the register map lists them
  function automatic logic [2:0] ctx_state(bit running, bit blocked, bit suspended, bit ready,
                                           bit pending);
    if (running) return 3;
    if (blocked) return 5;
    if (suspended) return 4;
    if (ready) return 2;
    if (pending) return 1;
    return 0;
  endfunction

  task automatic read64(input logic [11:0] addr, output logic [63:0] value);
    logic [31:0] data;
    logic [ 1:0] resp;
    read(addr, data, resp);
    value[31:0] = data;
    check(resp == AXI_RESP_OKAY, $sformatf("counter low 0x%03x okay", addr));
    read(addr + 12'd4, data, resp);
    value[63:32] = data;
    check(resp == AXI_RESP_OKAY, $sformatf("counter high 0x%03x okay", addr + 12'd4));
  endtask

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
    resume_clr_valid = 0;
    resume_clr_ctx = '0;
    ctx_running = '0;
    ctx_ready = '0;
    irq_set_valid = 0;
    irq_set_ctx = '0;
    err_set = '0;
    engine_busy = 0;
    mac_active = 0;
    feed_busy = 0;
    drain_valid = 0;
    drain_ready = 1;
    seq_idle = 1;
    dma_idle = 1;
    quad_want = '0;
    quad_on = '0;
    ctx_pending = '0;
    ctx_blocked = '0;
    retire_valid = 0;
    retire_ctx = '0;
    retire_end_of_job = 0;
    dma_err_valid = 0;
    quad_failed = '0;
    dma_err_ctx = '0;
    dma_err_addr = '0;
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
    // every function of the feature list is present
    expect_read(REG_CONFIG, {8'b0, 8'(NumSem), 8'(NumCtx), 8'(CFG.ARRAY_DIM)}, "config");
    expect_read(Version, 32'h0000_0100, "version 1.0");
    expect_read(Features, 32'h0000_03ff, "features of this release");
    expect_read(SpadConfig, {
                8'b0, 8'(CFG.SPAD_BANKS), 16'(CFG.SPAD_BANKS * CFG.SPAD_BANK_LINES / 32)},
                "scratchpad size");
    expect_write(Version, 32'h0, AXI_RESP_OKAY, "version is read-only");
    expect_read(Version, 32'h0000_0100, "version after write");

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
    expect_read(ctx_reg(7, CTX_STATUS), 32'h0015_0533, "context status");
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

    // a clear drops the valid bit, and wins over a point saved in the same cycle
    @(negedge clk);
    resume_wr_valid = 1;
    resume_wr_ctx = 5'd9;
    resume_wr = '{valid: 1'b1, desc_idx: 16'h1234, tile: 16'h0011, default: '0};
    @(negedge clk);
    resume_wr_valid = 0;
    expect_read(ctx_reg(9, CTX_RESUME), 32'h8000_1234, "second resume point");
    @(negedge clk);
    resume_clr_valid = 1;
    resume_clr_ctx   = 5'd9;
    @(negedge clk);
    resume_clr_valid = 0;
    read(ctx_reg(9, CTX_RESUME), data, resp);
    check(resp == AXI_RESP_OKAY && !data[31], "resume point invalid after its clear");
    check(!ctx_resume[9].valid, "resume output invalid after its clear");
    @(negedge clk);
    resume_wr_valid = 1;
    resume_wr = '{valid: 1'b1, desc_idx: 16'h0077, tile: 16'h0002, default: '0};
    resume_clr_valid = 1;
    @(negedge clk);
    resume_wr_valid  = 0;
    resume_clr_valid = 0;
    check(!ctx_resume[9].valid, "a clear wins over a save in the same cycle");
    expect_read(ctx_reg(7, CTX_RESUME), 32'h0, "other context untouched");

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

    // context states, each input case on its own context
    for (int c = 0; c < NumCtx; c++) begin
      ctx_running[c] = 0;
      ctx_ready[c]   = 0;
    end
    for (int n = 0; n < 64; n++) begin
      int c;
      bit run, blk, sus, rdy, pnd;
      c = $urandom_range(0, NumCtx - 1);
      {run, blk, sus, rdy, pnd} = 5'($urandom);
      // one running context at most
      ctx_running = '0;
      ctx_running[c] = run;
      ctx_blocked[c] = blk;
      ctx_ready[c] = rdy;
      ctx_pending[c] = pnd;
      @(negedge clk);
      resume_wr_valid = 1;
      resume_wr_ctx = CTX_ID_W'(c);
      resume_wr = '{valid: sus, desc_idx: 16'(n), default: '0};
      @(negedge clk);
      resume_wr_valid = 0;
      expect_read(ctx_reg(c, CTX_STATUS), {
                  16'(cons_idx[c]),
                  8'(ctx_last_status[c]),
                  1'b0,
                  ctx_state(run, blk, sus, rdy, pnd),
                  2'b00,
                  rdy,
                  run
                  }, $sformatf("state of context %0d", c));
    end
    ctx_running = '0;
    ctx_ready   = '0;
    ctx_blocked = '0;
    ctx_pending = '0;

    // activity counters against a count of the same conditions
    begin
      logic [63:0] base[Counters];
      logic [63:0] seen[Counters];
      longint expect_count[Counters];
      logic [31:0] run_base[NumCtx];
      int run_expect[NumCtx];
      for (int p = 0; p < Counters; p++) begin
        read64(PerfBase + 12'(8 * p), base[p]);
        expect_count[p] = 0;
      end
      for (int c = 0; c < NumCtx; c++) begin
        read(RunCycles + 12'(4 * c), data, resp);
        run_base[c]   = data;
        run_expect[c] = 0;
      end
      for (int n = 0; n < 3000; n++) begin
        bit power_wait;
        @(negedge clk);
        engine_busy = $urandom_range(0, 1);
        mac_active = $urandom_range(0, 1);
        feed_busy = $urandom_range(0, 1);
        drain_valid = $urandom_range(0, 1);
        drain_ready = $urandom_range(0, 1);
        seq_idle = $urandom_range(0, 3) == 0;
        dma_idle = $urandom_range(0, 1);
        quad_want = 4'($urandom);
        quad_on = $urandom_range(0, 1) ? quad_want : 4'($urandom);
        ctx_running = '0;
        if ($urandom_range(0, 3) != 0) ctx_running[$urandom_range(0, NumCtx-1)] = 1;
        power_wait = (quad_want & ~quad_on) != 0;
        expect_count[0] += engine_busy;
        expect_count[1] += mac_active;
        expect_count[2] += feed_busy && !mac_active;
        expect_count[3] += drain_valid && !drain_ready;
        expect_count[4] += !seq_idle && !feed_busy && !dma_idle && !power_wait;
        expect_count[5] += !seq_idle && power_wait;
        for (int c = 0; c < NumCtx; c++) run_expect[c] += ctx_running[c];
      end
      @(negedge clk);
      engine_busy = 0;
      mac_active = 0;
      feed_busy = 0;
      drain_valid = 0;
      seq_idle = 1;
      dma_idle = 1;
      quad_want = '0;
      ctx_running = '0;
      repeat (3) @(negedge clk);
      for (int p = 0; p < Counters; p++) begin
        read64(PerfBase + 12'(8 * p), seen[p]);
        check(seen[p] - base[p] == 64'(expect_count[p]), $sformatf(
              "counter %0d advanced %0d expected %0d", p, seen[p] - base[p], expect_count[p]));
      end
      for (int c = 0; c < NumCtx; c++) begin
        read(RunCycles + 12'(4 * c), data, resp);
        check(resp == AXI_RESP_OKAY && data - run_base[c] == 32'(run_expect[c]), $sformatf(
              "run cycles of context %0d advanced %0d expected %0d",
              c,
              data - run_base[c],
              run_expect[c]
              ));
      end
    end

    // the high half comes from the low read, so a carry in between does not tear it
    begin
      logic [63:0] value;
      @(negedge clk);
      engine_busy = 1;
      read64(PerfBase, value);
      check(value[31:0] != 0 && value[63:32] == 0, "busy counter halves");
      @(negedge clk);
      engine_busy = 0;
    end

    // jobs and error capture from retirements
    begin
      int jobs_expect[NumCtx];
      logic [31:0] jobs_base[NumCtx];
      bit captured;
      logic [31:0] capture_expect;
      bit addr_captured;
      logic [31:0] addr_lo_expect;
      logic [31:0] addr_hi_expect;
      for (int c = 0; c < NumCtx; c++) begin
        read(ctx_reg(c, CtxJobs), data, resp);
        jobs_base[c]   = data;
        jobs_expect[c] = 0;
      end
      read(ErrCapture, data, resp);
      check(resp == AXI_RESP_OKAY && data == 0, "nothing captured after reset");
      captured = 0;
      addr_captured = 0;
      for (int n = 0; n < 400; n++) begin
        int c;
        mar_status_e status;
        c = $urandom_range(0, NumCtx - 1);
        status = mar_status_e'($urandom_range(0, 5));
        @(negedge clk);
        // the command processor has moved the consumer index and last status by now
        cons_idx[c] = cons_idx[c] + 1;
        ctx_last_status[c] = status;
        retire_valid = 1;
        retire_ctx = CTX_ID_W'(c);
        retire_end_of_job = $urandom_range(0, 1);
        jobs_expect[c] += retire_end_of_job;
        if (!captured && status inside {ST_DECODE_ERROR, ST_DMA_ERROR, ST_BUDGET_ABORT}) begin
          captured = 1;
          capture_expect = {1'b1, 2'b00, 5'(c), 8'(status), 16'(cons_idx[c] - 1)};
        end
        dma_err_valid = $urandom_range(0, 15) == 0;
        dma_err_ctx   = CTX_ID_W'($urandom_range(0, NumCtx - 1));
        dma_err_addr  = {8'($urandom), 32'($urandom)};
        if (dma_err_valid && !addr_captured) begin
          addr_captured  = 1;
          addr_lo_expect = dma_err_addr[31:0];
          addr_hi_expect = {1'b1, 10'b0, 5'(dma_err_ctx), 8'b0, dma_err_addr[39:32]};
        end
        @(negedge clk);
        retire_valid  = 0;
        dma_err_valid = 0;
        // a retirement takes at least a cycle to follow another
        repeat ($urandom_range(0, 2)) @(negedge clk);
        if (n % 100 == 99) begin
          repeat (2) @(negedge clk);
          expect_read(ErrCapture, captured ? capture_expect : 32'h0, "first failing descriptor");
          expect_read(ErrAddrLo, addr_captured ? addr_lo_expect : 32'h0, "first AXI error low");
          expect_read(ErrAddrHi, addr_captured ? addr_hi_expect : 32'h0, "first AXI error high");
          // bit 31 clear leaves the capture
          expect_write(ErrCapture, 32'h7fff_ffff, AXI_RESP_OKAY, "capture write without bit 31");
          expect_read(ErrCapture, captured ? capture_expect : 32'h0, "capture held");
          expect_write(ErrCapture, 32'h8000_0000, AXI_RESP_OKAY, "capture clear");
          expect_read(ErrCapture, 32'h0, "capture cleared");
          expect_read(ErrAddrHi, 32'h0, "address capture cleared");
          captured = 0;
          addr_captured = 0;
        end
      end
      repeat (2) @(negedge clk);
      for (int c = 0; c < NumCtx; c++) begin
        read(ctx_reg(c, CtxJobs), data, resp);
        check(
            resp == AXI_RESP_OKAY && data - jobs_base[c] == 32'(jobs_expect[c]), $sformatf(
            "jobs of context %0d advanced %0d expected %0d", c, data - jobs_base[c], jobs_expect[c]
            ));
      end
      // an AXI error in the cycle of the clearing write is kept
      @(negedge clk);
      dma_err_ctx  = 5'd17;
      dma_err_addr = 40'h12_3456_7fe0;
      fork
        begin
          write(ErrCapture, 32'h8000_0000, resp, 0, hs);
          check(resp == AXI_RESP_OKAY, "capture clear with an error");
        end
        begin
          wait (req.aw_valid && req.w_valid);
          dma_err_valid = 1;
          @(posedge clk);
          #0.1;
          dma_err_valid = 0;
        end
      join
      expect_read(ErrAddrLo, 32'h3456_7fe0, "error beside the clear kept, low");
      expect_read(ErrAddrHi, 32'h8011_0012, "error beside the clear kept, high");
      expect_write(ErrCapture, 32'h8000_0000, AXI_RESP_OKAY, "capture clear");
      expect_write(ctx_reg(2, CtxJobs), 32'h0, AXI_RESP_OKAY, "jobs is read-only");
      read(ctx_reg(2, CtxJobs), data, resp);
      check(data - jobs_base[2] == 32'(jobs_expect[2]), "jobs unchanged by a write");
    end

    // masked views and line states
    expect_write(REG_IRQ_ENABLE, 32'h0000_0202, AXI_RESP_OKAY, "irq enable again");
    expect_read(REG_IRQ_STATUS, 32'h200, "irq raw pending");
    expect_read(IrqMasked, 32'h200, "irq masked");
    expect_write(REG_IRQ_ENABLE, 32'h0000_0002, AXI_RESP_OKAY, "irq mask context 9");
    repeat (2) @(posedge clk);
    expect_read(IrqMasked, 32'h0, "masked pending bit hidden");
    expect_read(REG_IRQ_STATUS, 32'h200, "raw pending bit stays");
    check(irq == '0, "no line while masked");
    expect_write(REG_IRQ_ENABLE, 32'h0000_0200, AXI_RESP_OKAY, "irq unmask context 9");
    expect_read(IrqLines, 32'h0000_0002, "line 1 up");
    check(irq == 4'b0010, "line 1 port");
    expect_read(ErrMasked, 32'h0, "error causes masked");
    expect_write(REG_ERR_ENABLE, 32'h1, AXI_RESP_OKAY, "enable budget overrun");
    expect_read(ErrMasked, 32'h1, "pending cause shows");
    expect_read(IrqLines, 32'h0001_0002, "error line up");

    // power switch failures
    begin
      int hs;
      int count_before;
      expect_read(PwrTimeout, 32'h0000_0400, "acknowledge timeout reset value");
      check(pwr_ack_limit == 16'h0400, "acknowledge limit output after reset");
      expect_write(PwrTimeout, 32'hffff_0000, AXI_RESP_OKAY, "timeout upper bits");
      expect_read(PwrTimeout, 32'h0, "timeout keeps bits 15:0");
      check(pwr_ack_limit == 16'h0, "limit 0 passed on");
      expect_write(PwrTimeout, 32'h1234_ffff, AXI_RESP_OKAY, "timeout maximum");
      expect_read(PwrTimeout, 32'h0000_ffff, "timeout maximum readback");
      check(pwr_ack_limit == 16'hffff, "maximum limit output");
      expect_write(PwrTimeout, 32'h25, AXI_RESP_OKAY, "timeout write");
      check(pwr_ack_limit == 16'h25, "limit output");

      expect_write(REG_ERR_STATUS, 32'hffff_ffff, AXI_RESP_OKAY, "clear every cause");
      expect_read(REG_ERR_STATUS, 32'h0, "no cause pending");
      expect_write(REG_ERR_ENABLE, 32'hffff_ffff, AXI_RESP_OKAY, "enable every cause");
      expect_read(REG_ERR_ENABLE, 32'h1f, "five causes");
      expect_write(REG_ERR_ENABLE, 32'h10, AXI_RESP_OKAY, "enable the power cause");
      expect_read(PwrFailed, 32'h0, "no quadrant failed");
      check(!irq_err, "error line low before the failure");

      // status one cycle and the line two cycles after the failure
      @(negedge clk);
      quad_failed = 4'b0100;
      @(posedge clk);
      #0.1;
      check(dut.err_status_q[4] && !irq_err, "status set one cycle after the failure");
      @(posedge clk);
      #0.1;
      check(irq_err, "line up two cycles after the failure");
      expect_read(PwrFailed, 32'h4, "failed quadrant 2");
      expect_read(REG_ERR_STATUS, 32'h10, "power cause");
      expect_read(ErrMasked, 32'h10, "power cause enabled");
      expect_read(IrqLines, 32'h0001_0002, "error line with the power cause");

      // the cause is reported once, however long the quadrant stays failed
      expect_write(REG_ERR_STATUS, 32'h10, AXI_RESP_OKAY, "clear the power cause");
      repeat (10) @(posedge clk);
      check(!irq_err, "line stays low while the quadrant stays failed");
      expect_read(REG_ERR_STATUS, 32'h0, "power cause not raised again");
      expect_read(PwrFailed, 32'h4, "quadrant still failed");

      // a second failure raises it again
      @(negedge clk);
      quad_failed = 4'b0101;
      repeat (2) @(posedge clk);
      #0.1;
      check(irq_err, "second failure raises the line");
      expect_read(PwrFailed, 32'h5, "failed quadrants 0 and 2");
      expect_write(REG_ERR_STATUS, 32'h10, AXI_RESP_OKAY, "clear the power cause again");

      // write-one-to-clear passes on only failed bits, one cycle after the handshake
      count_before = fail_clears_seen;
      write(PwrFailed, 32'hffff_fffe, resp, 0, hs);
      check(resp == AXI_RESP_OKAY, "clear quadrant 2 okay");
      check(
          fail_clears_seen == count_before + 1 && last_fail_clear == 4'b0100
            && last_fail_clear_cycle == hs + 1,
          "clear of quadrant 2 only, one cycle after");
      @(negedge clk);
      quad_failed = 4'b0001;
      expect_read(PwrFailed, 32'h1, "quadrant 0 still failed");
      count_before = fail_clears_seen;
      expect_write(PwrFailed, 32'h2, AXI_RESP_OKAY, "clear of a working quadrant");
      check(fail_clears_seen == count_before, "no clear for a working quadrant");
      expect_write(PwrFailed, 32'h1, AXI_RESP_OKAY, "clear quadrant 0");
      check(fail_clears_seen == count_before + 1 && last_fail_clear == 4'b0001,
            "clear of quadrant 0");
      @(negedge clk);
      quad_failed = '0;
      expect_read(PwrFailed, 32'h0, "no quadrant failed after the clears");
      expect_read(REG_ERR_STATUS, 32'h0, "clears leave the error status");
      check(!irq_err, "error line low at the end");
      expect_write(REG_ERR_ENABLE, 32'h1, AXI_RESP_OKAY, "enable budget overrun again");
    end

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
    expect_read(PwrTimeout, 32'h0000_0400, "reset restores the acknowledge timeout");
    expect_read(REG_ERR_ENABLE, 32'h0, "reset clears the error enables");

    if (errors == 0) $display("PASS tb_mar_regs checks=%0d", checks);
    else $fatal(1, "FAIL tb_mar_regs errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
