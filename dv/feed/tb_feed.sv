module tb_feed;
  import mar_pkg::*;

`ifdef FEED_SMALL
  localparam mar_cfg_t Cfg = MAR_CFG_SMALL;
`else
  localparam mar_cfg_t Cfg = MAR_CFG_FULL;
`endif
  localparam int Dim = Cfg.ARRAY_DIM;
  localparam int Lines = 1 << SPAD_LINE_W;
  localparam int FeedPorts = 4;
  localparam int KBlock = LINE_BYTES;
  localparam int Ring = 128;
  localparam int Watchdog = 4000;
  localparam int PairTileLoss = 0;
  localparam int MaxUnstarted = 7;

  typedef enum int {
    GEN_RANDOM,
    GEN_STREAM,
    GEN_PAIRS,
    GEN_SWEEP,
    GEN_CREDIT,
    GEN_FLUSH,
    GEN_DEPTH
  } gen_e;

  // where a flush lands
  typedef enum int {
    FLUSH_BEFORE_START,
    FLUSH_WITH_TILE,
    FLUSH_MID_TILE,
    FLUSH_LAST_KSTEP,
    FLUSH_CREDIT_WAIT,
    FLUSH_QUEUES_FULL,
    FLUSH_ANY_TIME,
    FLUSH_KINDS
  } flush_kind_e;

  // coverage bins that every run must reach
  typedef enum int {
    COV_E4M3_NAN,
    COV_E5M2_INF,
    COV_E5M2_NAN,
    COV_E4M3_SUBNORMAL,
    COV_E5M2_SUBNORMAL,
    COV_PLUS_ZERO,
    COV_MINUS_ZERO,
    COV_ODD_K_PAIR_KMAJOR,
    COV_ODD_K_PAIR_DIRECT,
    COV_ODD_COUNT_DIRECT_INT4,
    COV_HALF,
    COV_QUARTER,
    COV_MIXED_FP8,
    COV_INTERLEAVED,
    COV_INTERLEAVED_PAIR,
    COV_BINS
  } cov_e;

  typedef enum int {
    DRAIN_LATE,
    DRAIN_EARLY,
    DRAIN_HOLD
  } drain_e;

  // expected k-step from the element values: a byte, an INT4 in bits [3:0], or a pair of INT4
  // with even k in bits [3:0]; edge marks a row or column at or above the valid count
  typedef struct packed {
    logic [Dim-1:0][7:0] a;
    logic [Dim-1:0]      a_edge;
    logic [Dim-1:0][7:0] b;
    logic [Dim-1:0]      b_edge;
    logic                first;
    logic                last;
    mar_shape_e          shape;
    mar_mode_e           mode;
    mar_fmt_e            fmt_a;
    mar_fmt_e            fmt_b;
    logic [TAG_W-1:0]    tag;
    logic [31:0]         idx;
  } kstep_t;

  class tile_c;
    mar_tile_cmd_t cmd;
    int            idx;
    longint        reads[2];
    int            lines[$];
  endclass

  // elements of one operand of a tile, row or column i and k
  class operand_c;
    logic [7:0] elem[Dim][];
  endclass

  logic                                             clk = 1'b0;
  logic                                             rst_n = 1'b1;

  logic                                             tile_valid;
  logic                                             tile_ready;
  mar_tile_cmd_t                                    tile;
  logic                                             done_valid;
  logic          [      TAG_W-1:0]                  done_tag;
  logic          [  FeedPorts-1:0]                  spad_req_valid;
  logic          [  FeedPorts-1:0]                  spad_req_ready;
  mar_spad_req_t                                    spad_req       [FeedPorts];
  logic          [  FeedPorts-1:0]                  spad_rsp_valid;
  mar_spad_rsp_t                                    spad_rsp       [FeedPorts];
  mar_mode_e     [        Dim-1:0]                  a_mode;
  mar_operand_t  [        Dim-1:0]                  a_opd;
  logic          [        Dim-1:0]                  a_valid;
  logic          [        Dim-1:0]                  a_first;
  logic          [        Dim-1:0]                  a_last;
  mar_operand_t  [        Dim-1:0]                  b_opd;
  logic          [        Dim-1:0]                  b_valid;
  logic                                             drain_done;
  logic                                             flush_req;
  logic                                             flush_done;
  logic          [FLUSH_CNT_W-1:0]                  flush_dropped;
  logic          [      QUADS-1:0][FLUSH_CNT_W-1:0] flush_quads;
  logic          [      QUADS-1:0]                  tile_quads;
  logic          [      QUADS-1:0]                  drain_quads;
  logic                                             start_valid;
  logic          [      TAG_W-1:0]                  start_tag;
  logic                                             kstep;
  logic                                             busy;

  always #1 clk = ~clk;

  mar_feed #(
      .CFG       (Cfg),
      .spad_req_t(mar_spad_req_t),
      .spad_rsp_t(mar_spad_rsp_t)
  ) dut (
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
      .flush_quads   (flush_quads),
      .start_valid   (start_valid),
      .start_tag     (start_tag),
      .tile_quads    (tile_quads),
      .drain_quads   (drain_quads),
      .kstep         (kstep),
      .busy          (busy)
  );

  // scratchpad contents, lower half A and upper half B
  logic [7:0] mem[2][Lines][LINE_BYTES];

  // knobs
  gen_e gen_mode = GEN_RANDOM;
  drain_e drain_mode = DRAIN_LATE;
  int refuse_pct = 0;
  int gap_pct = 0;
  int to_send = 0;
  int sweep_k_len = 0;
  int depth_drawn = 0;
  bit sweep_kmajor = 1'b0;
  int tile_count = 0;
  int stream_changes = 0;
  mar_mode_e last_mode = MODE_I8I8;
  mar_shape_e last_shape = SHAPE_FULL;
  int cov[COV_BINS];
  int mode_layouts[4][2][2];

  // scoreboard state
  kstep_t exp_q[$];
  tile_c done_q[$];
  int drain_due[$];
  int cyc = Ring;
  int errors = 0;
  int next_tag = 0;
  int line_ptr[2] = '{0, 0};
  longint reads_exp[2] = '{0, 0};
  longint reads_seen[2] = '{0, 0};
  int starts = 0;
  int drains = 0;
  int last_drain = 0;
  int drain_hist[8];
  int start_cycle[$];
  int ends = 0;
  int end_cycle[$];
  int fold_left = 0;
  longint ksteps_total = 0;
  int last_progress = 0;
  int tiles_done = 0;

  // spad model
  logic [FeedPorts-1:0] ready_q = '0;
  int refuse_left[FeedPorts];
  logic [FeedPorts-1:0] stage1_valid = '0;
  logic [FeedPorts-1:0] stage2_valid = '0;
  logic [FeedPorts-1:0][LINE_W-1:0] stage1_data;
  logic [FeedPorts-1:0][LINE_W-1:0] stage2_data;
  logic [FeedPorts-1:0] held = '0;
  mar_spad_addr_t held_addr[FeedPorts];

  // de-skew store, indexed by the cycle a k-step entered row 0
  logic entry[Ring];
  mar_shape_e entry_shape[Ring];
  int in_flight = 0;
  mar_operand_t seen_a[Ring][Dim];
  mar_mode_e seen_mode[Ring][Dim];
  mar_operand_t seen_b[Ring][Dim];
  logic seen_first[Ring][Dim];
  logic seen_last[Ring][Dim];

  // stream measurement
  bit measuring = 1'b0;
  int meas_first = -1;
  int meas_last = -1;
  longint meas_ksteps = 0;
  int meas_folds = 0;
  int meas_fold_last = -1;

  int gap_left = 0;

  // flush model, with tiles numbered in the order they were drawn
  int force_mode = -1;
  int gen_total = 0;
  int accept_total = 0;
  int start_total = 0;
  bit flush_prev = 1'b0;
  bit flush_open = 1'b0;
  int flush_rise = -1;
  int flush_count = 0;
  int flush_late = 0;
  int dropped_total = 0;
  int dropped_hist[8];
  int flush_kinds[FLUSH_KINDS];
  int flush_started_mid = 0;
  int last_end_row0 = -1;
  bit start_prev = 1'b0;
  bit withdraw = 1'b0;
  int withdrawn = 0;
  logic [TAG_W-1:0] start_prev_tag = '0;
  int flush_wait_min = 1 << 30;
  int flush_wait_max = 0;
  longint flush_wait_sum = 0;

  // Tags carry the sequencer instance of the job. A new job takes the next instance once every
  // accepted tile has started, as the pool hands the feed to another instance.
  mar_seq_inst_t front_inst = '0;
  bit new_job = 1'b0;
  int inst_changes = 0;
  int flush_kept_other = 0;

  // quadrant reports: tiles accepted and not yet drained or dropped, and tiles waiting to drain
  int quad_tiles[QUADS];
  logic [QUADS-1:0] ended_quads[$];
  mar_seq_inst_t live_inst[$];
  int quad_drops = 0;

  assign spad_req_ready = ready_q;
  assign spad_rsp_valid = stage2_valid;
  for (genvar p = 0; p < FeedPorts; p++) begin : g_rsp
    assign spad_rsp[p].rdata = stage2_data[p];
  end

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cyc, msg);
  endfunction

  function automatic logic [7:0] rand_byte();
    return ($urandom_range(3, 0) == 0) ? 8'h00 : 8'($urandom);
  endfunction

  function automatic int pick_edge(int low, int mid, int high);
    case ($urandom_range(
        2, 0
    ))
      0: return low;
      1: return mid;
      default: return high;
    endcase
  endfunction

  function automatic int pick_k();
    case ($urandom_range(
        11, 0
    ))
      0: return 1;
      1: return 2;
      2: return 31;
      3: return 32;
      4: return 33;
      5: return 63;
      6: return 64;
      7: return 65;
      8: return 96;
      9: return 97;
      10: return 127;
      default: return 129;
    endcase
  endfunction

  function automatic logic [7:0] rand_element(mar_fmt_e fmt);
    logic [7:0] v;
    v = 8'($urandom);
    case (fmt)
      FMT_INT8: if ($urandom_range(3, 0) == 0) v = 8'h00;
      FMT_INT4: begin
        v[7:4] = 4'h0;
        if ($urandom_range(3, 0) == 0) v[3:0] = 4'h0;
      end
      default: begin
        case ($urandom_range(
            15, 0
        ))
          0: v = 8'h00;
          1: v = 8'h80;
          2: v[6:0] = (fmt == FMT_E4M3) ? 7'h7f : 7'h7c;
          3: v[6:0] = (fmt == FMT_E4M3) ? 7'h7f : 7'(8'h7c + $urandom_range(3, 1));
          4, 5: v[6:3] = 4'h0;
          default: ;
        endcase
      end
    endcase
    return v;
  endfunction

  function automatic void pick_mode(output mar_mode_e mode, output mar_fmt_e fmt[2]);
    mar_fmt_e fp8[2] = '{FMT_E4M3, FMT_E5M2};
    case ($urandom_range(
        3, 0
    ))
      0: begin
        mode = MODE_I8I8;
        fmt  = '{FMT_INT8, FMT_INT8};
      end
      1: begin
        mode = MODE_I8I4;
        fmt  = '{FMT_INT8, FMT_INT4};
      end
      2: begin
        mode = MODE_I4I4;
        fmt  = '{FMT_INT4, FMT_INT4};
      end
      default: begin
        mode = MODE_FP8;
        fmt  = '{fp8[$urandom_range(1, 0)], fp8[$urandom_range(1, 0)]};
      end
    endcase
  endfunction

  // stored byte j of row or line r, with a random pad nibble after an odd count of INT4
  function automatic logic [7:0] stored_byte(operand_c opd, bit nibble, bit kmajor, int r, int j,
                                             int elements);
    logic [7:0] v;
    if (!nibble) return kmajor ? opd.elem[r][j] : opd.elem[j][r];
    v = 8'($urandom);
    if (kmajor) begin
      v[3:0] = opd.elem[r][2*j][3:0];
      if (2 * j + 1 < elements) v[7:4] = opd.elem[r][2*j+1][3:0];
    end else begin
      v[3:0] = opd.elem[2*j][r][3:0];
      if (2 * j + 1 < elements) v[7:4] = opd.elem[2*j+1][r][3:0];
    end
    return v;
  endfunction

  // tile generation, placement as the DMA copies stored rows into whole lines, and the expected
  // k-steps
  function automatic tile_c gen_tile();
    tile_c      t = new();
    operand_c   opd       [2];
    mar_mode_e  mode;
    mar_fmt_e   fmt       [2];
    int         k_len;
    int         steps;
    int         m_valid;
    int         n_valid;
    bit         kmajor    [2];
    bit         nibble    [2];
    bit         pair;
    int         count     [2];
    int         base      [2];
    int         row_lines [2];
    int         row_bytes;
    int         span;
    int         region;
    int         lanes;
    mar_shape_e shape;

    pick_mode(mode, fmt);
    if (gen_mode == GEN_FLUSH && force_mode >= 0) begin
      mode = mar_mode_e'(force_mode);
      case (mode)
        MODE_I8I8: fmt = '{FMT_INT8, FMT_INT8};
        MODE_I8I4: fmt = '{FMT_INT8, FMT_INT4};
        MODE_I4I4: fmt = '{FMT_INT4, FMT_INT4};
        default: begin
          fmt[0] = $urandom_range(1, 0) ? FMT_E5M2 : FMT_E4M3;
          fmt[1] = $urandom_range(1, 0) ? FMT_E5M2 : FMT_E4M3;
        end
      endcase
    end
    if (gen_mode == GEN_SWEEP || gen_mode == GEN_CREDIT) begin
      mode = MODE_I8I8;
      fmt  = '{FMT_INT8, FMT_INT8};
    end
    if (gen_mode == GEN_PAIRS) begin
      mode = MODE_I4I4;
      fmt  = '{FMT_INT4, FMT_INT4};
    end
    pair = mode == MODE_I4I4;

    case (gen_mode)
      GEN_STREAM, GEN_PAIRS: begin
        steps = KBlock * $urandom_range(4, 1);
        if ($urandom_range(1, 0) == 1) steps += $urandom_range(KBlock - 1, 1);
        k_len = pair ? 2 * steps - int'($urandom_range(1, 0)) : steps;
      end
      GEN_SWEEP:  k_len = sweep_k_len;
      GEN_CREDIT: k_len = 40;
      GEN_DEPTH: begin
        // two tiles take both credits, so the single k-step of the third waits for one, and every
        // later tile fits in one block
        if (depth_drawn < 2) k_len = $urandom_range(80, 1);
        else if (depth_drawn == 2) k_len = pair ? $urandom_range(2, 1) : 1;
        else k_len = $urandom_range(pair ? 2 * KBlock : KBlock, 1);
        depth_drawn++;
      end
      default: begin
        if ($urandom_range(1, 0) == 1) k_len = pick_k();
        else k_len = $urandom_range(200, 1);
      end
    endcase
    steps = pair ? (k_len + 1) / 2 : k_len;

    shape = SHAPE_FULL;
    if (gen_mode inside {GEN_RANDOM, GEN_STREAM, GEN_FLUSH, GEN_DEPTH}) begin
      case ($urandom_range(
          9, 0
      ))
        0: shape = SHAPE_HALF;
        1: shape = SHAPE_QUARTER;
        default: shape = SHAPE_FULL;
      endcase
    end
    lanes = (shape == SHAPE_FULL) ? Dim : Dim / 2;
    m_valid = ($urandom_range(1, 0) == 1) ? pick_edge(1, lanes - 1, lanes) :
        $urandom_range(lanes, 1);
    lanes = (shape == SHAPE_QUARTER) ? Dim / 2 : Dim;
    n_valid = ($urandom_range(1, 0) == 1) ? pick_edge(1, lanes - 1, lanes) :
        $urandom_range(lanes, 1);
    if (gen_mode == GEN_SWEEP) begin
      m_valid = Dim;
      n_valid = Dim;
    end
    count[0] = m_valid;
    count[1] = n_valid;

    for (int o = 0; o < 2; o++) begin
      opd[o] = new();
      nibble[o] = fmt[o] == FMT_INT4;
      kmajor[o] = (gen_mode == GEN_SWEEP) ? sweep_kmajor : 1'($urandom_range(1, 0));
      if (gen_mode == GEN_STREAM && pair) kmajor[o] = 1'b1;
      if (gen_mode == GEN_PAIRS) kmajor[o] = 1'b0;
      for (int i = 0; i < Dim; i++) begin
        opd[o].elem[i] = new[k_len];
        foreach (opd[o].elem[i][k]) opd[o].elem[i][k] = rand_element(fmt[o]);
      end

      // a stored row is a row of A or B over K (k-major) or a k row over the tile
      if (kmajor[o]) begin
        row_bytes = nibble[o] ? (k_len + 1) / 2 : k_len;
        span = (row_bytes + LINE_BYTES - 1) / LINE_BYTES;
        row_lines[o] = span + $urandom_range(2, 0);
        region = count[o] * row_lines[o];
      end else begin
        // k rows one line apart, or interleaved with other strips of a panel
        row_bytes = nibble[o] ? (count[o] + 1) / 2 : count[o];
        row_lines[o] = ($urandom_range(2, 0) == 0) ? $urandom_range(9, 2) : 1;
        region = k_len * row_lines[o];
        if (row_lines[o] > 1) cov[pair ? COV_INTERLEAVED_PAIR : COV_INTERLEAVED]++;
      end
      base[o] = (line_ptr[o] + $urandom_range(3, 0)) % Lines;
      line_ptr[o] = (base[o] + region) % Lines;
      for (int l = 0; l < region; l++) begin
        for (int b = 0; b < LINE_BYTES; b++) mem[o][(base[o]+l)%Lines][b] = 8'($urandom);
      end
      for (int r = 0; r < (kmajor[o] ? count[o] : k_len); r++) begin
        for (int j = 0; j < row_bytes; j++) begin
          int line;
          line = (base[o] + r * row_lines[o] + j / LINE_BYTES) % Lines;
          mem[o][line][j%LINE_BYTES] =
              stored_byte(opd[o], nibble[o], kmajor[o], r, j, kmajor[o] ? k_len : count[o]);
        end
      end

      // every line that holds elements of the tile, and the reads that the layout needs
      if (kmajor[o]) begin
        for (int i = 0; i < count[o]; i++) begin
          for (int l = 0; l < span; l++) begin
            t.lines.push_back(o * Lines + (base[o] + i * row_lines[o] + l) % Lines);
          end
        end
        t.reads[o] = count[o] * ((k_len + (pair ? 2 : 1) * KBlock - 1) / ((pair ? 2 : 1) * KBlock));
      end else begin
        for (int k = 0; k < k_len; k++) begin
          t.lines.push_back(o * Lines + (base[o] + k * row_lines[o]) % Lines);
        end
        t.reads[o] = k_len;
      end
      reads_exp[o] += t.reads[o];
      if (nibble[o] && !kmajor[o] && count[o] % 2 == 1) cov[COV_ODD_COUNT_DIRECT_INT4]++;
    end

    if (pair && k_len % 2 == 1) begin
      if (kmajor[0] || kmajor[1]) cov[COV_ODD_K_PAIR_KMAJOR]++;
      if (!kmajor[0] || !kmajor[1]) cov[COV_ODD_K_PAIR_DIRECT]++;
    end
    if (shape == SHAPE_HALF) cov[COV_HALF]++;
    if (shape == SHAPE_QUARTER) cov[COV_QUARTER]++;
    if (mode == MODE_FP8 && fmt[0] != fmt[1]) cov[COV_MIXED_FP8]++;
    mode_layouts[mode][kmajor[0]][kmajor[1]]++;
    if (gen_mode == GEN_STREAM && (mode != last_mode || shape != last_shape)) stream_changes++;
    last_mode         = mode;
    last_shape        = shape;

    t.cmd             = '0;
    t.cmd.a_base.half = 1'b0;
    t.cmd.a_base.line = SPAD_LINE_W'(base[0]);
    t.cmd.a_kmajor    = kmajor[0];
    t.cmd.a_row_lines = SPAD_LINE_W'(row_lines[0]);
    t.cmd.b_base.half = 1'b1;
    t.cmd.b_base.line = SPAD_LINE_W'(base[1]);
    t.cmd.b_kmajor    = kmajor[1];
    t.cmd.b_row_lines = SPAD_LINE_W'(row_lines[1]);
    t.cmd.k_len       = DIM_W'(k_len);
    t.cmd.m_valid     = TILE_CNT_W'(m_valid);
    t.cmd.n_valid     = TILE_CNT_W'(n_valid);
    t.cmd.mode        = mode;
    t.cmd.fmt_a       = fmt[0];
    t.cmd.fmt_b       = fmt[1];
    t.cmd.shape       = shape;
    if (new_job && accept_total == start_total) begin
      front_inst = (front_inst == mar_seq_inst_t'(2)) ? '0 : front_inst + 1'b1;
      new_job = 1'b0;
      inst_changes++;
    end
    t.cmd.tag = {front_inst, (SEQ_INST_LSB)'(next_tag)};
    t.idx     = gen_total;
    next_tag++;
    gen_total++;
    tile_count++;

    for (int s = 0; s < steps; s++) begin
      kstep_t e;
      e = '0;
      e.first = (s == 0);
      e.last = (s == steps - 1);
      e.tag = t.cmd.tag;
      e.idx = t.idx;
      e.shape = shape;
      e.mode = mode;
      e.fmt_a = fmt[0];
      e.fmt_b = fmt[1];
      for (int i = 0; i < Dim; i++) begin
        for (int o = 0; o < 2; o++) begin
          logic [7:0] v;
          v = 8'h00;
          if (i < count[o]) begin
            if (pair) begin
              v[3:0] = opd[o].elem[i][2*s][3:0];
              if (2 * s + 1 < k_len) v[7:4] = opd[o].elem[i][2*s+1][3:0];
            end else begin
              v = opd[o].elem[i][s];
            end
          end
          if (o == 0) begin
            e.a[i] = v;
            e.a_edge[i] = i >= count[o];
          end else begin
            e.b[i] = v;
            e.b_edge[i] = i >= count[o];
          end
        end
      end
      exp_q.push_back(e);
    end
    done_q.push_back(t);
    return t;
  endfunction

  function automatic logic [QUADS-1:0] quads_of(mar_shape_e shape);
    case (shape)
      SHAPE_HALF:    return 4'b0011;
      SHAPE_QUARTER: return 4'b0001;
      default:       return 4'b1111;
    endcase
  endfunction

  function automatic bit row_active(mar_shape_e shape, int i);
    return shape == SHAPE_FULL || i < Dim / 2;
  endfunction

  function automatic bit col_active(mar_shape_e shape, int j);
    return shape != SHAPE_QUARTER || j < Dim / 2;
  endfunction

  // value of an FP8 byte as the specification defines the format
  function automatic real fp8_value(logic [7:0] v, bit e5m2, output bit nan, output bit infinite);
    int  exponent;
    int  fraction;
    int  bias;
    int  fraction_bits;
    real magnitude;
    exponent = e5m2 ? int'(v[6:2]) : int'(v[6:3]);
    fraction = e5m2 ? int'(v[1:0]) : int'(v[2:0]);
    bias = e5m2 ? 15 : 7;
    fraction_bits = e5m2 ? 2 : 3;
    nan = e5m2 ? (exponent == 31 && fraction != 0) : (exponent == 15 && fraction == 7);
    infinite = e5m2 && exponent == 31 && fraction == 0;
    if (exponent == 0) magnitude = real'(fraction) * 2.0 ** (1 - bias - fraction_bits);
    else magnitude = (1.0 + real'(fraction) / 2.0 ** fraction_bits) * 2.0 ** (exponent - bias);
    return v[7] ? -magnitude : magnitude;
  endfunction

  function automatic void check_operand(string side, int i, mar_operand_t got, mar_mode_e mode,
                                        mar_fmt_e fmt, logic [7:0] want, logic masked,
                                        logic [TAG_W-1:0] tag);
    logic                     want_zero;
    logic         [OPD_W-1:0] want_data;
    mar_fp8_dec_t             dec;
    bit                       nan;
    bit                       infinite;
    real                      value;
    real                      got_value;
    string                    where;

    where = $sformatf("tile %0d %s[%0d] %s", tag, side, i, fmt.name());
    case (fmt)
      FMT_INT8: begin
        want_zero = want == 8'h00;
        want_data = {{(OPD_W - 8) {want[7]}}, want};
      end
      FMT_INT4: begin
        if (mode == MODE_I4I4) begin
          want_zero = want == 8'h00;
          want_data = OPD_W'(want);
        end else begin
          want_zero = want[3:0] == 4'h0;
          want_data = {{(OPD_W - 4) {want[3]}}, want[3:0]};
        end
      end
      default: begin
        value = fp8_value(want, fmt == FMT_E5M2, nan, infinite);
        want_zero = !nan && value == 0.0;
        want_data = '0;
      end
    endcase
    if (masked) want_zero = 1'b1;

    if (got.zero !== want_zero) begin
      fail($sformatf("%s zero %0b, expected %0b (element %h)", where, got.zero, want_zero, want));
      return;
    end

    // FP8 bins count the operands that were compared
    if (fmt == FMT_E4M3 || fmt == FMT_E5M2) begin
      if (!masked && want == 8'h00) cov[COV_PLUS_ZERO]++;
      if (!masked && want == 8'h80) cov[COV_MINUS_ZERO]++;
    end
    if (want_zero) return;

    if (fmt == FMT_INT8 || fmt == FMT_INT4) begin
      if (got.data !== want_data)
        fail($sformatf("%s data %h, expected %h", where, got.data, want_data));
      return;
    end

    dec = got.data;
    if (fmt == FMT_E4M3 && nan) cov[COV_E4M3_NAN]++;
    if (fmt == FMT_E5M2 && nan) cov[COV_E5M2_NAN]++;
    if (fmt == FMT_E5M2 && infinite) cov[COV_E5M2_INF]++;
    if (want[6:0] != '0 && (fmt == FMT_E4M3 ? want[6:3] == '0 : want[6:2] == '0)) begin
      cov[fmt==FMT_E4M3?COV_E4M3_SUBNORMAL : COV_E5M2_SUBNORMAL]++;
    end
    if (nan) begin
      if (dec.nan !== 1'b1) fail($sformatf("%s NaN %h decoded as %h", where, want, got.data));
      return;
    end
    if (dec.nan !== 1'b0 || dec.infinity !== 1'(infinite) || dec.sign !== want[7]) begin
      fail($sformatf(
           "%s %h flags nan %0b infinite %0b sign %0b", where, want, dec.nan, dec.infinity, dec.sign
           ));
      return;
    end
    if (infinite) return;
    got_value = real'(dec.sig) / 8.0 * 2.0 ** $signed(dec.exp);
    if (dec.sign) got_value = -got_value;
    if (dec.sig[3] !== 1'b1 || got_value != value) begin
      fail($sformatf(
           "%s %h decoded as sig %h exp %0d, value %g expected %g",
           where,
           want,
           dec.sig,
           $signed(
               dec.exp
           ),
           got_value,
           value
           ));
    end
  endfunction

  // compare a complete wavefront against the model
  function automatic void check_kstep(int t);
    kstep_t e;
    int     s;
    s = t % Ring;
    if (exp_q.size() == 0) begin
      fail("k-step with nothing expected");
      return;
    end
    e = exp_q.pop_front();
    in_flight--;
    for (int i = 0; i < Dim; i++) begin
      if (col_active(e.shape, i)) begin
        check_operand("b", i, seen_b[s][i], e.mode, e.fmt_b, e.b[i], e.b_edge[i], e.tag);
      end
      if (!row_active(e.shape, i)) continue;
      check_operand("a", i, seen_a[s][i], e.mode, e.fmt_a, e.a[i], e.a_edge[i], e.tag);
      if (seen_mode[s][i] !== e.mode) begin
        fail(
            $sformatf(
            "tile %0d row %0d mode %s, expected %s", e.tag, i, seen_mode[s][i].name(), e.mode.name()
            ));
      end
      if (seen_first[s][i] !== e.first || seen_last[s][i] !== e.last) begin
        fail($sformatf(
             "tile %0d row %0d first/last %0b%0b, expected %0b%0b",
             e.tag,
             i,
             seen_first[s][i],
             seen_last[s][i],
             e.first,
             e.last
             ));
      end
    end
  endfunction

  function automatic void clear_model();
    exp_q.delete();
    done_q.delete();
    drain_due.delete();
    start_cycle.delete();
    end_cycle.delete();
    ends = 0;
    fold_left = 0;
    stage1_valid = '0;
    stage2_valid = '0;
    held = '0;
    starts = 0;
    drains = 0;
    for (int h = 0; h < 8; h++) drain_hist[h] = 0;
    for (int s = 0; s < Ring; s++) entry[s] = 1'b0;
    for (int q = 0; q < QUADS; q++) quad_tiles[q] = 0;
    ended_quads.delete();
    live_inst.delete();
    in_flight    = 0;
    reads_exp    = '{0, 0};
    reads_seen   = '{0, 0};
    gen_total    = 0;
    accept_total = 0;
    start_total  = 0;
  endfunction

  // a flush ends: tiles accepted before this cycle that had not started by two cycles after the
  // request rose are gone, and read counting restarts with the tiles still to be accepted
  function automatic void flush_complete();
    int     dropped;
    tile_c  kept    [$];
    kstep_t left    [$];
    dropped = accept_total - start_total;
    flush_count++;
    if (flush_dropped !== FLUSH_CNT_W'(dropped)) begin
      fail($sformatf("flush dropped %0d tiles, expected %0d", flush_dropped, dropped));
    end
    if (dropped >= 0 && dropped < 8) dropped_hist[dropped]++;
    dropped_total += dropped;

    // each dropped tile is the front instance's and counts in every quadrant of its shape, and
    // started tiles of an earlier instance are kept
    foreach (live_inst[n]) begin
      if (live_inst[n] != front_inst) begin
        flush_kept_other++;
        break;
      end
    end
    for (int q = 0; q < QUADS; q++) begin
      int expected;
      expected = 0;
      foreach (done_q[n]) begin
        if (done_q[n].idx >= start_total && done_q[n].idx < accept_total) begin
          if (done_q[n].cmd.tag[TAG_W-1:SEQ_INST_LSB] != front_inst && q == 0) begin
            fail($sformatf(
                 "tile %0d of instance %0d dropped by a flush of instance %0d",
                 done_q[n].idx,
                 done_q[n].cmd.tag[TAG_W-1:SEQ_INST_LSB],
                 front_inst
                 ));
          end
          if (quads_of(done_q[n].cmd.shape) [q]) expected++;
        end
      end
      if (flush_quads[q] !== FLUSH_CNT_W'(expected)) begin
        fail($sformatf(
             "flush dropped %0d tiles of quadrant %0d, expected %0d", flush_quads[q], q, expected));
      end
      quad_tiles[q] -= int'(flush_quads[q]);
      quad_drops += int'(flush_quads[q]);
    end
    foreach (done_q[n]) begin
      if (done_q[n].idx < start_total || done_q[n].idx >= accept_total) kept.push_back(done_q[n]);
    end
    done_q = kept;
    foreach (exp_q[n]) begin
      if (exp_q[n].idx < start_total || exp_q[n].idx >= accept_total) left.push_back(exp_q[n]);
    end
    exp_q = left;
    if (in_flight > exp_q.size()) fail("k-steps in the array from a dropped tile");
    reads_seen = '{0, 0};
    reads_exp  = '{0, 0};
    foreach (done_q[n]) begin
      if (done_q[n].idx >= accept_total) begin
        reads_exp[0] += done_q[n].reads[0];
        reads_exp[1] += done_q[n].reads[1];
      end
    end
    // numbering continues, and the tiles that were dropped are counted as started
    start_total = accept_total;
  endfunction

  function automatic void schedule_drain(int due);
    int pos = drain_due.size();
    while (pos > 0 && drain_due[pos-1] > due) pos--;
    drain_due.insert(pos, due);
  endfunction

  always @(posedge clk) begin
    cyc++;

    if (!rst_n) begin
      // nothing may be accepted or issued during reset
      if (tile_ready || |spad_req_valid || |a_valid || |b_valid || done_valid || busy) begin
        fail("activity during reset");
      end
      for (int p = 0; p < FeedPorts; p++) ready_q[p] <= 1'($urandom_range(1, 0));
      stage1_valid <= '0;
      stage2_valid <= '0;
      drain_done   <= 1'b0;
      last_progress = cyc;
      flush_prev = 1'b0;
      flush_open = 1'b0;
      start_prev = 1'b0;
    end else begin
      // flush request and completion
      if (flush_req && !flush_prev) begin
        flush_rise = cyc;
        flush_open = 1'b1;
      end
      if (flush_done) begin
        int wait_from;
        if (!flush_open) fail("flush done without a request");
        // counted from the request or from the issue of the last k-step that finished
        wait_from = (last_end_row0 - 2 > flush_rise) ? last_end_row0 - 2 : flush_rise;
        if (cyc - wait_from < flush_wait_min) flush_wait_min = cyc - wait_from;
        if (cyc - wait_from > flush_wait_max) flush_wait_max = cyc - wait_from;
        flush_wait_sum += cyc - wait_from;
        flush_complete();
        flush_open    = 1'b0;
        last_progress = cyc;
      end
      flush_prev = flush_req;

      // spad ports
      for (int p = 0; p < FeedPorts; p++) begin
        if (held[p] && (!spad_req_valid[p] || spad_req[p].addr != held_addr[p])) begin
          fail($sformatf("spad port %0d request changed before acceptance", p));
        end
        held[p] = spad_req_valid[p] && !ready_q[p];
        held_addr[p] = spad_req[p].addr;
        if (spad_req_valid[p] && ready_q[p]) begin
          logic [LINE_W-1:0] line;
          if (spad_req[p].we) fail("feed issued a write");
          if (spad_req[p].addr.half != 1'(p / 2))
            fail($sformatf("port %0d read the wrong half", p));
          for (int b = 0; b < LINE_BYTES; b++) begin
            line[8*b+:8] = mem[spad_req[p].addr.half][spad_req[p].addr.line][b];
          end
          stage1_data[p] <= line;
          reads_seen[p/2]++;
        end
        if (refuse_left[p] > 0) begin
          refuse_left[p]--;
          ready_q[p] <= 1'b0;
        end else if ($urandom_range(99, 0) < refuse_pct) begin
          refuse_left[p] = $urandom_range(3, 0);
          ready_q[p] <= 1'b0;
        end else begin
          ready_q[p] <= 1'b1;
        end
      end
      stage1_valid <= spad_req_valid & ready_q;
      stage2_valid <= stage1_valid;
      stage2_data  <= stage1_data;

      // quadrants of each accepted and each drained tile
      if (tile_quads !== ((tile_valid && tile_ready) ? quads_of(tile.shape) : '0)) begin
        fail($sformatf(
             "tile quadrants %b for an accepted tile of shape %s", tile_quads, tile.shape.name()));
      end
      if (drain_done) begin
        if (ended_quads.size() == 0) begin
          fail("drain with no tile ended");
        end else if (drain_quads !== ended_quads.pop_front()) begin
          fail($sformatf("drain quadrants %b", drain_quads));
        end
        if (live_inst.size() > 0) void'(live_inst.pop_front());
      end else if (drain_quads !== '0) begin
        fail("drain quadrants without a drain");
      end
      for (int q = 0; q < QUADS; q++) begin
        quad_tiles[q] += int'(tile_quads[q]) - int'(drain_quads[q]);
        if (quad_tiles[q] < 0) fail($sformatf("quadrant %0d counts below zero", q));
      end

      // edge protocol
      if (kstep !== a_valid[0]) fail("kstep differs from the row 0 wavefront");
      if (b_valid[0] !== a_valid[0]) fail("A and B wavefronts not aligned");
      entry[cyc%Ring] = a_valid[0];
      entry_shape[cyc%Ring] = SHAPE_FULL;

      // the start pulse comes one cycle before the first k-step reaches row 0
      if (a_valid[0] && a_first[0]) begin
        if (!start_prev) begin
          fail("tile started without a start pulse");
        end else if (in_flight < exp_q.size() && start_prev_tag !== exp_q[in_flight].tag) begin
          fail($sformatf(
               "start pulse for tile %0d, tile %0d started", start_prev_tag, exp_q[in_flight].tag));
        end
      end else if (start_prev) begin
        fail("start pulse without a tile start");
      end
      start_prev = start_valid;
      start_prev_tag = start_tag;

      if (a_valid[0]) begin
        if (in_flight < exp_q.size()) entry_shape[cyc%Ring] = exp_q[in_flight].shape;
        if (a_first[0] && in_flight < exp_q.size()) begin
          live_inst.push_back(exp_q[in_flight].tag[TAG_W-1:SEQ_INST_LSB]);
        end
        in_flight++;
      end
      for (int i = 0; i < Dim; i++) begin
        int t;
        int s;
        t = cyc - i;
        s = t % Ring;
        if ((a_first[i] || a_last[i]) && !a_valid[i]) fail("first or last without valid");
        if (a_valid[i] !== (entry[s] && row_active(entry_shape[s], i))) begin
          fail($sformatf("row %0d valid is not row 0 delayed by %0d", i, i));
        end
        if (b_valid[i] !== (entry[s] && col_active(entry_shape[s], i))) begin
          fail($sformatf("column %0d valid is not column 0 delayed by %0d", i, i));
        end
        if (entry[s] && !row_active(entry_shape[s], i) && a_opd[i].zero !== 1'b1) begin
          fail($sformatf("row %0d outside the shape without a zero flag", i));
        end
        if (entry[s] && !col_active(entry_shape[s], i) && b_opd[i].zero !== 1'b1) begin
          fail($sformatf("column %0d outside the shape without a zero flag", i));
        end
        if (a_valid[i]) begin
          seen_a[s][i] = a_opd[i];
          seen_mode[s][i] = a_mode[i];
          seen_first[s][i] = a_first[i];
          seen_last[s][i] = a_last[i];
        end
        if (b_valid[i]) seen_b[s][i] = b_opd[i];
      end
      if (cyc >= Dim && entry[(cyc-Dim+1)%Ring]) check_kstep(cyc - Dim + 1);

      // k-step accounting and credits
      drain_hist[cyc%8] = drain_hist[(cyc+7)%8] + int'(drain_done);
      if (drain_done) begin
        drains++;
        last_drain = cyc;
      end
      if (a_valid[0]) begin
        ksteps_total++;
        last_progress = cyc;
        if (measuring) begin
          if (meas_first < 0) meas_first = cyc;
          meas_last = cyc;
          meas_ksteps++;
        end
        if (fold_left > 0) fail("k-step in the two cycles after the last k-step of an FP8 tile");
        if (a_first[0]) begin
          starts++;
          start_total++;
          start_cycle.push_back(cyc);
          if (flush_open && cyc > flush_rise + 2) begin
            fail($sformatf("tile started %0d cycles after the flush request", cyc - flush_rise));
            flush_late++;
          end
        end
        if (a_last[0]) begin
          // the credit was taken when the k-step issued, two cycles before row 0
          if (ends - drain_hist[(cyc+5)%8] > 1) begin
            fail($sformatf(
                 "tile ended without a credit (%0d ended, %0d drained)", ends, drain_hist[(cyc+5)%8]
                 ));
          end
          ends++;
          ended_quads.push_back(quads_of(entry_shape[cyc%Ring]));
          last_end_row0 = cyc;
          end_cycle.push_back(cyc);
          if (drain_mode == DRAIN_EARLY) schedule_drain(cyc + 1);
          if (drain_mode == DRAIN_LATE) schedule_drain(cyc + $urandom_range(120, 20));
        end
      end
      if (fold_left > 0) fold_left--;
      if (a_valid[0] && a_last[0] && a_mode[0] == MODE_FP8) begin
        fold_left = 2;
        if (measuring) begin
          meas_folds++;
          meas_fold_last = cyc;
        end
      end
      drain_done <= 1'b0;
      if (drain_due.size() > 0 && drain_due[0] <= cyc) begin
        void'(drain_due.pop_front());
        drain_done <= 1'b1;
      end

      // tile done, then the strips are reused
      if (done_valid) begin
        last_progress = cyc;
        if (done_q.size() == 0) begin
          fail("done with no tile outstanding");
        end else begin
          tile_c t;
          t = done_q.pop_front();
          tiles_done++;
          if (t.idx >= start_total) fail($sformatf("done of tile %0d before it started", t.idx));
          if (done_tag !== t.cmd.tag)
            fail($sformatf("done tag %0d, expected %0d", done_tag, t.cmd.tag));
          foreach (t.lines[n]) begin
            for (int b = 0; b < LINE_BYTES; b++) begin
              mem[t.lines[n]/Lines][t.lines[n]%Lines][b] ^= 8'ha5;
            end
          end
        end
      end

      if (tile_valid && tile_ready) accept_total++;

      // a command still waiting at a flush request may be withdrawn, and none is handed in
      // during the flush
      if (flush_req && withdraw) begin
        if (tile_valid && !tile_ready) begin
          tile_c t;
          t = done_q.pop_back();
          while (exp_q.size() > 0 && exp_q[$].idx == t.idx) void'(exp_q.pop_back());
          reads_exp[0] -= t.reads[0];
          reads_exp[1] -= t.reads[1];
          gen_total--;
          withdrawn++;
        end
        tile_valid <= 1'b0;
      end else if (!tile_valid || tile_ready) begin
        // tile driver
        if (to_send > 0 && gap_left == 0) begin
          tile_c t;
          t = gen_tile();
          tile_valid <= 1'b1;
          tile <= t.cmd;
          to_send--;
          gap_left = ($urandom_range(99, 0) < gap_pct) ? $urandom_range(6, 1) : 0;
        end else begin
          tile_valid <= 1'b0;
          if (gap_left > 0) gap_left--;
        end
      end

      if (cyc - last_progress > Watchdog) begin
        $display("ERROR cycle %0d: watchdog, %0d k-steps and %0d tiles outstanding", cyc,
                 exp_q.size(), done_q.size());
        $fatal(1, "FAIL tb_feed");
      end
    end
  end

  task automatic wait_idle();
    int guard;
    guard = 0;
    while (to_send > 0 || tile_valid || exp_q.size() > 0 || done_q.size() > 0
        || drain_due.size() > 0 || busy) begin
      @(negedge clk);
      guard++;
      if (guard > 400000) $fatal(1, "FAIL tb_feed: never idle");
    end
    repeat (4) @(negedge clk);
    for (int q = 0; q < QUADS; q++) begin
      if (quad_tiles[q] != 0) fail($sformatf("quadrant %0d left with %0d tiles", q, quad_tiles[q]));
    end
  endtask

  // random traffic with refusals and late drains
  task automatic phase_random(int tiles);
    gen_mode   = GEN_RANDOM;
    drain_mode = DRAIN_LATE;
    refuse_pct = 20;
    gap_pct    = 30;
    to_send    = tiles;
    wait_idle();
    $display("random: %0d tiles done, %0d k-steps, reads A %0d B %0d", tiles_done, ksteps_total,
             reads_seen[0], reads_seen[1]);
  endtask

  // no refusals and early credits: k-steps must enter every cycle
  task automatic phase_stream(int tiles);
    gen_mode    = GEN_STREAM;
    drain_mode  = DRAIN_EARLY;
    refuse_pct  = 0;
    gap_pct     = 0;
    meas_first  = -1;
    meas_last   = -1;
    meas_ksteps = 0;
    meas_folds  = 0;
    measuring   = 1'b1;
    to_send     = tiles;
    wait_idle();
    measuring = 1'b0;
    if (meas_fold_last == meas_last) meas_folds--;
    $display("stream: %0d k-steps in %0d cycles, %0d changes of mode or shape, %0d FP8 tile ends",
             meas_ksteps, meas_last - meas_first + 1, stream_changes, meas_folds);
    if (meas_last - meas_first + 1 != meas_ksteps + 2 * meas_folds) begin
      fail("bubble in the k-step stream beyond the FP8 tile ends");
    end
  endtask

  // INT4 x INT4 with both operands in the direct layout reads two lines per k-step
  task automatic phase_pairs(int tiles);
    int lost;
    gen_mode    = GEN_PAIRS;
    drain_mode  = DRAIN_EARLY;
    refuse_pct  = 0;
    gap_pct     = 0;
    meas_first  = -1;
    meas_last   = -1;
    meas_ksteps = 0;
    measuring   = 1'b1;
    to_send     = tiles;
    wait_idle();
    measuring = 1'b0;
    lost = meas_last - meas_first + 1 - int'(meas_ksteps);
    $display("pairs: %0d k-steps in %0d cycles, %0d lost over %0d tile changes", meas_ksteps,
             meas_last - meas_first + 1, lost, tiles - 1);
    if (lost > PairTileLoss * (tiles - 1)) fail("more than one cycle lost per tile of pairs");
  endtask

  // cycles lost after a short last block, per layout and block length
  task automatic phase_sweep();
    int tails[$] = '{1, 2, 3, 4, 5, 6, 8, 12, 16, 19, 20, 24, 31};
    gen_mode   = GEN_SWEEP;
    drain_mode = DRAIN_EARLY;
    refuse_pct = 0;
    gap_pct    = 0;
    for (int layout = 0; layout < 2; layout++) begin
      string row;
      row = "";
      sweep_kmajor = 1'(layout);
      foreach (tails[n]) begin
        int lost;
        meas_first  = -1;
        meas_last   = -1;
        meas_ksteps = 0;
        measuring   = 1'b1;
        sweep_k_len = KBlock + tails[n];
        to_send     = 1;
        @(negedge clk);
        while (to_send > 0 || tile_valid) @(negedge clk);
        sweep_k_len = 2 * KBlock;
        to_send     = 1;
        wait_idle();
        measuring = 1'b0;
        lost = meas_last - meas_first + 1 - int'(meas_ksteps);
        row = {row, $sformatf(" %0d:%0d", tails[n], lost)};
        if (lost != 0) begin
          fail($sformatf("%0d cycles lost after a %0d-step block", lost, tails[n]));
        end
      end
      $display("sweep %s: last block length:cycles lost%s", layout ? "k-major" : "direct", row);
    end
  endtask

  // withheld drains hold the last k-step of the third tile
  task automatic phase_credit();
    int first_drain;
    gen_mode   = GEN_CREDIT;
    drain_mode = DRAIN_HOLD;
    refuse_pct = 0;
    gap_pct    = 0;
    end_cycle.delete();
    to_send = 4;
    repeat (400) @(negedge clk);
    if (end_cycle.size() != 2) fail($sformatf("%0d tiles ended on two credits", end_cycle.size()));
    if (exp_q.size() != 41) fail($sformatf("%0d k-steps left, expected 41", exp_q.size()));
    drain_due.push_back(cyc);
    repeat (3) @(negedge clk);
    first_drain = last_drain;
    repeat (20) @(negedge clk);
    if (end_cycle.size() != 3) begin
      fail("third tile did not end after a credit returned");
    end else if (end_cycle[2] <= first_drain || end_cycle[2] > first_drain + 5) begin
      fail($sformatf("third tile ended at %0d, credit returned at %0d", end_cycle[2], first_drain));
    end
    repeat (200) @(negedge clk);
    if (end_cycle.size() != 3) fail("fourth tile ended without a credit");
    if (exp_q.size() != 1) fail($sformatf("%0d k-steps left, expected 1", exp_q.size()));
    drain_due.push_back(cyc);
    repeat (100) @(negedge clk);
    if (end_cycle.size() != 4) fail("fourth tile did not end");
    for (int n = 0; n < 2; n++) begin
      drain_due.push_back(cyc);
      repeat (2) @(negedge clk);
    end
    wait_idle();
    $display("credit: third tile ended %0d cycles after the credit returned",
             end_cycle[2] - first_drain);
  endtask

  // preemption flushes at chosen points of a job, then the next job
  task automatic phase_flush(int rounds);
    mar_mode_e modes[4] = '{MODE_I8I8, MODE_I8I4, MODE_I4I4, MODE_FP8};
    for (int r = 0; r < rounds; r++) begin
      flush_kind_e kind;
      int          guard;
      int          starts_before;
      bit          fired;
      kind = flush_kind_e'(r % FLUSH_KINDS);
      if (kind == FLUSH_BEFORE_START) wait_idle();
      gen_mode      = GEN_FLUSH;
      new_job       = 1'b1;
      drain_mode    = DRAIN_LATE;
      force_mode    = ($urandom_range(2, 0) == 0) ? -1 : int'(modes[$urandom_range(3, 0)]);
      refuse_pct    = (kind == FLUSH_QUEUES_FULL) ? 90 : 20;
      gap_pct       = (kind == FLUSH_QUEUES_FULL) ? 0 : 20;
      to_send       = (kind == FLUSH_CREDIT_WAIT) ? 9 : $urandom_range(9, 2);
      starts_before = start_total;
      withdraw      = 1'($urandom_range(1, 0));
      fired         = 1'b0;
      guard         = 0;
      while (!fired) begin
        @(negedge clk);
        guard++;
        case (kind)
          FLUSH_BEFORE_START:
          fired = start_total == starts_before && accept_total > 0 &&
              guard > int'($urandom_range(6, 1));
          FLUSH_WITH_TILE: fired = tile_valid && tile_ready;
          FLUSH_MID_TILE: fired = start_total > starts_before && $urandom_range(30, 0) == 0;
          FLUSH_LAST_KSTEP: fired = dut.issue_last;
          FLUSH_CREDIT_WAIT: fired = (&dut.head_valid) && dut.head_last[0] && dut.credit_q == '0;
          FLUSH_QUEUES_FULL: fired = tile_valid && !tile_ready && dut.queue_count[0] == 2'd2;
          default: fired = $urandom_range(200, 0) == 0;
        endcase
        if (!fired && (guard > 1500 || (to_send == 0 && !tile_valid && exp_q.size() == 0))) begin
          fired = 1'b1;
          kind  = FLUSH_ANY_TIME;
        end
      end
      flush_kinds[kind]++;
      if (dut.open_q) flush_started_mid++;
      flush_req = 1'b1;
      @(negedge clk);
      to_send = 0;
      guard   = 0;
      while (!flush_done) begin
        @(negedge clk);
        guard++;
        if (guard > 20000) $fatal(1, "FAIL tb_feed: flush never done");
      end

      // the request falls with the done pulse or one cycle after it
      if ($urandom_range(1, 0) == 1) @(negedge clk);
      flush_req = 1'b0;
      force_mode = -1;
      gen_mode = GEN_RANDOM;
      new_job = 1'b1;
      refuse_pct = 20;
      to_send = $urandom_range(6, 1);
      if (r % 4 == 3 || r == rounds - 1) begin
        wait_idle();
        if (reads_seen[0] != reads_exp[0] || reads_seen[1] != reads_exp[1]) begin
          fail($sformatf(
               "reads after a flush A %0d B %0d, expected %0d %0d",
               reads_seen[0],
               reads_seen[1],
               reads_exp[0],
               reads_exp[1]
               ));
        end
      end
    end
    withdraw = 1'b0;
    $display("flush: %0d flushes, %0d tiles dropped, %0d with a tile being issued", flush_count,
             dropped_total, flush_started_mid);
    $display("flush: %0d waiting tile commands withdrawn", withdrawn);
    $display("flush: %0d changes of instance, %0d flushes with tiles of an earlier instance kept",
             inst_changes, flush_kept_other);
    if (inst_changes < rounds) fail("fewer changes of instance than flushes");
    if (flush_kept_other == 0) fail("no flush with a started tile of an earlier instance");
    $display(
        "flush: done %0d to %0d cycles after the request or the last issued k-step, %0.1f mean",
        flush_wait_min, flush_wait_max, real'(flush_wait_sum) / real'(flush_count));
    $display("flush: dropped 0..7 %0d %0d %0d %0d %0d %0d %0d %0d", dropped_hist[0],
             dropped_hist[1], dropped_hist[2], dropped_hist[3], dropped_hist[4], dropped_hist[5],
             dropped_hist[6], dropped_hist[7]);
    for (int k = 0; k < FLUSH_KINDS; k++) begin
      flush_kind_e name;
      name = flush_kind_e'(k);
      $display("flush: %s %0d", name.name(), flush_kinds[k]);
      if (flush_kinds[k] == 0) fail($sformatf("no flush of kind %s", name.name()));
    end
  endtask

  // withheld drains keep a single k-step tile from starting, so the tiles behind it pile up for
  // the flush, and the deepest round offers one tile more than the unit can hold
  task automatic phase_flush_depth();
    for (int depth = 0; depth <= MaxUnstarted; depth++) begin
      int guard;
      int accepted_before;
      int ends_before;
      int dropped_before;
      int offered;
      wait_idle();
      gen_mode        = GEN_DEPTH;
      drain_mode      = DRAIN_HOLD;
      refuse_pct      = 20;
      gap_pct         = 20;
      withdraw        = 1'b1;
      depth_drawn     = 0;
      accepted_before = accept_total;
      ends_before     = ends;
      dropped_before  = dropped_total;
      offered         = 2 + depth + ((depth == MaxUnstarted) ? 1 : 0);
      to_send         = offered;
      guard           = 0;
      while (ends - ends_before < 2 || accept_total - accepted_before < 2 + depth || to_send > 0) begin
        @(negedge clk);
        guard++;
        if (guard > 3000) break;
      end
      repeat ($urandom_range(60, 20)) @(negedge clk);
      if (accept_total - accepted_before != 2 + depth) begin
        fail($sformatf(
             "%0d of %0d tiles accepted with the credits held, expected %0d",
             accept_total - accepted_before,
             offered,
             2 + depth
             ));
      end
      if (start_total - accepted_before != 2) begin
        fail($sformatf(
             "%0d tiles started with the credits held, expected 2", start_total - accepted_before));
      end
      if (depth == MaxUnstarted && !(tile_valid && !tile_ready)) begin
        fail("no tile left waiting with the unit full");
      end

      flush_req = 1'b1;
      @(negedge clk);
      guard = 0;
      while (!flush_done) begin
        @(negedge clk);
        guard++;
        if (guard > 20000) $fatal(1, "FAIL tb_feed: flush never done");
      end
      @(negedge clk);
      flush_req = 1'b0;
      if (dropped_total - dropped_before != depth) begin
        fail($sformatf(
             "flush behind held credits dropped %0d tiles, expected %0d",
             dropped_total - dropped_before,
             depth
             ));
      end

      // the two held drains return
      for (int n = 0; n < 2; n++) begin
        drain_due.push_back(cyc);
        repeat (2) @(negedge clk);
      end
      gen_mode = GEN_RANDOM;
    end
    withdraw = 1'b0;
    wait_idle();
    for (int d = 0; d <= MaxUnstarted; d++) begin
      if (dropped_hist[d] == 0) fail($sformatf("no flush dropped exactly %0d tiles", d));
    end
    $display("flush depth: dropped 0..7 %0d %0d %0d %0d %0d %0d %0d %0d", dropped_hist[0],
             dropped_hist[1], dropped_hist[2], dropped_hist[3], dropped_hist[4], dropped_hist[5],
             dropped_hist[6], dropped_hist[7]);
  endtask

  // reset in mid-traffic, with a tile waiting through the reset
  task automatic phase_reset(int tiles);
    gen_mode   = GEN_RANDOM;
    drain_mode = DRAIN_LATE;
    refuse_pct = 20;
    gap_pct    = 0;
    to_send    = 1000;
    repeat ($urandom_range(400, 150)) @(negedge clk);
    #0.3;
    rst_n = 1'b0;
    @(negedge clk);
    clear_model();
    begin
      tile_c t;
      t = gen_tile();
      tile = t.cmd;
      tile_valid = 1'b1;
    end
    to_send = tiles - 1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait_idle();
    if (reads_seen[0] != reads_exp[0] || reads_seen[1] != reads_exp[1]) begin
      fail($sformatf(
           "reads after reset A %0d B %0d, expected %0d %0d",
           reads_seen[0],
           reads_seen[1],
           reads_exp[0],
           reads_exp[1]
           ));
    end
    $display("reset: %0d tiles after reset", tiles);
  endtask

  initial begin
    tile_valid = 1'b0;
    tile = '0;
    drain_done = 1'b0;
    flush_req = 1'b0;
    for (int k = 0; k < FLUSH_KINDS; k++) flush_kinds[k] = 0;
    for (int d = 0; d < 8; d++) dropped_hist[d] = 0;
    for (int p = 0; p < FeedPorts; p++) refuse_left[p] = 0;
    for (int s = 0; s < Ring; s++) entry[s] = 1'b0;
    for (int h = 0; h < 8; h++) drain_hist[h] = 0;
    for (int q = 0; q < QUADS; q++) quad_tiles[q] = 0;
    for (int c = 0; c < COV_BINS; c++) cov[c] = 0;
    for (int o = 0; o < 2; o++) begin
      for (int l = 0; l < Lines; l++) begin
        for (int b = 0; b < LINE_BYTES; b++) mem[o][l][b] = 8'($urandom);
      end
    end

    // a falling edge applies the asynchronous reset
    #0.5 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    phase_random(150);
    if (reads_seen[0] != reads_exp[0] || reads_seen[1] != reads_exp[1]) begin
      fail($sformatf(
           "reads A %0d B %0d, expected %0d %0d",
           reads_seen[0],
           reads_seen[1],
           reads_exp[0],
           reads_exp[1]
           ));
    end
    phase_stream(40);
    phase_pairs(20);
    phase_sweep();
    phase_credit();
    phase_reset(40);
    phase_flush(70);
    phase_flush_depth();

    for (int c = 0; c < COV_BINS; c++) begin
      cov_e bin;
      bin = cov_e'(c);
      if (cov[c] == 0) fail($sformatf("coverage bin %s never reached", bin.name()));
    end
    for (int m = 0; m < 4; m++) begin
      for (int a = 0; a < 2; a++) begin
        for (int b = 0; b < 2; b++) begin
          if (mode_layouts[m][a][b] == 0) begin
            fail($sformatf("no tile of mode %0d with layouts %0d%0d", m, a, b));
          end
        end
      end
    end

    if (errors != 0) $fatal(1, "FAIL tb_feed: %0d errors", errors);
    if (quad_drops == 0) fail("no tile reported dropped in a quadrant");
    $display("quadrants: %0d tile drops reported over all quadrants", quad_drops);
    $display("PASS tb_feed: %0d tiles, %0d k-steps, %0d cycles", tiles_done, ksteps_total, cyc);
    $finish;
  end

endmodule
