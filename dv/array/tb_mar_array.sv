module tb_mar_array;
  import mar_pkg::*;

  parameter bit SMALL = 1'b0;
  parameter int unsigned SEED = 1;

  localparam mar_cfg_t CFG = SMALL ? MAR_CFG_SMALL : MAR_CFG_FULL;
  localparam int unsigned Dim = CFG.ARRAY_DIM;
  localparam int unsigned StallLimit = 20000;
  localparam int unsigned Credits = 2;
  localparam int unsigned FpGap = 2;
  localparam int unsigned GapLimit = 64;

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

  class tile_c;
    int unsigned        k;
    int unsigned        rows;
    int unsigned        cols;
    mar_mode_e          mode;
    bit                 a_e5m2;
    bit                 b_e5m2;
    bit                 special;
    longint             first_cycle;
    int                 a_val       [];
    bit                 a_zero      [];
    int                 b_val       [];
    bit                 b_zero      [];
    logic        [31:0] sums        [];

    function new(int unsigned k_len, mar_mode_e tile_mode, int unsigned zero_pct, bit zero_first,
                 int unsigned used_rows, int unsigned used_cols);
      k = k_len;
      rows = used_rows;
      cols = used_cols;
      mode = tile_mode;
      a_e5m2 = 1'($urandom);
      b_e5m2 = 1'($urandom);
      special = ($urandom_range(3) == 0);
      a_val = new[Dim * k];
      a_zero = new[Dim * k];
      b_val = new[Dim * k];
      b_zero = new[Dim * k];
      sums = new[Dim * Dim];
      for (int i = 0; i < Dim; i++) begin
        for (int s = 0; s < k; s++) begin
          a_val[i*k+s]  = pick(zero_pct, zero_first && s == 0, a_e5m2, 1'b0);
          a_zero[i*k+s] = is_zero(a_val[i*k+s]);
        end
      end
      for (int s = 0; s < k; s++) begin
        for (int j = 0; j < Dim; j++) begin
          b_val[s*Dim+j]  = pick(zero_pct, 1'b0, b_e5m2, 1'b1);
          b_zero[s*Dim+j] = is_zero(b_val[s*Dim+j]);
        end
      end
      for (int i = 0; i < Dim; i++) begin
        for (int j = 0; j < Dim; j++) begin
          // unused quadrants are isolated and drain zeros
          sums[i*Dim+j] = (i < rows && j < cols) ? sum(i, j) : '0;
        end
      end
    endfunction

    // special FP8 tiles hold a NaN or an infinity in about one operand in 200
    function int pick(int unsigned zero_pct, bit force_zero, bit e5m2, bit is_b);
      int value;
      if (force_zero || $urandom_range(99) < zero_pct) return 0;
      if (mode == MODE_I8I4 && is_b) return int'($urandom_range(15)) - 8;
      if (mode != MODE_FP8) return int'($urandom_range(255));
      do begin
        value = int'($urandom_range(255));
      end while (is_special(
          value, e5m2
      ) && !(special && $urandom_range(
          199
      ) == 0));
      return value;
    endfunction

    function bit is_zero(int value);
      if (mode == MODE_FP8) return (value & 8'h7f) == 0;
      return value == 0;
    endfunction

    static function bit is_special(int value, bit e5m2);
      if (e5m2) return (value & 8'h7c) == 8'h7c;
      return (value & 8'h7f) == 8'h7f;
    endfunction

    static function int nibble(int value);
      return (value & 8) != 0 ? (value & 7) - 8 : (value & 7);
    endfunction

    function int mac(int a, int b);
      if (mode == MODE_I4I4) begin
        return nibble(a) * nibble(b) + nibble(a >> 4) * nibble(b >> 4);
      end
      if (mode == MODE_I8I4) return (a >= 128 ? a - 256 : a) * b;
      return (a >= 128 ? a - 256 : a) * (b >= 128 ? b - 256 : b);
    endfunction

    // FP8 follows the chunk order of the specification, zero products skipped
    function logic [31:0] sum(int i, int j);
      if (mode == MODE_FP8) begin
        logic [31:0] even;
        logic [31:0] odd;
        even = '0;
        odd  = '0;
        for (int s = 0; s < k; s++) begin
          int a;
          int b;
          int product;
          a = a_val[i*k+s];
          b = b_val[s*Dim+j];
          if ((a_zero[i*k+s] && !is_special(
                  b, b_e5m2
              )) || (b_zero[s*Dim+j] && !is_special(
                  a, a_e5m2
              ))) begin
            continue;
          end
          product = mar_fp8_product(a, int'(a_e5m2), b, int'(b_e5m2));
          if (s % 2 == 0) even = 32'(mar_fp32_add_ref(int'(even), product));
          else odd = 32'(mar_fp32_add_ref(int'(odd), product));
        end
        return 32'(mar_fp32_add_ref(int'(even), int'(odd)));
      end else begin
        int total;
        total = 0;
        for (int s = 0; s < k; s++) total += mac(a_val[i*k+s], b_val[s*Dim+j]);
        return 32'(total);
      end
    endfunction
  endclass

  // FP8 byte to the decoded operand form that the feed delivers
  function automatic logic [OPD_W-1:0] fp8_decode(int value, bit e5m2);
    mar_fp8_dec_t decoded;
    int           exponent;
    int           fraction;
    int           lead;
    decoded          = '0;
    decoded.sign     = 1'(value >> 7);
    exponent         = e5m2 ? (value >> 2) & 31 : (value >> 3) & 15;
    fraction         = e5m2 ? value & 3 : value & 7;
    decoded.nan      = e5m2 ? (exponent == 31 && fraction != 0) : (exponent == 15 && fraction == 7);
    decoded.infinity = e5m2 && exponent == 31 && fraction == 0;
    if (exponent != 0) begin
      decoded.sig = e5m2 ? 4'(8 + 2 * fraction) : 4'(8 + fraction);
      decoded.exp = 6'(exponent - (e5m2 ? 15 : 7));
    end else begin
      lead = 0;
      for (int n = 0; n < 3; n++) if ((fraction >> n) & 1) lead = n;
      decoded.sig = 4'(fraction << (3 - lead));
      decoded.exp = 6'(lead - (e5m2 ? 16 : 9));
    end
    return OPD_W'(decoded);
  endfunction

  logic                                clk;
  logic                                rst_n;
  mar_operand_t [       Dim-1:0]       a_opd;
  mar_mode_e    [       Dim-1:0]       a_mode;
  logic         [       Dim-1:0]       a_valid;
  logic         [       Dim-1:0]       a_first;
  logic         [       Dim-1:0]       a_last;
  mar_operand_t [       Dim-1:0]       b_opd;
  logic         [       Dim-1:0]       b_valid;
  logic                                drain_valid;
  logic                                drain_ready;
  logic         [       Dim-1:0][31:0] drain_data;
  logic         [TILE_CNT_W-1:0]       drain_row;
  logic                                drain_last;
  logic                                drain_done;
  logic         [     QUADS-1:0]       quad_rst_n;
  logic         [     QUADS-1:0]       quad_iso;
  logic         [     QUADS-1:0]       quad_clk_en;
  logic         [     QUADS-1:0]       quad_busy;
  logic                                busy;

  mar_array #(
      .CFG(CFG)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .a_opd      (a_opd),
      .a_mode     (a_mode),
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
      .busy       (busy)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // plan and progress
  tile_c                   tiles            [  $];
  int unsigned             issue_tile;
  int unsigned             issue_k;
  int unsigned             tiles_started;
  int unsigned             lasts_issued;
  int unsigned             credits_back;
  int unsigned             fp_wait;
  longint                  last_k_cycle;
  mar_mode_e               last_k_mode;
  bit                      gap_valid;
  int unsigned             gap_max          [  4] [4];
  int unsigned             gap_count;
  int unsigned             gap_single_max;
  int unsigned             mode_tiles       [  4];
  int unsigned             drain_tile;
  int unsigned             drain_row_expect;
  int unsigned             bubble_pct;
  int unsigned             ready_pct;
  longint                  cycle;
  longint                  last_progress;
  int unsigned             rows_checked;
  int unsigned             ready_low;
  int unsigned             tiles_done;
  int unsigned             tiles_dropped;
  int unsigned             shape_rows;
  int unsigned             shape_cols;
  logic        [QUADS-1:0] quads_used;

  // k-step issued to row 0 in each of the last Dim cycles
  bit                      step_valid       [Dim];
  int unsigned             step_tile        [Dim];
  int unsigned             step_k           [Dim];

  function automatic mar_operand_t operand(tile_c t, int value, bit zero, bit e5m2);
    mar_operand_t opd;
    opd.zero = zero;
    // a zero operand carries junk to show that only the flag counts
    if (zero) opd.data = OPD_W'($urandom);
    else if (t.mode == MODE_FP8) opd.data = fp8_decode(value, e5m2);
    else opd.data = OPD_W'(value & 8'hff);
    return opd;
  endfunction

  // feed model
  always @(negedge clk) begin
    if (!rst_n) begin
      a_valid     <= '0;
      a_first     <= '0;
      a_last      <= '0;
      b_valid     <= '0;
      drain_ready <= 1'b0;
      for (int i = 0; i < Dim; i++) step_valid[i] = 1'b0;
    end else begin
      bit    issue;
      bit    ready;
      tile_c t;

      for (int i = Dim - 1; i > 0; i--) begin
        step_valid[i] = step_valid[i-1];
        step_tile[i]  = step_tile[i-1];
        step_k[i]     = step_k[i-1];
      end

      // a tile's last step waits for a drain credit, and two idle cycles follow an FP8 tile
      issue = (issue_tile < tiles.size()) && (fp_wait == 0) && ($urandom_range(99) >= bubble_pct);
      if (issue && issue_k == tiles[issue_tile].k - 1 && lasts_issued >= credits_back + Credits) begin
        issue = 1'b0;
      end
      if (fp_wait != 0) fp_wait--;
      step_valid[0] = issue;
      step_tile[0]  = issue_tile;
      step_k[0]     = issue_k;
      if (issue) begin
        t = tiles[issue_tile];
        if (issue_k == 0) begin
          tiles_started++;
          t.first_cycle = cycle + 1;
          mode_tiles[t.mode]++;
          // a single-step tile starts with its last step, which waits for a drain credit
          if (gap_valid && t.k == 1) begin
            int unsigned gap;
            gap = int'(cycle + 1 - last_k_cycle);
            if (gap > gap_single_max) gap_single_max = gap;
          end else if (gap_valid && (t.mode != last_k_mode || t.mode == MODE_FP8)) begin
            int unsigned gap;
            gap = int'(cycle + 1 - last_k_cycle);
            if (gap > gap_max[last_k_mode][t.mode]) gap_max[last_k_mode][t.mode] = gap;
            gap_count++;
            if (gap > GapLimit) begin
              $fatal(1, "tile %0d started %0d cycles after the last step of the previous tile",
                     issue_tile, gap);
            end
          end
        end
        issue_k++;
        if (issue_k == t.k) begin
          issue_k = 0;
          issue_tile++;
          lasts_issued++;
          last_k_cycle = cycle + 1;
          last_k_mode  = t.mode;
          // gaps count only where the next tile was waiting and the feed adds no bubbles
          gap_valid    = (issue_tile < tiles.size()) && (bubble_pct == 0);
          if (t.mode == MODE_FP8) fp_wait = FpGap;
        end
      end

      for (int i = 0; i < Dim; i++) begin
        // rows and columns outside the shape stay idle, as the feed leaves them
        if (step_valid[i] && i < tiles[step_tile[i]].rows) begin
          t = tiles[step_tile[i]];
          a_opd[i]   <= operand(t, t.a_val[i*t.k+step_k[i]], t.a_zero[i*t.k+step_k[i]], t.a_e5m2);
          a_mode[i]  <= t.mode;
          a_valid[i] <= 1'b1;
          a_first[i] <= (step_k[i] == 0);
          a_last[i]  <= (step_k[i] == t.k - 1);
        end else begin
          a_opd[i]   <= mar_operand_t'($urandom);
          a_mode[i]  <= mar_mode_e'($urandom_range(3));
          a_valid[i] <= 1'b0;
          a_first[i] <= 1'($urandom);
          a_last[i]  <= 1'($urandom);
        end
        if (step_valid[i] && i < tiles[step_tile[i]].cols) begin
          t = tiles[step_tile[i]];
          b_opd[i]   <= operand(t, t.b_val[step_k[i]*Dim+i], t.b_zero[step_k[i]*Dim+i], t.b_e5m2);
          b_valid[i] <= 1'b1;
        end else begin
          b_opd[i]   <= mar_operand_t'($urandom);
          b_valid[i] <= 1'b0;
        end
      end

      ready = ($urandom_range(99) < ready_pct);
      drain_ready <= ready;
      if (!ready) ready_low++;
    end
  end

  // post model and checks
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;

      // a live tile keeps its quadrants busy once its first k-step has crossed the array
      if (tiles_started > tiles_done) begin
        logic [QUADS-1:0] expect_busy;
        expect_busy = (cycle - tiles[tiles_done+tiles_dropped].first_cycle >= Dim) ? quads_used : 4'b0001;
        if ((quad_busy & expect_busy) != expect_busy) begin
          $fatal(1, "quad_busy %b with a live tile at cycle %0d", quad_busy, cycle);
        end
      end
      if ((quad_busy & ~quads_used) != '0) begin
        $fatal(1, "quad_busy %b in an unused quadrant at cycle %0d", quad_busy, cycle);
      end

      if (drain_done) begin
        credits_back++;
        tiles_done++;
        if (credits_back > lasts_issued) $fatal(1, "drain_done without a tile");
      end

      // with drain_ready held high a started tile drains one row every cycle
      if (ready_pct == 100 && drain_row_expect != 0 && !drain_valid) begin
        $fatal(1, "tile %0d drain stalled at row %0d with drain_ready high", drain_tile,
               drain_row_expect);
      end

      if (drain_valid && drain_ready) begin
        tile_c t;
        if (drain_tile >= tiles.size()) $fatal(1, "drain row with no tile at cycle %0d", cycle);
        t = tiles[drain_tile];
        if (int'(drain_row) != drain_row_expect) begin
          $fatal(1, "tile %0d drain_row %0d, expected %0d", drain_tile, drain_row,
                 drain_row_expect);
        end
        if (drain_last != (drain_row_expect == Dim - 1)) begin
          $fatal(1, "tile %0d row %0d drain_last %0b", drain_tile, drain_row, drain_last);
        end
        for (int j = 0; j < Dim; j++) begin
          if (drain_data[j] !== t.sums[drain_row_expect*Dim+j]) begin
            $fatal(1, "tile %0d (%s, k %0d) sum (%0d,%0d) is %h, expected %h", drain_tile,
                   t.mode.name(), t.k, drain_row_expect, j, drain_data[j],
                   t.sums[drain_row_expect*Dim+j]);
          end
        end
        rows_checked++;
        last_progress = cycle;
        if (drain_row_expect == Dim - 1) begin
          drain_row_expect = 0;
          drain_tile++;
        end else begin
          drain_row_expect++;
        end
      end

      if (cycle - last_progress > StallLimit) $fatal(1, "no drain progress at cycle %0d", cycle);
    end
  end

  task automatic add_tiles(int unsigned k_list[$], mar_mode_e tile_mode, bit mixed,
                           int unsigned zero_pct, bit zero_first);
    foreach (k_list[n]) begin
      tile_c     t;
      mar_mode_e m;
      m = tile_mode;
      if (mixed) m = ($urandom_range(4) < 2) ? MODE_FP8 : mar_mode_e'($urandom_range(2));
      t = new(k_list[n], m, zero_pct, zero_first, shape_rows, shape_cols);
      tiles.push_back(t);
    end
  endtask

  task automatic drain_all();
    while (drain_tile < tiles.size()) @(posedge clk);
    while (busy) @(posedge clk);
    last_progress = cycle;
  endtask

  task automatic check_idle(int unsigned cycles);
    repeat (cycles) begin
      @(posedge clk);
      if (busy || quad_busy != '0 || u_dut.group_active_q != '0 || u_dut.hist_q != '0) begin
        $fatal(1, "array not idle at cycle %0d", cycle);
      end
    end
  endtask

  // reset the whole array with tiles in flight, then drop them
  task automatic reset_in_traffic();
    int unsigned k_list[$];
    k_list = '{33, 33, 40, 2, 17};
    @(negedge clk);
    ready_pct = 50;
    add_tiles(k_list, MODE_I8I8, 1'b1, 50, 1'b0);
    repeat (70) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    tiles_dropped += tiles.size() - tiles_done;
    issue_tile = tiles.size();
    issue_k = 0;
    drain_tile = tiles.size();
    drain_row_expect = 0;
    tiles_started = tiles_done;
    lasts_issued = 0;
    credits_back = 0;
    fp_wait = 0;
    gap_valid = 1'b0;
    repeat (3) @(negedge clk);
    if (drain_valid || busy || quad_busy != '0 || drain_done) begin
      $fatal(1, "array outputs not idle in reset");
    end
    rst_n = 1'b1;
    last_progress = cycle;
    $display("reset in traffic: %0d tiles dropped", tiles_dropped);
  endtask

  task automatic power_down(logic [QUADS-1:0] quads);
    @(negedge clk);
    quad_iso |= quads;
    @(negedge clk);
    quad_clk_en &= ~quads;
    @(negedge clk);
    quad_rst_n &= ~quads;
  endtask

  task automatic power_up(logic [QUADS-1:0] quads);
    @(negedge clk);
    quad_rst_n |= quads;
    @(negedge clk);
    quad_clk_en |= quads;
    @(negedge clk);
    quad_iso &= ~quads;
  endtask

  task automatic set_shape(int unsigned rows, int unsigned cols);
    logic [QUADS-1:0] used;
    used = {rows > Dim / 2 && cols > Dim / 2, rows > Dim / 2, cols > Dim / 2, 1'b1};
    power_down(quads_used & ~used);
    power_up(used & ~quads_used);
    shape_rows = rows;
    shape_cols = cols;
    quads_used = used;
  endtask

  task automatic run_phase(string name, mar_mode_e phase_mode, bit mixed, int unsigned bubbles,
                           int unsigned ready, int unsigned k_list[$], int unsigned zero_pct,
                           bit zero_first);
    longint phase_start;
    phase_start = cycle;
    @(negedge clk);
    bubble_pct = bubbles;
    ready_pct  = ready;
    add_tiles(k_list, phase_mode, mixed, zero_pct, zero_first);
    drain_all();
    $display("phase %s: %0d tiles, %0d cycles, %0.1f cycles per tile", name, k_list.size(),
             cycle - phase_start, real'(cycle - phase_start) / k_list.size());
  endtask

  function automatic void random_k(ref int unsigned k_list[$], input int unsigned count);
    k_list.delete();
    repeat (count) k_list.push_back($urandom_range(3) == 0 ? 1 : $urandom_range(1, 40));
  endfunction

  initial begin
    int unsigned seed_value;
    int unsigned k_list     [$];
    int          env;
    seed_value = SEED;
    void'($urandom(seed_value));
    env = mar_fp_env_check();
    if (env != 0) $fatal(1, "C float environment is not IEEE round to nearest (check %0d)", env);
    rst_n       = 1'b0;
    quad_rst_n  = '1;
    quad_iso    = '0;
    quad_clk_en = '1;
    bubble_pct  = 0;
    ready_pct   = 100;
    shape_rows  = Dim;
    shape_cols  = Dim;
    quads_used  = '1;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    run_phase("k sweep", MODE_I8I8, 1'b0, 0, 100, '{1, 1, 1, 2, 2, 31, 32, 33, 1024, 1, 2, 33}, 0,
              1'b0);
    run_phase("short k rate", MODE_I8I8, 1'b0, 0, 100,
              '{1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1}, 50, 1'b0);
    run_phase("zeros", MODE_I8I8, 1'b0, 0, 100, '{32, 1, 2, 31, 33, 32, 5}, 50, 1'b0);
    run_phase("zero first k", MODE_I8I8, 1'b0, 0, 100, '{3, 1, 33, 2, 32}, 50, 1'b1);
    run_phase("backpressure", MODE_I8I8, 1'b0, 0, 40, '{1, 2, 31, 32, 33, 1, 1, 64}, 50, 1'b0);
    run_phase("bubbles", MODE_I8I8, 1'b0, 30, 70, '{1, 2, 31, 32, 33, 17}, 50, 1'b1);
    check_idle(100);

    run_phase("int4 pairs", MODE_I4I4, 1'b0, 10, 60, '{1, 2, 32, 33, 7}, 30, 1'b0);
    run_phase("int8 x int4", MODE_I8I4, 1'b0, 0, 100, '{1, 2, 32, 33, 7}, 50, 1'b1);
    run_phase("fp8 k sweep", MODE_FP8, 1'b0, 0, 100, '{1, 1, 2, 3, 31, 32, 33, 64, 1, 2, 1024, 1},
              50, 1'b0);
    run_phase("fp8 zero first k", MODE_FP8, 1'b0, 0, 100, '{2, 1, 33, 3, 32}, 50, 1'b1);
    random_k(k_list, 40);
    run_phase("mixed formats", MODE_I8I8, 1'b1, 0, 100, k_list, 50, 1'b0);
    random_k(k_list, 24);
    run_phase("mixed backpressure", MODE_I8I8, 1'b1, 10, 40, k_list, 50, 1'b1);
    check_idle(20);

    reset_in_traffic();
    run_phase("after reset", MODE_I8I8, 1'b1, 0, 100, '{1, 32, 2, 5}, 50, 1'b1);

    set_shape(Dim / 2, Dim);
    random_k(k_list, 6);
    run_phase("half shape", MODE_I8I8, 1'b1, 10, 70, k_list, 50, 1'b1);
    set_shape(Dim / 2, Dim / 2);
    random_k(k_list, 6);
    run_phase("quarter shape", MODE_I8I8, 1'b1, 10, 70, k_list, 50, 1'b0);
    check_idle(20);

    power_down('1);
    repeat (4) @(negedge clk);
    quads_used = '0;
    set_shape(Dim, Dim);
    run_phase("after power cycle", MODE_I8I8, 1'b1, 0, 80, '{1, 33, 2, 32, 1024}, 50, 1'b1);
    check_idle(100);

    if (tiles_done + tiles_dropped != tiles.size()) begin
      $fatal(1, "%0d drain_done pulses and %0d dropped for %0d tiles", tiles_done, tiles_dropped,
             tiles.size());
    end
    if (gap_count == 0 || mode_tiles[MODE_FP8] == 0 || mode_tiles[MODE_I8I4] == 0) begin
      $fatal(1, "stimulus too weak: %0d format changes, %0d FP8 tiles", gap_count,
             mode_tiles[MODE_FP8]);
    end
    for (int from = 0; from < 4; from ++) begin
      for (int to = 0; to < 4; to++) begin
        if (gap_max[from][to] != 0) begin
          $display("largest gap %s to %s: %0d cycles", mar_mode_e'(from), mar_mode_e'(to),
                   gap_max[from][to]);
        end
      end
    end
    $display("largest gap before a single-step tile: %0d cycles", gap_single_max);
    $display("cycles %0d", cycle);
    $display(
        "PASS tb_mar_array dim %0d: %0d tiles (%0d FP8), %0d rows checked, drain_ready low %0d cycles",
        Dim, tiles.size(), mode_tiles[MODE_FP8], rows_checked, ready_low);
    $finish;
  end

endmodule
