module tb_mar_cell;
  import mar_pkg::*;

  parameter int unsigned SEED = 1;
  parameter int unsigned ADDS = 400000;
  parameter int unsigned CYCLES = 200000;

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

  localparam int unsigned IntLatency = 3;
  localparam int unsigned FpLatency = 6;
  localparam int unsigned HistDepth = FpLatency + 1;
  localparam logic [31:0] QuietNan = 32'h7fc0_0000;

  logic                     clk;
  logic                     rst_n;
  mar_operand_t             a_in;
  logic                     a_in_valid;
  logic                     a_in_first;
  logic                     a_in_last;
  logic                     a_in_acc;
  logic                     a_in_slot;
  mar_mode_e                a_in_mode;
  mar_operand_t             b_in;
  mar_operand_t             a_out;
  logic                     a_out_valid;
  logic                     a_out_first;
  logic                     a_out_last;
  logic                     a_out_acc;
  logic                     a_out_slot;
  mar_mode_e                a_out_mode;
  mar_operand_t             b_out;
  logic                     drain_shift;
  logic                     drain_slot;
  logic         [ACC_W-1:0] drain_in;
  logic         [ACC_W-1:0] drain_out;

  logic                     add_load;
  logic         [     31:0] add_x;
  logic         [     31:0] add_y;
  logic         [     31:0] add_sum;

  mar_cell u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .a_in       (a_in),
      .a_in_valid (a_in_valid),
      .a_in_first (a_in_first),
      .a_in_last  (a_in_last),
      .a_in_acc   (a_in_acc),
      .a_in_slot  (a_in_slot),
      .a_in_mode  (a_in_mode),
      .b_in       (b_in),
      .a_out      (a_out),
      .a_out_valid(a_out_valid),
      .a_out_first(a_out_first),
      .a_out_last (a_out_last),
      .a_out_acc  (a_out_acc),
      .a_out_slot (a_out_slot),
      .a_out_mode (a_out_mode),
      .b_out      (b_out),
      .drain_shift(drain_shift),
      .drain_slot (drain_slot),
      .drain_in   (drain_in),
      .drain_out  (drain_out)
  );

  mar_cell_fp_add u_add (
      .clk (clk),
      .load(add_load),
      .x   (add_x),
      .y   (add_y),
      .sum (add_sum)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  longint cycle;

  // FP32 adder against C float addition

  typedef enum int {
    CLASS_RANDOM,
    CLASS_ZERO,
    CLASS_SUBNORMAL,
    CLASS_INFINITY,
    CLASS_NAN,
    CLASS_HUGE,
    CLASS_TINY,
    CLASS_CANCEL,
    CLASS_NEIGHBOUR,
    CLASS_TIE,
    CLASS_COUNT
  } add_class_e;

  int unsigned add_checks;
  int unsigned add_subnormal_results;
  int unsigned add_overflows;
  int unsigned add_inf_cancel;
  int unsigned add_exact_zero;
  int unsigned add_ties;
  int unsigned add_nans;

  function automatic logic [31:0] fp_of(bit sign, int unsigned exponent, int unsigned fraction);
    return {sign, 8'(exponent), 23'(fraction)};
  endfunction

  function automatic logic [31:0] fp_any(add_class_e kind);
    bit sign;
    sign = 1'($urandom);
    case (kind)
      CLASS_ZERO:      return fp_of(sign, 0, 0);
      CLASS_SUBNORMAL: return fp_of(sign, 0, $urandom_range(1, (1 << 23) - 1));
      CLASS_INFINITY:  return fp_of(sign, 255, 0);
      CLASS_NAN:       return fp_of(sign, 255, $urandom_range(1, (1 << 23) - 1));
      CLASS_HUGE:      return fp_of(sign, $urandom_range(250, 254), $urandom);
      CLASS_TINY:      return fp_of(sign, $urandom_range(1, 3), $urandom);
      default:         return $urandom;
    endcase
  endfunction

  // second operand, often built from the first to reach the near path and rounding ties
  function automatic logic [31:0] fp_partner(logic [31:0] x, add_class_e kind, output bit tie);
    int unsigned exponent;
    logic [31:0] y;
    tie = 1'b0;
    exponent = int'(x[30:23]);
    case (kind)
      CLASS_CANCEL: begin
        y = {!x[31], x[30:0]};
        if ($urandom_range(1)) y[$urandom_range(0, 22)] ^= 1'b1;
        return y;
      end
      CLASS_NEIGHBOUR: begin
        y = fp_of(!x[31], exponent, $urandom);
        if (exponent > 0 && exponent < 255 && $urandom_range(1)) y[30:23] = 8'(exponent - 1);
        return y;
      end
      CLASS_TIE: begin
        // half of the last place of x, or half plus a low bit
        if (exponent < 26 || exponent > 254) return fp_any(CLASS_RANDOM);
        tie = 1'b1;
        return fp_of(
            $urandom_range(
                1
            ) ? x[31] : !x[31],
            exponent - 24,
            $urandom_range(
                1
            ) ? 0 : $urandom_range(
                1, 3)
        );
      end
      default: return fp_any(kind);
    endcase
  endfunction

  function automatic bit is_nan(logic [31:0] value);
    return value[30:23] == 8'hff && value[22:0] != '0;
  endfunction

  task automatic add_check(logic [31:0] x, logic [31:0] y, bit tie);
    logic [31:0] expected;
    expected = 32'(mar_fp32_add_ref(int'(x), int'(y)));
    if (add_sum !== expected) begin
      $fatal(1, "fp32 add %h + %h gave %h, expected %h", x, y, add_sum, expected);
    end
    add_checks++;
    if (expected[30:23] == '0 && expected[22:0] != '0) add_subnormal_results++;
    if (expected[30:0] == 31'h7f80_0000 && x[30:23] != 8'hff && y[30:23] != 8'hff) add_overflows++;
    if (expected == QuietNan && !is_nan(x) && !is_nan(y)) add_inf_cancel++;
    if (expected == '0 && x[30:0] != '0) add_exact_zero++;
    if (expected == QuietNan) add_nans++;
    if (tie) add_ties++;
  endtask

  task automatic run_adder();
    logic [31:0] directed_x[$];
    logic [31:0] directed_y[$];
    logic [31:0] x_prev;
    logic [31:0] y_prev;
    bit          tie_prev;
    bit          tie;
    bit          have_prev;

    // ties to even, overflow, inf - inf, subnormal results and signed zeros
    directed_x = '{
        32'h3f80_0000,
        32'h3f80_0001,
        32'h7f7f_ffff,
        32'h7f7f_ffff,
        32'h7f80_0000,
        32'h0080_0000,
        32'h8000_0000,
        32'h0000_0000,
        32'h4049_0fdb,
        32'h0000_0001,
        32'h7fa0_0000,
        32'h3f80_0000,
        32'h4b80_0000,
        32'h0040_0000
    };
    directed_y = '{
        32'h3380_0000,
        32'h3380_0000,
        32'h7f7f_ffff,
        32'h7380_0000,
        32'hff80_0000,
        32'h807f_ffff,
        32'h8000_0000,
        32'h8000_0000,
        32'hc049_0fdb,
        32'h8000_0002,
        32'h3f80_0000,
        32'hb380_0001,
        32'h3f80_0000,
        32'h0040_0000
    };
    have_prev = 1'b0;
    add_load = 1'b1;
    for (int n = 0; n < ADDS + directed_x.size() + 1; n++) begin
      @(negedge clk);
      if (have_prev) add_check(x_prev, y_prev, tie_prev);
      if (n < directed_x.size()) begin
        add_x = directed_x[n];
        add_y = directed_y[n];
        tie   = 1'b0;
      end else begin
        add_class_e kind;
        kind  = add_class_e'($urandom_range(0, CLASS_COUNT - 1));
        add_x = (kind >= CLASS_CANCEL) ? fp_any(add_class_e'($urandom_range(0, 6))) : fp_any(kind);
        add_y = fp_partner(add_x, add_class_e'($urandom_range(0, CLASS_COUNT - 1)), tie);
        if ($urandom_range(1)) {add_x, add_y} = {add_y, add_x};
      end
      x_prev    = add_x;
      y_prev    = add_y;
      tie_prev  = tie;
      have_prev = 1'b1;
      cycle++;
    end
    add_load = 1'b0;
    if (add_subnormal_results == 0 || add_overflows == 0 || add_inf_cancel == 0
        || add_exact_zero == 0 || add_ties == 0) begin
      $fatal(
          1,
          "adder stimulus too weak: %0d subnormal, %0d overflow, %0d inf-inf, %0d zero, %0d ties",
          add_subnormal_results, add_overflows, add_inf_cancel, add_exact_zero, add_ties);
    end
  endtask

  // whole cell: tiles of every mode through a step-level model

  class tile_c;
    mar_mode_e          mode;
    int unsigned        k;
    bit                 a_e5m2;
    bit                 b_e5m2;
    int                 a_val   [];
    int                 b_val   [];
    bit                 a_zero  [];
    bit                 b_zero  [];
    logic        [31:0] sum;
    bit                 special;

    function new(mar_mode_e tile_mode, int unsigned k_len, int unsigned zero_pct, int directed);
      mode = tile_mode;
      k = k_len;
      a_val = new[k];
      b_val = new[k];
      a_zero = new[k];
      b_zero = new[k];
      a_e5m2 = 1'($urandom);
      b_e5m2 = 1'($urandom);
      special = ($urandom_range(7) == 0);
      for (int s = 0; s < k; s++) begin
        a_val[s] = pick_a(zero_pct);
        b_val[s] = pick_b(zero_pct);
      end
      if (mode == MODE_FP8) shape(directed);
      for (int s = 0; s < k; s++) begin
        a_zero[s] = is_zero(a_val[s]);
        b_zero[s] = is_zero(b_val[s]);
      end
      sum = expected();
    endfunction

    function int pick_a(int unsigned zero_pct);
      if ($urandom_range(99) < zero_pct)
        return (mode == MODE_FP8) ? int'($urandom_range(1)) << 7 : 0;
      if (mode == MODE_FP8) return pick_fp8(a_e5m2);
      return int'($urandom_range(255));
    endfunction

    function int pick_b(int unsigned zero_pct);
      if ($urandom_range(99) < zero_pct)
        return (mode == MODE_FP8) ? int'($urandom_range(1)) << 7 : 0;
      if (mode == MODE_FP8) return pick_fp8(b_e5m2);
      if (mode == MODE_I8I4) return int'($urandom_range(15)) - 8;
      return int'($urandom_range(255));
    endfunction

    // NaN and infinity only in special tiles, so that most sums stay finite
    function int pick_fp8(bit e5m2);
      int value;
      do begin
        value = int'($urandom_range(255));
      end while (!special && is_special(
          value, e5m2
      ));
      return value;
    endfunction

    // directed FP8 cases, placed at the start of the tile
    function void shape(int directed);
      case (directed)
        1:
        if (k >= 2) begin  // cancellation, e = -o
          a_val[0] = 8'h5a;
          b_val[0] = 8'h33;
          a_val[1] = 8'h5a;
          b_val[1] = 8'hb3;
          a_e5m2   = 1'b0;
          b_e5m2   = 1'b0;
        end
        2:
        if (k >= 3) begin  // 2^24 + 1 + 2: ties to even on the fold
          a_e5m2   = 1'b1;
          b_e5m2   = 1'b1;
          a_val[0] = 8'h6c;
          b_val[0] = 8'h6c;
          a_val[1] = 8'h3c;
          b_val[1] = 8'h3c;
          a_val[2] = 8'h40;
          b_val[2] = 8'h3c;
          for (int s = 3; s < k; s++) b_val[s] = 8'h00;
        end
        3:
        if (k >= 2) begin  // inf - inf
          a_e5m2   = 1'b1;
          b_e5m2   = 1'b1;
          a_val[0] = 8'h7c;
          b_val[0] = 8'h3c;
          a_val[1] = 8'hfc;
          b_val[1] = 8'h3c;
        end
        4: begin  // 0 x inf
          a_e5m2   = 1'b1;
          b_e5m2   = 1'b1;
          a_val[0] = 8'h80;
          b_val[0] = 8'h7c;
        end
        5: begin  // E4M3 NaN against E5M2 infinity
          a_e5m2   = 1'b0;
          b_e5m2   = 1'b1;
          a_val[0] = 8'h7f;
          b_val[0] = 8'hfc;
        end
        6: begin  // the largest products of both formats
          for (int s = 0; s < k; s++) begin
            a_val[s] = a_e5m2 ? 8'h7b : 8'h7e;
            b_val[s] = (b_e5m2 ? 8'h7b : 8'h7e) | (s % 3 == 0 ? 8'h80 : 8'h00);
          end
        end
        default: ;
      endcase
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
      if (mode == MODE_I4I4) return nibble(a) * nibble(b) + nibble(a >> 4) * nibble(b >> 4);
      if (mode == MODE_I8I4) return (a >= 128 ? a - 256 : a) * b;
      return (a >= 128 ? a - 256 : a) * (b >= 128 ? b - 256 : b);
    endfunction

    function bit product_zero(int s);
      if (mode != MODE_FP8) return a_zero[s] || b_zero[s];
      return (a_zero[s] && !is_special(
          b_val[s], b_e5m2
      )) || (b_zero[s] && !is_special(
          a_val[s], a_e5m2
      ));
    endfunction

    // chunk order of the specification: e over even k, o over odd k, s = e + o
    function logic [31:0] expected();
      if (mode == MODE_FP8) begin
        logic [31:0] even;
        logic [31:0] odd;
        even = '0;
        odd  = '0;
        for (int s = 0; s < k; s++) begin
          int product;
          if (product_zero(s)) continue;
          product = mar_fp8_product(a_val[s], int'(a_e5m2), b_val[s], int'(b_e5m2));
          if (s % 2 == 0) even = 32'(mar_fp32_add_ref(int'(even), product));
          else odd = 32'(mar_fp32_add_ref(int'(odd), product));
        end
        return 32'(mar_fp32_add_ref(int'(even), int'(odd)));
      end else begin
        int total;
        total = 0;
        for (int s = 0; s < k; s++) if (!product_zero(s)) total += mac(a_val[s], b_val[s]);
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
      for (int bit_index = 0; bit_index < 3; bit_index++)
      if ((fraction >> bit_index) & 1) lead = bit_index;
      decoded.sig = 4'(fraction << (3 - lead));
      decoded.exp = 6'(lead - (e5m2 ? 16 : 9));
    end
    return OPD_W'(decoded);
  endfunction

  function automatic mar_operand_t operand(mar_mode_e mode, int value, bit zero, bit e5m2);
    mar_operand_t opd;
    opd.zero = zero;
    if (zero) opd.data = OPD_W'($urandom);
    else if (mode == MODE_FP8) opd.data = fp8_decode(value, e5m2);
    else opd.data = OPD_W'(value & 8'hff) | (OPD_W'($urandom) & ~OPD_W'(8'hff));
    return opd;
  endfunction

  // one record per driven cycle, newest first
  typedef struct {
    bit valid;
    bit fp;
    bit last;
    bit acc;
    bit acc_first;
    bit zero;
  } step_t;

  typedef struct {
    longint edge_index;
    bit slot;
    logic [31:0] value;
  } capture_t;

  tile_c                    tiles            [        $];
  capture_t                 captures         [        $];
  step_t                    hist             [HistDepth];
  tile_c                    tile;
  int unsigned              step;
  bit                       parity;
  bit                       tile_slot;
  int unsigned              fp_gap;
  int unsigned              bubble_pct;
  int unsigned              zero_pct;
  longint                   edge_index;

  // forwarded operands and the drain register as seen after the last edge
  mar_operand_t             model_a;
  bit                       model_a_known;
  mar_operand_t             model_b;
  bit                       model_b_known;
  bit                       model_valid;
  bit                       model_first;
  bit                       model_last;
  bit                       model_acc;
  bit                       model_slot;
  mar_mode_e                model_mode;
  logic         [     31:0] model_drain      [        2];
  bit                       model_drain_known[        2];

  // hold expectations for the registers the zero flags gate
  logic         [OPD_W-1:0] mul_a_prev;
  logic         [OPD_W-1:0] mul_b_prev;
  logic         [     15:0] product_prev;
  logic         [     31:0] acc_prev         [        2];
  bit                       mul_hold;
  bit                       product_hold;
  bit                       acc_hold         [        2];

  int unsigned              tiles_checked;
  int unsigned              tiles_by_mode    [        4];
  int unsigned              zero_firsts;
  int unsigned              held_loads;
  int unsigned              shifts;
  int unsigned              fp_nan_sums;
  int unsigned              fp_zero_sums;

  function automatic int unsigned capture_latency(mar_mode_e mode);
    return (mode == MODE_FP8) ? FpLatency : IntLatency;
  endfunction

  function automatic bit capture_pending(bit slot);
    foreach (captures[n]) if (captures[n].slot == slot) return 1'b1;
    return 1'b0;
  endfunction

  task automatic new_tile();
    mar_mode_e   mode;
    int unsigned k;
    int          directed;
    mode = mar_mode_e'($urandom_range(3));
    if ($urandom_range(1)) mode = MODE_FP8;
    k = $urandom_range(1, $urandom_range(1) ? 3 : 40);
    directed = (mode == MODE_FP8 && $urandom_range(2) == 0) ? $urandom_range(1, 6) : 0;
    if ($urandom_range(9) == 0) zero_pct = $urandom_range(2) * 40;
    tile = new(mode, k, zero_pct, directed);
    if ($urandom_range(5) == 0) begin
      tile.a_val[0]  = 0;
      tile.a_zero[0] = 1'b1;
      tile.sum       = tile.expected();
    end
    tiles_by_mode[mode]++;
    tile_slot = !tile_slot;
    step = 0;
  endtask

  task automatic check_outputs();
    if (a_out.zero !== model_a.zero || a_out_valid !== model_valid) begin
      $fatal(1, "cycle %0d: a flags %b/%b, expected %b/%b", cycle, a_out.zero, a_out_valid,
             model_a.zero, model_valid);
    end
    if (model_valid && (a_out_first !== model_first || a_out_last !== model_last
        || a_out_acc !== model_acc || a_out_slot !== model_slot
        || a_out_mode !== model_mode)) begin
      $fatal(1, "cycle %0d: a tags wrong", cycle);
    end
    if (model_a_known && a_out.data !== model_a.data) begin
      $fatal(1, "cycle %0d: a data %h, expected %h", cycle, a_out.data, model_a.data);
    end
    if (b_out.zero !== model_b.zero) $fatal(1, "cycle %0d: b zero flag wrong", cycle);
    if (model_b_known && b_out.data !== model_b.data) begin
      $fatal(1, "cycle %0d: b data %h, expected %h", cycle, b_out.data, model_b.data);
    end
    if (model_drain_known[drain_slot] && drain_out !== model_drain[drain_slot]) begin
      $fatal(1, "cycle %0d: drain register %0d is %h, expected %h", cycle, drain_slot, drain_out,
             model_drain[drain_slot]);
    end
    if (mul_hold && (u_dut.mul_a_q !== mul_a_prev || u_dut.mul_b_q !== mul_b_prev)) begin
      $fatal(1, "cycle %0d: multiplier inputs moved on a zero product", cycle);
    end
    if (product_hold && u_dut.product_q !== product_prev) begin
      $fatal(1, "cycle %0d: product register moved on a zero product", cycle);
    end
    for (int x = 0; x < 2; x++) begin
      if (acc_hold[x] && u_dut.acc_q[x] !== acc_prev[x]) begin
        $fatal(1, "cycle %0d: accumulator %0d moved without a write", cycle, x);
      end
    end
  endtask

  task automatic drive_idle();
    a_in        = mar_operand_t'($urandom);
    b_in        = mar_operand_t'($urandom);
    a_in_valid  = 1'b0;
    a_in_first  = 1'($urandom);
    a_in_last   = 1'($urandom);
    a_in_acc    = 1'($urandom);
    a_in_slot   = 1'($urandom);
    drain_slot  = 1'($urandom);
    a_in_mode   = mar_mode_e'($urandom_range(3));
    drain_shift = 1'b0;
    drain_in    = $urandom;
  endtask

  task automatic drive();
    step_t record;
    bit    issue;
    record = '{default: 0};
    drive_idle();

    if (tile == null && fp_gap == 0 && $urandom_range(7) != 0) new_tile();
    issue = (tile != null) && (fp_gap == 0) && ($urandom_range(99) >= bubble_pct);

    // the last step waits until the previous sum has reached the same drain register
    if (issue && step == tile.k - 1 && capture_pending(tile_slot)) issue = 1'b0;
    if (fp_gap != 0) fp_gap--;

    if (issue) begin
      bit fp;
      fp               = (tile.mode == MODE_FP8);
      a_in             = operand(tile.mode, tile.a_val[step], tile.a_zero[step], tile.a_e5m2);
      b_in             = operand(tile.mode, tile.b_val[step], tile.b_zero[step], tile.b_e5m2);
      a_in_valid       = 1'b1;
      a_in_first       = (step == 0);
      a_in_last        = (step == tile.k - 1);
      a_in_mode        = tile.mode;
      parity           = fp && step != 0 && !parity;
      a_in_acc         = parity;
      a_in_slot        = tile_slot;
      record.valid     = 1'b1;
      record.fp        = fp;
      record.last      = a_in_last;
      record.acc       = parity;
      record.acc_first = (step == 0) || (fp && step == 1);
      record.zero      = tile.product_zero(step);
      if (record.acc_first && record.zero) zero_firsts++;
      if (record.zero) held_loads++;
      step++;
      if (step == tile.k) begin
        captures.push_back('{edge_index + capture_latency(tile.mode) - 1, tile_slot, tile.sum});
        if (fp) begin
          fp_gap = 2;
          if (tile.sum == QuietNan) fp_nan_sums++;
          if (tile.sum == '0) fp_zero_sums++;
        end
        tile = null;
      end
    end

    // shifts never meet a sum on its way to the same drain register
    if (!capture_pending(drain_slot) && $urandom_range(3) == 0) drain_shift = 1'b1;

    for (int d = HistDepth - 1; d > 0; d--) hist[d] = hist[d-1];
    hist[0] = record;
  endtask

  // the edge that follows the inputs just driven
  task automatic update_model();
    step_t m_step;
    step_t p_step;
    step_t s_step;

    for (int n = captures.size() - 1; n >= 0; n--) begin
      if (captures[n].edge_index == edge_index) begin
        model_drain[captures[n].slot] = captures[n].value;
        model_drain_known[captures[n].slot] = 1'b1;
        captures.delete(n);
        tiles_checked++;
      end
    end
    if (drain_shift) begin
      model_drain[drain_slot] = drain_in;
      model_drain_known[drain_slot] = 1'b1;
      shifts++;
    end

    m_step       = hist[1];
    p_step       = hist[2];
    s_step       = hist[3];
    mul_a_prev   = u_dut.mul_a_q;
    mul_b_prev   = u_dut.mul_b_q;
    product_prev = u_dut.product_q;
    acc_prev[0]  = u_dut.acc_q[0];
    acc_prev[1]  = u_dut.acc_q[1];
    mul_hold     = !(hist[0].valid && !hist[0].zero);
    product_hold = !(m_step.valid && !m_step.zero);
    for (int x = 0; x < 2; x++) begin
      acc_hold[x] = !(p_step.valid && !p_step.fp && !p_step.last && x == 0
          && (p_step.acc_first || !p_step.zero))
          && !(s_step.valid && s_step.fp && s_step.acc == 1'(x) && (s_step.acc_first || !s_step.zero));
    end

    model_a.zero = a_in.zero;
    if (!a_in.zero) begin
      model_a.data  = a_in.data;
      model_a_known = 1'b1;
    end
    model_b.zero = b_in.zero;
    if (!b_in.zero) begin
      model_b.data  = b_in.data;
      model_b_known = 1'b1;
    end
    model_valid = a_in_valid;
    model_first = a_in_first;
    model_last  = a_in_last;
    model_acc   = a_in_acc;
    model_slot  = a_in_slot;
    model_mode  = a_in_mode;
    edge_index++;
  endtask

  task automatic reset_model();
    model_a.zero = 1'b1;
    model_b.zero = 1'b1;
    model_valid = 1'b0;
    model_first = 1'b0;
    model_last = 1'b0;
    model_acc = 1'b0;
    model_mode = MODE_I8I8;
    mul_hold = 1'b0;
    product_hold = 1'b0;
    acc_hold = '{1'b0, 1'b0};
    for (int d = 0; d < HistDepth; d++) hist[d] = '{default: 0};
    captures.delete();
    tile   = null;
    parity = 1'b0;
    fp_gap = 0;
  endtask

  task automatic run_cell();
    drive_idle();
    model_a_known = 1'b0;
    model_b_known = 1'b0;
    model_drain_known = '{1'b0, 1'b0};
    zero_pct = 40;
    bubble_pct = 0;
    reset_model();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    drive_idle();
    update_model();

    for (int n = 0; n < CYCLES; n++) begin
      @(negedge clk);
      check_outputs();
      cycle++;

      // a reset in mid-traffic clears the pipeline but not the data registers
      if (n == CYCLES / 2) begin
        rst_n = 1'b0;
        reset_model();
        drive_idle();
        update_model();
        reset_model();
        @(negedge clk);
        check_outputs();
        rst_n = 1'b1;
      end
      if (n % 5000 == 0) bubble_pct = $urandom_range(1) * 30;
      drive();
      update_model();
    end
  endtask

  initial begin
    int unsigned seed_value;
    int          env;
    seed_value = SEED;
    void'($urandom(seed_value));
    env = mar_fp_env_check();
    if (env != 0) $fatal(1, "C float environment is not IEEE round to nearest (check %0d)", env);

    // the cell stays in reset while the adder runs alone
    rst_n = 1'b0;
    add_load = 1'b0;
    drive_idle();
    run_adder();
    run_cell();

    if (tiles_checked < 1000 || tiles_by_mode[MODE_FP8] == 0 || tiles_by_mode[MODE_I4I4] == 0
        || tiles_by_mode[MODE_I8I4] == 0 || zero_firsts == 0 || shifts == 0 || held_loads == 0
        || fp_nan_sums == 0 || fp_zero_sums == 0) begin
      $fatal(1, "cell stimulus too weak: %0d tiles, %0d zero first k, %0d shifts, %0d NaN sums",
             tiles_checked, zero_firsts, shifts, fp_nan_sums);
    end
    $display("cycles %0d", cycle);
    $display(
        "PASS tb_mar_cell: %0d adds (%0d subnormal, %0d overflow, %0d inf-inf, %0d ties), %0d tiles (%0d INT8, %0d INT8xINT4, %0d INT4, %0d FP8, %0d NaN, %0d zero), %0d zero first k, %0d shifts",
        add_checks, add_subnormal_results, add_overflows, add_inf_cancel, add_ties, tiles_checked,
        tiles_by_mode[MODE_I8I8], tiles_by_mode[MODE_I8I4], tiles_by_mode[MODE_I4I4],
        tiles_by_mode[MODE_FP8], fp_nan_sums, fp_zero_sums, zero_firsts, shifts);
    $finish;
  end

endmodule
