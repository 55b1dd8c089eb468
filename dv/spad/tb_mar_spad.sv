module tb_mar_spad;
  import mar_pkg::*;


  localparam mar_cfg_t CFG = MAR_CFG_FULL;
  localparam int unsigned HalfLines = CFG.SPAD_BANKS / 2 * CFG.SPAD_BANK_LINES;
  localparam int unsigned Lines = 2 * HalfLines;
  localparam int unsigned FeedPorts = 4;
  localparam int unsigned MaxWait = 11;
  localparam int unsigned ReadAhead = 8;
  localparam int unsigned PhaseCycles = 10_000;
  localparam real MinFeedRate = 0.99;
  localparam int unsigned StridePhases = 27;
  localparam int unsigned Phases = StridePhases + 2;
  localparam int unsigned ResetPhase = 5;
  localparam int unsigned Watchdog = 400_000;
  localparam int unsigned SoloCycles = 200;

  typedef struct {
    int unsigned cycle;
    logic [LINE_W-1:0] data;
    bit known;
  } expect_t;

  logic clk;
  logic rst_n;
  logic [SPAD_PORTS-1:0] req_valid;
  logic [SPAD_PORTS-1:0] req_ready;
  mar_spad_req_t req[SPAD_PORTS];
  logic [SPAD_PORTS-1:0] rsp_valid;
  mar_spad_rsp_t rsp[SPAD_PORTS];

  mar_spad #(
      .CFG       (CFG),
      .spad_req_t(mar_spad_req_t),
      .spad_rsp_t(mar_spad_rsp_t)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req      (req),
      .rsp_valid(rsp_valid),
      .rsp      (rsp)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // reference memory
  logic [LINE_W-1:0] mem[Lines];
  bit known[Lines];
  expect_t expected[SPAD_PORTS][$];
  int unsigned recent_writes[$];
  int unsigned recent_cycles[$];
  bit touched[int unsigned];

  // traffic state
  int unsigned cycle;
  int unsigned phase;
  int unsigned phase_start;
  bit filling;
  bit stopping;
  int unsigned hot_line;
  bit conflict;
  int unsigned fill_next[SPAD_PORTS];
  int unsigned wait_cycles[SPAD_PORTS];
  int unsigned max_wait[SPAD_PORTS];
  int unsigned accepted[SPAD_PORTS];
  int unsigned errors;
  int unsigned checked_reads;

  // feed streams: A on ports 0 and 1, B on ports 2 and 3
  int unsigned stride[2];
  int unsigned base[2];
  int unsigned issue_next[2];
  int unsigned consumed[2];
  int unsigned phase_consumed[2];
  bit arrived[2][int unsigned];
  int unsigned inflight[FeedPorts][$];
  int unsigned req_index[FeedPorts];
  real worst_rate[2];

  // non-feed traffic
  int unsigned rate[SPAD_PORTS];
  int unsigned seq_line[SPAD_PORTS];

  // directed non-feed traffic with every other port idle
  logic [SPAD_PORTS-1:0] solo_mask;
  int unsigned solo_wait;
  int unsigned solo_line;
  int unsigned solo_accepted;

  function automatic int unsigned feed_line(int unsigned op, int unsigned j);
    int unsigned offset;
    if (conflict) return hot_line;
    if (stride[op] == 1) offset = j;
    else offset = (j % 32) * stride[op] + (j / 32) % stride[op];
    return op * HalfLines + (base[op] + offset) % HalfLines;
  endfunction

  function automatic mar_spad_addr_t to_addr(int unsigned line);
    mar_spad_addr_t addr;
    addr.half = line >= HalfLines;
    addr.line = SPAD_LINE_W'(line % HalfLines);
    return addr;
  endfunction

  function automatic int unsigned from_addr(mar_spad_addr_t addr);
    return (addr.half ? HalfLines : 0) + int'(addr.line);
  endfunction

  function automatic logic [LINE_W-1:0] random_line();
    logic [LINE_W-1:0] value;
    for (int w = 0; w < LINE_W / 32; w++) value[32*w+:32] = $urandom;
    return value;
  endfunction

  task automatic fail(string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    errors++;
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  task automatic start_phase(int unsigned n);
    int unsigned log_stride;
    phase = n;
    phase_start = cycle;
    log_stride = n % 9;
    stride[0] = 1 << log_stride;
    stride[1] = 1 << (8 - log_stride);
    base[0] = $urandom % HalfLines;
    base[1] = $urandom % HalfLines;
    phase_consumed = '{0, 0};
    hot_line = (n >= 18) ? (n % 2) * HalfLines + $urandom % HalfLines : Lines;
    conflict = n >= StridePhases;
    for (int p = FeedPorts; p < SPAD_PORTS; p++) begin
      rate[p] = (n >= 9) ? 100 : (p == SP_DMA_WR || p == SP_POST_WR) ? 60 : (p == SP_DMA_RD) ? 40 : 20;
    end
  endtask

  task automatic end_phase();
    real rate_a;
    real rate_b;
    int unsigned span;
    string load;
    span = cycle - phase_start;
    rate_a = real'(phase_consumed[0]) / real'(span);
    rate_b = real'(phase_consumed[1]) / real'(span);
    load = conflict ? "feed on the same line" : (hot_line < Lines) ? "one line"
        : (rate[SP_DMA_RD] == 100) ? "full" : "mixed";
    $display(
        "phase %0d stride A %0d B %0d, %s load: feed A %.4f B %.4f lines per cycle over %0d cycles",
        phase, stride[0], stride[1], load, rate_a, rate_b, span);
    // with every port on one line only the wait bound holds
    if (!conflict) begin
      if (rate_a < worst_rate[0]) worst_rate[0] = rate_a;
      if (rate_b < worst_rate[1]) worst_rate[1] = rate_b;
      if (rate_a < MinFeedRate || rate_b < MinFeedRate)
        fail("feed stream below one line per cycle");
    end
  endtask

  task automatic drop_in_flight();
    for (int p = 0; p < SPAD_PORTS; p++) begin
      expected[p].delete();
      wait_cycles[p] = 0;
    end
    for (int p = 0; p < FeedPorts; p++) inflight[p].delete();
    for (int op = 0; op < 2; op++) begin
      arrived[op].delete();
      issue_next[op] = consumed[op];
    end
    // a write accepted just before reset may not have reached its bank
    foreach (recent_writes[i]) known[recent_writes[i]] = 1'b0;
  endtask

  task automatic new_request(int unsigned p, output mar_spad_req_t r);
    int unsigned line;
    int unsigned mode;
    r.we = (p == SP_DMA_WR || p == SP_POST_WR);
    mode = $urandom % 4;
    if (hot_line < Lines) begin
      line = hot_line;
    end else if (mode == 0) begin
      line = $urandom % Lines;
    end else if (mode == 1) begin
      automatic int unsigned op = $urandom % 2;
      line = feed_line(op, issue_next[op] + $urandom % 4);
    end else begin
      seq_line[p] = (seq_line[p] + 1) % Lines;
      line = seq_line[p];
    end
    r.addr  = to_addr(line);
    r.wdata = r.we ? random_line() : '0;
  endtask

  // one clock edge of observation and stimulus
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid <= '0;
    end else begin
      cycle++;
      if (cycle > Watchdog) $fatal(1, "watchdog");

      // responses
      for (int p = 0; p < SPAD_PORTS; p++) begin
        if (rsp_valid[p]) begin
          if (expected[p].size() == 0 || expected[p][0].cycle != cycle - 2) begin
            fail($sformatf("port %0d response without a read two cycles earlier", p));
          end else begin
            if (expected[p][0].known && rsp[p].rdata !== expected[p][0].data) begin
              fail($sformatf("port %0d read data mismatch", p));
            end
            if (expected[p][0].known) checked_reads++;
            void'(expected[p].pop_front());
            if (p < FeedPorts) arrived[p/2][inflight[p].pop_front()] = 1'b1;
          end
        end
        if (expected[p].size() != 0 && expected[p][0].cycle + 2 < cycle) begin
          fail($sformatf("port %0d read response missing", p));
          void'(expected[p].pop_front());
        end
      end

      // accepted requests
      while (recent_cycles.size() != 0 && recent_cycles[0] + 2 <= cycle) begin
        void'(recent_cycles.pop_front());
        void'(recent_writes.pop_front());
      end
      touched.delete();
      for (int p = 0; p < SPAD_PORTS; p++) begin
        if (req_valid[p] && req_ready[p]) begin
          automatic int unsigned line = from_addr(req[p].addr);
          if (touched.exists(line)) fail("two accesses to one line in one cycle");
          touched[line] = 1'b1;
          accepted[p]++;
          if (req[p].we) begin
            mem[line]   = req[p].wdata;
            known[line] = 1'b1;
            recent_writes.push_back(line);
            recent_cycles.push_back(cycle);
          end else begin
            expected[p].push_back('{cycle, mem[line], known[line]});
            if (p < FeedPorts) inflight[p].push_back(req_index[p]);
          end
          wait_cycles[p] = 0;
          if (solo_mask[p]) solo_accepted++;
        end else if (req_valid[p]) begin
          wait_cycles[p]++;
          if (solo_mask[p] && wait_cycles[p] > solo_wait) begin
            fail(
                $sformatf(
                "port %0d waited %0d cycles with %0d other requestors", p, wait_cycles[p], solo_wait
                ));
          end
          if (wait_cycles[p] > max_wait[p]) max_wait[p] = wait_cycles[p];
          if (p >= FeedPorts && wait_cycles[p] > MaxWait) begin
            fail($sformatf("port %0d waited %0d cycles", p, wait_cycles[p]));
          end
        end
      end

      // feed consumers take one line per cycle
      if (!filling) begin
        for (int op = 0; op < 2; op++) begin
          if (arrived[op].exists(consumed[op])) begin
            arrived[op].delete(consumed[op]);
            consumed[op]++;
            phase_consumed[op]++;
          end
        end
      end

      // next requests
      for (int p = 0; p < SPAD_PORTS; p++) begin
        automatic bit busy = req_valid[p] && !req_ready[p];
        if (!busy) begin
          automatic mar_spad_req_t r = '0;
          automatic bit go = 1'b0;
          if (filling) begin
            if (fill_next[p] < Lines) begin
              r.we = 1'b1;
              r.addr = to_addr(fill_next[p]);
              r.wdata = random_line();
              fill_next[p] += SPAD_PORTS;
              go = 1'b1;
            end
          end else if (p < FeedPorts) begin
            automatic int unsigned op = p / 2;
            if (!stopping && issue_next[op] - consumed[op] < ReadAhead) begin
              req_index[p] = issue_next[op];
              r.addr = to_addr(feed_line(op, issue_next[op]));
              issue_next[op]++;
              go = 1'b1;
            end
          end else if (p >= FeedPorts && solo_mask[p]) begin
            r.we = (p == SP_DMA_WR || p == SP_POST_WR);
            r.addr = to_addr((solo_wait == 0) ? $urandom % Lines : solo_line);
            r.wdata = r.we ? random_line() : '0;
            go = 1'b1;
          end else if (!stopping && $urandom % 100 < rate[p]) begin
            new_request(p, r);
            go = 1'b1;
          end
          req_valid[p] <= go;
          req[p] <= r;
        end
      end
    end
  end

  // outputs stay quiet in reset, checked from the second edge because flops start random
  bit reset_edge;

  always @(posedge clk) begin
    if (!rst_n && reset_edge && (req_ready != '0 || rsp_valid != '0)) begin
      fail("handshake or response during reset");
    end
    reset_edge = !rst_n;
  end

  initial begin
    int unsigned seed;
    int unsigned longest;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    solo_mask = '0;
    solo_wait = 0;
    solo_accepted = 0;
    cycle = 0;
    filling = 1'b1;
    worst_rate = '{1.0, 1.0};
    for (int p = 0; p < SPAD_PORTS; p++) begin
      fill_next[p] = p;
      seq_line[p]  = $urandom % Lines;
    end
    for (int op = 0; op < 2; op++) begin
      issue_next[op] = 0;
      consumed[op]   = 0;
    end
    stride = '{1, 1};
    base   = '{0, 0};
    rst_n  = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // fill every line through all ports
    while (fill_next.min() != '{Lines}) @(posedge clk);
    repeat (4) @(posedge clk);
    filling = 1'b0;
    $display("fill done at cycle %0d", cycle);

    for (int n = 0; n < Phases; n++) begin
      start_phase(n);
      if (n == ResetPhase) begin
        repeat (PhaseCycles / 2) @(posedge clk);
        #3 rst_n = 1'b0;
        drop_in_flight();
        repeat (3) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b1;
        phase_start = cycle;
        phase_consumed = '{0, 0};
        repeat (PhaseCycles / 2) @(posedge clk);
      end else begin
        repeat (PhaseCycles) @(posedge clk);
      end
      end_phase();
    end

    stopping = 1'b1;
    repeat (16) @(posedge clk);

    // a lone non-feed port is served at once, and two on one line take turns
    for (int p = FeedPorts; p < SPAD_PORTS; p++) begin
      for (int pair = 0; pair < 2; pair++) begin
        automatic int unsigned other = (p + 1 < SPAD_PORTS) ? p + 1 : FeedPorts;
        solo_line = $urandom % Lines;
        solo_wait = pair;
        solo_mask = pair ? SPAD_PORTS'((1 << p) | (1 << other)) : SPAD_PORTS'(1 << p);
        repeat (SoloCycles) @(posedge clk);
        solo_mask = '0;
        repeat (16) @(posedge clk);
      end
    end
    if (solo_accepted < SoloCycles) fail("too few directed non-feed requests accepted");
    $display("directed non-feed requests accepted: %0d", solo_accepted);

    longest = 0;
    for (int p = 0; p < SPAD_PORTS; p++) begin
      if (expected[p].size() != 0) fail($sformatf("port %0d has reads outstanding at the end", p));
      $display("port %0d: %0d accepted, longest wait %0d cycles", p, accepted[p], max_wait[p]);
      if (p >= FeedPorts && max_wait[p] > longest) longest = max_wait[p];
    end
    if (checked_reads == 0) fail("no read was checked");
    if (errors != 0) $fatal(1, "FAIL mar_spad: %0d errors", errors);
    $display(
        "PASS mar_spad: %0d reads checked, worst feed rate A %.4f B %.4f, longest wait %0d (bound %0d)",
        checked_reads, worst_rate[0], worst_rate[1], longest, MaxWait);
    $finish;
  end

endmodule
