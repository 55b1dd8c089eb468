package tb_mar_seq_pkg;
  import mar_pkg::*;

  typedef struct {
    int m;
    int n;
    int k;
    int kc;
    int mb;
    int nb;
    bit trans_a;
    bit trans_b;
    mar_fmt_e fmt_a;
    mar_fmt_e fmt_b;
    mar_out_fmt_e fmt_out;
    mar_shape_e shape;
    bit relu;
    bit bias_en;
    bit scale_en;
    bit clamp_en;
    int clamp_min;
    int clamp_max;
    longint a_addr;
    longint b_addr;
    longint c_addr;
    longint bias_addr;
    longint scale_addr;
    int a_stride;
    int b_stride;
    int c_stride;
    int win_base;
    int win_lines;
  } job_cfg_t;

  // one tile as the independent walk expects it
  typedef struct {
    int m0;
    int n0;
    int k0;
    int k_len;
    int m_valid;
    int n_valid;
    int mt;
    int nt;
    int nblk;
    int mblk;
    int kc;
    bit first_chunk;
    bit last_chunk;
  } tile_exp_t;

  function automatic int ceil_lines(int bytes);
    return (bytes + LINE_BYTES - 1) / LINE_BYTES;
  endfunction

  function automatic int min2(int a, int b);
    return (a < b) ? a : b;
  endfunction

  function automatic int out_bytes(mar_out_fmt_e f);
    return (f == OUT_INT32 || f == OUT_FP32) ? 4 : 1;
  endfunction

  function automatic int kc_eff(job_cfg_t j);
    return (j.kc == 0 || j.kc >= j.k) ? j.k : j.kc;
  endfunction

  function automatic int stored_bytes(mar_fmt_e f, int len);
    return (f == FMT_INT4) ? (len + 1) / 2 : len;
  endfunction

  function automatic mar_mode_e mode_of(job_cfg_t j);
    if (j.fmt_a == FMT_INT8 && j.fmt_b == FMT_INT8) return MODE_I8I8;
    if (j.fmt_a == FMT_INT8 && j.fmt_b == FMT_INT4) return MODE_I8I4;
    if (j.fmt_a == FMT_INT4 && j.fmt_b == FMT_INT4) return MODE_I4I4;
    return MODE_FP8;
  endfunction

  function automatic logic [QUADS-1:0] quads_of(mar_shape_e shape);
    case (shape)
      SHAPE_HALF: return 4'b0011;
      SHAPE_QUARTER: return 4'b0001;
      default: return 4'b1111;
    endcase
  endfunction

  // one element as the array sees it, INT4 sign-extended; FP8 codes pass as raw bytes
  function automatic logic [7:0] element(mar_fmt_e f, logic [7:0] raw, int index);
    logic [3:0] nibble;
    if (f != FMT_INT4) return raw;
    nibble = index[0] ? raw[7:4] : raw[3:0];
    return {{4{nibble[3]}}, nibble};
  endfunction

  // lines [lo, hi) that a load fills or a store reads
  function automatic void dma_range(mar_dma_cmd_t c, output int lo, output int hi);
    lo = int'(c.spad_addr.line);
    hi = lo + (int'(c.rows) - 1) * int'(c.spad_stride) + ceil_lines(int'(c.row_bytes));
  endfunction

  // lines [lo, hi) that a tile reads from one operand
  function automatic void opd_range(mar_spad_addr_t base, bit kmajor, int row_lines, int rows,
                                    int k_bytes, int k_len, output int lo, output int hi);
    lo = int'(base.line);
    if (kmajor) hi = lo + (rows - 1) * row_lines + ceil_lines(k_bytes);
    else hi = lo + (k_len - 1) * row_lines + 1;
  endfunction

  // interleaved strips share a line range but no line, so ranges that overlap are compared
  // line by line
  function automatic bit shares_line(mar_dma_cmd_t c, mar_tile_cmd_t t, mar_fmt_e fmt);
    bit written[int];
    bit kmajor = c.spad_addr.half ? t.b_kmajor : t.a_kmajor;
    int base = int'(c.spad_addr.half ? t.b_base.line : t.a_base.line);
    int row_lines = int'(c.spad_addr.half ? t.b_row_lines : t.a_row_lines);
    int rows = c.spad_addr.half ? int'(t.n_valid) : int'(t.m_valid);
    int span = ceil_lines(stored_bytes(fmt, int'(t.k_len)));
    for (int r = 0; r < int'(c.rows); r++) begin
      for (int l = 0; l < ceil_lines(int'(c.row_bytes)); l++) begin
        written[int'(c.spad_addr.line) + r * int'(c.spad_stride) + l] = 1'b1;
      end
    end
    if (kmajor) begin
      for (int i = 0; i < rows; i++) begin
        for (int l = 0; l < span; l++) if (written.exists(base + i * row_lines + l)) return 1'b1;
      end
    end else begin
      for (int k = 0; k < int'(t.k_len); k++) if (written.exists(base + k * row_lines)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int dma_beats(mar_dma_cmd_t c);
    int total = 0;
    for (int r = 0; r < int'(c.rows); r++) begin
      longint a = longint'(c.ext_addr) + longint'(r) * longint'(c.ext_stride);
      total += int'((a % 32 + longint'(c.row_bytes) + 31) / 32);
    end
    return total;
  endfunction

  function automatic bit overlap(int lo0, int hi0, int lo1, int hi1);
    return lo0 < hi1 && lo1 < hi0;
  endfunction

  // every source row of a load lies inside one stored row of an operand or vector
  // rows packed without a gap may be read several at a time
  function automatic bit inside_rows(mar_dma_cmd_t c, longint base, int stride, int rows,
                                     int row_len);
    for (int r = 0; r < int'(c.rows); r++) begin
      longint a = longint'(c.ext_addr) + longint'(r) * longint'(c.ext_stride);
      longint off = a - base;
      if (stride == row_len) begin
        if (off < 0 || off + longint'(c.row_bytes) > longint'(rows) * stride) return 1'b0;
      end else if (off < 0 || off / stride >= rows || off % stride + longint'(c.row_bytes) > row_len) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // rows [row_lo, row_hi) and elements [col_lo, col_hi) of a stored operand
  function automatic bit inside_box(mar_dma_cmd_t c, longint addr, int stride, mar_fmt_e f,
                                    int row_lo, int row_hi, int col_lo, int col_hi);
    int byte_lo = (f == FMT_INT4) ? col_lo / 2 : col_lo;
    int byte_hi = (f == FMT_INT4) ? (col_hi + 1) / 2 : col_hi;
    return inside_rows(c, addr + longint'(row_lo) * stride + byte_lo, stride, row_hi - row_lo,
                       byte_hi - byte_lo);
  endfunction
endpackage
