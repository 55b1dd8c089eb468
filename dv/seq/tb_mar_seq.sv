module tb_mar_seq
  import mar_pkg::*;
  import tb_mar_seq_pkg::*;
#(
    parameter mar_pkg::mar_seq_inst_t INST = '0,
    parameter bit   SMALL = 1'b0
);

  localparam mar_cfg_t Cfg = SMALL ? MAR_CFG_SMALL : MAR_CFG_FULL;
  localparam int Dim = Cfg.ARRAY_DIM;
  localparam int MemBytes = 1 << 22;
  localparam int SpadLines = 1 << SPAD_LINE_W;
  localparam longint JobTimeout = 1_000_000;
  localparam int BenchLatency = 200;
  localparam int BenchBudget = 72_817 - 500;

  class dma_op;
    mar_dma_cmd_t cmd;
    longint due;
    bit err;
    // the error notice of a failing command, before its done
    longint notice;
    logic [LINE_W-1:0] snap[$];
  endclass

  class tile_op;
    mar_tile_cmd_t cmd;
    bit started;
    tile_exp_t want;
    longint ready;
    logic [7:0] a_op[];
    logic [7:0] b_op[];
    int acc[Dim*Dim];
  endclass

  // clock, reset, time
  logic clk;
  logic rst_n;
  longint cycle;
  int errors;

  // knobs
  bit bench;
  int err_at;
  job_cfg_t cur;
  int cur_ctx;
  longint mem_used;
  longint bytes_stored;

  // memory and scratchpad
  logic [7:0] mem[MemBytes];
  logic [1:0] wcount[MemBytes];
  logic [LINE_W-1:0] spad[2][SpadLines];

  // DUT ports
  logic job_valid;
  logic job_ready;
  mar_gemm_t job;
  logic done_valid;
  mar_job_done_t done;
  logic idle;
  logic preempt_req;
  logic abort_req;
  mar_status_e abort_status;
  logic tile_boundary;
  logic resume_wr_valid;
  logic [CTX_ID_W-1:0] resume_wr_ctx;
  mar_resume_t resume_wr;
  logic stop_resume_valid;
  logic dma_cmd_valid;
  logic dma_cmd_ready;
  logic dma_ready_q;
  logic dma_cancel;
  mar_dma_cmd_t dma_cmd;
  logic dma_done_valid;
  mar_dma_done_t dma_done;
  logic dma_error;
  logic tile_valid;
  logic tile_ready;
  mar_tile_cmd_t tile;
  logic feed_done_valid;
  logic [TAG_W-1:0] feed_done_tag;
  logic post_valid;
  logic post_ready;
  mar_post_cmd_t post_cmd;
  logic post_done_valid;
  logic [TAG_W-1:0] post_done_tag;
  logic [QUADS-1:0] quad_want;
  logic [QUADS-1:0] quad_on;
  logic pre_valid;
  logic pre_ready;
  mar_gemm_t pre_job;
  logic pre_drop;
  logic pre_held;
  logic [CTX_ID_W-1:0] pre_ctx;
  logic pre_loaded;
  logic front;
  logic feed_flush_req;
  logic feed_flush_done;
  logic [FLUSH_CNT_W-1:0] feed_flush_dropped;
  logic feed_start_valid;
  logic [TAG_W-1:0] feed_start_tag;

  mar_seq #(
      .CFG (Cfg),
      .INST(INST)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_valid      (job_valid),
      .job_ready      (job_ready),
      .job            (job),
      .done_valid     (done_valid),
      .done           (done),
      .idle           (idle),
      .preempt_req    (preempt_req),
      .abort_req      (abort_req),
      .abort_status   (abort_status),
      .tile_boundary  (tile_boundary),
      .resume_wr_valid(resume_wr_valid),
      .resume_wr_ctx  (resume_wr_ctx),
      .resume_wr      (resume_wr),
      .stop_resume_valid(stop_resume_valid),
      .pre_valid      (pre_valid),
      .pre_ready      (pre_ready),
      .pre_job        (pre_job),
      .pre_drop       (pre_drop),
      .pre_held       (pre_held),
      .pre_ctx        (pre_ctx),
      .pre_loaded     (pre_loaded),
      .front          (front),
      .feed_flush_req (feed_flush_req),
      .feed_flush_done(feed_flush_done),
      .feed_flush_dropped(feed_flush_dropped),
      .feed_start_valid(feed_start_valid),
      .feed_start_tag (feed_start_tag),
      .dma_cmd_valid  (dma_cmd_valid),
      .dma_cmd_ready  (dma_cmd_ready),
      .dma_cmd        (dma_cmd),
      .dma_cancel     (dma_cancel),
      .dma_done_valid (dma_done_valid),
      .dma_done       (dma_done),
      .dma_error      (dma_error),
      .tile_valid     (tile_valid),
      .tile_ready     (tile_ready),
      .tile           (tile),
      .feed_done_valid(feed_done_valid),
      .feed_done_tag  (feed_done_tag),
      .post_valid     (post_valid),
      .post_ready     (post_ready),
      .post_cmd       (post_cmd),
      .post_done_valid(post_done_valid),
      .post_done_tag  (post_done_tag),
      .quad_want      (quad_want),
      .quad_on        (quad_on)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  string cur_name;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR cycle %0d, %s: %s", cycle, cur_name, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  function automatic logic [7:0] spad_byte(bit half, int line, int b);
    if (line < 0 || line >= SpadLines) return 8'hxx;
    return spad[half][line][8*b+:8];
  endfunction

  function automatic bit in_window(int lo, int hi);
    return lo >= cur.win_base && hi <= cur.win_base + cur.win_lines && lo < hi;
  endfunction

  // job geometry
  function automatic int rows_of(mar_shape_e shape);
    return (shape == SHAPE_FULL) ? Dim : Dim / 2;
  endfunction

  function automatic int cols_of(mar_shape_e shape);
    return (shape == SHAPE_QUARTER) ? Dim / 2 : Dim;
  endfunction

  // window regions in placement order
  typedef struct {
    int kl;
    int a_strip;
    int b_strip;
    int b_slot;
    int a0;
    int a1;
    int out0;
    int out1;
    int out_row;
    int bias;
    int scale;
    int psum;
    int psum_row;
    int lower_end;
    int upper_end;
  } regions_t;

  function automatic regions_t regions(job_cfg_t j);
    regions_t r;
    int tm = rows_of(j.shape);
    int tn = cols_of(j.shape);
    int vec = ceil_lines(j.nb * tn * 4);
    r.kl = ceil_lines(kc_eff(j));
    r.out_row = ceil_lines(j.nb * tn * out_bytes(j.fmt_out));
    r.psum_row = vec;
    r.a0 = j.win_base;
    r.a_strip = (j.trans_a ? LINE_BYTES : tm) * r.kl;
    r.b_strip = (j.trans_b ? tn : LINE_BYTES) * r.kl;
    r.b_slot = j.trans_b ? r.b_strip : 1;
    r.a1 = r.a0 + j.mb * r.a_strip;
    r.out0 = r.a1 + j.mb * r.a_strip;
    r.out1 = r.out0 + j.mb * tm * r.out_row;
    r.bias = r.out1 + j.mb * tm * r.out_row;
    r.scale = r.bias + vec;
    r.psum = r.scale + vec;
    r.lower_end = r.psum + ((j.kc != 0 && j.kc < j.k) ? j.mb * tm * r.psum_row : 0);
    r.upper_end = j.win_base + j.nb * r.b_strip;
    return r;
  endfunction

  function automatic logic [7:0] mem_a(job_cfg_t j, int m, int k);
    int row = j.trans_a ? k : m;
    int col = j.trans_a ? m : k;
    int at = (j.fmt_a == FMT_INT4) ? col / 2 : col;
    return element(j.fmt_a, mem[j.a_addr+longint'(row)*j.a_stride+at], col);
  endfunction

  function automatic logic [7:0] mem_b(job_cfg_t j, int k, int n);
    int row = j.trans_b ? n : k;
    int col = j.trans_b ? k : n;
    int at = (j.fmt_b == FMT_INT4) ? col / 2 : col;
    return element(j.fmt_b, mem[j.b_addr+longint'(row)*j.b_stride+at], col);
  endfunction

  // operand as the feed reads it: stored rows copied from the start of their lines
  function automatic logic [7:0] opd_a(mar_tile_cmd_t t, int i, int k);
    bit int4 = (cur.fmt_a == FMT_INT4);
    int at;
    if (t.a_kmajor) begin
      at = int4 ? k / 2 : k;
      return element(cur.fmt_a,
                     spad_byte(0, int'(t.a_base.line) + i * int'(t.a_row_lines) + at / 32, at % 32),
                     k);
    end
    at = int4 ? i / 2 : i;
    return element(cur.fmt_a, spad_byte(0, int'(t.a_base.line) + k * int'(t.a_row_lines), at), i);
  endfunction

  function automatic logic [7:0] opd_b(mar_tile_cmd_t t, int k, int j);
    bit int4 = (cur.fmt_b == FMT_INT4);
    int at;
    if (t.b_kmajor) begin
      at = int4 ? k / 2 : k;
      return element(cur.fmt_b,
                     spad_byte(1, int'(t.b_base.line) + j * int'(t.b_row_lines) + at / 32, at % 32),
                     k);
    end
    at = int4 ? j / 2 : j;
    return element(cur.fmt_b, spad_byte(1, int'(t.b_base.line) + k * int'(t.b_row_lines), at), j);
  endfunction

  // reference post-processing, integer rules for every mode
  function automatic longint post_value(int acc, int bias, int scale);
    longint x;
    longint p;
    int shift;
    x = acc;
    if (cur.bias_en) x = longint'(int'(acc + bias));
    if (cur.scale_en) begin
      p = x * longint'($signed(scale[15:0]));
      shift = scale[20:16];
      x = (shift == 0) ? p : (p + (longint'(1) << (shift - 1))) >>> shift;
    end
    if (cur.relu && x < 0) x = 0;
    if (cur.clamp_en) begin
      if (x < cur.clamp_min) x = cur.clamp_min;
      if (x > cur.clamp_max) x = cur.clamp_max;
    end
    if (out_bytes(cur.fmt_out) == 1) begin
      if (x > 127) x = 127;
      if (x < -128) x = -128;
    end else begin
      if (x > 64'sh7fff_ffff) x = 64'sh7fff_ffff;
      if (x < -64'sh8000_0000) x = -64'sh8000_0000;
    end
    return x;
  endfunction

  function automatic int mem_word(longint addr);
    return {mem[addr+3], mem[addr+2], mem[addr+1], mem[addr]};
  endfunction

  // independent tile walk: N block, M block, K chunk, M tile, N tile
  tile_exp_t plan_feed[$];
  int plan_total;

  function automatic void plan_tiles(job_cfg_t j);
    int tm = rows_of(j.shape);
    int tn = cols_of(j.shape);
    int kce = kc_eff(j);
    plan_feed.delete();
    for (int nb0 = 0; nb0 < j.n; nb0 += j.nb * tn) begin
      for (int mb0 = 0; mb0 < j.m; mb0 += j.mb * tm) begin
        for (int k0 = 0; k0 < j.k; k0 += kce) begin
          for (int m0 = mb0; m0 < min2(j.m, mb0 + j.mb * tm); m0 += tm) begin
            for (int n0 = nb0; n0 < min2(j.n, nb0 + j.nb * tn); n0 += tn) begin
              tile_exp_t e;
              e.m0 = m0;
              e.n0 = n0;
              e.k0 = k0;
              e.k_len = min2(kce, j.k - k0);
              e.m_valid = min2(tm, j.m - m0);
              e.n_valid = min2(tn, j.n - n0);
              e.mt = (m0 - mb0) / tm;
              e.nt = (n0 - nb0) / tn;
              e.nblk = nb0 / (j.nb * tn);
              e.mblk = mb0 / (j.mb * tm);
              e.kc = k0 / kce;
              e.first_chunk = (k0 == 0);
              e.last_chunk = (k0 + kce >= j.k);
              plan_feed.push_back(e);
            end
          end
        end
      end
    end
    plan_total = plan_feed.size();
  endfunction

  // standby job: the region of each operand that its first tile, or the saved tile and the
  // tiles before it in its visit, reads
  typedef struct {
    job_cfg_t cfg;
    int m_lo;
    int m_hi;
    int n_lo;
    int n_hi;
    int n_blk_hi;
    int k_lo;
    int k_hi;
    int a_strips;
    int b_strips;
    int vectors;
  } standby_t;

  standby_t sb;
  mar_gemm_t sb_gemm;
  int sb_strips;
  int sb_vectors;
  int sb_late;
  bit sb_dropping;
  int sb_after_drop;

  function automatic standby_t standby_region(job_cfg_t j, tile_exp_t e);
    standby_t r;
    int tm = rows_of(j.shape);
    int tn = cols_of(j.shape);
    r.cfg = j;
    r.m_lo = e.mblk * j.mb * tm;
    r.m_hi = min2(j.m, r.m_lo + (e.mt + 1) * tm);
    r.n_lo = e.nblk * j.nb * tn;
    r.n_blk_hi = min2(j.n, r.n_lo + j.nb * tn);
    r.n_hi = (e.mt > 0) ? r.n_blk_hi : min2(j.n, r.n_lo + (e.nt + 1) * tn);
    r.k_lo = e.k0;
    r.k_hi = e.k0 + e.k_len;
    r.a_strips = e.mt + 1;
    r.b_strips = (r.n_hi - r.n_lo + tn - 1) / tn;
    r.vectors = int'(j.bias_en) + int'(j.scale_en);
    return r;
  endfunction

  // DMA model
  dma_op dma_pending[$];
  longint rd_free;
  longint wr_free;
  int dma_cmds;
  // commands of a cancelled job are taken at once and dropped, as the DMA does
  int dma_discards;
  assign dma_cmd_ready = dma_ready_q || dma_cancel;
  longint err_cycle;
  int cmds_after_err;
  int tiles_after_err;
  // A failing command's done waits while the job holds the tile channel, so the job must leave
  // it on the error notice alone, within NoticeBound cycles.
  localparam int NoticeBound = 32;
  longint notice_cycle;
  int notice_exits;
  int notice_worst;

  function automatic void check_load_source(mar_dma_cmd_t c);
    bit in_a;
    bit in_b;
    bit in_v;
    in_a = inside_rows(c, cur.a_addr, cur.a_stride, cur.trans_a ? cur.k : cur.m,
                       stored_bytes(cur.fmt_a, cur.trans_a ? cur.m : cur.k));
    in_b = inside_rows(c, cur.b_addr, cur.b_stride, cur.trans_b ? cur.n : cur.k,
                       stored_bytes(cur.fmt_b, cur.trans_b ? cur.k : cur.n));
    in_v = (cur.bias_en && inside_rows(c, cur.bias_addr, 4 * cur.n, 1, 4 * cur.n)) ||
        (cur.scale_en && inside_rows(c, cur.scale_addr, 4 * cur.n, 1, 4 * cur.n));
    if (!(in_a || in_b || in_v)) begin
      fail($sformatf("load at %0h, %0d rows of %0d bytes, reads outside the operands",
                     c.ext_addr, c.rows, c.row_bytes));
    end
  endfunction

  function automatic void check_standby_load(mar_dma_cmd_t c);
    job_cfg_t j = sb.cfg;
    int vec_bytes = 4 * (sb.n_blk_hi - sb.n_lo);
    bit in_a;
    bit in_b;
    bit in_v;
    if (j.trans_a) in_a = inside_box(c, j.a_addr, j.a_stride, j.fmt_a, sb.k_lo, sb.k_hi, sb.m_lo, sb.m_hi);
    else in_a = inside_box(c, j.a_addr, j.a_stride, j.fmt_a, sb.m_lo, sb.m_hi, sb.k_lo, sb.k_hi);
    if (j.trans_b) in_b = inside_box(c, j.b_addr, j.b_stride, j.fmt_b, sb.n_lo, sb.n_hi, sb.k_lo, sb.k_hi);
    else in_b = inside_box(c, j.b_addr, j.b_stride, j.fmt_b, sb.k_lo, sb.k_hi, sb.n_lo, sb.n_hi);
    in_v = (j.bias_en && inside_rows(c, j.bias_addr + 4 * sb.n_lo, 4 * j.n, 1, vec_bytes)) ||
        (j.scale_en && inside_rows(c, j.scale_addr + 4 * sb.n_lo, 4 * j.n, 1, vec_bytes));
    if (c.op != DMA_LOAD || !(in_a || in_b || in_v)) begin
      fail($sformatf("standby command at %0h, %0d rows of %0d bytes, beyond the first tile",
                     c.ext_addr, c.rows, c.row_bytes));
    end
    if (in_v) sb_vectors++;
    else sb_strips++;
    if (sb_dropping) sb_after_drop++;
  endfunction

  tile_op feed_wait[$];
  tile_op feed_cur;
  longint feed_end;
  tile_op drain_q[$];
  int credits;
  longint ksteps;

  function automatic void tile_ranges(mar_tile_cmd_t t, bit half, output int lo, output int hi);
    if (half == 1'b0) begin
      opd_range(t.a_base, t.a_kmajor, int'(t.a_row_lines), int'(t.m_valid),
                stored_bytes(cur.fmt_a, int'(t.k_len)), int'(t.k_len), lo, hi);
    end else begin
      opd_range(t.b_base, t.b_kmajor, int'(t.b_row_lines), int'(t.n_valid),
                stored_bytes(cur.fmt_b, int'(t.k_len)), int'(t.k_len), lo, hi);
    end
  endfunction

  function automatic void check_load_hazard(mar_dma_cmd_t c);
    int lo;
    int hi;
    int tlo;
    int thi;
    tile_op busy[$];
    dma_range(c, lo, hi);
    busy = feed_wait;
    if (feed_cur != null) busy.push_back(feed_cur);
    foreach (busy[i]) begin
      tile_ranges(busy[i].cmd, c.spad_addr.half, tlo, thi);
      if (overlap(lo, hi, tlo, thi)
          && shares_line(c, busy[i].cmd, c.spad_addr.half ? cur.fmt_b : cur.fmt_a)) begin
        fail($sformatf(
             "load to lines %0d..%0d overwrites tile %0d in flight", lo, hi - 1, busy[i].cmd.tag));
      end
    end
  endfunction

  int group_loads;
  int packed_loads;

  function automatic void dma_accept(mar_dma_cmd_t c);
    dma_op op = new();
    int lo;
    int hi;
    int nbeats;
    longint start;
    op.cmd = c;
    dma_cmds++;
    op.err = (err_at != 0) && (dma_cmds == err_at);
    if (err_cycle >= 0 && cycle > err_cycle + 1) cmds_after_err++;
    if (c.ctx != CTX_ID_W'(cur_ctx)) fail("DMA command with a foreign context");
    if (c.tag[TAG_W-1:SEQ_INST_LSB] != INST) fail($sformatf("DMA tag %0h without the instance bit", c.tag));
    if ((c.op == DMA_STORE) != (c.tag[7:6] == 2'd3)) fail($sformatf("DMA tag %0h, stream code", c.tag));
    dma_range(c, lo, hi);
    if (!in_window(lo, hi)) fail($sformatf("DMA lines %0d..%0d outside window", lo, hi - 1));
    nbeats = dma_beats(c);
    if (pre_held) check_standby_load(c);
    if (c.op == DMA_LOAD) begin
      check_load_hazard(c);
      check_load_source(c);
      // B strips stored K x N loaded several at a time, and packed rows loaded several k at a time
      if (c.spad_addr.half && !cur.trans_b && int'(c.row_bytes) > LINE_BYTES) group_loads++;
      if (c.spad_addr.half && !cur.trans_b && int'(c.ext_stride) != cur.b_stride) packed_loads++;
      // lines in flight hold junk until the load lands
      for (int r = 0; r < int'(c.rows); r++) begin
        for (int l = 0; l < ceil_lines(int'(c.row_bytes)); l++) begin
          int line = int'(c.spad_addr.line) + r * int'(c.spad_stride) + l;
          if (line < SpadLines) begin
            spad[c.spad_addr.half][line] = random_line();
          end
        end
      end
      if (bench) begin
        start   = (rd_free > cycle) ? rd_free : cycle;
        rd_free = start + nbeats;
        op.due  = start + nbeats + BenchLatency;
      end else begin
        op.due = cycle + $urandom_range(300, 1);
      end
      if (pre_held && sb_late > 0) op.due = cycle + $urandom_range(sb_late, sb_late / 2);
    end else if (c.op == DMA_STORE) begin
      for (int r = 0; r < int'(c.rows); r++) begin
        for (int l = 0; l < ceil_lines(int'(c.row_bytes)); l++) begin
          op.snap.push_back(spad[0][int'(c.spad_addr.line)+r*int'(c.spad_stride)+l]);
        end
      end
      if (bench) begin
        start   = (wr_free > cycle) ? wr_free : cycle;
        wr_free = start + nbeats;
        op.due  = start + nbeats + BenchLatency;
      end else begin
        op.due = cycle + $urandom_range(600, 1);
      end
    end else begin
      fail("unexpected DMA op");
      op.due = cycle + 1;
    end
    if (op.err) begin
      if (op.due < cycle + 2) op.due = cycle + 2;
      op.notice = cycle + longint'($urandom_range(int'(op.due - cycle) - 1, 1));
    end
    dma_pending.push_back(op);
  endfunction

  function automatic void dma_complete(dma_op op);
    mar_dma_cmd_t c = op.cmd;
    int s = 0;
    if (c.op == DMA_LOAD) begin
      if (op.err) return;
      for (int r = 0; r < int'(c.rows); r++) begin
        longint src = longint'(c.ext_addr) + longint'(r) * longint'(c.ext_stride);
        for (int l = 0; l < ceil_lines(int'(c.row_bytes)); l++) begin
          logic [LINE_W-1:0] data = '0;
          for (int b = 0; b < LINE_BYTES; b++) begin
            if (l * LINE_BYTES + b < int'(c.row_bytes)) data[8*b+:8] = mem[src+l*LINE_BYTES+b];
          end
          spad[c.spad_addr.half][int'(c.spad_addr.line)+r*int'(c.spad_stride)+l] = data;
        end
      end
    end else begin
      for (int r = 0; r < int'(c.rows); r++) begin
        longint dst = longint'(c.ext_addr) + longint'(r) * longint'(c.ext_stride);
        for (int l = 0; l < ceil_lines(int'(c.row_bytes)); l++) begin
          int line = int'(c.spad_addr.line) + r * int'(c.spad_stride) + l;
          if (spad[0][line] !== op.snap[s])
            fail($sformatf("line %0d changed during its store", line));
          for (int b = 0; b < LINE_BYTES; b++) begin
            if (l * LINE_BYTES + b < int'(c.row_bytes) && !op.err) begin
              mem[dst+l*LINE_BYTES+b] = op.snap[s][8*b+:8];
              wcount[dst+l*LINE_BYTES+b] = wcount[dst+l*LINE_BYTES+b] + 1'b1;
              bytes_stored++;
            end
          end
          s++;
        end
      end
    end
  endfunction

  task automatic step_dma();
    int pick = -1;
    dma_done_valid <= 1'b0;
    dma_error <= 1'b0;
    if (dma_cmd_valid && dma_cmd_ready && dma_cancel) dma_discards++;
    else if (dma_cmd_valid && dma_cmd_ready) dma_accept(dma_cmd);
    foreach (dma_pending[i]) begin
      if (dma_pending[i].err && dma_pending[i].notice == cycle) begin
        dma_error <= 1'b1;
        if (front && notice_cycle < 0) notice_cycle = cycle;
        if (err_cycle < 0) err_cycle = cycle;
      end
    end
    if (notice_cycle >= 0 && front) begin
      if (cycle - notice_cycle > NoticeBound) begin
        fail($sformatf("tile channel held %0d cycles after the error notice", cycle - notice_cycle));
        notice_cycle = -1;
      end
    end else if (notice_cycle >= 0) begin
      notice_exits++;
      if (int'(cycle - notice_cycle) > notice_worst) notice_worst = int'(cycle - notice_cycle);
      notice_cycle = -1;
    end
    foreach (dma_pending[i]) begin
      if (dma_pending[i].due <= cycle && !(dma_pending[i].err && notice_cycle >= 0)
          && (pick < 0 || dma_pending[i].due < dma_pending[pick].due)) begin
        pick = i;
      end
    end
    if (pick >= 0) begin
      dma_complete(dma_pending[pick]);
      dma_done_valid <= 1'b1;
      dma_done.tag   <= dma_pending[pick].cmd.tag;
      dma_done.error <= dma_pending[pick].err;
      if (dma_pending[pick].err && err_cycle < 0) err_cycle = cycle;
      dma_pending.delete(pick);
    end
    dma_ready_q <= bench ? 1'b1 : ($urandom_range(3, 0) != 0);
  endtask

  // feed model
  int tiles_seen;
  int expect_tag;
  int tiles_run;
  int starts_run;
  int flushes_run;
  int dropped_total;
  int withdrawn_total;
  int feed_stall;
  bit flushing;
  bit flush_first;
  int flush_wait;
  int flush_dropped;
  bit dropped_tag[int];
  tile_exp_t first_dropped;
  int resumes_at_drop;

  function automatic void check_tile(mar_tile_cmd_t t, tile_exp_t e);
    regions_t r = regions(cur);
    int tm = rows_of(cur.shape);
    int tn = cols_of(cur.shape);
    int a_off = e.mt * r.a_strip;
    int b_line = r.a0 + e.nt * r.b_slot;
    if (t.a_kmajor == cur.trans_a || t.b_kmajor != cur.trans_b) fail("operand layout flags");
    if (int'(t.a_row_lines) != (cur.trans_a ? 1 : r.kl)) fail("a_row_lines");
    if (int'(t.b_row_lines) != (cur.trans_b ? r.kl : cur.nb)) fail("b_row_lines");
    if (int'(t.k_len) != e.k_len) fail($sformatf("k_len %0d, expected %0d", t.k_len, e.k_len));
    if (int'(t.m_valid) != e.m_valid || int'(t.n_valid) != e.n_valid) begin
      fail($sformatf("tile edges %0dx%0d, expected %0dx%0d", t.m_valid, t.n_valid, e.m_valid,
                     e.n_valid));
    end
    if (t.mode != mode_of(cur) || t.fmt_a != cur.fmt_a || t.fmt_b != cur.fmt_b) fail("formats");
    if (t.shape != cur.shape) fail("shape");
    if (t.a_base.half != 1'b0 || !(int'(t.a_base.line) == r.a0 + a_off ||
                                   int'(t.a_base.line) == r.a1 + a_off)) begin
      fail($sformatf("A strip at line %0d", t.a_base.line));
    end
    if (t.b_base.half != 1'b1 || int'(t.b_base.line) != b_line) begin
      fail($sformatf("B strip at line %0d, expected %0d", t.b_base.line, b_line));
    end
  endfunction

  function automatic void feed_accept(mar_tile_cmd_t t);
    tile_op op = new();
    int lo;
    int hi;
    int kl;
    int bad = 0;
    logic [QUADS-1:0] need = quads_of(cur.shape);
    op.cmd = t;
    tiles_seen++;
    tiles_run++;
    if (flushing && !flush_first) fail("tile accepted during the flush");
    if (err_cycle >= 0 && cycle > err_cycle + 1) tiles_after_err++;
    if ((quad_on & need) != need) fail("tile accepted before the quadrants are on");
    if (t.tag != {INST, 8'(expect_tag)}) begin
      fail($sformatf("tile tag %0h, expected %0h", t.tag, {INST, 8'(expect_tag)}));
    end
    expect_tag++;
    if (plan_feed.size() == 0) begin
      fail("tile beyond the end of the walk");
      op.want = '{default: 0};
    end else begin
      op.want = plan_feed.pop_front();
      check_tile(t, op.want);
    end
    tile_ranges(t, 1'b0, lo, hi);
    if (!in_window(lo, hi)) fail("A strip outside the window");
    tile_ranges(t, 1'b1, lo, hi);
    if (!in_window(lo, hi)) fail("B strip outside the window");
    kl = int'(t.k_len);
    op.a_op = new[Dim * kl];
    op.b_op = new[Dim * kl];
    for (int i = 0; i < Dim; i++) begin
      for (int k = 0; k < kl; k++) begin
        int at = i * kl + k;
        logic [7:0] av = 8'h00;
        logic [7:0] bv = 8'h00;
        if (i < int'(t.m_valid)) begin
          av = opd_a(t, i, k);
          if (av !== mem_a(cur, op.want.m0 + i, op.want.k0 + k) && bad++ < 3) begin
            fail($sformatf("tile %0d reads A(%0d,%0d) as %h", t.tag, op.want.m0 + i,
                           op.want.k0 + k, av));
          end
        end
        if (i < int'(t.n_valid)) begin
          bv = opd_b(t, k, i);
          if (bv !== mem_b(cur, op.want.k0 + k, op.want.n0 + i) && bad++ < 3) begin
            fail($sformatf("tile %0d reads B(%0d,%0d) as %h", t.tag, op.want.k0 + k,
                           op.want.n0 + i, bv));
          end
        end
        op.a_op[at] = av;
        op.b_op[at] = bv;
      end
    end
    feed_wait.push_back(op);
  endfunction

  function automatic void feed_finish(tile_op op);
    mar_tile_cmd_t t = op.cmd;
    int kl = int'(t.k_len);
    for (int i = 0; i < int'(t.m_valid); i++) begin
      for (int k = 0; k < kl; k++) begin
        if (opd_a(t, i, k) !== op.a_op[i*kl+k]) begin
          fail($sformatf("A operand of tile %0d changed while in flight", t.tag));
          return;
        end
      end
    end
    for (int j = 0; j < int'(t.n_valid); j++) begin
      for (int k = 0; k < kl; k++) begin
        if (opd_b(t, k, j) !== op.b_op[j*kl+k]) begin
          fail($sformatf("B operand of tile %0d changed while in flight", t.tag));
          return;
        end
      end
    end
    for (int i = 0; i < Dim; i++) begin
      for (int j = 0; j < Dim; j++) begin
        int sum = 0;
        for (int k = 0; k < kl; k++) begin
          sum += int'($signed(op.a_op[i*kl+k])) * int'($signed(op.b_op[j*kl+k]));
        end
        op.acc[i*Dim+j] = sum;
      end
    end
  endfunction

  function automatic void start_tile(tile_op op);
    if (op.started) return;
    op.started = 1'b1;
    starts_run++;
    feed_start_valid <= 1'b1;
    feed_start_tag   <= op.cmd.tag;
  endfunction

  // at a flush the oldest waiting tile may still start, as if its first k-step were in the
  // issue pipeline, and the rest is dropped
  function automatic void flush_begin(bit taken_now);
    int keep = (feed_wait.size() > int'(taken_now)) ? $urandom_range(1, 0) : 0;
    if (keep != 0) start_tile(feed_wait[0]);
    flush_dropped = 0;
    while (feed_wait.size() > keep) begin
      tile_op op = feed_wait.pop_back();
      first_dropped = op.want;
      plan_feed.push_front(op.want);
      dropped_tag[int'(op.cmd.tag)] = 1'b1;
      tiles_seen--;
      tiles_run--;
      flush_dropped++;
      dropped_total++;
    end
    flush_wait = $urandom_range(8, 1);
  endfunction

  task automatic step_flush();
    feed_flush_done <= 1'b0;
    flush_first = 1'b0;
    if (feed_flush_req && !flushing && !feed_flush_done) begin
      flushing = 1'b1;
      flush_first = 1'b1;
      flushes_run++;
      if (flushes_run > 1) fail("second flush in one run");
    end else if (flushing && !feed_flush_req) begin
      fail("flush request dropped before its done");
      flushing = 1'b0;
    end
  endtask

  task automatic step_feed();
    longint steps;
    feed_done_valid <= 1'b0;
    feed_start_valid <= 1'b0;
    if (tile_valid && tile_ready) feed_accept(tile);
    if (flush_first) flush_begin(tile_valid && tile_ready);
    if (flushing && !flush_first) begin
      if (flush_wait == 0) begin
        feed_flush_done <= 1'b1;
        feed_flush_dropped <= FLUSH_CNT_W'(flush_dropped);
        flushing = 1'b0;
      end else begin
        flush_wait--;
      end
    end
    if (feed_cur != null) ksteps++;
    if (feed_cur != null && cycle >= feed_end) begin
      feed_finish(feed_cur);
      feed_done_valid <= 1'b1;
      feed_done_tag   <= feed_cur.cmd.tag;
      feed_cur.ready = cycle + 2 * Dim;
      drain_q.push_back(feed_cur);
      feed_cur = null;
    end
    if (feed_cur == null && feed_wait.size() != 0 && credits > 0 && !flush_first) begin
      feed_cur = feed_wait.pop_front();
      start_tile(feed_cur);
      credits--;
      // INT4 x INT4 takes two k per cycle
      steps = longint'(feed_cur.cmd.k_len);
      if (feed_cur.cmd.mode == MODE_I4I4) steps = (steps + 1) / 2;
      if (bench) feed_end = cycle + steps;
      else feed_end = cycle + steps / 4 + $urandom_range(40, 0);
    end
    if (tile_boundary !== (tile_valid && tile_ready)) fail("tile_boundary");
    // the feed holds up to four tiles that have not started, and refuses in bursts
    if (feed_stall > 0) feed_stall--;
    else if (!bench && $urandom_range(15, 0) == 0) feed_stall = $urandom_range(30, 1);
    tile_ready <= (feed_wait.size() < 4) && (feed_stall == 0) && (bench || $urandom_range(3, 0) != 0);
  endtask

  // post model
  mar_post_cmd_t post_wait[$];
  tile_op post_tile;
  mar_post_cmd_t post_cur;
  longint post_end;
  int lane_bias[Dim];
  int lane_scale[Dim];
  // lane rule: the first final-chunk tile of a run, and of every N tile after it, loads
  bit lanes_loaded;
  bit lane_fresh;
  int lane_nblk;
  int lane_nt;

  function automatic void check_post_line(int line, string what);
    if (!in_window(line, line + 1)) fail($sformatf("%s write to line %0d outside window", what, line));
    foreach (dma_pending[i]) begin
      int lo;
      int hi;
      dma_range(dma_pending[i].cmd, lo, hi);
      if (dma_pending[i].cmd.op == DMA_STORE && line >= lo && line < hi) begin
        fail($sformatf("%s writes line %0d of a block being stored", what, line));
      end
    end
  endfunction

  function automatic void check_post(mar_post_cmd_t p, tile_exp_t e);
    regions_t r = regions(cur);
    int tm = rows_of(cur.shape);
    int tn = cols_of(cur.shape);
    int ob = out_bytes(cur.fmt_out);
    int col_bytes = e.nt * tn * ob;
    int out_off = e.mt * tm * r.out_row + col_bytes / 32;
    int vec_pos = e.nt * tn * 4;
    bit want_lanes;
    if (p.fmt_out != cur.fmt_out || p.relu != cur.relu || p.clamp_en != cur.clamp_en) begin
      fail("post options");
    end
    if (p.bias_en != (cur.bias_en && e.last_chunk) || p.scale_en != (cur.scale_en && e.last_chunk)) begin
      fail($sformatf("bias_en %0d scale_en %0d on a tile of chunk %0d", p.bias_en, p.scale_en, e.kc));
    end

    // lanes
    want_lanes = (cur.bias_en || cur.scale_en) && e.last_chunk &&
        (lane_fresh || e.nblk != lane_nblk || e.nt != lane_nt);
    if (p.lane_load != want_lanes) begin
      fail($sformatf("lane_load %0d at block %0d/%0d chunk %0d tile %0d/%0d, expected %0d",
                     p.lane_load, e.nblk, e.mblk, e.kc, e.mt, e.nt, want_lanes));
    end
    if ((p.bias_en || p.scale_en) && !p.lane_load && !lanes_loaded) begin
      fail("post command uses lanes that were never loaded");
    end
    if (p.lane_load) lanes_loaded = 1'b1;
    if (e.last_chunk) begin
      lane_fresh = 1'b0;
      lane_nblk  = e.nblk;
      lane_nt    = e.nt;
    end
    if (p.acc_fp != (mode_of(cur) == MODE_FP8)) fail("acc_fp");
    if (p.psum_in != !e.first_chunk || p.psum_out != !e.last_chunk) begin
      fail($sformatf("psum_in %0d psum_out %0d at k0 %0d", p.psum_in, p.psum_out, e.k0));
    end
    if (int'(p.out_line_offset) != col_bytes % 32) fail("out_line_offset");
    if (int'(p.vec_line_offset) != vec_pos % 32) fail("vec_line_offset");
    if (int'(p.out_row_lines) != r.out_row) fail("out_row_lines");
    if (p.out_base.half != 1'b0 || !(int'(p.out_base.line) == r.out0 + out_off ||
                                     int'(p.out_base.line) == r.out1 + out_off)) begin
      fail($sformatf("output tile at line %0d", p.out_base.line));
    end
    if (!e.last_chunk || !e.first_chunk) begin
      if (int'(p.psum_row_lines) != r.psum_row) fail("psum_row_lines");
      if (p.psum_base.half != 1'b0 ||
          int'(p.psum_base.line) != r.psum + e.mt * tm * r.psum_row + vec_pos / 32) begin
        fail($sformatf("partial sums at line %0d", p.psum_base.line));
      end
    end
    if ((cur.bias_en || cur.scale_en) &&
        (int'(p.bias_base.line) != r.bias + vec_pos / 32 ||
         int'(p.scale_base.line) != r.scale + vec_pos / 32)) begin
      fail("vector lines");
    end
  endfunction

  function automatic void post_write(mar_post_cmd_t p, tile_op t);
    int tn = cols_of(cur.shape);
    int ob = out_bytes(cur.fmt_out);
    int acc[Dim*Dim];
    for (int i = 0; i < Dim * Dim; i++) acc[i] = t.acc[i];

    // combine
    if (p.psum_in) begin
      for (int r = 0; r < int'(p.m_valid); r++) begin
        for (int j = 0; j < int'(p.n_valid); j++) begin
          int pos = int'(p.vec_line_offset) + 4 * j;
          int line = int'(p.psum_base.line) + r * int'(p.psum_row_lines) + pos / 32;
          if (!in_window(line, line + 1)) fail("partial sum read outside window");
          acc[r*Dim+j] += int'(spad[0][line][8*(pos%32)+:32]);
        end
      end
    end

    // spill, only the tile's own words of a shared line
    if (p.psum_out) begin
      for (int r = 0; r < int'(p.m_valid); r++) begin
        for (int j = 0; j < tn; j++) begin
          int pos = int'(p.vec_line_offset) + 4 * j;
          int line = int'(p.psum_base.line) + r * int'(p.psum_row_lines) + pos / 32;
          check_post_line(line, "partial sum");
          spad[0][line][8*(pos%32)+:32] = (j < int'(p.n_valid)) ? acc[r*Dim+j] : 0;
        end
      end
      return;
    end

    // outputs, only the tile's own bytes of a shared line
    for (int r = 0; r < int'(p.m_valid); r++) begin
      for (int j = 0; j < tn; j++) begin
        longint v = 0;
        if (j < int'(p.n_valid)) v = post_value(acc[r*Dim+j], lane_bias[j], lane_scale[j]);
        for (int b = 0; b < ob; b++) begin
          int pos = int'(p.out_line_offset) + j * ob + b;
          int line = int'(p.out_base.line) + r * int'(p.out_row_lines) + pos / 32;
          check_post_line(line, "output");
          spad[0][line][8*(pos%32)+:8] = v[8*b+:8];
        end
      end
    end
  endfunction

  task automatic step_post();
    int tn = cols_of(cur.shape);
    post_done_valid <= 1'b0;
    if (post_valid && post_ready) begin
      if (dropped_tag.exists(int'(post_cmd.tag))) fail($sformatf("post command of dropped tile %0d", post_cmd.tag));
      if (post_cmd.tag[TAG_W-1:SEQ_INST_LSB] != INST) fail("post tag without the instance bit");
      post_wait.push_back(post_cmd);
    end
    if (post_tile != null && cycle >= post_end) begin
      post_write(post_cur, post_tile);
      post_done_valid <= 1'b1;
      post_done_tag   <= post_cur.tag;
      credits++;
      post_tile = null;
    end
    if (post_tile == null && post_wait.size() != 0 && drain_q.size() != 0 &&
        drain_q[0].ready <= cycle) begin
      post_cur  = post_wait.pop_front();
      post_tile = drain_q.pop_front();
      if (post_cur.tag != post_tile.cmd.tag) fail("post command out of order with tiles");
      if (post_cur.m_valid != post_tile.cmd.m_valid || post_cur.n_valid != post_tile.cmd.n_valid) begin
        fail("post and tile edges differ");
      end
      check_post(post_cur, post_tile.want);
      if (post_cur.lane_load) begin
        for (int j = 0; j < tn; j++) begin
          int pos = int'(post_cur.vec_line_offset) + 4 * j;
          int bl = int'(post_cur.bias_base.line) + pos / 32;
          int sl = int'(post_cur.scale_base.line) + pos / 32;
          lane_bias[j]  = spad[0][bl][8*(pos%32)+:32];
          lane_scale[j] = spad[0][sl][8*(pos%32)+:32];
          if (cur.bias_en && !in_window(bl, bl + 1)) fail("bias lanes outside window");
          if (cur.scale_en && !in_window(sl, sl + 1)) fail("scale lanes outside window");
        end
      end
      if (bench) post_end = cycle + Dim * ((out_bytes(cur.fmt_out) == 4) ? 4 : 1);
      else post_end = cycle + $urandom_range(140, 1);
    end
    post_ready <= (post_wait.size() < 2) && (bench || $urandom_range(3, 0) != 0);
  endtask

  // quadrant power model
  int quad_delay;

  task automatic step_quad();
    if (quad_on != quad_want) begin
      if (quad_delay == 0) quad_on <= quad_want;
      else quad_delay--;
    end else begin
      quad_delay = bench ? 0 : $urandom_range(40, 5);
    end
  endtask

  // model clock edge
  int resume_writes;
  mar_resume_t last_resume;
  bit stop_resume_seen;
  mar_resume_t stop_resume;
  bit tile_was_valid;
  bit tile_was_taken;
  bit preempt_was;
  longint stop_cycle;
  int accepts;
  int dones;
  mar_job_done_t last_done;
  longint accept_cycle;
  longint done_cycle;
  // the tile channel and the standby job
  bit front_was;
  bit front_fell;
  bit accepted_was;
  bit dispatched;
  bit match_timed;
  longint match_cycle;
  longint first_tile_wait;
  longint first_tile_worst;
  int first_tile_timed;
  longint pre_cycle;
  longint pre_loaded_cycle;
  bit pre_loaded_was;
  localparam int FirstTileBound = 2;

  always @(posedge clk) begin
    if (!rst_n) begin
      dma_ready_q <= 1'b0;
      dma_done_valid <= 1'b0;
      tile_ready <= 1'b0;
      feed_done_valid <= 1'b0;
      post_ready <= 1'b0;
      post_done_valid <= 1'b0;
      quad_on <= '0;
      dma_pending.delete();
      feed_wait.delete();
      drain_q.delete();
      post_wait.delete();
      feed_cur = null;
      post_tile = null;
      credits = 2;
      expect_tag = 0;
      quad_delay = 0;
      tile_was_valid = 1'b0;
      tile_was_taken = 1'b0;
      lanes_loaded = 1'b0;
      feed_flush_done <= 1'b0;
      feed_flush_dropped <= '0;
      feed_start_valid <= 1'b0;
      flushing = 1'b0;
      flush_first = 1'b0;
      feed_stall = 0;
      front_was = 1'b0;
      accepted_was = 1'b0;
      dispatched = 1'b0;
      match_timed = 1'b0;
      pre_loaded_was = 1'b0;
      cycle = 0;
    end else begin
      cycle++;
      if (job_valid && job_ready) begin
        accepts++;
        accept_cycle = cycle;
        if (dispatched) fail("a job accepted while another one runs");
        dispatched = 1'b1;
        front_fell = 1'b0;
        // a held job whose loads are in and whose quadrants are on sends its first tile at once
        match_timed = pre_held && pre_loaded && quad_on == quads_of(cur.shape) && err_at == 0;
        match_cycle = cycle;
      end
      if (pre_valid && pre_ready) begin
        pre_cycle = cycle;
        if (!idle || job_valid) fail("standby job taken while busy");
      end
      if (pre_loaded && !pre_loaded_was) pre_loaded_cycle = cycle;
      pre_loaded_was = pre_loaded;
      if (pre_loaded && !pre_held) fail("pre_loaded without a standby job");
      if (tile_valid && match_timed) begin
        first_tile_wait = cycle - match_cycle;
        if (first_tile_wait > FirstTileBound) begin
          fail($sformatf("first tile %0d cycles after the match", first_tile_wait));
        end
        if (first_tile_wait > first_tile_worst) first_tile_worst = first_tile_wait;
        first_tile_timed++;
        match_timed = 1'b0;
      end

      // the tile channel is held from acceptance until no tile follows and all have started
      if (front && !front_was && !accepted_was) fail("front rose without a job accepted");
      if (!front && front_was) begin
        if (front_fell) fail("front fell twice for one job");
        foreach (feed_wait[i]) begin
          if (!feed_wait[i].started) fail("front fell with a tile in the feed that has not started");
        end
        front_fell = 1'b1;
      end
      if (tile_valid && !front) fail("tile presented without front");
      if (feed_flush_req && !front) fail("flush requested without front");
      if (front && !dispatched) fail("front in idle or standby");
      if (done_valid && front) fail("front still high at done");
      if (done_valid && !front_fell) fail("front never fell");
      front_was = front;
      accepted_was = job_valid && job_ready;
      if (done_valid) begin
        if (!dispatched) fail("done without a dispatched job");
        dispatched = 1'b0;
        dones++;
        last_done  = done;
        done_cycle = cycle;
      end
      if (job_ready && !idle && !(pre_held && job == sb_gemm)) fail("job_ready while busy");
      if (idle && quad_want != '0) fail("quadrants wanted while idle");
      if (quad_want != '0 && quad_want != quads_of(cur.shape)) fail("quadrants for the shape");
      if (resume_wr_valid) begin
        resume_writes++;
        last_resume = resume_wr;
        if (!done_valid || !done.suspended) fail("resume write without a suspended done");
        if (resume_wr_ctx != CTX_ID_W'(cur_ctx)) fail("resume write context");
      end
      if (done_valid && done.suspended && !resume_wr_valid) fail("suspended without a resume write");
      // the point given when the job left the tile channel is the one of its done
      if (stop_resume_valid) begin
        if (front) fail("resume point before the tile channel was left");
        stop_resume_seen = 1'b1;
        stop_resume = resume_wr;
      end
      if (done_valid) begin
        if (done.suspended && !stop_resume_seen) fail("suspended without a resume point at the stop");
        if (done.suspended && stop_resume_seen && resume_wr != stop_resume) begin
          fail("resume point changed after the stop");
        end
        stop_resume_seen = 1'b0;
      end
      if (tile_valid && !tile_was_valid && stop_cycle >= 0 && cycle > stop_cycle + 1) begin
        fail("tile presented after the stop");
      end
      // a stop takes back a tile the feed did not accept, and its tag is used again
      if (tile_was_valid && !tile_was_taken && !tile_valid) begin
        if (stop_cycle < 0 && err_cycle < 0) fail("tile withdrawn without a stop or an error");
        withdrawn_total++;
      end
      tile_was_valid = tile_valid;
      tile_was_taken = tile_valid && tile_ready;
      // the flush request follows a preemption in the same cycle once tiles are in the feed
      if ((preempt_req || abort_req) && !preempt_was && front && tiles_run > 0 && flushes_run == 0 &&
          !feed_flush_req) begin
        fail("no flush request in the cycle of the preemption");
      end
      preempt_was = preempt_req || abort_req;
      step_flush();
      step_dma();
      step_feed();
      step_post();
      step_quad();
    end
  end

  // job set-up and checking
  function automatic int odd_stride(int len);
    int s = len + 2 * $urandom_range(4, 0);
    return (s % 2 == 1) ? s : s + 1;
  endfunction

  function automatic bit window_fits(job_cfg_t j);
    regions_t r = regions(j);
    return r.lower_end <= j.win_base + j.win_lines && r.upper_end <= j.win_base + j.win_lines;
  endfunction

  function automatic void place(ref job_cfg_t j);
    int ob = out_bytes(j.fmt_out);
    longint at = 64 + $urandom_range(31, 0);
    j.a_stride = odd_stride(stored_bytes(j.fmt_a, j.trans_a ? j.m : j.k));
    j.b_stride = odd_stride(stored_bytes(j.fmt_b, j.trans_b ? j.k : j.n));
    // k rows packed without a gap, with the whole of N in one block where it divides
    if (!j.trans_b && $urandom_range(2, 0) == 0) begin
      j.b_stride = stored_bytes(j.fmt_b, j.n);
      if (j.n % cols_of(j.shape) == 0 && j.n / cols_of(j.shape) <= 255) j.nb = j.n / cols_of(j.shape);
    end
    j.c_stride = odd_stride(j.n * ob);
    j.a_addr   = at;
    at += longint'(j.trans_a ? j.k : j.m) * j.a_stride + 64 + $urandom_range(31, 0);
    j.b_addr = at;
    at += longint'(j.trans_b ? j.n : j.k) * j.b_stride + 64 + $urandom_range(31, 0);
    j.bias_addr = at;
    at += 4 * j.n + 64 + $urandom_range(31, 0);
    j.scale_addr = at;
    at += 4 * j.n + 64 + $urandom_range(31, 0);
    j.c_addr = at;
    at += longint'(j.m) * j.c_stride + 64;
    if (at >= MemBytes) $fatal(1, "job does not fit the test memory");
    mem_used = at;
    while (!window_fits(
        j
    )) begin
      if (j.mb > 1 && (j.mb >= j.nb || j.nb == 1)) j.mb--;
      else if (j.nb > 1) j.nb--;
      else $fatal(1, "job does not fit any window");
    end
  endfunction

  // decode retires an odd chunk of a K-contiguous INT4 operand, so no test may present one
  function automatic void place_check(job_cfg_t j);
    bit packed_k = (j.fmt_a == FMT_INT4 && !j.trans_a) || (j.fmt_b == FMT_INT4 && j.trans_b);
    if (!window_fits(j)) $fatal(1, "job does not fit its window");
    if (packed_k && j.kc % 2 == 1 && j.kc < j.k) $fatal(1, "odd chunk of a K-contiguous INT4 operand");
  endfunction

  function automatic void fill_memory(job_cfg_t j);
    for (longint a = 0; a < mem_used; a++) begin
      mem[a] = 8'($urandom());
      wcount[a] = '0;
    end
    bytes_stored = 0;
    for (int x = 0; x < j.n; x++) begin
      mem[j.scale_addr+4*x+0] = 8'($urandom());
      mem[j.scale_addr+4*x+1] = 8'($urandom_range(255, 0));
      mem[j.scale_addr+4*x+2] = 8'($urandom_range(20, 6));
      mem[j.scale_addr+4*x+3] = 8'($urandom());
      {mem[j.bias_addr+4*x+3], mem[j.bias_addr+4*x+2], mem[j.bias_addr+4*x+1],
       mem[j.bias_addr+4*x+0]} = $urandom_range(400_000, 0) - 200_000;
    end
  endfunction

  function automatic void check_result(job_cfg_t j);
    int ob = out_bytes(j.fmt_out);
    int bad = 0;
    for (int r = 0; r < j.m; r++) begin
      for (int c = 0; c < j.n; c++) begin
        int acc = 0;
        longint want;
        longint base = j.c_addr + longint'(r) * j.c_stride + longint'(c) * ob;
        for (int k = 0; k < j.k; k++) begin
          acc += int'($signed(mem_a(j, r, k))) * int'($signed(mem_b(j, k, c)));
        end
        want = post_value(acc, mem_word(j.bias_addr + 4 * c), mem_word(j.scale_addr + 4 * c));
        for (int b = 0; b < ob; b++) begin
          if (wcount[base+b] != 2'd1) begin
            if (bad++ < 5)
              fail($sformatf("C(%0d,%0d) byte %0d written %0d times", r, c, b, wcount[base+b]));
          end
        end
        if (ob == 4 && mem_word(base) != int'(want)) begin
          if (bad++ < 5)
            fail($sformatf("C(%0d,%0d) = %0d, expected %0d", r, c, mem_word(base), want));
        end
        if (ob == 1 && mem[base] != want[7:0]) begin
          if (bad++ < 5)
            fail($sformatf("C(%0d,%0d) = %0d, expected %0d", r, c, $signed(mem[base]), want));
        end
      end
    end
    // every C byte once, so nothing outside C
    if (bytes_stored != longint'(j.m) * j.n * ob) begin
      fail($sformatf("%0d bytes stored for a %0d byte result", bytes_stored, j.m * j.n * ob));
    end
  endfunction

  function automatic mar_gemm_t to_gemm(job_cfg_t j, int ctx);
    mar_gemm_t g = '0;
    g.ctx = CTX_ID_W'(ctx);
    g.desc_idx = RING_IDX_W'($urandom());
    g.fmt_a = j.fmt_a;
    g.fmt_b = j.fmt_b;
    g.fmt_out = j.fmt_out;
    g.shape = j.shape;
    g.trans_a = j.trans_a;
    g.trans_b = j.trans_b;
    g.m = DIM_W'(j.m);
    g.n = DIM_W'(j.n);
    g.k = DIM_W'(j.k);
    g.kc = DIM_W'(j.kc);
    g.mb = BLOCK_W'(j.mb);
    g.nb = BLOCK_W'(j.nb);
    g.relu = j.relu;
    g.bias_en = j.bias_en;
    g.scale_en = j.scale_en;
    g.clamp_en = j.clamp_en;
    g.clamp_min = j.clamp_min;
    g.clamp_max = j.clamp_max;
    g.a_addr = ADDR_W'(j.a_addr);
    g.a_stride = j.a_stride;
    g.b_addr = ADDR_W'(j.b_addr);
    g.b_stride = j.b_stride;
    g.c_addr = ADDR_W'(j.c_addr);
    g.c_stride = j.c_stride;
    g.bias_addr = ADDR_W'(j.bias_addr);
    g.scale_addr = ADDR_W'(j.scale_addr);
    g.win_base = SPAD_LINE_W'(j.win_base);
    g.win_lines = SPAD_WIN_W'(j.win_lines);
    return g;
  endfunction

  function automatic string fmt_name(mar_fmt_e f);
    case (f)
      FMT_INT8: return "i8";
      FMT_INT4: return "i4";
      FMT_E4M3: return "e4m3";
      default: return "e5m2";
    endcase
  endfunction

  function automatic string job_text(job_cfg_t j);
    string shape = (j.shape == SHAPE_FULL) ? "full" : (j.shape == SHAPE_HALF) ? "half" : "quarter";
    return $sformatf(
        "M=%0d N=%0d K=%0d Kc=%0d Mb=%0d Nb=%0d %s x %s out=%0d %s trans=%0d%0d bias=%0d scale=%0d",
        j.m, j.n, j.k, j.kc, j.mb, j.nb, fmt_name(j.fmt_a), fmt_name(j.fmt_b), j.fmt_out, shape,
        j.trans_a, j.trans_b, j.bias_en, j.scale_en);
  endfunction

  task automatic run_job(job_cfg_t j, int fail_at, string name, bit from_reset = 1'b0);
    int dones_before;
    int tiles_before;
    int ctx = $urandom_range(31, 0);
    longint t0;
    cur = j;
    cur_name = $sformatf("%s (%s)", name, job_text(j));
    cur_ctx = ctx;
    place_check(j);
    plan_tiles(j);
    err_at = fail_at;
    err_cycle = -1;
    cmds_after_err = 0;
    tiles_after_err = 0;
    dma_cmds = 0;
    fill_memory(j);
    @(negedge clk);
    if (!idle) fail("not idle between jobs");
    dones_before = dones;
    tiles_before = tiles_seen;
    job = to_gemm(j, ctx);
    job_valid = 1'b1;
    run_begin();
    if (from_reset) rst_n = 1'b1;
    do @(negedge clk); while (accepts == 0 || accept_cycle != cycle);
    if (from_reset && accept_cycle != 1) fail("job not taken in the first cycle after reset");
    job_valid = 1'b0;
    job = '0;
    t0 = cycle;
    while (dones == dones_before) begin
      @(negedge clk);
      if (cycle - t0 > JobTimeout) $fatal(1, "%s: no done after %0d cycles", name, JobTimeout);
    end
    repeat (3) @(negedge clk);
    if (dones != dones_before + 1) fail("more than one done");
    if (last_done.ctx != CTX_ID_W'(ctx)) fail("done context");
    if (dma_pending.size() != 0 || feed_wait.size() != 0 || feed_cur != null || drain_q.size() != 0 ||
        post_wait.size() != 0 || post_tile != null || credits != 2) begin
      fail($sformatf("%s: work in flight after done", name));
    end
    if (fail_at != 0) begin
      if (last_done.status != ST_DMA_ERROR)
        fail($sformatf("%s: status %0d", name, last_done.status));
      if (err_cycle < 0) fail("error was not injected");
      if (cmds_after_err > 1 || tiles_after_err > 1) begin
        fail($sformatf(
             "%s: %0d commands and %0d tiles issued after the error",
             name,
             cmds_after_err,
             tiles_after_err
             ));
      end
      $display("%s: %s, DMA error on command %0d reported after %0d cycles", name, job_text(j),
               fail_at, done_cycle - accept_cycle);
    end else begin
      if (last_done.status != ST_OK) fail($sformatf("%s: status %0d", name, last_done.status));
      if (tiles_seen - tiles_before != plan_total || plan_feed.size() != 0) begin
        fail($sformatf("%s: %0d tiles issued, %0d expected", name, tiles_seen - tiles_before,
                       plan_total));
      end
      check_result(j);
      $display("%s: %s, %0d tiles, %0d cycles", name, job_text(j), plan_total,
               done_cycle - accept_cycle);
    end
  endtask

  // window lines that must survive a suspension: output halves and partial sums
  function automatic bit kept_line(int line);
    regions_t r = regions(cur);
    return (line >= r.out0 && line < r.bias) || (line >= r.psum && line < r.lower_end);
  endfunction

  function automatic logic [LINE_W-1:0] random_line();
    return {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // everything else a suspended job had in the scratchpad may be lost
  function automatic void scramble_spad();
    for (int h = 0; h < 2; h++) begin
      for (int l = 0; l < SpadLines; l++) begin
        if (h == 1 || !kept_line(l)) begin
          spad[h][l] = random_line();
        end
      end
    end
  endfunction

  // requests are levels held until the job ends
  task automatic wait_done(int dones_before, string name);
    longint t0 = cycle;
    while (dones == dones_before) begin
      @(negedge clk);
      if (cycle - t0 > JobTimeout) $fatal(1, "%s: no done after %0d cycles", name, JobTimeout);
    end
    preempt_req = 1'b0;
    repeat (3) @(negedge clk);
    stop_cycle = -1;
    if (dones != dones_before + 1) fail("more than one done");
    if (last_done.ctx != CTX_ID_W'(cur_ctx)) fail("done context");
    if (dma_pending.size() != 0 || feed_wait.size() != 0 || feed_cur != null || drain_q.size() != 0 ||
        post_wait.size() != 0 || post_tile != null || credits != 2) begin
      fail("work in flight after done");
    end
  endtask

  function automatic void run_begin();
    lane_fresh = 1'b1;
    tiles_run = 0;
    starts_run = 0;
    flushes_run = 0;
    dropped_tag.delete();
  endfunction

  task automatic present(mar_gemm_t g);
    @(negedge clk);
    if (!idle) fail("not idle between runs");
    run_begin();
    job = g;
    job_valid = 1'b1;
    do @(negedge clk); while (accept_cycle != cycle);
    job_valid = 1'b0;
    job = '0;
  endtask

  // standby jobs
  task automatic standby_begin(mar_gemm_t g, tile_exp_t first);
    @(negedge clk);
    if (!idle) fail("not idle before the standby job");
    sb = standby_region(cur, first);
    sb_gemm = g;
    sb_strips = 0;
    sb_vectors = 0;
    sb_dropping = 1'b0;
    sb_after_drop = 0;
    pre_job = g;
    pre_valid = 1'b1;
    do @(negedge clk); while (!pre_held);
    pre_valid = 1'b0;
    pre_job = '0;
  endtask

  // 0: loads complete, 1: in set-up, 2: first load accepted
  task automatic standby_wait(int phase, string name);
    longint t0 = cycle;
    case (phase)
      0: begin
        while (!pre_loaded) begin
          @(negedge clk);
          if (cycle - t0 > JobTimeout) $fatal(1, "%s: standby loads never complete", name);
        end
        if (err_at == 0 && (sb_strips != sb.a_strips + sb.b_strips || sb_vectors != sb.vectors)) begin
          fail($sformatf("standby loaded %0d strips and %0d vectors, expected %0d and %0d",
                         sb_strips, sb_vectors, sb.a_strips + sb.b_strips, sb.vectors));
        end
        repeat ($urandom_range(30, 0)) @(negedge clk);
      end
      1: repeat ($urandom_range(15, 0)) @(negedge clk);
      default: begin
        while (sb_strips + sb_vectors == 0) begin
          @(negedge clk);
          if (cycle - t0 > JobTimeout) $fatal(1, "%s: no standby load", name);
        end
        repeat ($urandom_range(3, 0)) @(negedge clk);
      end
    endcase
  endtask

  task automatic dispatch_held(mar_gemm_t g);
    run_begin();
    job = g;
    job_valid = 1'b1;
    do @(negedge clk); while (accept_cycle != cycle);
    job_valid = 1'b0;
    job = '0;
  endtask

  function automatic void job_begin(job_cfg_t j, string name, int fail_at);
    cur = j;
    cur_name = $sformatf("%s (%s)", name, job_text(j));
    cur_ctx = $urandom_range(31, 0);
    place_check(j);
    plan_tiles(j);
    err_at = fail_at;
    err_cycle = -1;
    cmds_after_err = 0;
    tiles_after_err = 0;
    dma_cmds = 0;
    fill_memory(j);
  endfunction

  // a standby job, then the same job dispatched, with or without a failed standby load
  task automatic run_standby(job_cfg_t j, string name, int phase, bit with_error = 1'b0);
    mar_gemm_t g;
    int dones_before;
    int tiles_before;
    int cmds_before;
    standby_t r;
    job_begin(j, name, 0);
    r = standby_region(j, plan_feed[0]);
    if (with_error) err_at = $urandom_range(r.a_strips + r.b_strips + r.vectors, 1);
    g = to_gemm(j, cur_ctx);
    dones_before = dones;
    tiles_before = tiles_seen;
    standby_begin(g, plan_feed[0]);
    standby_wait(with_error ? 0 : phase, name);
    cmds_before = dma_cmds;
    dispatch_held(g);
    wait_done(dones_before, name);
    if (with_error) begin
      if (last_done.status != ST_DMA_ERROR) fail($sformatf("status %0d", last_done.status));
      if (err_cycle < 0) fail("error was not injected");
      if (tiles_seen != tiles_before) fail("a tile was sent after a failed standby load");
      if (dma_cmds != cmds_before) fail("a DMA command was sent after a failed standby load");
      $display("%s: %s, standby load %0d failed, retired at dispatch", name, job_text(j), err_at);
      err_at = 0;
    end else begin
      if (last_done.status != ST_OK) fail($sformatf("status %0d", last_done.status));
      if (tiles_seen - tiles_before != plan_total || plan_feed.size() != 0) begin
        fail($sformatf("%0d tiles issued, %0d expected", tiles_seen - tiles_before, plan_total));
      end
      check_result(j);
      $display("%s: %s, standby phase %0d, %0d tiles, %0d cycles", name, job_text(j), phase,
               plan_total, done_cycle - accept_cycle);
    end
  endtask

  // drop a standby job and run another job of the same context in the same window at once; the
  // dropped loads land late. A mismatching job waits without pre_drop first.
  task automatic run_drop(job_cfg_t j, string name, int phase, bit mismatch);
    mar_gemm_t g;
    mar_gemm_t g2;
    job_cfg_t j2;
    int dones_before;
    int tiles_before;
    int ctx;
    job_begin(j, name, 0);
    ctx = cur_ctx;
    g = to_gemm(j, ctx);
    sb_late = 600;
    standby_begin(g, plan_feed[0]);
    standby_wait(phase, name);
    if (mismatch) begin
      j2 = j;
      g2 = g;
      g2.desc_idx = g.desc_idx + 1'b1;
    end else begin
      j2 = random_job();
      j2.win_base = j.win_base;
      j2.win_lines = j.win_lines;
      place(j2);
      g2 = to_gemm(j2, ctx);
      g2.desc_idx = g.desc_idx;
    end
    job = g2;
    job_valid = 1'b1;
    if (mismatch) begin
      repeat ($urandom_range(40, 10)) begin
        @(negedge clk);
        if (accept_cycle == cycle) fail("a mismatching job was taken over a standby");
      end
    end
    pre_drop = 1'b1;
    sb_dropping = 1'b1;
    @(negedge clk);
    pre_drop = 1'b0;
    while (accept_cycle != cycle) @(negedge clk);
    job_valid = 1'b0;
    job = '0;
    sb_late = 0;
    if (dma_pending.size() != 0) fail("next job taken before the dropped loads landed");
    if (sb_after_drop > 1) fail($sformatf("%0d standby loads after the drop", sb_after_drop));
    sb_dropping = 1'b0;

    // the next job is checked as a job of its own from here
    dones_before = dones;
    tiles_before = tiles_seen;
    cur = j2;
    cur_name = $sformatf("%s, next (%s)", name, job_text(j2));
    place_check(j2);
    plan_tiles(j2);
    fill_memory(j2);
    run_begin();
    wait_done(dones_before, name);
    if (last_done.status != ST_OK) fail($sformatf("status %0d", last_done.status));
    if (tiles_seen - tiles_before != plan_total || plan_feed.size() != 0) begin
      fail($sformatf("%0d tiles issued, %0d expected", tiles_seen - tiles_before, plan_total));
    end
    check_result(j2);
    $display("%s: dropped in phase %0d, then %s, %0d tiles", name, phase, job_text(j2), plan_total);
  endtask

  // wait until a random tile of the run, often the first or the last, is accepted or started
  task automatic wait_tile(int dones_before);
    int remaining = plan_feed.size();
    int target;
    bit on_start = 1'($urandom());
    case ($urandom_range(3, 0))
      0: target = 0;
      1: target = remaining - 1;
      default: target = $urandom_range(remaining - 1, 0);
    endcase
    while (dones == dones_before && (on_start ? starts_run : tiles_run) <= target) @(negedge clk);
    repeat ($urandom_range(3, 0)) begin
      if (dones == dones_before) @(negedge clk);
    end
  endtask

  // preempt up to stops times, resume from each saved point, and require the full result
  task automatic run_preempt(job_cfg_t j, string name, int stops, int max_delay, bit early = 1'b0,
                             bit by_tile = 1'b0, bit via_standby = 1'b0);
    mar_gemm_t g;
    int tiles_before;
    int dones_before;
    int writes_before;
    int suspensions = 0;
    bit finished = 1'b0;
    cur = j;
    cur_name = $sformatf("%s (%s)", name, job_text(j));
    cur_ctx = $urandom_range(31, 0);
    place_check(j);
    plan_tiles(j);
    err_at = 0;
    err_cycle = -1;
    dma_cmds = 0;
    fill_memory(j);
    g = to_gemm(j, cur_ctx);
    tiles_before = tiles_seen;
    while (!finished) begin
      dones_before = dones;
      writes_before = resume_writes;
      if (via_standby && suspensions > 0) begin
        standby_begin(g, plan_feed[0]);
        standby_wait($urandom_range(2, 0), name);
        dispatch_held(g);
      end else begin
        present(g);
      end
      if (suspensions < stops) begin
        // an early stop after a resume lands in set-up or while passing over finished tiles
        int delay = (early && suspensions > 0) ? $urandom_range(40, 0) : $urandom_range(max_delay, 1);
        if (by_tile) wait_tile(dones_before);
        else for (int c = 0; c < delay && dones == dones_before; c++) @(negedge clk);
        if (dones == dones_before) begin
          preempt_req = 1'b1;
          @(negedge clk);
          stop_cycle = cycle;
        end
      end
      wait_done(dones_before, name);
      if (last_done.status != ST_OK) fail($sformatf("status %0d", last_done.status));
      if (last_done.suspended) begin
        suspensions++;
        if (resume_writes != writes_before + 1) fail("no resume write");
        if (plan_feed.size() == 0) begin
          fail("suspended with no tile left");
          finished = 1'b1;
        end else begin
          tile_exp_t e = plan_feed[0];
          // the point is the first tile that the flush dropped, when it dropped any
          if (flush_dropped != 0) begin
            resumes_at_drop++;
            if (e.nblk != first_dropped.nblk || e.mblk != first_dropped.mblk
                || e.kc != first_dropped.kc || e.mt != first_dropped.mt
                || e.nt != first_dropped.nt) begin
              fail("first dropped tile not at the front of the walk");
            end
          end
          if (int'(last_resume.tile) != tiles_seen - tiles_before) begin
            fail($sformatf("resume tile %0d after %0d tiles", last_resume.tile,
                           tiles_seen - tiles_before));
          end
          if (int'(last_resume.n_block) != e.nblk || int'(last_resume.m_block) != e.mblk ||
              int'(last_resume.k_chunk) != e.kc || int'(last_resume.m_tile) != e.mt ||
              int'(last_resume.n_tile) != e.nt) begin
            fail($sformatf("resume at %0d/%0d/%0d/%0d/%0d, next tile %0d/%0d/%0d/%0d/%0d",
                           last_resume.n_block, last_resume.m_block, last_resume.k_chunk,
                           last_resume.m_tile, last_resume.n_tile, e.nblk, e.mblk, e.kc, e.mt,
                           e.nt));
          end
          if (!last_resume.valid || last_resume.desc_idx != g.desc_idx) fail("resume record");
        end
        scramble_spad();
        g.resume = last_resume;
      end else begin
        if (resume_writes != writes_before) fail("resume write for a completed job");
        finished = 1'b1;
      end
    end
    if (tiles_seen - tiles_before != plan_total || plan_feed.size() != 0) begin
      fail($sformatf("%0d tiles issued, %0d expected", tiles_seen - tiles_before, plan_total));
    end
    check_result(j);
    $display("%s: %s, %0d tiles, %0d suspensions", name, job_text(j), plan_total, suspensions);
  endtask

  // abort at a random point, alone or together with a preemption
  task automatic run_abort(job_cfg_t j, string name, mar_status_e status, bit with_preempt,
                           int max_delay);
    int dones_before;
    int writes_before;
    int delay;
    bit aborted = 1'b0;
    cur = j;
    cur_name = $sformatf("%s (%s)", name, job_text(j));
    cur_ctx = $urandom_range(31, 0);
    place_check(j);
    plan_tiles(j);
    err_at = 0;
    err_cycle = -1;
    cmds_after_err = 0;
    tiles_after_err = 0;
    dma_cmds = 0;
    fill_memory(j);
    dones_before = dones;
    writes_before = resume_writes;
    present(to_gemm(j, cur_ctx));
    delay = $urandom_range(max_delay, 0);
    for (int c = 0; c < delay && dones == dones_before; c++) @(negedge clk);
    if (dones == dones_before) begin
      abort_req = 1'b1;
      abort_status = status;
      preempt_req = with_preempt;
      @(negedge clk);
      stop_cycle = cycle;
      err_cycle = cycle;
      aborted = 1'b1;
      abort_req = 1'b0;
      preempt_req = 1'b0;
    end
    wait_done(dones_before, name);
    if (resume_writes != writes_before || last_done.suspended) fail("an aborted job saved a resume point");
    if (aborted) begin
      if (last_done.status != status) fail($sformatf("status %0d", last_done.status));
      if (cmds_after_err > 1 || tiles_after_err > 1) begin
        fail($sformatf("%0d commands and %0d tiles issued after the abort", cmds_after_err,
                       tiles_after_err));
      end
    end else begin
      if (last_done.status != ST_OK) fail($sformatf("status %0d", last_done.status));
      check_result(j);
    end
    $display("%s: %s, %s after %0d cycles", name, job_text(j), aborted ? "aborted" : "completed",
             delay);
  endtask

  // K-contiguous INT4 rows start a chunk on a byte only when Kc is even
  function automatic void even_int4_chunks(ref job_cfg_t j);
    bit packed_k = (j.fmt_a == FMT_INT4 && !j.trans_a) || (j.fmt_b == FMT_INT4 && j.trans_b);
    if (packed_k && j.kc % 2 == 1 && j.kc < j.k) j.kc = (j.kc + 1 < j.k) ? j.kc + 1 : 0;
  endfunction

  function automatic void pick_mode(ref job_cfg_t j, input int mode);
    mar_out_fmt_e int_outs[2] = '{OUT_INT8, OUT_INT32};
    mar_out_fmt_e fp_outs[3] = '{OUT_FP32, OUT_E4M3, OUT_E5M2};
    case (mode)
      0: begin
        j.fmt_a = FMT_INT8;
        j.fmt_b = FMT_INT8;
      end
      1: begin
        j.fmt_a = FMT_INT8;
        j.fmt_b = FMT_INT4;
      end
      2: begin
        j.fmt_a = FMT_INT4;
        j.fmt_b = FMT_INT4;
      end
      default: begin
        j.fmt_a = ($urandom_range(1, 0) != 0) ? FMT_E4M3 : FMT_E5M2;
        j.fmt_b = ($urandom_range(1, 0) != 0) ? FMT_E4M3 : FMT_E5M2;
      end
    endcase
    if (mode < 3) j.fmt_out = int_outs[$urandom_range(1, 0)];
    else j.fmt_out = fp_outs[$urandom_range(2, 0)];
  endfunction

  // Kc cases: none, K, 1, 32, 33, K-1 and random
  function automatic int pick_kc(int k, int which);
    case (which)
      0: return 0;
      1: return k;
      2: return 1;
      3: return 32;
      4: return 33;
      5: return (k > 1) ? k - 1 : 0;
      default: return $urandom_range(k, 1);
    endcase
  endfunction

  function automatic job_cfg_t random_job(int mode = -1, int shape = -1, int kc_case = -1);
    int dims[6] = SMALL ? '{1, 3, 4, 5, 13, 32} : '{1, 31, 32, 33, 100, 256};
    int small_k[5] = '{1, 2, 31, 33, 40};
    job_cfg_t j;
    j.m = dims[$urandom_range(5, 0)];
    j.n = dims[$urandom_range(5, 0)];
    j.k = dims[$urandom_range(5, 0)];
    j.mb = $urandom_range(8, 1);
    j.nb = $urandom_range(8, 1);
    j.trans_a = 1'($urandom());
    j.trans_b = 1'($urandom());
    pick_mode(j, (mode < 0) ? $urandom_range(3, 0) : mode);
    j.shape = mar_shape_e'((shape < 0) ? $urandom_range(2, 0) : shape);
    if (kc_case < 0) kc_case = ($urandom_range(1, 0) != 0) ? $urandom_range(1, 0) : $urandom_range(6, 2);
    // keep the tile count of short chunks within reach
    if (kc_case == 2) begin
      j.k = small_k[$urandom_range(4, 0)];
      j.m = min2(j.m, 33);
      j.n = min2(j.n, 40);
    end
    if (kc_case >= 2 && j.m * j.n > 100 * 100) j.n = 33;
    j.kc = pick_kc(j.k, kc_case);
    even_int4_chunks(j);
    j.relu = 1'($urandom());
    j.bias_en = 1'($urandom());
    j.scale_en = 1'($urandom());
    j.clamp_en = 1'($urandom());
    j.clamp_min = -int'($urandom_range(100_000, 0));
    j.clamp_max = int'($urandom_range(100_000, 0));
    j.win_base = $urandom_range(600, 0);
    j.win_lines = SpadLines - j.win_base;
    place(j);
    return j;
  endfunction

  // small configuration, with the same kinds of cases on smaller matrices
  task automatic small_list(int jobs);
    job_cfg_t j;
    for (int mode = 0; mode < 4; mode++) begin
      for (int shape = 0; shape < 3; shape++) begin
        run_job(random_job(mode, shape), 0, $sformatf("small mode %0d shape %0d", mode, shape));
      end
    end
    for (int kc_case = 2; kc_case < 6; kc_case++) begin
      run_job(random_job(-1, -1, kc_case), 0, $sformatf("small chunks %0d", kc_case));
    end
    // N tiles of one block share the lines of their vectors and partial sums
    for (int i = 0; i < 24; i++) begin
      j = random_job(i % 4, i % 3, (i % 6 == 0) ? 0 : 1 + i % 6);
      j.n = (i % 2 == 0) ? 13 : 32;
      j.nb = 2 + i % 7;
      j.bias_en = 1'b1;
      j.scale_en = 1'b1;
      place(j);
      run_job(j, 0, $sformatf("small vectors %0d", i));
    end
    for (int i = 0; i < jobs; i++) begin
      run_job(random_job(), 0, $sformatf("small random %0d", i));
    end
    for (int i = 0; i < 6; i++) begin
      run_preempt(random_job(i % 4, i % 3, 2 + i % 4), $sformatf("small preempt at tiles %0d", i), 4,
                  0, 1'b0, 1'b1);
    end
    for (int i = 0; i < 6; i++) begin
      run_standby(random_job(i % 4, i % 3, i), $sformatf("small standby %0d", i), i % 3);
    end
    j = random_job(-1, -1, 3);
    run_standby(j, "small standby load error", 0, 1'b1);
    for (int i = 0; i < 3; i++) begin
      run_drop(random_job(), $sformatf("small drop %0d", i), i, i == 2);
    end
    for (int i = 0; i < 2; i++) begin
      run_preempt(random_job(i, i, 3 + i), $sformatf("small resume through standby %0d", i), 3, 0,
                  1'b0, 1'b1, 1'b1);
    end
    for (int i = 0; i < 2; i++) begin
      run_abort(random_job(), $sformatf("small abort %0d", i), (i != 0) ? ST_SW_ABORT : ST_BUDGET_ABORT,
                i != 0, 2000);
    end
    j = random_job(0, 0, 0);
    j.m = 13;
    j.n = 13;
    j.k = 100;
    place(j);
    run_job(j, 4, "small dma error");
  endtask

  // shipped configuration
  task automatic full_list(int jobs);
    job_cfg_t j;
    int unsigned util;
    longint bench_cycles;
    longint bench_ksteps;
    // edge shapes
    j = random_job(0, 0, 0);
    j.m = 1;
    j.n = 1;
    j.k = 1;
    place(j);
    run_job(j, 0, "unit");
    j = random_job(0, 0, 0);
    j.m = 33;
    j.n = 100;
    j.k = 33;
    j.mb = 1;
    j.nb = 8;
    place(j);
    run_job(j, 0, "single M block");
    j = random_job(0, 0, 0);
    j.m = 256;
    j.n = 100;
    j.k = 31;
    j.mb = 3;
    j.nb = 2;
    j.bias_en = 1'b1;
    j.scale_en = 1'b1;
    place(j);
    run_job(j, 0, "ragged blocks");

    j = random_job(0, 0, 0);
    j.m = 256;
    j.n = 64;
    j.k = 1;
    j.mb = 1;
    j.nb = 1;
    place(j);
    run_job(j, 0, "one tile blocks");

    // B stored K x N with packed rows, one block over the whole of N
    j = random_job(0, 0, 0);
    j.m = 40;
    j.n = 128;
    j.k = 96;
    j.mb = 2;
    j.nb = 4;
    j.trans_b = 1'b0;
    place(j);
    j.b_stride = j.n;
    run_job(j, 0, "packed B rows");
    j = random_job(3, 1, 0);
    j.m = 33;
    j.n = 64;
    j.k = 100;
    j.kc = 64;
    j.mb = 1;
    j.nb = 2;
    j.trans_b = 1'b0;
    place(j);
    j.b_stride = j.n;
    run_job(j, 0, "packed B rows, K chunks");

    // every mode in every shape
    for (int mode = 0; mode < 4; mode++) begin
      for (int shape = 0; shape < 3; shape++) begin
        run_job(random_job(mode, shape), 0, $sformatf("mode %0d shape %0d", mode, shape));
      end
    end

    // every Kc case, with chunks on a single M block and on ragged blocks
    for (int kc_case = 2; kc_case < 6; kc_case++) begin
      j = random_job(-1, -1, kc_case);
      run_job(j, 0, $sformatf("chunks %0d", kc_case));
      j = random_job(-1, -1, kc_case);
      j.m = 33;
      j.n = 70;
      j.k = 100;
      j.mb = 1;
      j.nb = 3;
      j.kc = pick_kc(j.k, kc_case);
      even_int4_chunks(j);
      place(j);
      run_job(j, 0, $sformatf("chunks %0d, one M block", kc_case));
      j = random_job(-1, -1, kc_case);
      j.m = 100;
      j.n = 45;
      j.k = 70;
      j.mb = 2;
      j.nb = 1;
      j.kc = pick_kc(j.k, kc_case);
      even_int4_chunks(j);
      j.bias_en = 1'b1;
      j.scale_en = 1'b1;
      place(j);
      run_job(j, 0, $sformatf("chunks %0d, ragged blocks", kc_case));
    end

    // INT4 stored with one row per k takes odd chunks
    j = random_job(2, 2, 4);
    j.trans_a = 1'b1;
    j.trans_b = 1'b0;
    j.m = 45;
    j.n = 37;
    j.k = 100;
    j.kc = 33;
    place(j);
    run_job(j, 0, "int4 rows per k, Kc 33");

    // random jobs
    for (int i = 0; i < jobs; i++) begin
      run_job(random_job(), 0, $sformatf("random %0d", i));
    end

    // preemption at random points, repeatedly, in every mode, shape and chunk case
    for (int i = 0; i < 12; i++) begin
      j = random_job(i % 4, i % 3, (i % 6 == 5) ? 1 : 2 + i % 4);
      j.m = (i % 2 != 0) ? 100 : 70;
      j.n = (i % 2 != 0) ? 45 : 100;
      j.kc = pick_kc(j.k, (i % 6 == 5) ? 1 : 3 + i % 4);
      even_int4_chunks(j);
      place(j);
      run_preempt(j, $sformatf("preempt %0d", i), 3, 3000);
    end
    j = random_job(0, 0, 4);
    j.m = 100;
    j.n = 70;
    j.k = 100;
    j.mb = 2;
    j.nb = 2;
    j.kc = 33;
    j.bias_en = 1'b1;
    j.scale_en = 1'b1;
    place(j);
    run_preempt(j, "preempt often", 20, 1500);
    for (int i = 0; i < 3; i++) begin
      j = random_job(-1, -1, 4);
      j.m = 100;
      j.n = 100;
      j.k = 70;
      j.mb = 3;
      j.nb = 2;
      j.kc = 33;
      even_int4_chunks(j);
      place(j);
      run_preempt(j, $sformatf("preempt early after resume %0d", i), 4, 3000, 1'b1);
    end
    j = random_job(0, 0, 0);
    j.m = 32;
    j.n = 32;
    j.k = 256;
    place(j);
    run_preempt(j, "preempt in the last tile", 1, 600);

    // preemption at chosen tiles with the feed flush, for every chunk case and shape
    for (int i = 0; i < 12; i++) begin
      int kc_case = 2 + i / 3;
      j = random_job(i % 4, i % 3, kc_case);
      if (kc_case != 2) begin
        j.m = (i % 2 != 0) ? 100 : 45;
        j.n = (i % 2 != 0) ? 45 : 70;
        j.k = (i % 2 != 0) ? 100 : 70;
        j.kc = pick_kc(j.k, kc_case);
        even_int4_chunks(j);
      end
      j.bias_en = 1'($urandom_range(3, 0) != 0);
      place(j);
      run_preempt(j, $sformatf("preempt at tiles %0d", i), 6, 0, 1'b0, 1'b1);
    end

    // abort alone and with a preemption in the same cycle
    for (int i = 0; i < 6; i++) begin
      run_abort(random_job(), $sformatf("abort %0d", i), (i % 2 != 0) ? ST_SW_ABORT : ST_BUDGET_ABORT,
                i >= 3, 3000);
    end

    // standby jobs dispatched after their loads, in set-up and with loads in flight, in every
    // shape and chunk case
    for (int i = 0; i < 18; i++) begin
      j = random_job(i % 4, i % 3, i / 3);
      run_standby(j, $sformatf("standby %0d", i), (i + i / 3) % 3);
    end
    for (int i = 0; i < 3; i++) begin
      j = random_job(-1, i, 3 + i);
      even_int4_chunks(j);
      run_standby(j, $sformatf("standby load error %0d", i), 0, 1'b1);
    end

    // a standby job whose B block is one N tile of packed rows, dispatched once its loads, which
    // hold the whole B panel, are complete
    for (int i = 0; i < 2; i++) begin
      int packed_before = packed_loads;
      j = random_job(i == 0 ? 0 : 3, i, 0);
      j.m = 40;
      j.n = 32;
      j.k = 256;
      j.mb = 2;
      j.nb = 1;
      j.trans_b = 1'b0;
      place(j);
      j.b_stride = j.n;
      run_standby(j, $sformatf("standby packed B rows %0d", i), 0);
      if (packed_loads == packed_before) fail("standby B rows of one N tile not packed");
    end

    // drops in every phase, each followed at once by a job of the same context and window
    for (int i = 0; i < 6; i++) begin
      j = random_job(-1, -1, (i % 2 != 0) ? 4 : 0);
      run_drop(j, $sformatf("drop %0d", i), i % 3, i >= 3);
    end

    // resumed jobs that come back through a standby
    for (int i = 0; i < 4; i++) begin
      j = random_job(i, 2 - i % 3, 3 + i % 3);
      j.m = 100;
      j.n = 70;
      j.k = 100;
      j.mb = 2;
      j.nb = 2;
      j.kc = pick_kc(j.k, 3 + i % 3);
      even_int4_chunks(j);
      place(j);
      run_preempt(j, $sformatf("resume through standby %0d", i), 3, 0, 1'b0, 1'b1, 1'b1);
    end

    // reset in mid-job, then a job in the first cycle after reset
    j   = random_job(0, 0, 0);
    j.m = 256;
    j.n = 256;
    j.k = 256;
    place(j);
    cur = j;
    cur_ctx = 3;
    plan_tiles(j);
    fill_memory(j);
    job = to_gemm(j, cur_ctx);
    job_valid = 1'b1;
    run_begin();
    do @(negedge clk); while (accept_cycle != cycle);
    job_valid = 1'b0;
    repeat ($urandom_range(3000, 300)) @(negedge clk);
    if (idle) fail("job ended before the reset");
    // reset lands in the middle of a flush
    preempt_req = 1'b1;
    stop_cycle = cycle;
    @(negedge clk);
    if (!feed_flush_req) fail("no flush before the reset");
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    preempt_req = 1'b0;
    stop_cycle = -1;
    if (!idle || dma_cmd_valid || tile_valid || post_valid || quad_want != '0 || feed_flush_req) begin
      fail("reset state");
    end
    j   = random_job();
    j.m = 100;
    j.n = 256;
    j.k = 100;
    j.kc = pick_kc(j.k, 3 + $urandom_range(3, 0));
    even_int4_chunks(j);
    place(j);
    run_job(j, 0, "after reset", 1'b1);

    // DMA error, then a clean job
    j   = random_job();
    j.m = 100;
    j.n = 100;
    j.k = 100;
    even_int4_chunks(j);
    place(j);
    run_job(j, 4, "dma error");
    j   = random_job();
    j.m = 100;
    j.n = 33;
    j.k = 256;
    even_int4_chunks(j);
    place(j);
    run_job(j, 0, "after error");

    // benchmark schedule
    bench = 1'b1;
    j = random_job(0, 0, 0);
    j.m = 256;
    j.n = 256;
    j.k = 1024;
    j.kc = 0;
    j.mb = 1;
    j.nb = 8;
    j.trans_a = 1'b0;
    j.trans_b = 1'b1;
    j.fmt_out = OUT_INT8;
    j.bias_en = 1'b0;
    j.scale_en = 1'b0;
    j.win_base = 0;
    j.win_lines = SpadLines;
    place(j);
    repeat (300) @(negedge clk);
    bench_ksteps = ksteps;
    run_job(j, 0, "benchmark");
    bench_cycles = done_cycle - accept_cycle;
    bench_ksteps = ksteps - bench_ksteps;
    util = int'((bench_ksteps * 1000) / bench_cycles);
    $display("benchmark 256x256x1024: %0d cycles, %0d k-steps, array busy %0d.%0d%%", bench_cycles,
             bench_ksteps, util / 10, util % 10);
    if (bench_cycles > BenchBudget) fail($sformatf("benchmark over %0d cycles", BenchBudget));

    // standby loads of the benchmark's first tile at the benchmark latency
    job_begin(j, "standby lead", 0);
    standby_begin(to_gemm(j, cur_ctx), plan_feed[0]);
    standby_wait(0, "standby lead");
    $display("standby %0dx%0dx%0d: pre_valid to pre_loaded %0d cycles", j.m, j.n, j.k,
             pre_loaded_cycle - pre_cycle);
    pre_drop = 1'b1;
    @(negedge clk);
    pre_drop = 1'b0;
    while (!idle) @(negedge clk);
  endtask

  initial begin
    job_cfg_t j;
    int jobs;
    errors = 0;
    cycle = 0;
    bench = 1'b0;
    err_at = 0;
    err_cycle = -1;
    notice_cycle = -1;
    notice_exits = 0;
    notice_worst = 0;
    credits = 2;
    expect_tag = 0;
    feed_cur = null;
    post_tile = null;
    preempt_req = 1'b0;
    abort_req = 1'b0;
    abort_status = ST_OK;
    pre_valid = 1'b0;
    pre_drop = 1'b0;
    pre_job = '0;
    sb_gemm = '0;
    sb_late = 0;
    sb_dropping = 1'b0;
    first_tile_worst = 0;
    first_tile_timed = 0;
    flushing = 1'b0;
    flush_first = 1'b0;
    feed_stall = 0;
    dropped_total = 0;
    resumes_at_drop = 0;
    withdrawn_total = 0;
    tiles_run = 0;
    starts_run = 0;
    flushes_run = 0;
    preempt_was = 1'b0;
    stop_cycle = -1;
    resume_writes = 0;
    job_valid = 1'b0;
    job = '0;
    quad_delay = 0;
    rd_free = 0;
    wr_free = 0;
    cur = random_job(0, 0, 0);
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 24;
    for (int h = 0; h < 2; h++) begin
      for (int l = 0; l < SpadLines; l++) begin
        spad[h][l] = random_line();
      end
    end
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    if (SMALL) small_list(jobs);
    else full_list(jobs);

    $display("first tile of a loaded standby job: worst %0d cycles after acceptance over %0d jobs",
             first_tile_worst, first_tile_timed);
    if (first_tile_timed == 0) fail("no first tile of a loaded standby job was timed");

    $display("flushes dropped %0d tiles, and %0d tiles were withdrawn before the feed took them",
             dropped_total, withdrawn_total);
    if (dropped_total == 0) fail("no flush dropped a tile");
    $display("%0d resume points at the first dropped tile", resumes_at_drop);
    if (resumes_at_drop == 0) fail("no resume point at a dropped tile");
    $display("%0d jobs left the tile channel on an error notice, at worst %0d cycles after it",
             notice_exits, notice_worst);
    if (notice_exits == 0) fail("no job held the tile channel at an error notice");
    $display("%0d group loads of B strips, %0d of them over packed rows", group_loads, packed_loads);
    if (!SMALL && (group_loads == 0 || packed_loads == 0)) fail("no group load or no packed load");
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS tb_mar_seq (instance %0d): %0d jobs, %0d cancelled commands dropped", INST, accepts,
             dma_discards);
    $finish;
  end

endmodule
