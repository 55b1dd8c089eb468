module tb_mar_post;
  import mar_pkg::*;

  localparam mar_cfg_t CFG = MAR_CFG_FULL;
  localparam int unsigned Dim = CFG.ARRAY_DIM;
  localparam int unsigned HalfLines = 8192;
  localparam int unsigned MaxTiles = 512;
  localparam int unsigned MaxBatches = 20;
  localparam int unsigned Fields = 25;
  localparam int unsigned BatchWatchdog = 100_000;
  localparam real MinLineRate = 0.98;
  localparam real MinWideRate = 0.245;
  localparam int unsigned MaxSwitchGap = 11;

  typedef logic [Dim-1:0][ACC_W-1:0] row_data_t;

  logic clk;
  logic rst_n;
  logic cmd_valid;
  logic cmd_ready;
  mar_post_cmd_t cmd;
  logic done_valid;
  logic [TAG_W-1:0] done_tag;
  logic drain_valid;
  logic drain_ready;
  row_data_t drain_data;
  logic [TILE_CNT_W-1:0] drain_row;
  logic drain_last;
  logic rd_valid;
  logic rd_ready;
  mar_spad_req_t rd_req;
  logic rd_rsp_valid;
  mar_spad_rsp_t rd_rsp;
  logic wr_valid;
  logic wr_ready;
  mar_spad_req_t wr_req;
  logic busy;

  mar_post #(
      .CFG       (CFG),
      .spad_req_t(mar_spad_req_t),
      .spad_rsp_t(mar_spad_rsp_t)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .cmd_valid   (cmd_valid),
      .cmd_ready   (cmd_ready),
      .cmd         (cmd),
      .done_valid  (done_valid),
      .done_tag    (done_tag),
      .drain_valid (drain_valid),
      .drain_ready (drain_ready),
      .drain_data  (drain_data),
      .drain_row   (drain_row),
      .drain_last  (drain_last),
      .rd_valid    (rd_valid),
      .rd_ready    (rd_ready),
      .rd_req      (rd_req),
      .rd_rsp_valid(rd_rsp_valid),
      .rd_rsp      (rd_rsp),
      .wr_valid    (wr_valid),
      .wr_ready    (wr_ready),
      .wr_req      (wr_req),
      .busy        (busy)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // vectors from the reference model
  mar_post_cmd_t tile_cmd[MaxTiles];
  row_data_t rows[MaxTiles*32];
  logic [LINE_W-1:0] expected[MaxTiles][int unsigned];
  int unsigned expected_count[MaxTiles];
  logic [LINE_W-1:0] mem[int unsigned];
  string batch_name[MaxBatches];
  int unsigned batch_first[MaxBatches];
  int unsigned batches;
  int unsigned tiles;

  // run state
  int unsigned cycle;
  int unsigned errors;
  int unsigned cmd_next;
  int unsigned drain_next;
  int unsigned tile_end;
  int unsigned done_next;
  int unsigned write_tile;
  int unsigned written[MaxTiles];
  int unsigned lines_checked;
  int unsigned gap_percent;
  int unsigned stall_percent;
  bit burst_stall;
  int unsigned first_accept;
  int unsigned last_accept;
  int unsigned rows_accepted;
  int fp_int_gap;
  int tile_gap;
  logic [LINE_W-1:0] rsp_pipe[$];
  int unsigned rsp_cycle[$];

  function automatic int unsigned key(logic half, int unsigned line);
    return (half ? HalfLines : 0) + line;
  endfunction

  // idle cycles that a full 4-byte row leaves behind it at the rate of one line per cycle
  function automatic int unsigned row_spacing(mar_post_cmd_t c);
    if (!c.psum_out && !(c.fmt_out inside {OUT_INT32, OUT_FP32})) return 0;
    return (int'(c.n_valid) + 7) / 8 - 1;
  endfunction

  task automatic fail(string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    errors++;
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  task automatic load_vectors(string path);
    int fd;
    string text;
    string kind;
    int unsigned f[Fields];
    logic [1023:0] wide;
    logic [LINE_W-1:0] line_data;
    int unsigned half;
    int unsigned line;
    int unsigned row_count;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    tiles = 0;
    batches = 0;
    row_count = 0;
    while ($fgets(
        text, fd
    ) != 0) begin
      if ($sscanf(text, "%s", kind) != 1) continue;
      case (kind)
        "B": begin
          void'($sscanf(text, "B %s", batch_name[batches]));
          batch_first[batches] = tiles;
          batches++;
        end
        "C": begin
          mar_post_cmd_t c;
          if ($sscanf(
                  text,
                  "C %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
                  f[0],
                  f[1],
                  f[2],
                  f[3],
                  f[4],
                  f[5],
                  f[6],
                  f[7],
                  f[8],
                  f[9],
                  f[10],
                  f[11],
                  f[12],
                  f[13],
                  f[14],
                  f[15],
                  f[16],
                  f[17],
                  f[18],
                  f[19],
                  f[20],
                  f[21],
                  f[22],
                  f[23],
                  f[24]
              ) != Fields)
            $fatal(1, "bad command record: %s", text);
          c = '0;
          c.out_base.half = f[0][0];
          c.out_base.line = SPAD_LINE_W'(f[1]);
          c.out_row_lines = SPAD_LINE_W'(f[2]);
          c.m_valid = TILE_CNT_W'(f[3]);
          c.n_valid = TILE_CNT_W'(f[4]);
          c.fmt_out = mar_out_fmt_e'(f[5][2:0]);
          c.relu = f[6][0];
          c.clamp_en = f[7][0];
          c.clamp_min = f[8];
          c.clamp_max = f[9];
          c.bias_en = f[10][0];
          c.scale_en = f[11][0];
          c.lane_load = f[12][0];
          c.bias_base.half = f[13][0];
          c.bias_base.line = SPAD_LINE_W'(f[14]);
          c.scale_base.half = f[15][0];
          c.scale_base.line = SPAD_LINE_W'(f[16]);
          c.tag = TAG_W'(f[17]);
          c.acc_fp = f[18][0];
          c.out_line_offset = 5'(f[19]);
          c.psum_in = f[20][0];
          c.psum_out = f[21][0];
          c.psum_base.half = f[22][0];
          c.psum_base.line = SPAD_LINE_W'(f[23]);
          c.psum_row_lines = SPAD_LINE_W'(f[24]);
          tile_cmd[tiles] = c;
          expected_count[tiles] = 0;
          tiles++;
        end
        "D": begin
          if ($sscanf(text, "D %h", wide) != 1) $fatal(1, "bad row record");
          rows[row_count] = wide;
          row_count++;
        end
        "M": begin
          if ($sscanf(text, "M %h %h %h", half, line, line_data) != 3)
            $fatal(1, "bad memory record");
          mem[key(half[0], line)] = line_data;
        end
        "W": begin
          if ($sscanf(text, "W %h %h %h", half, line, line_data) != 3)
            $fatal(1, "bad write record");
          expected[tiles-1][key(half[0], line)] = line_data;
          expected_count[tiles-1]++;
        end
        default: $fatal(1, "unknown record: %s", text);
      endcase
    end
    $fclose(fd);
    if (row_count != tiles * Dim)
      $fatal(1, "row count %0d does not match %0d tiles", row_count, tiles);
    $display("loaded %0d tiles in %0d batches", tiles, batches - 1);
  endtask

  // one clock edge of observation and stimulus
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid    <= 1'b0;
      drain_valid  <= 1'b0;
      rd_ready     <= 1'b0;
      wr_ready     <= 1'b0;
      rd_rsp_valid <= 1'b0;
    end else begin
      cycle++;

      // command port
      if (cmd_valid && cmd_ready) cmd_next++;
      if (!cmd_valid || cmd_ready) begin
        automatic bit go = cmd_next < tile_end && ($urandom % 100 >= gap_percent);
        cmd_valid <= go;
        if (go) cmd <= tile_cmd[cmd_next];
      end

      // drain rows
      if (drain_valid && drain_ready) begin
        // idle cycles before the first row of each tile beyond the spacing of 4-byte rows, apart
        // for binary32 to integer changes
        if (first_accept != 0 && drain_next % Dim == 0) begin
          automatic mar_post_cmd_t previous = tile_cmd[drain_next/Dim-1];
          automatic int gap = int'(cycle - last_accept - 1 - row_spacing(previous));
          if (previous.acc_fp && !tile_cmd[drain_next/Dim].acc_fp) begin
            if (gap > fp_int_gap) fp_int_gap = gap;
          end else if (gap > tile_gap) begin
            tile_gap = gap;
          end
        end
        drain_next++;
        rows_accepted++;
        if (first_accept == 0) first_accept = cycle;
        last_accept = cycle;
      end
      if (!drain_valid || drain_ready) begin
        automatic bit go = drain_next < tile_end * Dim && ($urandom % 100 >= gap_percent);
        drain_valid <= go;
        if (go) begin
          drain_data <= rows[drain_next];
          drain_row  <= TILE_CNT_W'(drain_next % Dim);
          drain_last <= (drain_next % Dim) == Dim - 1;
        end
      end

      // reads return two cycles after acceptance, with writes accepted before them visible
      if (rd_valid && rd_ready) begin
        automatic int unsigned k = key(rd_req.addr.half, int'(rd_req.addr.line));
        if (rd_req.we) fail("write on the read port");
        if (!mem.exists(k)) begin
          fail($sformatf("read of line %0d that holds no data", k));
          rsp_pipe.push_back('x);
        end else begin
          rsp_pipe.push_back(mem[k]);
        end
        rsp_cycle.push_back(cycle + 2);
      end
      if (rsp_cycle.size() != 0 && rsp_cycle[0] == cycle + 1) begin
        rd_rsp_valid <= 1'b1;
        rd_rsp.rdata <= rsp_pipe.pop_front();
        void'(rsp_cycle.pop_front());
      end else begin
        rd_rsp_valid <= 1'b0;
      end
      rd_ready <= ($urandom % 100 >= stall_percent);

      // output writes
      if (wr_valid && wr_ready) begin
        automatic int unsigned k = key(wr_req.addr.half, int'(wr_req.addr.line));
        while (write_tile < tile_end && written[write_tile] == expected_count[write_tile]) begin
          write_tile++;
        end
        if (!wr_req.we) begin
          fail("read on the output write port");
        end else if (write_tile >= tile_end || !expected[write_tile].exists(k)) begin
          fail($sformatf("unexpected write to line %0d", k));
        end else if (expected[write_tile][k] === 'x) begin
          fail($sformatf("line %0d written twice in tile %0d", k, write_tile));
        end else begin
          if (wr_req.wdata !== expected[write_tile][k]) begin
            fail($sformatf(
                 "tile %0d line %0d: got %h expected %h",
                 write_tile,
                 k,
                 wr_req.wdata,
                 expected[write_tile][k]
                 ));
          end
          expected[write_tile][k] = 'x;
          mem[k] = wr_req.wdata;
          written[write_tile]++;
          lines_checked++;
        end
      end
      if (burst_stall) wr_ready <= (cycle % 64) >= 48;
      else wr_ready <= ($urandom % 100 >= stall_percent);

      // done pulses
      if (done_valid) begin
        if (done_next >= tile_end) begin
          fail("done with no tile outstanding");
        end else begin
          if (done_tag !== tile_cmd[done_next].tag) fail("done tag out of order");
          if (written[done_next] != expected_count[done_next]) begin
            fail($sformatf(
                 "done for tile %0d before its %0d writes", done_next, expected_count[done_next]));
          end
          done_next++;
        end
      end
    end
  end

  // outputs stay quiet in reset, checked from the second edge because flops start random
  bit reset_edge;

  always @(posedge clk) begin
    if (!rst_n && reset_edge && (cmd_ready || drain_ready || rd_valid || wr_valid || done_valid)) begin
      fail("handshake or done during reset");
    end
    reset_edge = !rst_n;
  end

  // a sample of pipeline and writer flops that must hold while the unit is idle
  function automatic logic [4095:0] idle_sample();
    return {
      dut.u_intake.int_valid_q,
      dut.u_intake.fp_valid_q,
      dut.u_intake.ctrl_q[0],
      dut.u_intake.ctrl_q[Dim%17],
      dut.u_read.addr_q,
      dut.u_write.op_q[0],
      dut.u_psum.slot_q[0][0],
      dut.u_intake.credit_q,
      dut.u_intake.line_credit_q,
      dut.u_intake.port_wait_q,
      dut.u_line_buf.stage_q[0],
      dut.u_line_buf.g_held.held_q[0],
      dut.g_lane[0].u_fp_lane.acc_q,
      dut.g_lane[0].u_fp_lane.u_psum_add.raw_q,
      dut.g_lane[0].u_fp_lane.u_bias_add.norm_q,
      dut.g_lane[0].u_fp_lane.u_scale_mul.prod_q,
      dut.g_lane[0].u_fp_lane.clamped_q,
      dut.g_lane[Dim-1].u_fp_lane.u_cvt.result_q,
      dut.g_lane[0].u_lane.acc_q,
      dut.g_lane[0].u_lane.biased_q,
      dut.g_lane[0].u_lane.part_lo_q,
      dut.g_lane[0].u_lane.product_q,
      dut.g_lane[0].u_lane.scaled_q,
      dut.g_lane[Dim-1].u_lane.acc_q,
      dut.g_lane[Dim-1].u_lane.part_hi_q,
      dut.g_lane[Dim-1].u_lane.shifted_q,
      dut.g_lane[Dim-1].u_lane.scaled_q
    };
  endfunction

  task automatic start_batch(int unsigned b, int unsigned gaps, int unsigned stalls);
    cmd_next = batch_first[b];
    drain_next = batch_first[b] * Dim;
    tile_end = batch_first[b+1];
    done_next = batch_first[b];
    write_tile = batch_first[b];
    gap_percent = gaps;
    stall_percent = stalls;
    first_accept = 0;
    rows_accepted = 0;
    fp_int_gap = 0;
    tile_gap = 0;
  endtask

  task automatic finish_batch(int unsigned b);
    int unsigned start;
    start = cycle;
    while (done_next < tile_end) begin
      @(posedge clk);
      if (cycle - start > BatchWatchdog) $fatal(1, "watchdog in batch %s", batch_name[b]);
    end
    repeat (4) @(posedge clk);
    if (busy) fail($sformatf("busy after batch %s", batch_name[b]));
    begin
      logic [4095:0] sample;
      sample = idle_sample();
      repeat (16) @(posedge clk);
      if (idle_sample() !== sample)
        fail($sformatf("flops toggled while idle after batch %s", batch_name[b]));
    end
    $display("batch %s: %0d tiles done, %0d rows in %0d cycles", batch_name[b],
             tile_end - batch_first[b], rows_accepted, last_accept - first_accept + 1);
  endtask

  // the next batch starts driving in the first cycle after reset
  task automatic reset_pulse();
    #3 rst_n = 1'b0;
    rsp_pipe.delete();
    rsp_cycle.delete();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    string path;
    int unsigned seed;
    real rate;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors file");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    load_vectors(path);
    errors = 0;
    cycle = 0;
    tile_end = 0;
    gap_percent = 0;
    stall_percent = 0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int b = 0; b + 1 < batches; b++) begin
      case (batch_name[b])
        "random", "directed", "fp_random", "fp_directed", "psum", "quarter", "recover": begin
          start_batch(b, 30, 30);
          finish_batch(b);
        end
        "merge_hazard": begin
          // the write port closes for 48 of every 64 cycles, so merges queue behind writes to their line
          burst_stall = 1'b1;
          start_batch(b, 0, 0);
          finish_batch(b);
          burst_stall = 1'b0;
        end
        "reset", "reset_psum": begin
          start_batch(b, 20, 20);
          while (done_next < batch_first[b] + (tile_end - batch_first[b]) / 3) @(posedge clk);
          repeat ($urandom % 16) @(posedge clk);
          reset_pulse();
          $display("batch %s: reset after %0d of %0d tiles", batch_name[b],
                   done_next - batch_first[b], tile_end - batch_first[b]);
          tile_end   = cmd_next;
          done_next  = tile_end;
          drain_next = tile_end * Dim;
        end
        "rate_int8", "rate_int32", "rate_e4m3", "rate_fp32", "rate_merge", "rate_psum": begin
          automatic real target;
          target = (batch_name[b] inside {"rate_int8", "rate_e4m3", "rate_merge"})
              ? MinLineRate : MinWideRate;
          start_batch(b, 0, 0);
          finish_batch(b);
          rate = real'(rows_accepted) / real'(last_accept - first_accept + 1);
          $display("batch %s: %.4f rows per cycle (target %.3f)", batch_name[b], rate, target);
          if (rate < target)
            fail($sformatf("row rate %.4f below target in %s", rate, batch_name[b]));
        end
        "rate_switch": begin
          start_batch(b, 0, 0);
          finish_batch(b);
          $display(
              "batch %s: %0d idle cycles at a binary32 to integer change (limit %0d), %0d at others",
              batch_name[b], fp_int_gap, MaxSwitchGap, tile_gap);
          if (fp_int_gap > MaxSwitchGap || tile_gap != 0)
            fail($sformatf("tile change gaps %0d and %0d in %s", fp_int_gap, tile_gap, batch_name[b]
                 ));
        end
        default: $fatal(1, "unknown batch %s", batch_name[b]);
      endcase
    end

    if (lines_checked == 0) fail("no line was checked");
    if (errors != 0) $fatal(1, "FAIL mar_post: %0d errors", errors);
    $display("PASS mar_post: %0d tiles, %0d lines checked against the model", tiles, lines_checked);
    $finish;
  end

endmodule
