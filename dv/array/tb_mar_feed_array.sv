module tb_mar_feed_array;
  import mar_pkg::*;

  parameter bit SMALL = 1'b1;
  parameter int unsigned SEED = 1;

  localparam mar_cfg_t CFG = SMALL ? MAR_CFG_SMALL : MAR_CFG_FULL;
  localparam int unsigned Dim = CFG.ARRAY_DIM;
  localparam int unsigned QuadDim = Dim / 2;
  localparam int unsigned Groups = QUADS * (QuadDim / ((QuadDim < 4) ? QuadDim : 4));
  localparam int unsigned FeedPorts = 4;
  localparam int unsigned UsedLines = 2048;
  localparam int unsigned Int32Rate = 4;
  localparam int unsigned StallLimit = 20000;
  localparam int unsigned FpLines = UsedLines / 2;

  typedef enum int unsigned {
    READY_INT32,
    READY_FULL,
    READY_RANDOM
  } ready_e;

  import "DPI-C" function int mar_fp_env_check();
  import "DPI-C" function int mar_fp32_add_ref(
    int x,
    int y
  );
  import "DPI-C" function int mar_fp8_product(
    int a_byte,
    int a_e5m2,
    int b_byte,
    int b_e5m2
  );

  // scratchpad image, operand A in the lower half and B in the upper half
  logic [7:0] image[2][UsedLines][LINE_BYTES];

  // one output tile with operands taken from the scratchpad image
  class tile_c;
    static int unsigned        fp8_finite     = 0;
    static int unsigned        fp8_special    = 0;
    mar_tile_cmd_t             cmd;
    logic               [31:0] sums       [];

    function new(mar_mode_e mode, int unsigned k_len, int unsigned tag);
      int unsigned a_lines;
      int unsigned b_lines;
      int unsigned low_line;
      cmd = '0;
      cmd.k_len = DIM_W'(k_len);
      cmd.shape = mar_shape_e'($urandom_range(2));
      cmd.m_valid = TILE_CNT_W'(pick_count(rows()));
      cmd.n_valid = TILE_CNT_W'(pick_count(cols()));
      cmd.mode = mode;
      case (mode)
        MODE_I8I4: begin
          cmd.fmt_a = FMT_INT8;
          cmd.fmt_b = FMT_INT4;
        end
        MODE_I4I4: begin
          cmd.fmt_a = FMT_INT4;
          cmd.fmt_b = FMT_INT4;
        end
        MODE_FP8: begin
          cmd.fmt_a = $urandom_range(1) ? FMT_E5M2 : FMT_E4M3;
          cmd.fmt_b = $urandom_range(1) ? FMT_E5M2 : FMT_E4M3;
        end
        default: begin
          cmd.fmt_a = FMT_INT8;
          cmd.fmt_b = FMT_INT8;
        end
      endcase
      cmd.tag = TAG_W'(tag);
      cmd.a_kmajor = 1'($urandom);
      cmd.b_kmajor = 1'($urandom);
      cmd.a_row_lines = SPAD_LINE_W'(row_step(cmd.a_kmajor, cmd.fmt_a, k_len));
      cmd.b_row_lines = SPAD_LINE_W'(row_step(cmd.b_kmajor, cmd.fmt_b, k_len));
      a_lines = cmd.a_kmajor ? Dim * cmd.a_row_lines : (k_len - 1) * cmd.a_row_lines + 1;
      b_lines = cmd.b_kmajor ? Dim * cmd.b_row_lines : (k_len - 1) * cmd.b_row_lines + 1;

      // FP8 operands come from the upper part of the image, where specials are rare
      low_line = (mode == MODE_FP8) ? FpLines : 0;
      cmd.a_base.half = 1'b0;
      cmd.a_base.line = SPAD_LINE_W'($urandom_range(UsedLines - a_lines, low_line));
      cmd.b_base.half = 1'b1;
      cmd.b_base.line = SPAD_LINE_W'($urandom_range(UsedLines - b_lines, low_line));

      sums = new[Dim * Dim];
      for (int i = 0; i < Dim; i++) begin
        for (int j = 0; j < Dim; j++) begin
          sums[i*Dim+j] = (mode == MODE_FP8) ? fp8_sum(i, j) : int_sum(i, j);
        end
      end
    endfunction

    function int unsigned rows();
      return (cmd.shape == SHAPE_FULL) ? Dim : Dim / 2;
    endfunction

    function int unsigned cols();
      return (cmd.shape == SHAPE_QUARTER) ? Dim / 2 : Dim;
    endfunction

    static function int unsigned pick_count(int unsigned limit);
      return ($urandom_range(2) == 0) ? $urandom_range(limit, 1) : limit;
    endfunction

    static function int unsigned row_bytes(mar_fmt_e fmt, int unsigned count);
      return (fmt == FMT_INT4) ? (count + 1) / 2 : count;
    endfunction

    static function int unsigned ceil_lines(int unsigned bytes);
      return (bytes + LINE_BYTES - 1) / LINE_BYTES;
    endfunction

    // a third of the strips stored one row per k are interleaved with others, 2 to 4 lines per k
    static function int unsigned row_step(bit kmajor, mar_fmt_e fmt, int unsigned k_len);
      if (kmajor) return ceil_lines(row_bytes(fmt, k_len)) + $urandom_range(1);
      return ($urandom_range(2) == 0) ? $urandom_range(4, 2) : 1;
    endfunction

    // raw element of a stored row, a byte or a sign-extended nibble
    static function int element(int unsigned half, int unsigned base, bit kmajor,
                                int unsigned row_lines, mar_fmt_e fmt, int unsigned index,
                                int unsigned k);
      int unsigned position;
      int unsigned line;
      logic [7:0] value;
      position = kmajor ? k : index;
      if (fmt == FMT_INT4) begin
        line  = kmajor ? base + index * row_lines + (position / 2) / LINE_BYTES : base + k * row_lines;
        value = image[half][line][(position/2)%LINE_BYTES];
        return (position % 2 == 1) ? int'($signed(value[7:4])) : int'($signed(value[3:0]));
      end
      line  = kmajor ? base + index * row_lines + position / LINE_BYTES : base + k * row_lines;
      value = image[half][line][position%LINE_BYTES];
      return (fmt == FMT_INT8) ? int'($signed(value)) : int'(value);
    endfunction

    // rows and columns beyond the valid counts enter as zero operands, so an FP8 infinity
    // across one of them still gives NaN in the cells that no result uses
    function int a_elem(int i, int k);
      if (i >= cmd.m_valid) return 0;
      return element(0, cmd.a_base.line, cmd.a_kmajor, cmd.a_row_lines, cmd.fmt_a, i, k);
    endfunction

    function int b_elem(int k, int j);
      if (j >= cmd.n_valid) return 0;
      return element(1, cmd.b_base.line, cmd.b_kmajor, cmd.b_row_lines, cmd.fmt_b, j, k);
    endfunction

    function logic [31:0] int_sum(int i, int j);
      int sum;
      sum = 0;
      for (int k = 0; k < cmd.k_len; k++) sum += a_elem(i, k) * b_elem(k, j);
      return 32'(sum);
    endfunction

    // even and odd k from +0 with zero products skipped, then e + o
    function logic [31:0] fp8_sum(int i, int j);
      int even;
      int odd;
      even = 0;
      odd  = 0;
      for (int k = 0; k < cmd.k_len; k++) begin
        int product;
        product = mar_fp8_product(a_elem(i, k), int'(cmd.fmt_a == FMT_E5M2), b_elem(k, j),
                                  int'(cmd.fmt_b == FMT_E5M2));
        if ((product & 32'h7fff_ffff) == 0) continue;
        if (k % 2 == 0) even = mar_fp32_add_ref(even, product);
        else odd = mar_fp32_add_ref(odd, product);
      end
      even = mar_fp32_add_ref(even, odd);
      if (even[30:23] == 8'hff) fp8_special++;
      else if (even[30:0] != 0) fp8_finite++;
      return 32'(even);
    endfunction
  endclass

  // held low from time zero so that no reset edge ever reaches the array
  logic                                       clk = 1'b0;
  logic                                       rst_n = 1'b0;

  logic                                       tile_valid;
  logic                                       tile_ready;
  mar_tile_cmd_t                              tile;
  logic                                       done_valid;
  logic          [      TAG_W-1:0]            done_tag;
  logic          [  FeedPorts-1:0]            spad_req_valid;
  logic          [  FeedPorts-1:0]            spad_req_ready;
  mar_spad_req_t                              spad_req         [FeedPorts];
  logic          [  FeedPorts-1:0]            spad_rsp_valid;
  mar_spad_rsp_t                              spad_rsp         [FeedPorts];
  mar_mode_e     [        Dim-1:0]            a_mode;
  mar_operand_t  [        Dim-1:0]            a_opd;
  logic          [        Dim-1:0]            a_valid;
  logic          [        Dim-1:0]            a_first;
  logic          [        Dim-1:0]            a_last;
  mar_operand_t  [        Dim-1:0]            b_opd;
  logic          [        Dim-1:0]            b_valid;
  logic                                       drain_valid;
  logic                                       drain_ready;
  logic          [        Dim-1:0][ACC_W-1:0] drain_data;
  logic          [ TILE_CNT_W-1:0]            drain_row;
  logic                                       drain_last;
  logic                                       drain_done;
  logic                                       flush_req = 1'b0;
  logic                                       flush_done;
  logic          [FLUSH_CNT_W-1:0]            flush_dropped;
  logic                                       start_valid;
  logic          [      TAG_W-1:0]            start_tag;
  logic                                       kstep;
  logic                                       feed_busy;
  logic                                       array_busy;

  // quadrants start switched off, as mar_pwr holds them through reset
  logic          [      QUADS-1:0]            quad_rst_n = '0;
  logic          [      QUADS-1:0]            quad_iso = '1;
  logic          [      QUADS-1:0]            quad_clk_en = '0;
  logic          [      QUADS-1:0]            quad_busy;

  always #1 clk = !clk;

  mar_feed #(
      .CFG       (CFG),
      .spad_req_t(mar_spad_req_t),
      .spad_rsp_t(mar_spad_rsp_t)
  ) u_feed (
      .clk           (clk),
      .rst_n         (rst_n),
      .tile_valid    (tile_valid),
      .tile_ready    (tile_ready),
      .tile          (tile),
      .done_valid    (done_valid),
      .done_tag      (done_tag),
      .spad_req_valid(spad_req_valid),
      .spad_req_ready(spad_req_ready),
      .spad_req      (spad_req),
      .spad_rsp_valid(spad_rsp_valid),
      .spad_rsp      (spad_rsp),
      .a_mode        (a_mode),
      .a_opd         (a_opd),
      .a_valid       (a_valid),
      .a_first       (a_first),
      .a_last        (a_last),
      .b_opd         (b_opd),
      .b_valid       (b_valid),
      .drain_done    (drain_done),
      .flush_req     (flush_req),
      .flush_done    (flush_done),
      .flush_dropped (flush_dropped),
      .start_valid   (start_valid),
      .start_tag     (start_tag),
      .kstep         (kstep),
      .busy          (feed_busy)
  );

  mar_array #(
      .CFG(CFG)
  ) u_array (
      .clk        (clk),
      .rst_n      (rst_n),
      .a_mode     (a_mode),
      .a_opd      (a_opd),
      .a_valid    (a_valid),
      .a_first    (a_first),
      .a_last     (a_last),
      .b_opd      (b_opd),
      .b_valid    (b_valid),
      .drain_valid(drain_valid),
      .drain_ready(drain_ready),
      .drain_data (drain_data),
      .drain_row  (drain_row),
      .drain_last (drain_last),
      .drain_done (drain_done),
      .quad_rst_n (quad_rst_n),
      .quad_iso   (quad_iso),
      .quad_clk_en(quad_clk_en),
      .quad_busy  (quad_busy),
      .busy       (array_busy)
  );

  // control flops behind the quadrant clock gates
  logic [   Dim-1:0][Dim-1:0] cell_live;
  logic [Groups-1:0]          group_live;

  for (genvar i = 0; i < Dim; i++) begin : g_row_probe
    for (genvar j = 0; j < Dim; j++) begin : g_col_probe
      assign cell_live[i][j] = u_array.g_row[i].g_col[j].u_cell.a_valid_q !== 1'b0
          || u_array.g_row[i].g_col[j].u_cell.m_valid_q !== 1'b0
          || u_array.g_row[i].g_col[j].u_cell.p_valid_q !== 1'b0;
    end
  end

  for (genvar g = 0; g < Groups; g++) begin : g_group_probe
    assign group_live[g] = u_array.g_group[g].shift_q !== 1'b0;
  end

  // scoreboard state
  tile_c       tiles                   [$];
  int unsigned send_index = 0;
  int unsigned done_index = 0;
  int unsigned drain_index = 0;
  int unsigned drain_row_expect = 0;
  int unsigned drain_done_count = 0;
  int unsigned rows_checked = 0;
  int unsigned next_tag = 0;
  int unsigned mode_tiles              [4] = '{0, 0, 0, 0};
  int unsigned mode_changes = 0;
  int unsigned shape_changes = 0;
  int unsigned ready_pct = 100;
  int unsigned ready_phase = 0;
  ready_e      ready_mode = READY_FULL;
  longint      cycle = 0;
  longint      last_progress = 0;
  int unsigned start_index = 0;
  longint      flush_rise = -1;
  bit          flush_open = 1'b0;
  int unsigned flushes = 0;
  int unsigned dropped_total = 0;

  // tile commands, where a flush removes the tiles accepted and not started
  always @(posedge clk) begin
    if (!rst_n) begin
      tile_valid <= 1'b0;
    end else begin
      if (flush_done) begin
        if (!flush_open) $fatal(1, "flush done without a request at cycle %0d", cycle);
        if (int'(flush_dropped) != int'(send_index - start_index)) begin
          $fatal(1, "flush dropped %0d tiles, expected %0d", flush_dropped,
                 send_index - start_index);
        end
        dropped_total += send_index - start_index;
        for (int n = int'(send_index) - 1; n >= int'(start_index); n--) tiles.delete(n);
        send_index = start_index;
        flush_open = 1'b0;
        flushes++;
      end
      if (tile_valid && tile_ready) send_index++;
      tile_valid <= (send_index < tiles.size());
      if (send_index < tiles.size()) tile <= tiles[send_index].cmd;
    end
  end

  // scratchpad read ports with fixed latency and random refusals
  logic [FeedPorts-1:0]             ready_q;
  logic [FeedPorts-1:0]             stage1_valid;
  logic [FeedPorts-1:0]             stage2_valid;
  logic [FeedPorts-1:0][LINE_W-1:0] stage1_data;
  logic [FeedPorts-1:0][LINE_W-1:0] stage2_data;

  assign spad_req_ready = ready_q;
  assign spad_rsp_valid = stage2_valid;

  for (genvar p = 0; p < FeedPorts; p++) begin : g_rsp
    assign spad_rsp[p].rdata = stage2_data[p];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_q      <= '0;
      stage1_valid <= '0;
      stage2_valid <= '0;
    end else begin
      for (int p = 0; p < FeedPorts; p++) begin
        if (spad_req_valid[p] && ready_q[p]) begin
          logic [LINE_W-1:0] line;
          if (spad_req[p].we) $fatal(1, "feed port %0d writes the scratchpad", p);
          if (spad_req[p].addr.half != (p >= 2)) $fatal(1, "feed port %0d reads the wrong half", p);
          if (spad_req[p].addr.line >= UsedLines) begin
            $fatal(1, "feed port %0d reads line %0d outside the tiles", p, spad_req[p].addr.line);
          end
          for (int b = 0; b < LINE_BYTES; b++) begin
            line[8*b+:8] = image[spad_req[p].addr.half][spad_req[p].addr.line][b];
          end
          stage1_data[p] <= line;
        end
        ready_q[p] <= ($urandom_range(99) < 85);
      end
      stage1_valid <= spad_req_valid & ready_q;
      stage2_valid <= stage1_valid;
      stage2_data  <= stage1_data;
    end
  end

  // drain acceptance, one row in four as mar_post takes INT32 rows
  always @(posedge clk) begin
    if (!rst_n) begin
      drain_ready <= 1'b0;
      ready_phase <= 0;
    end else begin
      ready_phase <= (ready_phase + 1) % Int32Rate;
      case (ready_mode)
        READY_INT32: drain_ready <= (ready_phase == Int32Rate - 1);
        READY_FULL: drain_ready <= 1'b1;
        default: drain_ready <= ($urandom_range(99) < ready_pct);
      endcase
    end
  end

  // checks
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;

      // tile starts, announced one cycle ahead, and none later than two cycles after a flush
      if (flush_req && !flush_open && !flush_done) begin
        flush_rise = cycle;
        flush_open = 1'b1;
      end
      if (a_valid[0] && a_first[0]) begin
        if (flush_open && cycle > flush_rise + 2) begin
          $fatal(1, "tile started %0d cycles after the flush request", cycle - flush_rise);
        end
        start_index++;
      end
      if (start_valid) begin
        if (start_index >= tiles.size() || start_tag != tiles[start_index].cmd.tag) begin
          $fatal(1, "start pulse for tag %0d at cycle %0d out of order", start_tag, cycle);
        end
      end

      if (done_valid) begin
        if (done_index >= start_index) $fatal(1, "feed done before its tile started");
        if (done_index >= tiles.size()) $fatal(1, "feed done with no tile at cycle %0d", cycle);
        if (done_tag != tiles[done_index].cmd.tag) begin
          $fatal(1, "feed done tag %0d, expected %0d", done_tag, tiles[done_index].cmd.tag);
        end
        done_index++;
      end

      if (drain_done) begin
        drain_done_count++;
        if (drain_done_count > send_index) begin
          $fatal(1, "drain_done for tile %0d before the feed took it", drain_done_count - 1);
        end
      end

      if (drain_valid && drain_ready) begin
        tile_c t;
        if (drain_index >= tiles.size()) $fatal(1, "drain row with no tile at cycle %0d", cycle);
        t = tiles[drain_index];
        if (int'(drain_row) != drain_row_expect || drain_last != (drain_row_expect == Dim - 1)) begin
          $fatal(1, "tile %0d drain_row %0d last %0b, expected row %0d", drain_index, drain_row,
                 drain_last, drain_row_expect);
        end
        // outside the shape a cell holds whatever it last captured
        for (int j = 0; j < Dim; j++) begin
          if (drain_row_expect < t.rows() && j < t.cols()
              && drain_data[j] !== t.sums[drain_row_expect*Dim+j]) begin
            $fatal(1, "tile %0d (%s, k %0d) sum (%0d,%0d) is %h, expected %h", drain_index,
                   t.cmd.mode.name(), t.cmd.k_len, drain_row_expect, j, drain_data[j],
                   t.sums[drain_row_expect*Dim+j]);
          end
        end
        rows_checked++;
        last_progress = cycle;
        if (drain_row_expect == Dim - 1) begin
          drain_row_expect = 0;
          drain_index++;
        end else begin
          drain_row_expect++;
        end
      end

      if (cycle - last_progress > StallLimit) begin
        $fatal(1, "no drain progress at cycle %0d, tile %0d of %0d", cycle, drain_index,
               tiles.size());
      end
    end
  end

  task automatic check_reset_state(string when);
    if (cell_live != '0 || group_live != '0) begin
      $fatal(1, "%s: array control flops not reset, cells %h groups %b", when, cell_live,
             group_live);
    end
  endtask

  // the order mar_pwr uses to bring a quadrant up
  task automatic power_up();
    @(negedge clk);
    quad_rst_n = '1;
    @(negedge clk);
    quad_clk_en = '1;
    @(negedge clk);
    quad_iso = '0;
  endtask

  // a tile per k, in the modes of the list taken in turn or at random when the list is empty
  task automatic run_phase(string name, ready_e phase_ready, int unsigned phase_pct,
                           mar_mode_e modes[$], int unsigned k_list[$]);
    longint phase_start;
    phase_start = cycle;
    ready_mode  = phase_ready;
    ready_pct   = phase_pct;
    foreach (k_list[n]) begin
      tile_c     t;
      mar_mode_e mode;
      if (modes.size() == 0) mode = mar_mode_e'($urandom_range(3));
      else mode = modes[n%modes.size()];
      t = new(mode, k_list[n], next_tag);
      mode_tiles[mode]++;
      if (tiles.size() > 0 && tiles[tiles.size()-1].cmd.mode != mode) mode_changes++;
      if (tiles.size() > 0 && tiles[tiles.size()-1].cmd.shape != t.cmd.shape) shape_changes++;
      next_tag = (next_tag + 1) % (1 << SEQ_INST_LSB);
      tiles.push_back(t);
    end
    while (drain_index < tiles.size() || done_index < tiles.size()) @(posedge clk);
    while (feed_busy || array_busy) @(posedge clk);
    if (drain_done_count != tiles.size()) begin
      $fatal(1, "%s: %0d drain_done pulses for %0d tiles", name, drain_done_count, tiles.size());
    end
    $display("phase %s: %0d tiles, %0d cycles", name, k_list.size(), cycle - phase_start);
  endtask

  // flushes at random points of jobs in random formats, then the next job
  task automatic flush_phase(string name, int unsigned rounds);
    longint phase_start;
    phase_start = cycle;
    ready_mode  = READY_RANDOM;
    ready_pct   = 70;
    for (int r = 0; r < int'(rounds); r++) begin
      for (int phase_job = 0; phase_job < 2; phase_job++) begin
        int unsigned count;
        count = $urandom_range(7, 2);
        for (int n = 0; n < int'(count); n++) begin
          tile_c     t;
          mar_mode_e mode;
          mode = mar_mode_e'($urandom_range(3));
          t = new(
              mode,
              ($urandom_range(
                  3
              ) == 0) ? $urandom_range(
                  3, 1
              ) : $urandom_range(
                  130, 1
              ),
              next_tag
          );
          mode_tiles[mode]++;
          if (tiles.size() > 0 && tiles[tiles.size()-1].cmd.mode != mode) mode_changes++;
          if (tiles.size() > 0 && tiles[tiles.size()-1].cmd.shape != t.cmd.shape) shape_changes++;
          next_tag = (next_tag + 1) % (1 << SEQ_INST_LSB);
          tiles.push_back(t);
        end
        if (phase_job == 1) break;
        repeat ($urandom_range(300)) @(negedge clk);
        flush_req = 1'b1;
        while (!flush_done) @(negedge clk);
        flush_req = 1'b0;
      end
    end
    while (drain_index < tiles.size() || done_index < tiles.size()) @(posedge clk);
    while (feed_busy || array_busy) @(posedge clk);
    if (drain_done_count != tiles.size()) begin
      $fatal(1, "%s: %0d drain_done pulses for %0d tiles", name, drain_done_count, tiles.size());
    end
    $display("phase %s: %0d flushes, %0d tiles dropped, %0d cycles", name, flushes, dropped_total,
             cycle - phase_start);
  endtask

  // half the bytes are zero (a quarter of those -0 in FP8), and the FP8 lines hold an infinity
  // or NaN in about one byte in 1,000 so that most FP8 sums stay finite
  function automatic logic [7:0] image_byte(bit fp8_line);
    logic [7:0] value;
    if ($urandom_range(1) == 0) return ($urandom_range(3) == 0) ? 8'h80 : 8'h00;
    value = 8'($urandom);
    if (fp8_line && value[6:2] == 5'h1f && $urandom_range(15) != 0) value[6] = 1'b0;
    return value;
  endfunction

  initial begin
    int unsigned seed_value;
    int unsigned k_sweep    [$];
    int unsigned short_k    [$];
    int unsigned mixed      [$];
    int unsigned random_k   [$];
    int          env;

    seed_value = SEED;
    void'($urandom(seed_value));
    env = mar_fp_env_check();
    if (env != 0) $fatal(1, "C float environment is not IEEE round to nearest (check %0d)", env);
    for (int h = 0; h < 2; h++) begin
      for (int l = 0; l < UsedLines; l++) begin
        for (int b = 0; b < LINE_BYTES; b++) image[h][l][b] = image_byte(l >= FpLines);
      end
    end

    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    last_progress = cycle;
    repeat (3) @(posedge clk);
    power_up();
    repeat (2) @(posedge clk);
    check_reset_state("after power-up");

    k_sweep = '{1, 2, 31, 32, 33, 64, 96, 1, 1, 2};
    short_k = '{1, 1, 1, 1, 1, 1, 2, 2, 2, 1, 3, 1};
    mixed   = '{33, 1, 64, 2, 1, 31, 1, 96, 32, 1};
    for (int n = 0; n < 40; n++) begin
      random_k.push_back(($urandom_range(3) == 0) ? $urandom_range(3, 1) : $urandom_range(130, 1));
    end

    run_phase("int8 int32 rate k sweep", READY_INT32, 0, '{MODE_I8I8}, k_sweep);
    run_phase("int8 int32 rate short k", READY_INT32, 0, '{MODE_I8I8}, short_k);
    run_phase("int8 full rate short k", READY_FULL, 100, '{MODE_I8I8}, short_k);
    run_phase("int8 x int4 k sweep", READY_FULL, 100, '{MODE_I8I4}, k_sweep);
    run_phase("int4 x int4 k sweep", READY_FULL, 100, '{MODE_I4I4}, '{1, 2, 3, 63, 64, 65, 96, 1});
    run_phase("fp8 k sweep", READY_FULL, 100, '{MODE_FP8}, k_sweep);
    run_phase("fp8 short k", READY_INT32, 0, '{MODE_FP8}, short_k);
    run_phase("formats in turn short k", READY_FULL, 100,
              '{MODE_FP8, MODE_I8I8, MODE_FP8, MODE_I4I4, MODE_I8I4, MODE_FP8}, short_k);
    run_phase("formats in turn", READY_RANDOM, 40, '{MODE_I8I4, MODE_FP8, MODE_I4I4, MODE_I8I8},
              mixed);
    run_phase("random formats", READY_RANDOM, 70, '{}, random_k);
    run_phase("random formats int32 rate", READY_INT32, 0, '{}, mixed);
    flush_phase("flush", 12);
    if (dropped_total == 0) $fatal(1, "no tile was dropped by a flush");

    if (mode_changes < 20 || shape_changes < 20 || mode_tiles[MODE_FP8] == 0 || mode_tiles[MODE_I4I4] == 0
        || mode_tiles[MODE_I8I4] == 0) begin
      $fatal(1, "stimulus too weak: %0d format changes, %0d shape changes", mode_changes,
             shape_changes);
    end
    if (tile_c::fp8_special == 0 || tile_c::fp8_finite < 4 * tile_c::fp8_special) begin
      $fatal(1, "FP8 stimulus too weak: %0d finite nonzero sums, %0d infinities or NaN",
             tile_c::fp8_finite, tile_c::fp8_special);
    end

    $display("FP8 sums: %0d finite nonzero, %0d infinities or NaN", tile_c::fp8_finite,
             tile_c::fp8_special);
    $display("cycles %0d", cycle);
    $display(
        "PASS tb_mar_feed_array dim %0d: %0d tiles (%0d FP8, %0d format changes, %0d shape changes), %0d rows checked",
        Dim, tiles.size(), mode_tiles[MODE_FP8], mode_changes, shape_changes, rows_checked);
    $finish;
  end

endmodule
