module tb_mar_seq;
  import mar_pkg::*;

  localparam int Dim = 32;
  localparam int MemBytes = 1 << 22;
  localparam int SpadLines = 1 << SPAD_LINE_W;
  localparam longint JobTimeout = 1_000_000;
  localparam int BenchLatency = 200;
  localparam int BenchBudget = 72_817 - 500;

  typedef struct {
    int m;
    int n;
    int k;
    int mb;
    int nb;
    bit trans_a;
    bit trans_b;
    mar_out_fmt_e fmt_out;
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

  class dma_op;
    mar_dma_cmd_t cmd;
    longint due;
    bit err;
    logic [LINE_W-1:0] snap[$];
  endclass

  class tile_op;
    mar_tile_cmd_t cmd;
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
  logic tile_boundary;
  logic resume_wr_valid;
  logic [CTX_ID_W-1:0] resume_wr_ctx;
  mar_resume_t resume_wr;
  logic dma_cmd_valid;
  logic dma_cmd_ready;
  mar_dma_cmd_t dma_cmd;
  logic dma_done_valid;
  mar_dma_done_t dma_done;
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

  mar_seq #(
      .CFG(MAR_CFG_FULL)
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
      .tile_boundary  (tile_boundary),
      .resume_wr_valid(resume_wr_valid),
      .resume_wr_ctx  (resume_wr_ctx),
      .resume_wr      (resume_wr),
      .dma_cmd_valid  (dma_cmd_valid),
      .dma_cmd_ready  (dma_cmd_ready),
      .dma_cmd        (dma_cmd),
      .dma_done_valid (dma_done_valid),
      .dma_done       (dma_done),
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

  function automatic void fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  function automatic int ceil_lines(int bytes);
    return (bytes + LINE_BYTES - 1) / LINE_BYTES;
  endfunction

  function automatic logic [7:0] spad_byte(bit half, int line, int b);
    if (line < 0 || line >= SpadLines) return 8'hxx;
    return spad[half][line][8*b+:8];
  endfunction

  function automatic bit in_window(int lo, int hi);
    return lo >= cur.win_base && hi <= cur.win_base + cur.win_lines && lo < hi;
  endfunction

  // lines [lo, hi) that a load fills or a store reads
  function automatic void dma_range(mar_dma_cmd_t c, output int lo, output int hi);
    lo = int'(c.spad_addr.line);
    hi = lo + (int'(c.rows) - 1) * int'(c.spad_stride) + ceil_lines(int'(c.row_bytes));
  endfunction

  // lines [lo, hi) that a tile reads from one operand
  function automatic void opd_range(mar_spad_addr_t base, bit kmajor, int row_lines, int rows,
                                    int k_len, output int lo, output int hi);
    lo = int'(base.line);
    if (kmajor) hi = lo + (rows - 1) * row_lines + ceil_lines(k_len);
    else hi = lo + k_len;
  endfunction

  // operand as the feed reads it
  function automatic logic [7:0] opd_a(mar_tile_cmd_t t, int i, int k);
    if (t.a_kmajor)
      return spad_byte(0, int'(t.a_base.line) + i * int'(t.a_row_lines) + k / 32, k % 32);
    return spad_byte(0, int'(t.a_base.line) + k, i);
  endfunction

  function automatic logic [7:0] opd_b(mar_tile_cmd_t t, int k, int j);
    if (t.b_kmajor)
      return spad_byte(1, int'(t.b_base.line) + j * int'(t.b_row_lines) + k / 32, k % 32);
    return spad_byte(1, int'(t.b_base.line) + k, j);
  endfunction

  // reference post-processing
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
    if (cur.fmt_out == OUT_INT8) begin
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

  // DMA model
  dma_op dma_pending[$];
  longint rd_free;
  longint wr_free;
  int dma_cmds;
  longint err_cycle;
  int cmds_after_err;
  int tiles_after_err;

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

  tile_op feed_wait[$];
  tile_op feed_cur;
  longint feed_end;
  tile_op drain_q[$];
  int credits;
  longint ksteps;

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
      if (c.spad_addr.half == 1'b0) begin
        opd_range(busy[i].cmd.a_base, busy[i].cmd.a_kmajor, int'(busy[i].cmd.a_row_lines),
                  int'(busy[i].cmd.m_valid), int'(busy[i].cmd.k_len), tlo, thi);
      end else begin
        opd_range(busy[i].cmd.b_base, busy[i].cmd.b_kmajor, int'(busy[i].cmd.b_row_lines),
                  int'(busy[i].cmd.n_valid), int'(busy[i].cmd.k_len), tlo, thi);
      end
      if (overlap(lo, hi, tlo, thi)) begin
        fail($sformatf(
             "load to lines %0d..%0d overwrites tile %0d in flight", lo, hi - 1, busy[i].cmd.tag));
      end
    end
  endfunction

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
    dma_range(c, lo, hi);
    if (!in_window(lo, hi)) fail($sformatf("DMA lines %0d..%0d outside window", lo, hi - 1));
    nbeats = dma_beats(c);
    if (c.op == DMA_LOAD) begin
      check_load_hazard(c);
      // lines in flight hold junk until the load lands
      for (int l = lo; l < hi && l < SpadLines; l++) begin
        spad[c.spad_addr.half][l] = {
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom()
        };
      end
      if (bench) begin
        start   = (rd_free > cycle) ? rd_free : cycle;
        rd_free = start + nbeats;
        op.due  = start + nbeats + BenchLatency;
      end else begin
        op.due = cycle + $urandom_range(300, 1);
      end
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
    if (dma_cmd_valid && dma_cmd_ready) dma_accept(dma_cmd);
    foreach (dma_pending[i]) begin
      if (dma_pending[i].due <= cycle && (pick < 0 || dma_pending[i].due < dma_pending[pick].due)) begin
        pick = i;
      end
    end
    if (pick >= 0) begin
      dma_complete(dma_pending[pick]);
      dma_done_valid <= 1'b1;
      dma_done.tag   <= dma_pending[pick].cmd.tag;
      dma_done.error <= dma_pending[pick].err;
      if (dma_pending[pick].err) err_cycle = cycle;
      dma_pending.delete(pick);
    end
    dma_cmd_ready <= bench ? 1'b1 : ($urandom_range(3, 0) != 0);
  endtask

  // feed model
  int tiles_seen;
  int expect_tag;

  function automatic void feed_accept(mar_tile_cmd_t t);
    tile_op op = new();
    int lo;
    int hi;
    int kl;
    op.cmd = t;
    tiles_seen++;
    if (err_cycle >= 0 && cycle > err_cycle + 1) tiles_after_err++;
    if (quad_on != 4'b1111) fail("tile accepted before the quadrants are on");
    if (t.tag != TAG_W'(expect_tag)) fail("tile tags out of order");
    expect_tag++;
    if (t.a_kmajor == cur.trans_a || t.b_kmajor != cur.trans_b) fail("operand layout flags");
    if (int'(t.k_len) != cur.k) fail("k_len");
    if (t.mode != MODE_I8I8 || t.shape != SHAPE_FULL) fail("mode or shape");
    opd_range(t.a_base, t.a_kmajor, int'(t.a_row_lines), int'(t.m_valid), int'(t.k_len), lo, hi);
    if (t.a_base.half != 1'b0 || !in_window(lo, hi)) fail("A strip outside its window half");
    opd_range(t.b_base, t.b_kmajor, int'(t.b_row_lines), int'(t.n_valid), int'(t.k_len), lo, hi);
    if (t.b_base.half != 1'b1 || !in_window(lo, hi)) fail("B strip outside its window half");
    kl = int'(t.k_len);
    op.a_op = new[Dim * kl];
    op.b_op = new[Dim * kl];
    for (int i = 0; i < Dim; i++) begin
      for (int k = 0; k < kl; k++) begin
        int at = i * kl + k;
        logic [7:0] av = 8'h00;
        logic [7:0] bv = 8'h00;
        if (i < int'(t.m_valid)) av = opd_a(t, i, k);
        if (i < int'(t.n_valid)) bv = opd_b(t, k, i);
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

  task automatic step_feed();
    feed_done_valid <= 1'b0;
    if (tile_valid && tile_ready) feed_accept(tile);
    if (feed_cur != null) ksteps++;
    if (feed_cur != null && cycle >= feed_end) begin
      feed_finish(feed_cur);
      feed_done_valid <= 1'b1;
      feed_done_tag   <= feed_cur.cmd.tag;
      feed_cur.ready = cycle + 2 * Dim;
      drain_q.push_back(feed_cur);
      feed_cur = null;
    end
    if (feed_cur == null && feed_wait.size() != 0 && credits > 0) begin
      feed_cur = feed_wait.pop_front();
      credits--;
      if (bench) feed_end = cycle + longint'(feed_cur.cmd.k_len);
      else feed_end = cycle + longint'(feed_cur.cmd.k_len) / 4 + $urandom_range(40, 0);
    end
    if (tile_boundary !== (tile_valid && tile_ready)) fail("tile_boundary");
    tile_ready <= (feed_wait.size() < 2) && (bench || $urandom_range(3, 0) != 0);
  endtask

  // post model
  mar_post_cmd_t post_wait[$];
  tile_op post_tile;
  mar_post_cmd_t post_cur;
  longint post_end;
  int lane_bias[Dim];
  int lane_scale[Dim];

  function automatic void post_write(mar_post_cmd_t p, tile_op t);
    int words = (cur.fmt_out == OUT_INT32) ? 4 : 1;
    for (int r = 0; r < int'(p.m_valid); r++) begin
      for (int q = 0; q < words; q++) begin
        int line = int'(p.out_base.line) + r * int'(p.out_row_lines) + q;
        logic [LINE_W-1:0] data = '0;
        if (!in_window(line, line + 1)) fail("post write outside window");
        foreach (dma_pending[i]) begin
          int lo;
          int hi;
          dma_range(dma_pending[i].cmd, lo, hi);
          if (dma_pending[i].cmd.op == DMA_STORE && line >= lo && line < hi) begin
            fail($sformatf("post writes line %0d of a block being stored", line));
          end
        end
        for (int c = 0; c < LINE_BYTES / words; c++) begin
          int j = q * (LINE_BYTES / words) + c;
          longint v = 0;
          if (j < int'(p.n_valid)) v = post_value(t.acc[r*Dim+j], lane_bias[j], lane_scale[j]);
          if (words == 4) data[32*c+:32] = v[31:0];
          else data[8*c+:8] = v[7:0];
        end
        spad[0][line] = data;
      end
    end
  endfunction

  task automatic step_post();
    post_done_valid <= 1'b0;
    if (post_valid && post_ready) post_wait.push_back(post_cmd);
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
      if (post_cur.fmt_out != cur.fmt_out || post_cur.relu != cur.relu ||
          post_cur.bias_en != cur.bias_en || post_cur.scale_en != cur.scale_en) begin
        fail("post options");
      end
      if (post_cur.lane_load) begin
        for (int j = 0; j < Dim; j++) begin
          int bl = int'(post_cur.bias_base.line) + j / 8;
          int sl = int'(post_cur.scale_base.line) + j / 8;
          lane_bias[j]  = spad[0][bl][32*(j%8)+:32];
          lane_scale[j] = spad[0][sl][32*(j%8)+:32];
          if (cur.bias_en && !in_window(bl, bl + 1)) fail("bias lanes outside window");
          if (cur.scale_en && !in_window(sl, sl + 1)) fail("scale lanes outside window");
        end
      end
      if (bench) post_end = cycle + Dim * ((cur.fmt_out == OUT_INT32) ? 4 : 1);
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
  int accepts;
  int dones;
  mar_job_done_t last_done;
  longint accept_cycle;
  longint done_cycle;

  always @(posedge clk) begin
    if (!rst_n) begin
      dma_cmd_ready <= 1'b0;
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
      cycle = 0;
    end else begin
      cycle++;
      if (job_valid && job_ready) begin
        accepts++;
        accept_cycle = cycle;
      end
      if (done_valid) begin
        dones++;
        last_done  = done;
        done_cycle = cycle;
      end
      if (job_ready && !idle) fail("job_ready while busy");
      if (idle && quad_want != '0) fail("quadrants wanted while idle");
      if (resume_wr_valid) fail("resume write in this release");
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
    int kl = ceil_lines(j.k);
    int ob = (j.fmt_out == OUT_INT32) ? 4 : 1;
    int lower = 2 * j.mb * Dim * kl + 2 * j.mb * Dim * ceil_lines(
        j.nb * Dim * ob
    ) + 2 * ceil_lines(
        j.nb * Dim * 4
    );
    int upper = j.nb * Dim * kl;
    return lower <= j.win_lines && upper <= j.win_lines;
  endfunction

  function automatic void place(ref job_cfg_t j);
    int ob = (j.fmt_out == OUT_INT32) ? 4 : 1;
    longint at = 64 + $urandom_range(31, 0);
    j.a_stride = odd_stride(j.trans_a ? j.m : j.k);
    j.b_stride = odd_stride(j.trans_b ? j.k : j.n);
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
      else j.nb--;
    end
  endfunction

  function automatic void place_check(job_cfg_t j);
    if (!window_fits(j)) $fatal(1, "job does not fit its window");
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
    int ob = (j.fmt_out == OUT_INT32) ? 4 : 1;
    int bad = 0;
    for (int r = 0; r < j.m; r++) begin
      for (int c = 0; c < j.n; c++) begin
        int acc = 0;
        longint want;
        longint base = j.c_addr + longint'(r) * j.c_stride + longint'(c) * ob;
        for (int k = 0; k < j.k; k++) begin
          logic [7:0] av;
          logic [7:0] bv;
          av = j.trans_a ? mem[j.a_addr+longint'(k)*j.a_stride+r] : mem[j.a_addr+longint'(r)*j.a_stride+k];
          bv = j.trans_b ? mem[j.b_addr+longint'(c)*j.b_stride+k] : mem[j.b_addr+longint'(k)*j.b_stride+c];
          acc += int'($signed(av)) * int'($signed(bv));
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
    g.fmt_a = FMT_INT8;
    g.fmt_b = FMT_INT8;
    g.fmt_out = j.fmt_out;
    g.shape = SHAPE_FULL;
    g.trans_a = j.trans_a;
    g.trans_b = j.trans_b;
    g.m = DIM_W'(j.m);
    g.n = DIM_W'(j.n);
    g.k = DIM_W'(j.k);
    g.kc = ($urandom_range(1, 0) != 0) ? '0 : DIM_W'(j.k);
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

  task automatic run_job(job_cfg_t j, int fail_at, string name, bit from_reset = 1'b0);
    int dones_before;
    int tiles_before;
    int ctx = $urandom_range(31, 0);
    longint t0;
    cur = j;
    cur_ctx = ctx;
    place_check(j);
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
      $display("%s: M=%0d N=%0d K=%0d, DMA error on command %0d reported after %0d cycles", name,
               j.m, j.n, j.k, fail_at, done_cycle - accept_cycle);
    end else begin
      if (last_done.status != ST_OK) fail($sformatf("%s: status %0d", name, last_done.status));
      if (tiles_seen - tiles_before != ((j.m + Dim - 1) / Dim) * ((j.n + Dim - 1) / Dim)) begin
        fail($sformatf("%s: %0d tiles issued", name, tiles_seen - tiles_before));
      end
      check_result(j);
      $display(
          "%s: M=%0d N=%0d K=%0d Mb=%0d Nb=%0d trans=%0d%0d out=%s bias=%0d scale=%0d, %0d cycles",
          name, j.m, j.n, j.k, j.mb, j.nb, j.trans_a, j.trans_b,
          (j.fmt_out == OUT_INT32) ? "int32" : "int8", j.bias_en, j.scale_en,
          done_cycle - accept_cycle);
    end
  endtask

  function automatic job_cfg_t random_job();
    int dims[6] = '{1, 31, 32, 33, 100, 256};
    job_cfg_t j;
    j.m = dims[$urandom_range(5, 0)];
    j.n = dims[$urandom_range(5, 0)];
    j.k = dims[$urandom_range(5, 0)];
    j.mb = $urandom_range(8, 1);
    j.nb = $urandom_range(8, 1);
    j.trans_a = 1'($urandom());
    j.trans_b = 1'($urandom());
    j.fmt_out = ($urandom_range(1, 0) != 0) ? OUT_INT32 : OUT_INT8;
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

  initial begin
    job_cfg_t j;
    int jobs;
    int unsigned util;
    longint bench_cycles;
    longint bench_ksteps;
    errors = 0;
    cycle = 0;
    bench = 1'b0;
    err_at = 0;
    err_cycle = -1;
    credits = 2;
    expect_tag = 0;
    feed_cur = null;
    post_tile = null;
    preempt_req = 1'b0;
    job_valid = 1'b0;
    job = '0;
    quad_delay = 0;
    rd_free = 0;
    wr_free = 0;
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 24;
    for (int h = 0; h < 2; h++) begin
      for (int l = 0; l < SpadLines; l++) begin
        spad[h][l] = {
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom()
        };
      end
    end
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // edge shapes
    j = random_job();
    j.m = 1;
    j.n = 1;
    j.k = 1;
    place(j);
    run_job(j, 0, "unit");
    j = random_job();
    j.m = 33;
    j.n = 100;
    j.k = 33;
    j.mb = 1;
    j.nb = 8;
    place(j);
    run_job(j, 0, "single M block");
    j = random_job();
    j.m = 256;
    j.n = 100;
    j.k = 31;
    j.mb = 3;
    j.nb = 2;
    j.bias_en = 1'b1;
    j.scale_en = 1'b1;
    place(j);
    run_job(j, 0, "ragged blocks");

    j = random_job();
    j.m = 256;
    j.n = 64;
    j.k = 1;
    j.mb = 1;
    j.nb = 1;
    place(j);
    run_job(j, 0, "one tile blocks");

    // random shapes
    for (int i = 0; i < jobs; i++) begin
      run_job(random_job(), 0, $sformatf("random %0d", i));
    end

    // reset in mid-job, then a job in the first cycle after reset
    j   = random_job();
    j.m = 256;
    j.n = 256;
    j.k = 256;
    place(j);
    cur = j;
    cur_ctx = 3;
    fill_memory(j);
    job = to_gemm(j, cur_ctx);
    job_valid = 1'b1;
    do @(negedge clk); while (accept_cycle != cycle);
    job_valid = 1'b0;
    repeat ($urandom_range(3000, 300)) @(negedge clk);
    if (idle) fail("job ended before the reset");
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    if (!idle || dma_cmd_valid || tile_valid || post_valid || quad_want != '0) fail("reset state");
    j   = random_job();
    j.m = 100;
    j.n = 256;
    j.k = 100;
    place(j);
    run_job(j, 0, "after reset", 1'b1);

    // DMA error, then a clean job
    j   = random_job();
    j.m = 100;
    j.n = 100;
    j.k = 100;
    place(j);
    run_job(j, 4, "dma error");
    j   = random_job();
    j.m = 100;
    j.n = 33;
    j.k = 256;
    place(j);
    run_job(j, 0, "after error");

    // benchmark schedule
    bench = 1'b1;
    j = random_job();
    j.m = 256;
    j.n = 256;
    j.k = 1024;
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

    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS tb_mar_seq: %0d jobs", accepts);
    $finish;
  end

endmodule
