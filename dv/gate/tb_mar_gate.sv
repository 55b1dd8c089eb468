`timescale 1ns / 1ps

module tb_mar_gate;
  import mar_gate_pkg::*;

  localparam int OpEnd = 0;
  localparam int OpWrite = 1;
  localparam int OpRead = 2;
  localparam int OpPoll = 3;
  localparam int OpDoorbell = 4;
  localparam int OpWait = 5;
  localparam int OpCheckMem = 6;
  localparam int OpCheckIrq = 7;
  localparam int OpMem32 = 32;

  localparam int unsigned ResetCycles = 8;
  localparam int unsigned SettleCycles = 16;
  localparam int unsigned BusTimeout = 2000;
  localparam int unsigned PollGap = 16;

  // memory of 4 KiB pages, placed on first use
  localparam int unsigned PageLines = 128;
  localparam int unsigned Pages = 64;
  localparam int unsigned QueueDepth = 16;
  localparam int unsigned ReadLatency = 12;
  localparam int unsigned WriteLatency = 12;
  localparam int unsigned AckDelay = 3;

  logic                    clk;
  logic                    rst_n;
  axil_req_t               axil_req;
  axil_rsp_t               axil_rsp;
  axi_req_t                axi_req;
  axi_rsp_t                axi_rsp;
  logic                    irq;
  logic                    irq_err;
  logic                    qreq_n;
  logic                    qaccept_n;
  logic                    qdeny;
  logic                    qactive;
  logic      [  QUADS-1:0] pwr_req;
  logic      [  QUADS-1:0] pwr_ack;
  logic      [TRACE_W-1:0] trace;

  mar_top_small u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_axil_req(axil_req),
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

  string           name;
  string           case_dir;
  int              failures = 0;
  longint unsigned cycle = 0;
  longint unsigned max_cycles = 400000;
  bit              running = 1'b0;

  initial begin
    clk = 1'b0;
    forever #0.938 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string text);
    failures++;
    if (failures <= 20) $display("%%Error: test=%s cycle=%0d %s", name, cycle, text);
  endtask

  // memory

  logic        [    LINE_W-1:0] mem            [Pages*PageLines];
  logic        [LINE_BYTES-1:0] written        [Pages*PageLines];
  logic        [LINE_BYTES-1:0] allowed        [Pages*PageLines];
  logic        [          63:0] page_tag       [          Pages];
  int unsigned                  page_count = 0;

  function automatic int slot_of(input logic [63:0] line);
    logic [63:0] page = line / PageLines;
    for (int p = 0; p < page_count; p++) begin
      if (page_tag[p] == page) return p * PageLines + int'(line % PageLines);
    end
    if (page_count == Pages) begin
      $display("%%Error: memory model full at line %h", line);
      return -1;
    end
    page_tag[page_count] = page;
    for (int l = 0; l < PageLines; l++) begin
      mem[page_count*PageLines+l] = '0;
      written[page_count*PageLines+l] = '0;
      allowed[page_count*PageLines+l] = '0;
    end
    page_count++;
    return (page_count - 1) * PageLines + int'(line % PageLines);
  endfunction

  function automatic logic [LINE_W-1:0] line_read(input logic [63:0] line);
    int slot = slot_of(line);
    return slot < 0 ? '0 : mem[slot];
  endfunction

  task automatic write32(input logic [63:0] addr, input logic [31:0] data);
    int slot;
    for (int b = 0; b < 4; b++) begin
      slot = slot_of((addr + b) / LINE_BYTES);
      if (slot >= 0) mem[slot][8*((addr+b)%LINE_BYTES)+:8] = data[8*b+:8];
    end
  endtask

  task automatic load_memory();
    int fd;
    logic [63:0] line;
    logic [LINE_W-1:0] data;
    int slot;
    fd = $fopen({case_dir, "/init.hex"}, "r");
    if (fd == 0) begin
      fail("cannot open init.hex");
      return;
    end
    while ($fscanf(
        fd, "%h %h\n", line, data
    ) == 2) begin
      slot = slot_of(line);
      if (slot >= 0) mem[slot] = data;
    end
    $fclose(fd);
  endtask

  // AXI4 slave, in order, with fixed latency and seeded stalls

  logic            [ID_W-1:0] read_id                     [QueueDepth];
  logic            [    63:0] read_line                   [QueueDepth];
  int unsigned                read_len                    [QueueDepth];
  longint unsigned            read_due                    [QueueDepth];
  int unsigned                read_head = 0;
  int unsigned                read_count = 0;
  int unsigned                read_beat = 0;

  logic            [ID_W-1:0] write_id                    [QueueDepth];
  logic            [    63:0] write_line                  [QueueDepth];
  int unsigned                write_len                   [QueueDepth];
  int unsigned                write_head = 0;
  int unsigned                write_count = 0;
  int unsigned                write_beat = 0;

  logic            [ID_W-1:0] resp_id                     [QueueDepth];
  longint unsigned            resp_due                    [QueueDepth];
  int unsigned                resp_head = 0;
  int unsigned                resp_count = 0;

  logic            [    31:0] stall_state = 32'h1234_5678;

  function automatic bit stall();
    stall_state = stall_state ^ (stall_state << 13);
    stall_state = stall_state ^ (stall_state >> 17);
    stall_state = stall_state ^ (stall_state << 5);
    return stall_state[6:0] < 7'd26;
  endfunction

  task automatic check_ax(input axi_ax_t ax, input string channel);
    logic [63:0] first = 64'(ax.addr);
    logic [63:0] last = (first / LINE_BYTES + 64'(ax.len) + 1) * LINE_BYTES - 1;
    if (ax.size != SIZE_32B || ax.burst != BURST_INCR)
      fail($sformatf("%s burst at %h is not INCR of 32-byte beats", channel, ax.addr));
    if (first[63:12] != last[63:12])
      fail($sformatf("%s burst at %h len %0d crosses 4 KiB", channel, ax.addr, ax.len));
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_rsp <= '0;
      read_head   = 0;
      read_count  = 0;
      read_beat   = 0;
      write_head  = 0;
      write_count = 0;
      write_beat  = 0;
      resp_head   = 0;
      resp_count  = 0;
    end else begin
      int tail;
      int slot;
      logic [LINE_W-1:0] data;
      logic [LINE_W-1:0] wdata;
      logic [LINE_BYTES-1:0] strb;

      if (axi_rsp.r_valid && axi_req.r_ready) begin
        read_beat++;
        if (read_beat > read_len[read_head]) begin
          read_beat = 0;
          read_head = (read_head + 1) % QueueDepth;
          read_count--;
        end
      end
      if (axi_rsp.b_valid && axi_req.b_ready) begin
        resp_head = (resp_head + 1) % QueueDepth;
        resp_count--;
      end

      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        check_ax(axi_req.ar, "read");
        tail = (read_head + read_count) % QueueDepth;
        read_id[tail] = axi_req.ar.id;
        read_line[tail] = 64'(axi_req.ar.addr) / LINE_BYTES;
        read_len[tail] = int'(axi_req.ar.len);
        read_due[tail] = cycle + ReadLatency;
        read_count++;
      end

      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        check_ax(axi_req.aw, "write");
        tail = (write_head + write_count) % QueueDepth;
        write_id[tail] = axi_req.aw.id;
        write_line[tail] = 64'(axi_req.aw.addr) / LINE_BYTES;
        write_len[tail] = int'(axi_req.aw.len);
        write_count++;
      end

      // a beat arriving before its address is left waiting by w_ready
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        slot = slot_of(write_line[write_head] + write_beat);
        if (slot >= 0) begin
          data  = mem[slot];
          strb  = axi_req.w.strb;
          wdata = axi_req.w.data;
          for (int b = 0; b < LINE_BYTES; b++) begin
            if (strb[b]) data[8*b+:8] = wdata[8*b+:8];
          end
          mem[slot] = data;
          written[slot] = written[slot] | strb;
        end
        if (axi_req.w.last != (write_beat == write_len[write_head]))
          fail($sformatf(
               "wlast %b on beat %0d of len %0d", axi_req.w.last, write_beat, write_len[write_head]
               ));
        write_beat++;
        if (write_beat > write_len[write_head]) begin
          tail = (resp_head + resp_count) % QueueDepth;
          resp_id[tail] = write_id[write_head];
          resp_due[tail] = cycle + WriteLatency;
          resp_count++;
          write_beat = 0;
          write_head = (write_head + 1) % QueueDepth;
          write_count--;
        end
      end

      if (!(axi_rsp.r_valid && !axi_req.r_ready)) begin
        if (read_count != 0 && read_due[read_head] <= cycle && !stall()) begin
          axi_rsp.r.id <= read_id[read_head];
          axi_rsp.r.data <= line_read(read_line[read_head] + read_beat);
          axi_rsp.r.resp <= RESP_OKAY;
          axi_rsp.r.last <= read_beat == read_len[read_head];
          axi_rsp.r_valid <= 1'b1;
        end else begin
          axi_rsp.r_valid <= 1'b0;
        end
      end

      if (!(axi_rsp.b_valid && !axi_req.b_ready)) begin
        if (resp_count != 0 && resp_due[resp_head] <= cycle && !stall()) begin
          axi_rsp.b.id <= resp_id[resp_head];
          axi_rsp.b.resp <= RESP_OKAY;
          axi_rsp.b_valid <= 1'b1;
        end else begin
          axi_rsp.b_valid <= 1'b0;
        end
      end

      axi_rsp.ar_ready <= read_count < QueueDepth - 1 && !stall();
      axi_rsp.aw_ready <= write_count < QueueDepth - 1 && !stall();
      axi_rsp.w_ready  <= write_count != 0 && !stall();
    end
  end

  // power switches acknowledge a few cycles after each request edge
  logic [QUADS-1:0] ack_delay[AckDelay];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int d = 0; d < AckDelay; d++) ack_delay[d] <= '0;
    end else begin
      ack_delay[0] <= pwr_req;
      for (int d = 1; d < AckDelay; d++) ack_delay[d] <= ack_delay[d-1];
    end
  end

  assign pwr_ack = ack_delay[AckDelay-1];

  // unknown outputs
  // Icarus 13 reports a concatenation of struct members as unknown under $isunknown, so the
  // checks use the reduction xor, which is unknown when any bit is

  wire [4:0] axil_handshake = {
    axil_rsp.aw_ready, axil_rsp.w_ready, axil_rsp.b_valid, axil_rsp.ar_ready, axil_rsp.r_valid
  };
  wire [4:0] axi_handshake = {
    axi_req.aw_valid, axi_req.w_valid, axi_req.b_ready, axi_req.ar_valid, axi_req.r_ready
  };
  wire [LINE_W-1:0] write_strobe_bits;

  for (genvar b = 0; b < LINE_BYTES; b++) begin : g_strobe_bits
    assign write_strobe_bits[8*b+:8] = {8{axi_req.w.strb[b]}};
  end

  // valids, readies and other control outputs are known from reset on
  task automatic check_control(input string when);
    if ((^axil_handshake) === 1'bx)
      fail($sformatf("%s: AXI4-Lite valid or ready %b", when, axil_handshake));
    if ((^axi_handshake) === 1'bx)
      fail($sformatf("%s: AXI4 valid or ready %b", when, axi_handshake));
    if ((^{irq, irq_err}) === 1'bx) fail($sformatf("%s: irq %b irq_err %b", when, irq, irq_err));
    if ((^{qaccept_n, qdeny, qactive}) === 1'bx)
      fail($sformatf("%s: qaccept_n %b qdeny %b qactive %b", when, qaccept_n, qdeny, qactive));
    if ((^pwr_req) === 1'bx) fail($sformatf("%s: pwr_req %b", when, pwr_req));
    if ((^trace) === 1'bx) fail($sformatf("%s: trace %h", when, trace));
  endtask

  // a payload is checked whenever its valid is high, and write data only in strobed bytes
  task automatic check_payloads(input string when);
    if (axi_req.ar_valid === 1'b1 && (^axi_req.ar) === 1'bx)
      fail($sformatf("%s: read address %h", when, axi_req.ar));
    if (axi_req.aw_valid === 1'b1 && (^axi_req.aw) === 1'bx)
      fail($sformatf("%s: write address %h", when, axi_req.aw));
    if (axi_req.w_valid === 1'b1 && (^{axi_req.w.strb, axi_req.w.last}) === 1'bx)
      fail($sformatf("%s: write strobes %h last %b", when, axi_req.w.strb, axi_req.w.last));
    if (axi_req.w_valid === 1'b1 && (^(axi_req.w.data & write_strobe_bits)) === 1'bx)
      fail($sformatf("%s: strobed write data %h", when, axi_req.w.data));
    if (axil_rsp.r_valid === 1'b1 && (^axil_rsp.r) === 1'bx)
      fail($sformatf("%s: register read data %h", when, axil_rsp.r));
    if (axil_rsp.b_valid === 1'b1 && (^axil_rsp.b_resp) === 1'bx)
      fail($sformatf("%s: register write response %b", when, axil_rsp.b_resp));
  endtask

  // every cycle from the reset check to the end of the case
  bit watching = 1'b0;

  always @(posedge clk) begin
    if (watching) begin
      check_control(!rst_n ? "in reset" : running ? "running" : "after reset");
      check_payloads(!rst_n ? "in reset" : running ? "running" : "after reset");
    end
    if (running && cycle > max_cycles) begin
      fail($sformatf("no end after %0d cycles", max_cycles));
      $finish;
    end
  end

  // AXI4-Lite master

  task automatic axil_write(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data,
                            output logic [1:0] resp);
    int unsigned waited = 0;
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    axil_req.aw.addr  <= addr;
    axil_req.aw.prot  <= '0;
    axil_req.aw_valid <= 1'b1;
    axil_req.w.data   <= data;
    axil_req.w.strb   <= '1;
    axil_req.w_valid  <= 1'b1;
    axil_req.b_ready  <= 1'b1;
    resp = 2'bxx;
    forever begin
      @(posedge clk);
      if (axil_req.aw_valid && axil_rsp.aw_ready) begin
        aw_done = 1'b1;
        axil_req.aw_valid <= 1'b0;
      end
      if (axil_req.w_valid && axil_rsp.w_ready) begin
        w_done = 1'b1;
        axil_req.w_valid <= 1'b0;
      end
      if (axil_rsp.b_valid === 1'b1) begin
        if (!aw_done || !w_done) fail($sformatf("write %h answered before it was taken", addr));
        resp = axil_rsp.b_resp;
        break;
      end
      if (++waited > BusTimeout) begin
        fail($sformatf("write %h got no response", addr));
        break;
      end
    end
    axil_req <= '0;
    @(posedge clk);
  endtask

  task automatic axil_read(input logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    int unsigned waited = 0;
    axil_req.ar.addr  <= addr;
    axil_req.ar.prot  <= '0;
    axil_req.ar_valid <= 1'b1;
    axil_req.r_ready  <= 1'b1;
    data = 'x;
    resp = 2'bxx;
    forever begin
      @(posedge clk);
      if (axil_req.ar_valid && axil_rsp.ar_ready) axil_req.ar_valid <= 1'b0;
      if (axil_rsp.r_valid === 1'b1) begin
        data = axil_rsp.r.data;
        resp = axil_rsp.r.resp;
        break;
      end
      if (++waited > BusTimeout) begin
        fail($sformatf("read %h got no response", addr));
        break;
      end
    end
    axil_req <= '0;
    @(posedge clk);
  endtask

  // scoreboard

  task automatic check_memory();
    int fd;
    logic [63:0] line;
    logic [LINE_W-1:0] data;
    logic [LINE_W-1:0] seen;
    logic [LINE_BYTES-1:0] compare;
    logic [LINE_BYTES-1:0] writable;
    int slot;
    int mismatches = 0;
    int lines = 0;

    // an empty either.hex is all that this testbench accepts, because it keeps no earlier image
    fd = $fopen({case_dir, "/either.hex"}, "r");
    if (fd == 0) begin
      fail("cannot open either.hex");
      return;
    end
    if ($fscanf(fd, "%h %h %h\n", line, data, compare) == 3)
      fail("either.hex is not empty, and bytes that may keep their value are not modelled");
    $fclose(fd);

    fd = $fopen({case_dir, "/expect.hex"}, "r");
    if (fd == 0) begin
      fail("cannot open expect.hex");
      return;
    end
    while ($fscanf(
        fd, "%h %h %h %h\n", line, data, compare, writable
    ) == 4) begin
      slot = slot_of(line);
      if (slot < 0) continue;
      seen = mem[slot];
      allowed[slot] = writable;
      lines++;
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (compare[b] && seen[8*b+:8] !== data[8*b+:8]) begin
          mismatches++;
          if (mismatches <= 10)
            $display(
                "mismatch at %h: expected %h seen %h",
                line * LINE_BYTES + b,
                data[8*b+:8],
                seen[8*b+:8]
            );
        end
      end
    end
    $fclose(fd);

    for (int s = 0; s < page_count * PageLines; s++) begin
      if ((written[s] & ~allowed[s]) != '0) begin
        mismatches++;
        if (mismatches <= 10)
          $display(
              "write outside output at line %h, byte mask %h",
              (page_tag[s/PageLines] * PageLines + s % PageLines) * LINE_BYTES,
              written[s] & ~allowed[s]
          );
      end
    end
    if (lines == 0) fail("expect.hex holds no lines");
    if (mismatches != 0)
      fail($sformatf("memory: %0d mismatching bytes or stray lines of %0d", mismatches, lines));
    else $display("memory test=%s lines=%0d match", name, lines);
  endtask

  // driver operations, written ahead by the top-level driver

  task automatic run_ops();
    int fd;
    int op;
    logic [63:0] addr;
    logic [31:0] data;
    logic [31:0] mask;
    logic [31:0] arg;
    logic [31:0] rdata;
    logic [1:0] resp;
    bit ended = 1'b0;

    fd = $fopen({case_dir, "/ops.txt"}, "r");
    if (fd == 0) begin
      fail("cannot open ops.txt");
      return;
    end
    while (!ended && $fscanf(
        fd, "%d %h %h %h %h\n", op, addr, data, mask, arg
    ) == 5) begin
      case (op)
        OpMem32: write32(addr, data);
        OpWrite, OpDoorbell: begin
          axil_write(addr[AXIL_ADDR_W-1:0], data, resp);
          if (resp !== arg[1:0])
            fail($sformatf("write %h got response %b, expected %0d", addr, resp, arg));
        end
        OpRead: begin
          axil_read(addr[AXIL_ADDR_W-1:0], rdata, resp);
          if (resp !== arg[1:0] || ((rdata ^ data) & mask) !== 32'd0)
            fail($sformatf(
                 "read %h: %h response %b, expected %h under mask %h", addr, rdata, resp, data, mask
                 ));
        end
        OpPoll: begin
          forever begin
            axil_read(addr[AXIL_ADDR_W-1:0], rdata, resp);
            if ((rdata & mask) === data) break;
            repeat (PollGap) @(posedge clk);
          end
        end
        OpWait: repeat (data) @(posedge clk);
        OpCheckMem: check_memory();
        OpCheckIrq: begin
          @(posedge clk);
          if (irq !== addr[0]) fail($sformatf("irq %b, expected %b", irq, addr[0]));
          if (mask != 0 && irq_err !== data[0])
            fail($sformatf("irq_err %b, expected %b", irq_err, data[0]));
        end
        OpEnd: ended = 1'b1;
        default: fail($sformatf("operation %0d is not run at gate level", op));
      endcase
    end
    $fclose(fd);
    if (!ended) fail("ops.txt ended without an end operation");
  endtask

  initial begin
    if (!$value$plusargs("name=%s", name)) name = "unnamed";
    if (!$value$plusargs("case_dir=%s", case_dir)) begin
      $display("%%Error: +case_dir is required");
      $finish;
    end
    void'($value$plusargs("max_cycles=%d", max_cycles));

    // everything starts unknown except the inputs, which are idle, and reset falls at once so
    // that the asynchronous reset sees an edge in a two-state simulator as well
    rst_n = 1'b1;
    axil_req = '0;
    qreq_n = 1'b1;
    #0.2 rst_n = 1'b0;
    load_memory();

    repeat (ResetCycles) @(posedge clk);
    watching = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
    repeat (SettleCycles) @(posedge clk);
    if (failures == 0) $display("reset test=%s outputs known", name);
    else $display("reset test=%s outputs unknown", name);

    running = 1'b1;
    run_ops();
    running = 1'b0;

    $display("%s test=%s cycles=%0d failures=%0d", failures == 0 ? "PASS" : "FAIL", name, cycle,
             failures);
    $finish;
  end

endmodule
