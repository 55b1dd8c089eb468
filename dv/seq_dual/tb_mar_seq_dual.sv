module tb_mar_seq_dual
  import mar_pkg::*;
  import tb_mar_seq_pkg::*;
;

  localparam mar_cfg_t Cfg = MAR_CFG_FULL;
  localparam int Dim = Cfg.ARRAY_DIM;
  localparam int NumCtx = Cfg.NUM_CTX;
  localparam int MemBytes = 1 << 25;
  localparam int SlotBytes = 1 << 20;
  localparam int Slots = MemBytes / SlotBytes;
  localparam int SpadLines = 1 << SPAD_LINE_W;
  localparam int Contexts = 4;
  localparam int WinLines = 2048;
  localparam longint StallLimit = 300_000;
  localparam int FirstTileBound = 2;
  // a standby counts as loaded this long after its last load landed
  localparam int LoadSettle = 64;

  // operand region that a standby job may load: its first tile, or the saved visit up to the
  // saved tile, and the vectors of that N block
  typedef struct {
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
    int pass_over;
  } standby_t;

  typedef enum int {
    J_WAIT,
    J_SUSP,
    J_DONE,
    J_RETIRED
  } job_state_e;

  typedef class run_c;

  class job_c;
    int id;
    int ctx;
    int slot;
    string name;
    job_cfg_t cfg;
    mar_gemm_t gemm;
    tile_exp_t plan[$];
    int plan_total;
    int tiles_net;
    job_state_e state;
    job_c prev;
    job_c next;
    run_c cur_run;
    int runs;
    int suspensions;
    int err_at;
    bit err_done;
    bit abort;
    bit abort_budget;
    longint abort_cycle;
    bit abort_unsent;
    longint mem_used;
    longint bytes_stored;
    longint first_load;
  endclass

  class run_c;
    int id;
    job_c job;
    int inst;
    bit standby;
    bit preempt;
    bit dispatched;
    bit kept;
    bit dropped;
    bit done;
    bit stopped;
    bit stop_req;
    longint stop_req_cycle;
    longint offer_cycle;
    longint dispatch_cycle;
    longint drop_cycle;
    longint stop_cycle;
    longint done_cycle;
    int outstanding;
    int cmds;
    int cmds_dispatched;
    bit err_hit;
    longint err_cycle;
    int cmds_after_err;
    int tiles_after_err;
    standby_t region;
    int sb_strips;
    int sb_vectors;
    // a dropped standby may still present the load it held at the drop
    bit cmd_owed;
    longint last_load_done;
    int tiles_run;
    int starts_run;
    int flushes;
    longint last_start;
    longint first_start;
    bit start_seen;
    bit lane_fresh;
    int lane_nblk;
    int lane_nt;
    longint sb_ext[$];
    int sb_line[$];
    bit sb_half[$];
    bit timed;
    bit first_tile_seen;
    bit dropped_tag[int];
  endclass

  class dma_op;
    mar_dma_cmd_t cmd;
    run_c run;
    longint due;
    bit err;
    // the error notice of a failing command, after its first burst and before its done
    longint notice;
    // the cycle its first burst is handed to the bus, unless a cancel comes first
    longint issue_at;
    bit issued;
    bit cancelled;
    logic [LINE_W-1:0] snap[$];
  endclass

  class tile_op;
    mar_tile_cmd_t cmd;
    run_c run;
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
  int fail_count[string];
  bit running;

  // memory and scratchpad, with the run whose load last filled each line
  logic [7:0] mem[MemBytes];
  logic [1:0] wcount[MemBytes];
  logic [LINE_W-1:0] spad[2][SpadLines];
  int spad_owner[2][SpadLines];

  // DUT ports
  logic job_valid;
  logic job_ready;
  mar_gemm_t job;
  logic done_valid;
  mar_job_done_t done;
  logic idle;
  logic free;
  logic [NumCtx-1:0] ctx_busy;
  logic stop_valid;
  logic start_valid;
  logic [CTX_ID_W-1:0] start_ctx;
  logic preempt_req;
  logic [NumCtx-1:0] abort_pend;
  logic [NumCtx-1:0] abort_budget;
  logic ctx_abort_valid;
  logic [CTX_ID_W-1:0] ctx_abort_ctx;
  logic tile_boundary;
  logic resume_wr_valid;
  logic [CTX_ID_W-1:0] resume_wr_ctx;
  mar_resume_t resume_wr;
  logic standby_valid;
  logic [CTX_ID_W-1:0] standby_ctx;
  logic standby_preempt;
  logic [NumCtx-1:0] ctx_enable;
  logic pre_valid;
  logic pre_ready;
  mar_gemm_t pre_job;
  logic feed_flush_req;
  logic feed_flush_done;
  logic [FLUSH_CNT_W-1:0] feed_flush_dropped;
  logic feed_start_valid;
  logic [TAG_W-1:0] feed_start_tag;
  logic dma_cmd_valid;
  logic dma_cmd_ready;
  logic dma_ready_q;
  logic [SEQ_INSTS-1:0] dma_cancel;
  mar_dma_cmd_t dma_cmd;
  logic dma_done_valid;
  mar_dma_done_t dma_done;
  logic [SEQ_INSTS-1:0] dma_error;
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

  mar_seq_dual #(
      .CFG(Cfg)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .job_valid         (job_valid),
      .job_ready         (job_ready),
      .job               (job),
      .done_valid        (done_valid),
      .done              (done),
      .idle              (idle),
      .free              (free),
      .ctx_busy          (ctx_busy),
      .stop_valid        (stop_valid),
      .start_valid       (start_valid),
      .start_ctx         (start_ctx),
      .preempt_req       (preempt_req),
      .abort_pend        (abort_pend),
      .abort_budget      (abort_budget),
      .ctx_abort_valid   (ctx_abort_valid),
      .ctx_abort_ctx     (ctx_abort_ctx),
      .tile_boundary     (tile_boundary),
      .resume_wr_valid   (resume_wr_valid),
      .resume_wr_ctx     (resume_wr_ctx),
      .resume_wr         (resume_wr),
      .standby_valid     (standby_valid),
      .standby_ctx       (standby_ctx),
      .standby_preempt   (standby_preempt),
      .ctx_enable        (ctx_enable),
      .pre_valid         (pre_valid),
      .pre_ready         (pre_ready),
      .pre_job           (pre_job),
      .feed_flush_req    (feed_flush_req),
      .feed_flush_done   (feed_flush_done),
      .feed_flush_dropped(feed_flush_dropped),
      .feed_start_valid  (feed_start_valid),
      .feed_start_tag    (feed_start_tag),
      .dma_cmd_valid     (dma_cmd_valid),
      .dma_cmd_ready     (dma_cmd_ready),
      .dma_cmd           (dma_cmd),
      .dma_cancel        (dma_cancel),
      .dma_done_valid    (dma_done_valid),
      .dma_done          (dma_done),
      .dma_error         (dma_error),
      .tile_valid        (tile_valid),
      .tile_ready        (tile_ready),
      .tile              (tile),
      .feed_done_valid   (feed_done_valid),
      .feed_done_tag     (feed_done_tag),
      .post_valid        (post_valid),
      .post_ready        (post_ready),
      .post_cmd          (post_cmd),
      .post_done_valid   (post_done_valid),
      .post_done_tag     (post_done_tag),
      .quad_want         (quad_want),
      .quad_on           (quad_on),
      .quad_failed       ('0)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // failures are counted per check, and the first few of each are printed
  function automatic void fail(string check, string msg);
    errors++;
    if (!fail_count.exists(check)) fail_count[check] = 0;
    fail_count[check]++;
    if (fail_count[check] <= 3) $display("ERROR cycle %0d: %s: %s", cycle, check, msg);
  endfunction

  bit trace;

  function automatic void note(string msg);
    if (trace) $display("cycle %0d: %s", cycle, msg);
  endfunction

  function automatic logic [7:0] spad_byte(bit half, int line, int b);
    if (line < 0 || line >= SpadLines) return 8'hxx;
    return spad[half][line][8*b+:8];
  endfunction

  function automatic logic [LINE_W-1:0] junk_line();
    return {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(),
            $urandom()};
  endfunction

  function automatic bit in_window(job_cfg_t j, int lo, int hi);
    return lo >= j.win_base && hi <= j.win_base + j.win_lines && lo < hi;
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

  function automatic int mem_word(longint addr);
    return {mem[addr+3], mem[addr+2], mem[addr+1], mem[addr]};
  endfunction

  function automatic void tile_ranges(job_cfg_t j, mar_tile_cmd_t t, bit half, output int lo,
                                      output int hi);
    if (half == 1'b0) begin
      opd_range(t.a_base, t.a_kmajor, int'(t.a_row_lines), int'(t.m_valid),
                stored_bytes(j.fmt_a, int'(t.k_len)), int'(t.k_len), lo, hi);
    end else begin
      opd_range(t.b_base, t.b_kmajor, int'(t.b_row_lines), int'(t.n_valid),
                stored_bytes(j.fmt_b, int'(t.k_len)), int'(t.k_len), lo, hi);
    end
  endfunction

  // operand as the feed reads it: stored rows copied from the start of their lines
  function automatic logic [7:0] opd_a(job_cfg_t j, mar_tile_cmd_t t, int i, int k);
    bit int4 = (j.fmt_a == FMT_INT4);
    int at;
    if (t.a_kmajor) begin
      at = int4 ? k / 2 : k;
      return element(j.fmt_a,
                     spad_byte(0, int'(t.a_base.line) + i * int'(t.a_row_lines) + at / 32, at % 32),
                     k);
    end
    at = int4 ? i / 2 : i;
    return element(j.fmt_a, spad_byte(0, int'(t.a_base.line) + k * int'(t.a_row_lines), at), i);
  endfunction

  function automatic logic [7:0] opd_b(job_cfg_t j, mar_tile_cmd_t t, int k, int col);
    bit int4 = (j.fmt_b == FMT_INT4);
    int at;
    if (t.b_kmajor) begin
      at = int4 ? k / 2 : k;
      return element(j.fmt_b,
                     spad_byte(1, int'(t.b_base.line) + col * int'(t.b_row_lines) + at / 32, at % 32),
                     k);
    end
    at = int4 ? col / 2 : col;
    return element(j.fmt_b, spad_byte(1, int'(t.b_base.line) + k * int'(t.b_row_lines), at), col);
  endfunction

  // reference post-processing, integer rules for every mode
  function automatic longint post_value(job_cfg_t j, int acc, int bias, int scale);
    longint x;
    longint p;
    int shift;
    x = acc;
    if (j.bias_en) x = longint'(int'(acc + bias));
    if (j.scale_en) begin
      p = x * longint'($signed(scale[15:0]));
      shift = scale[20:16];
      x = (shift == 0) ? p : (p + (longint'(1) << (shift - 1))) >>> shift;
    end
    if (j.relu && x < 0) x = 0;
    if (j.clamp_en) begin
      if (x < j.clamp_min) x = j.clamp_min;
      if (x > j.clamp_max) x = j.clamp_max;
    end
    if (out_bytes(j.fmt_out) == 1) begin
      if (x > 127) x = 127;
      if (x < -128) x = -128;
    end else begin
      if (x > 64'sh7fff_ffff) x = 64'sh7fff_ffff;
      if (x < -64'sh8000_0000) x = -64'sh8000_0000;
    end
    return x;
  endfunction

  // independent tile walk: N block, M block, K chunk, M tile, N tile
  function automatic void plan_tiles(job_c jb);
    job_cfg_t j = jb.cfg;
    int tm = rows_of(j.shape);
    int tn = cols_of(j.shape);
    int kce = kc_eff(j);
    jb.plan.delete();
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
              jb.plan.push_back(e);
            end
          end
        end
      end
    end
    jb.plan_total = jb.plan.size();
  endfunction

  function automatic standby_t standby_region(job_cfg_t j, tile_exp_t e);
    standby_t r;
    int tm = rows_of(j.shape);
    int tn = cols_of(j.shape);
    int tiles_n;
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
    tiles_n = (r.n_blk_hi - r.n_lo + tn - 1) / tn;
    r.pass_over = e.mt * tiles_n + e.nt;
    return r;
  endfunction

  // runs and their instances
  run_c inst_run[1<<SEQ_INST_W];
  int inst_tag[1<<SEQ_INST_W];
  run_c runs_live[$];
  run_c front_run;
  int run_ids;
  mar_resume_t resume_held[int];
  run_c last_stopped;
  longint front_gone;

  function automatic bit quiet(run_c r);
    return r.done || (r.dropped && r.outstanding == 0);
  endfunction

  function automatic string run_text(run_c r);
    return $sformatf("job %0d (context %0d, %s) run %0d on instance %0d", r.job.id, r.job.ctx,
                     r.job.name, r.id, r.inst);
  endfunction

  // The oldest run that has no instance yet. A dropped standby matches just after its drop, and
  // later only while it may still present the load it held when it was dropped, because the pool
  // grants that load only when no dispatched job has a command waiting.
  function automatic run_c find_unbound(int ctx);
    foreach (runs_live[i]) begin
      run_c c = runs_live[i];
      if (c.inst >= 0 || c.done) continue;
      if (ctx >= 0 && c.job.ctx != ctx) continue;
      if (ctx < 0 && c != front_run) continue;
      if (c.dropped && cycle > c.drop_cycle + 2 && !c.cmd_owed) continue;
      return c;
    end
    return null;
  endfunction

  // a new run of a context shows that no dropped standby of the context still holds a load
  function automatic void settle_dropped(int ctx);
    foreach (runs_live[i]) begin
      if (runs_live[i].job.ctx == ctx && runs_live[i].dropped) runs_live[i].cmd_owed = 1'b0;
    end
  endfunction

  // the run behind a command of an instance: the run bound to it, or a new run of the context
  function automatic run_c owner_of(int inst, int ctx, string what);
    run_c r;
    run_c n;
    if (inst >= SEQ_INSTS) begin
      fail("instance field", $sformatf("%s with instance %0d", what, inst));
      return null;
    end
    r = inst_run[inst];
    if (r != null && !r.done && (ctx < 0 || r.job.ctx == ctx)) begin
      if (!(r.dropped && cycle > r.drop_cycle + 2)) return r;
      n = find_unbound(ctx);
      if (n == null) return r;
      if (r.outstanding > 0) begin
        fail("instance reused before dropped loads landed",
             $sformatf("%s of %s while %0d loads of dropped %s are in flight", what, run_text(n),
                       r.outstanding, run_text(r)));
      end
    end else if (r != null && !quiet(r)) begin
      fail("instance shared", $sformatf("%s of context %0d from instance %0d, which holds %s", what,
                                        ctx, inst, run_text(r)));
      return null;
    end
    n = find_unbound(ctx);
    if (n == null) begin
      fail("command of no job", $sformatf("%s of context %0d from instance %0d matches no job",
                                          what, ctx, inst));
      return null;
    end
    n.inst = inst;
    inst_run[inst] = n;
    return n;
  endfunction

  // instances that hold a job, a standby or a dropped standby's loads, with a short grace
  function automatic int instances_busy();
    int busy = 0;
    foreach (runs_live[i]) begin
      run_c r = runs_live[i];
      if (r.done && cycle > r.done_cycle + 2) continue;
      if (r.dropped && r.outstanding == 0 && !r.cmd_owed && cycle > r.drop_cycle + 2 &&
          cycle > r.last_load_done + 2) begin
        continue;
      end
      busy++;
    end
    return busy;
  endfunction

  function automatic bit ctx_active(int ctx);
    foreach (runs_live[i]) begin
      run_c r = runs_live[i];
      if (r.job.ctx != ctx) continue;
      if (r.dispatched && !r.done) return 1'b1;
      // a dropped standby's instance goes idle a few cycles after its last load lands
      if (r.standby && !r.dispatched && !(r.dropped && r.outstanding == 0 && !r.cmd_owed &&
                                          cycle > r.last_load_done + 2)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // loads of a job: operand rows, and for a standby only what its first tile needs
  function automatic void check_load_source(run_c r, mar_dma_cmd_t c);
    job_cfg_t j = r.job.cfg;
    bit in_a;
    bit in_b;
    bit in_v;
    in_a = inside_rows(c, j.a_addr, j.a_stride, j.trans_a ? j.k : j.m,
                       stored_bytes(j.fmt_a, j.trans_a ? j.m : j.k));
    in_b = inside_rows(c, j.b_addr, j.b_stride, j.trans_b ? j.n : j.k,
                       stored_bytes(j.fmt_b, j.trans_b ? j.k : j.n));
    in_v = (j.bias_en && inside_rows(c, j.bias_addr, 4 * j.n, 1, 4 * j.n)) ||
        (j.scale_en && inside_rows(c, j.scale_addr, 4 * j.n, 1, 4 * j.n));
    if (!(in_a || in_b || in_v)) begin
      fail("load source", $sformatf("%s: load at %0h, %0d rows of %0d bytes, outside the operands",
                                    run_text(r), c.ext_addr, c.rows, c.row_bytes));
    end
  endfunction

  function automatic void check_standby_load(run_c r, mar_dma_cmd_t c);
    job_cfg_t j = r.job.cfg;
    standby_t sb = r.region;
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
      fail("standby beyond first tile", $sformatf(
           "%s: standby command at %0h, %0d rows of %0d bytes", run_text(r), c.ext_addr, c.rows,
           c.row_bytes));
    end
    if (in_v) r.sb_vectors++;
    else r.sb_strips++;
    if (r.sb_strips > sb.a_strips + sb.b_strips || r.sb_vectors > sb.vectors) begin
      fail("standby load count", $sformatf("%s: %0d strips and %0d vectors, expected %0d and %0d",
                                           run_text(r), r.sb_strips, r.sb_vectors,
                                           sb.a_strips + sb.b_strips, sb.vectors));
    end
    r.sb_ext.push_back(longint'(c.ext_addr));
    r.sb_line.push_back(int'(c.spad_addr.line));
    r.sb_half.push_back(c.spad_addr.half);
  endfunction

  function automatic bit standby_loaded(run_c r);
    return r.sb_strips == r.region.a_strips + r.region.b_strips &&
        r.sb_vectors == r.region.vectors && r.outstanding == 0 &&
        cycle >= r.last_load_done + LoadSettle + r.region.pass_over;
  endfunction

  // DMA model
  dma_op dma_pending[$];
  int dma_total;
  int loads_urgent;
  int dma_discarded;
  int dma_stall;
  bit dma_waiting;
  logic [TAG_W-1:0] dma_wait_tag;
  longint dma_wait_since;
  int dma_cancelled;

  function automatic bit inst_cancelled(logic [TAG_W-1:0] tag);
    int inst = int'(tag[TAG_W-1:SEQ_INST_LSB]);
    return inst < SEQ_INSTS && dma_cancel[inst];
  endfunction

  // an instance holds a DMA command: a held standby, or a dispatched job
  function automatic bit cmd_waiting(bit standby);
    for (int i = 0; i < SEQ_INSTS; i++) begin
      if (dut.seq_dma_valid[i] && !dut.seq_idle[i] && !dut.dropping_q[i]
          && dut.seq_pre_held[i] == standby) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // a run holds an accepted command whose first burst is still a few cycles away
  function automatic bit run_unissued(run_c r);
    foreach (dma_pending[i]) begin
      if (dma_pending[i].run == r && !dma_pending[i].issued && !dma_pending[i].cancelled
          && dma_pending[i].issue_at > cycle + 3) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Half of the drops and aborts that find a command waiting also stall the port for a few
  // cycles, so that the cancel meets that command at the port.
  function automatic void hold_port(bit standby);
    if (cmd_waiting(standby) && dma_stall == 0 && $urandom_range(1, 0) == 0) begin
      dma_stall = $urandom_range(8, 2);
    end
  endfunction

  // the DMA discards a command of a cancelled instance at once, and never stalls it
  assign dma_cmd_ready = dma_ready_q || (dma_cmd_valid && inst_cancelled(dma_cmd.tag));

  // work of a job that the DMA must no longer start: a standby its instance drops, or a job
  // aborted by software
  function automatic bit run_stopped(run_c r, int inst);
    return (r.standby && !r.dispatched && inst < SEQ_INSTS && dut.dropping_q[inst])
        || (r.dispatched && r.job.abort && !r.job.abort_budget && cycle > r.job.abort_cycle + 1);
  endfunction

  function automatic bit run_cancelled(run_c r);
    return r.dropped || (r.job.abort && !r.job.abort_budget);
  endfunction

  tile_op feed_wait[$];
  tile_op feed_cur;
  longint feed_end;
  tile_op drain_q[$];
  int credits;

  // a load must not overwrite lines that a tile in the feed reads, of any job
  function automatic void check_load_hazard(run_c r, mar_dma_cmd_t c);
    int lo;
    int hi;
    int tlo;
    int thi;
    tile_op busy[$];
    dma_range(c, lo, hi);
    busy = feed_wait;
    if (feed_cur != null) busy.push_back(feed_cur);
    foreach (busy[i]) begin
      tile_ranges(busy[i].run.job.cfg, busy[i].cmd, c.spad_addr.half, tlo, thi);
      if (overlap(lo, hi, tlo, thi) && shares_line(c, busy[i].cmd, c.spad_addr.half
          ? busy[i].run.job.cfg.fmt_b : busy[i].run.job.cfg.fmt_a)) begin
        fail("load over a tile in flight", $sformatf(
             "%s: load to lines %0d..%0d of half %0d overwrites tile %0h of %s", run_text(r), lo,
             hi - 1, c.spad_addr.half, busy[i].cmd.tag, run_text(busy[i].run)));
      end
    end
  endfunction

  // within a context, a GEMM loads only after its predecessor's stores have their responses
  function automatic void check_context_order(run_c r, mar_dma_cmd_t c);
    job_c p = r.job.prev;
    if (r.job.first_load < 0) r.job.first_load = cycle;
    if (p == null || p.state == J_RETIRED) return;
    foreach (dma_pending[i]) begin
      if (dma_pending[i].run.job == p && dma_pending[i].cmd.op == DMA_STORE) begin
        fail("context order", $sformatf("%s loads while a store of job %0d is in flight",
                                        run_text(r), p.id));
        return;
      end
    end
  endfunction

  function automatic void dma_accept(mar_dma_cmd_t c);
    dma_op op = new();
    run_c r;
    int lo;
    int hi;
    bit want_urgent;
    op.cmd = c;
    dma_total++;
    r = owner_of(int'(c.tag[TAG_W-1:SEQ_INST_LSB]), int'(c.ctx), "DMA command");
    if (r == null) return;
    op.run = r;
    r.cmds++;
    if (r.dispatched) r.cmds_dispatched++;
    if (r.done) fail("command after done", run_text(r));
    if (r.dropped && cycle > r.drop_cycle + 1) r.cmd_owed = 1'b0;
    if (run_stopped(r, int'(c.tag[TAG_W-1:SEQ_INST_LSB]))) begin
      fail("command taken after a drop or abort", $sformatf("%s: op %0d at %0h", run_text(r), c.op,
                                                            c.ext_addr));
    end
    if (r.err_cycle >= 0 && cycle > r.err_cycle + 1) r.cmds_after_err++;
    if (r.job.abort && r.stop_req && cycle > r.job.abort_cycle + 1 && !r.job.abort_budget) begin
      r.cmds_after_err++;
    end
    if (!r.job.err_done && r.job.err_at != 0 && r.cmds == r.job.err_at) op.err = 1'b1;
    if ((c.op == DMA_STORE) != (c.tag[7:6] == 2'd3)) begin
      fail("stream code", $sformatf("%s: tag %0h of op %0d", run_text(r), c.tag, c.op));
    end
    dma_range(c, lo, hi);
    if (!in_window(r.job.cfg, lo, hi)) begin
      fail("DMA outside window", $sformatf("%s: lines %0d..%0d", run_text(r), lo, hi - 1));
    end

    // Urgent marks the loads of a held would-be preemptor and changes at its dispatch. A command
    // that waits at the port keeps the flag it was granted with.
    want_urgent = c.op == DMA_LOAD && r.standby && r.preempt && !r.dispatched && !r.dropped;
    if (c.urgent) loads_urgent++;
    if (!(r.dispatched && dma_wait_since <= r.dispatch_cycle + 2)
        && !(r.dropped && cycle <= r.drop_cycle + 2)
        && c.urgent != want_urgent) begin
      fail("urgent flag", $sformatf("%s: urgent %0d on op %0d, expected %0d", run_text(r),
                                    c.urgent, c.op, want_urgent));
    end

    if (r.standby && !r.dispatched) check_standby_load(r, c);
    // a resumed standby's passed-over tiles free their slots, so a later visit may load them again
    if (r.kept && r.dispatched && !r.first_tile_seen && c.op == DMA_LOAD && !r.job.gemm.resume.valid) begin
      foreach (r.sb_ext[i]) begin
        if (r.sb_ext[i] == longint'(c.ext_addr) && r.sb_line[i] == int'(c.spad_addr.line) &&
            r.sb_half[i] == c.spad_addr.half) begin
          fail("standby strip loaded again", $sformatf("%s: load at %0h to line %0d", run_text(r),
                                                       c.ext_addr, c.spad_addr.line));
        end
      end
    end

    if (c.op == DMA_LOAD) begin
      check_load_hazard(r, c);
      check_load_source(r, c);
      check_context_order(r, c);
      // lines in flight hold junk until the load lands
      for (int row = 0; row < int'(c.rows); row++) begin
        for (int l = 0; l < ceil_lines(int'(c.row_bytes)); l++) begin
          int line = int'(c.spad_addr.line) + row * int'(c.spad_stride) + l;
          if (line < SpadLines) begin
            spad[c.spad_addr.half][line] = junk_line();
            spad_owner[c.spad_addr.half][line] = -1;
          end
        end
      end
      op.due = cycle + $urandom_range(300, 1);
      if (r.dropped) op.due = cycle + $urandom_range(600, 300);
    end else if (c.op == DMA_STORE) begin
      if (!r.dispatched) fail("store of a standby job", run_text(r));
      for (int row = 0; row < int'(c.rows); row++) begin
        for (int l = 0; l < ceil_lines(int'(c.row_bytes)); l++) begin
          op.snap.push_back(spad[0][int'(c.spad_addr.line)+row*int'(c.spad_stride)+l]);
        end
      end
      op.due = cycle + $urandom_range(600, 1);
      if (r.job.next != null && r.job.next.first_load >= 0) begin
        fail("context order", $sformatf("%s stores after job %0d of its context loaded",
                                        run_text(r), r.job.next.id));
      end
    end else begin
      fail("DMA op", $sformatf("%s: op %0d", run_text(r), c.op));
      op.due = cycle + 1;
    end
    // a held standby's loads land late now and then, so that a drop finds them in flight
    if (c.op == DMA_LOAD && r.standby && !r.dispatched && $urandom_range(3, 0) == 0) begin
      op.due = cycle + $urandom_range(900, 300);
    end
    op.issue_at = cycle + (($urandom_range(3, 0) == 0) ? $urandom_range(60, 5) : $urandom_range(4, 0));
    if (op.issue_at >= op.due) op.issue_at = op.due - 1;
    if (op.err) begin
      if (op.due < op.issue_at + 2) op.due = op.issue_at + 2;
      op.notice = op.issue_at + longint'($urandom_range(int'(op.due - op.issue_at) - 1, 1));
    end
    r.outstanding++;
    dma_pending.push_back(op);
  endfunction

  // a command taken while its instance is cancelled
  function automatic void dma_discard(mar_dma_cmd_t c);
    run_c r;
    dma_discarded++;
    r = owner_of(int'(c.tag[TAG_W-1:SEQ_INST_LSB]), int'(c.ctx), "discarded DMA command");
    if (r == null) return;
    r.cmd_owed = 1'b0;
    if (!run_cancelled(r)) fail("command of a live job discarded", run_text(r));
  endfunction

  // An accepted command hands its first burst to the bus at issue_at. A cancel of its instance
  // before then ends it with an error and no transfer, and a burst of a dropped or aborted job
  // must never be issued after its drop or abort.
  function automatic void dma_issue();
    foreach (dma_pending[i]) begin
      dma_op op = dma_pending[i];
      if (op.issued || op.cancelled) continue;
      if (inst_cancelled(op.cmd.tag)) begin
        if (!run_cancelled(op.run)) fail("command of a live job cancelled", run_text(op.run));
        op.cancelled = 1'b1;
        op.err = 1'b1;
        op.due = cycle + $urandom_range(3, 1);
        dma_cancelled++;
      end else if (cycle >= op.issue_at) begin
        op.issued = 1'b1;
        if (run_stopped(op.run, int'(op.cmd.tag[TAG_W-1:SEQ_INST_LSB]))) begin
          fail("burst issued after a drop or abort", $sformatf(
               "%s: op %0d at %0h", run_text(op.run), op.cmd.op, op.cmd.ext_addr));
        end
      end
    end
  endfunction

  function automatic void dma_complete(dma_op op);
    mar_dma_cmd_t c = op.cmd;
    run_c r = op.run;
    int s = 0;
    r.outstanding--;
    if (op.cancelled) begin
      if (c.op == DMA_LOAD) r.last_load_done = cycle;
      return;
    end
    if (op.err) begin
      r.err_hit = 1'b1;
      if (r.err_cycle < 0) r.err_cycle = cycle;
    end
    if (c.op == DMA_LOAD) begin
      r.last_load_done = cycle;
      if (op.err) return;
      for (int row = 0; row < int'(c.rows); row++) begin
        longint src = longint'(c.ext_addr) + longint'(row) * longint'(c.ext_stride);
        for (int l = 0; l < ceil_lines(int'(c.row_bytes)); l++) begin
          logic [LINE_W-1:0] data = '0;
          int line = int'(c.spad_addr.line) + row * int'(c.spad_stride) + l;
          for (int b = 0; b < LINE_BYTES; b++) begin
            if (l * LINE_BYTES + b < int'(c.row_bytes)) data[8*b+:8] = mem[src+l*LINE_BYTES+b];
          end
          spad[c.spad_addr.half][line] = data;
          spad_owner[c.spad_addr.half][line] = r.id;
        end
      end
    end else begin
      for (int row = 0; row < int'(c.rows); row++) begin
        longint dst = longint'(c.ext_addr) + longint'(row) * longint'(c.ext_stride);
        for (int l = 0; l < ceil_lines(int'(c.row_bytes)); l++) begin
          int line = int'(c.spad_addr.line) + row * int'(c.spad_stride) + l;
          if (spad[0][line] !== op.snap[s]) begin
            fail("line changed during its store", $sformatf("%s: line %0d", run_text(r), line));
          end
          for (int b = 0; b < LINE_BYTES; b++) begin
            if (l * LINE_BYTES + b < int'(c.row_bytes) && !op.err) begin
              longint at = dst + l * LINE_BYTES + b;
              if (at < longint'(r.job.slot) * SlotBytes || at >= longint'(r.job.slot + 1) * SlotBytes) begin
                fail("store outside the job's memory", run_text(r));
              end else begin
                mem[at] = op.snap[s][8*b+:8];
                wcount[at] = wcount[at] + 1'b1;
                r.job.bytes_stored++;
              end
            end
          end
          s++;
        end
      end
    end
  endfunction

  // A failing command's done waits while its job holds the tile channel, so the job must leave
  // it on the error notice alone, within NoticeBound cycles.
  localparam int NoticeBound = 32;
  int notice_exits;
  int notice_worst;

  function automatic bit holds_channel(dma_op op);
    return dut.seq_front[int'(op.cmd.tag[TAG_W-1:SEQ_INST_LSB])];
  endfunction

  task automatic step_dma();
    int pick = -1;
    logic [SEQ_INSTS-1:0] notices = '0;
    dma_done_valid <= 1'b0;

    // first cycle of the command at the port
    if (dma_cmd_valid && (!dma_waiting || dma_cmd.tag != dma_wait_tag)) dma_wait_since = cycle;
    dma_wait_tag = dma_cmd.tag;
    dma_waiting  = dma_cmd_valid && !dma_cmd_ready;

    if (dma_cmd_valid && dma_cmd_ready && inst_cancelled(dma_cmd.tag)) dma_discard(dma_cmd);
    else if (dma_cmd_valid && dma_cmd_ready) dma_accept(dma_cmd);
    dma_issue();
    foreach (dma_pending[i]) begin
      dma_op op = dma_pending[i];
      if (op.err && !op.cancelled && op.notice == cycle) begin
        notices[int'(op.cmd.tag[TAG_W-1:SEQ_INST_LSB])] = 1'b1;
        op.run.err_hit = 1'b1;
        if (op.run.err_cycle < 0) op.run.err_cycle = cycle;
        note($sformatf("error notice: %s", run_text(op.run)));
      end
      if (op.err && !op.cancelled && op.notice <= cycle && op.notice >= 0) begin
        if (holds_channel(op) && cycle - op.notice > NoticeBound) begin
          fail("tile channel held after the error notice", $sformatf(
               "%s: %0d cycles", run_text(op.run), cycle - op.notice));
          op.notice = -1;
        end else if (!holds_channel(op)) begin
          if (op.run.dispatched && op.run.dispatch_cycle <= op.notice) begin
            notice_exits++;
            if (int'(cycle - op.notice) > notice_worst) notice_worst = int'(cycle - op.notice);
          end
          op.notice = -1;
        end
      end
    end
    dma_error <= notices;
    foreach (dma_pending[i]) begin
      if (dma_pending[i].due <= cycle
          && !(dma_pending[i].err && !dma_pending[i].cancelled && dma_pending[i].notice >= 0)
          && (pick < 0 || dma_pending[i].due < dma_pending[pick].due)) begin
        pick = i;
      end
    end
    if (pick >= 0) begin
      dma_complete(dma_pending[pick]);
      dma_done_valid <= 1'b1;
      dma_done.tag   <= dma_pending[pick].cmd.tag;
      dma_done.error <= dma_pending[pick].err;
      dma_pending.delete(pick);
    end
    // now and then the port stalls for a while, so that commands wait at it
    if (dma_stall > 0) begin
      dma_stall--;
      dma_ready_q <= 1'b0;
    end else begin
      if ($urandom_range(299, 0) == 0) dma_stall = $urandom_range(120, 20);
      dma_ready_q <= ($urandom_range(3, 0) != 0);
    end
  endtask

  // feed model
  int tiles_total;
  int dropped_total;
  int withdrawn_total;
  int feed_stall;
  bit flushing;
  bit flush_first;
  int flush_wait;
  int flush_dropped;
  run_c flush_run;

  function automatic void check_tile(run_c r, mar_tile_cmd_t t, tile_exp_t e);
    job_cfg_t j = r.job.cfg;
    regions_t g = regions(j);
    int a_off = e.mt * g.a_strip;
    int b_line = g.a0 + e.nt * g.b_slot;
    string who = run_text(r);
    if (t.a_kmajor == j.trans_a || t.b_kmajor != j.trans_b) fail("tile fields", {who, ": layout flags"});
    if (int'(t.a_row_lines) != (j.trans_a ? 1 : g.kl)) fail("tile fields", {who, ": a_row_lines"});
    if (int'(t.b_row_lines) != (j.trans_b ? g.kl : j.nb)) fail("tile fields", {who, ": b_row_lines"});
    if (int'(t.k_len) != e.k_len) begin
      fail("tile fields", $sformatf("%s: k_len %0d, expected %0d", who, t.k_len, e.k_len));
    end
    if (int'(t.m_valid) != e.m_valid || int'(t.n_valid) != e.n_valid) begin
      fail("tile fields", $sformatf("%s: tile edges %0dx%0d, expected %0dx%0d", who, t.m_valid,
                                    t.n_valid, e.m_valid, e.n_valid));
    end
    if (t.mode != mode_of(j) || t.fmt_a != j.fmt_a || t.fmt_b != j.fmt_b || t.shape != j.shape) begin
      fail("tile fields", {who, ": mode, formats or shape"});
    end
    if (t.a_base.half != 1'b0 || !(int'(t.a_base.line) == g.a0 + a_off ||
                                   int'(t.a_base.line) == g.a1 + a_off)) begin
      fail("tile fields", $sformatf("%s: A strip at line %0d", who, t.a_base.line));
    end
    if (t.b_base.half != 1'b1 || int'(t.b_base.line) != b_line) begin
      fail("tile fields", $sformatf("%s: B strip at line %0d, expected %0d", who, t.b_base.line,
                                    b_line));
    end
  endfunction

  // every line a tile reads was filled by a load of its own run
  function automatic void check_owner(run_c r, mar_tile_cmd_t t);
    int lines[$];
    bit half[$];
    int k_lines;
    if (t.a_kmajor) begin
      k_lines = ceil_lines(stored_bytes(r.job.cfg.fmt_a, int'(t.k_len)));
      for (int i = 0; i < int'(t.m_valid); i++) begin
        for (int l = 0; l < k_lines; l++) begin
          lines.push_back(int'(t.a_base.line) + i * int'(t.a_row_lines) + l);
          half.push_back(1'b0);
        end
      end
    end else begin
      for (int k = 0; k < int'(t.k_len); k++) begin
        lines.push_back(int'(t.a_base.line) + k * int'(t.a_row_lines));
        half.push_back(1'b0);
      end
    end
    if (t.b_kmajor) begin
      k_lines = ceil_lines(stored_bytes(r.job.cfg.fmt_b, int'(t.k_len)));
      for (int i = 0; i < int'(t.n_valid); i++) begin
        for (int l = 0; l < k_lines; l++) begin
          lines.push_back(int'(t.b_base.line) + i * int'(t.b_row_lines) + l);
          half.push_back(1'b1);
        end
      end
    end else begin
      for (int k = 0; k < int'(t.k_len); k++) begin
        lines.push_back(int'(t.b_base.line) + k * int'(t.b_row_lines));
        half.push_back(1'b1);
      end
    end
    foreach (lines[i]) begin
      if (lines[i] >= SpadLines) continue;
      if (spad_owner[half[i]][lines[i]] != r.id) begin
        fail("strip of another run", $sformatf(
             "%s: tile %0h reads line %0d of half %0d filled by run %0d", run_text(r), t.tag,
             lines[i], half[i], spad_owner[half[i]][lines[i]]));
        return;
      end
    end
  endfunction

  function automatic void feed_accept(mar_tile_cmd_t t);
    tile_op op = new();
    run_c r;
    job_cfg_t j;
    int inst = int'(t.tag[TAG_W-1:SEQ_INST_LSB]);
    int lo;
    int hi;
    int kl;
    int bad = 0;
    r = owner_of(inst, -1, "tile");
    if (r == null) return;
    j = r.job.cfg;
    op.cmd = t;
    op.run = r;
    tiles_total++;
    r.tiles_run++;
    r.job.tiles_net++;
    r.first_tile_seen = 1'b1;
    if (r.dropped_tag.exists(int'(t.tag))) r.dropped_tag.delete(int'(t.tag));
    if (flushing && !flush_first) fail("tile during flush", run_text(r));
    if (r.err_cycle >= 0 && cycle > r.err_cycle + 1) r.tiles_after_err++;
    if (r.job.abort && !r.job.abort_budget && cycle > r.job.abort_cycle + 1) r.tiles_after_err++;
    if ((quad_on & quads_of(j.shape)) != quads_of(j.shape)) fail("tile before quadrants", run_text(r));
    if (int'(t.tag[SEQ_INST_LSB-1:0]) != inst_tag[inst]) begin
      fail("tile tag", $sformatf("%s: tag %0h, expected %0h", run_text(r), t.tag,
                                 {2'(inst), 8'(inst_tag[inst])}));
    end
    inst_tag[inst] = (int'(t.tag[SEQ_INST_LSB-1:0]) + 1) % 256;
    if (r.job.plan.size() == 0) begin
      fail("tile beyond the walk", run_text(r));
      op.want = '{default: 0};
    end else begin
      op.want = r.job.plan.pop_front();
      check_tile(r, t, op.want);
    end
    tile_ranges(j, t, 1'b0, lo, hi);
    if (!in_window(j, lo, hi)) fail("tile outside window", {run_text(r), ": A strip"});
    tile_ranges(j, t, 1'b1, lo, hi);
    if (!in_window(j, lo, hi)) fail("tile outside window", {run_text(r), ": B strip"});
    check_owner(r, t);
    kl = int'(t.k_len);
    op.a_op = new[Dim * kl];
    op.b_op = new[Dim * kl];
    for (int i = 0; i < Dim; i++) begin
      for (int k = 0; k < kl; k++) begin
        int at = i * kl + k;
        logic [7:0] av = 8'h00;
        logic [7:0] bv = 8'h00;
        if (i < int'(t.m_valid)) begin
          av = opd_a(j, t, i, k);
          if (av !== mem_a(j, op.want.m0 + i, op.want.k0 + k) && bad++ < 2) begin
            fail("operand data", $sformatf("%s: tile %0h reads A(%0d,%0d) as %h", run_text(r),
                                           t.tag, op.want.m0 + i, op.want.k0 + k, av));
          end
        end
        if (i < int'(t.n_valid)) begin
          bv = opd_b(j, t, k, i);
          if (bv !== mem_b(j, op.want.k0 + k, op.want.n0 + i) && bad++ < 2) begin
            fail("operand data", $sformatf("%s: tile %0h reads B(%0d,%0d) as %h", run_text(r),
                                           t.tag, op.want.k0 + k, op.want.n0 + i, bv));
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
    job_cfg_t j = op.run.job.cfg;
    int kl = int'(t.k_len);
    for (int i = 0; i < int'(t.m_valid); i++) begin
      for (int k = 0; k < kl; k++) begin
        if (opd_a(j, t, i, k) !== op.a_op[i*kl+k]) begin
          fail("operand changed in flight", $sformatf("%s: A of tile %0h", run_text(op.run), t.tag));
          i = Dim;
          break;
        end
      end
    end
    for (int c = 0; c < int'(t.n_valid); c++) begin
      for (int k = 0; k < kl; k++) begin
        if (opd_b(j, t, k, c) !== op.b_op[c*kl+k]) begin
          fail("operand changed in flight", $sformatf("%s: B of tile %0h", run_text(op.run), t.tag));
          c = Dim;
          break;
        end
      end
    end
    for (int i = 0; i < Dim; i++) begin
      for (int c = 0; c < Dim; c++) begin
        int sum = 0;
        for (int k = 0; k < kl; k++) begin
          sum += int'($signed(op.a_op[i*kl+k])) * int'($signed(op.b_op[c*kl+k]));
        end
        op.acc[i*Dim+c] = sum;
      end
    end
  endfunction

  function automatic void start_tile(tile_op op);
    if (op.started) return;
    op.started = 1'b1;
    op.run.starts_run++;
    op.run.last_start = cycle;
    if (op.run.starts_run == 1) op.run.first_start = cycle;
    feed_start_valid <= 1'b1;
    feed_start_tag   <= op.cmd.tag;
  endfunction

  // at a flush the oldest waiting tile may still start, and the rest is dropped; every dropped
  // tile must belong to the job that holds the tile channel
  function automatic void flush_begin(bit taken_now);
    int first = 0;
    int keep;
    // tiles that started and wait for a drain credit stay
    while (first < feed_wait.size() && feed_wait[first].started) first++;
    keep = (feed_wait.size() - first > int'(taken_now)) ? $urandom_range(1, 0) : 0;
    if (keep != 0) start_tile(feed_wait[first]);
    keep += first;
    flush_dropped = 0;
    while (feed_wait.size() > keep) begin
      tile_op op = feed_wait.pop_back();
      if (op.run != front_run) begin
        fail("flush drops a tile of another job", $sformatf(
             "tile %0h of %s dropped by the flush of %s", op.cmd.tag, run_text(op.run),
             (front_run == null) ? "no job" : run_text(front_run)));
      end
      op.run.job.plan.push_front(op.want);
      op.run.dropped_tag[int'(op.cmd.tag)] = 1'b1;
      op.run.tiles_run--;
      op.run.job.tiles_net--;
      tiles_total--;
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
      flush_run = front_run;
      if (front_run == null) begin
        fail("flush without a front job", "feed_flush_req with no job holding the tile channel");
      end else begin
        front_run.flushes++;
        if (front_run.flushes > 1) fail("second flush of a run", run_text(front_run));
        if (!front_run.stop_req && !front_run.err_hit) fail("flush without a stop", run_text(front_run));
      end
    end else if (flushing && !feed_flush_req) begin
      fail("flush request dropped before its done", "");
      flushing = 1'b0;
    end
  endtask

  task automatic step_feed();
    longint steps;
    feed_done_valid  <= 1'b0;
    feed_start_valid <= 1'b0;
    if (tile_valid && tile_ready) feed_accept(tile);
    if (flush_first) begin
      flush_begin(tile_valid && tile_ready);
      note($sformatf("flush drops %0d tiles", flush_dropped));
    end
    if (flushing && !flush_first) begin
      if (flush_wait == 0) begin
        feed_flush_done <= 1'b1;
        feed_flush_dropped <= FLUSH_CNT_W'(flush_dropped);
        flushing = 1'b0;
      end else begin
        flush_wait--;
      end
    end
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
      steps = longint'(feed_cur.cmd.k_len);
      if (feed_cur.cmd.mode == MODE_I4I4) steps = (steps + 1) / 2;
      feed_end = cycle + steps / 4 + $urandom_range(40, 0);
    end
    if (tile_boundary !== (tile_valid && tile_ready)) fail("tile_boundary", "");
    // the feed holds up to four tiles that have not started, and refuses in bursts
    if (feed_stall > 0) feed_stall--;
    else if ($urandom_range(15, 0) == 0) feed_stall = $urandom_range(30, 1);
    tile_ready <= (feed_wait.size() < 4) && (feed_stall == 0) && ($urandom_range(3, 0) != 0);
  endtask

  // post model, with the lane registers shared by every job as in mar_post
  mar_post_cmd_t post_wait[$];
  run_c post_wait_run[$];
  tile_op post_tile;
  mar_post_cmd_t post_cur;
  longint post_end;
  int lane_bias[Dim];
  int lane_scale[Dim];
  bit lanes_loaded;
  int posts_total;

  function automatic void check_post_line(job_cfg_t j, int line, string what);
    if (!in_window(j, line, line + 1)) begin
      fail("post outside window", $sformatf("%s write to line %0d", what, line));
    end
    foreach (dma_pending[i]) begin
      int lo;
      int hi;
      dma_range(dma_pending[i].cmd, lo, hi);
      if (dma_pending[i].cmd.op == DMA_STORE && line >= lo && line < hi) begin
        fail("post into a block being stored", $sformatf("%s writes line %0d", what, line));
      end
    end
  endfunction

  function automatic void check_post(run_c r, mar_post_cmd_t p, tile_exp_t e);
    job_cfg_t j = r.job.cfg;
    regions_t g = regions(j);
    int tm = rows_of(j.shape);
    int tn = cols_of(j.shape);
    int ob = out_bytes(j.fmt_out);
    int col_bytes = e.nt * tn * ob;
    int out_off = e.mt * tm * g.out_row + col_bytes / 32;
    int vec_pos = e.nt * tn * 4;
    bit want_lanes;
    string who = run_text(r);
    if (p.fmt_out != j.fmt_out || p.relu != j.relu || p.clamp_en != j.clamp_en) begin
      fail("post fields", {who, ": options"});
    end
    if (p.bias_en != (j.bias_en && e.last_chunk) || p.scale_en != (j.scale_en && e.last_chunk)) begin
      fail("post fields", $sformatf("%s: bias_en %0d scale_en %0d on chunk %0d", who, p.bias_en,
                                    p.scale_en, e.kc));
    end
    want_lanes = (j.bias_en || j.scale_en) && e.last_chunk &&
        (r.lane_fresh || e.nblk != r.lane_nblk || e.nt != r.lane_nt);
    if (p.lane_load != want_lanes) begin
      fail("lane_load", $sformatf("%s: lane_load %0d at %0d/%0d/%0d/%0d/%0d, expected %0d", who,
                                  p.lane_load, e.nblk, e.mblk, e.kc, e.mt, e.nt, want_lanes));
    end
    if ((p.bias_en || p.scale_en) && !p.lane_load && !lanes_loaded) begin
      fail("lanes never loaded", who);
    end
    if (p.lane_load) lanes_loaded = 1'b1;
    if (e.last_chunk) begin
      r.lane_fresh = 1'b0;
      r.lane_nblk  = e.nblk;
      r.lane_nt    = e.nt;
    end
    if (p.acc_fp != (mode_of(j) == MODE_FP8)) fail("post fields", {who, ": acc_fp"});
    if (p.psum_in != !e.first_chunk || p.psum_out != !e.last_chunk) begin
      fail("post fields", $sformatf("%s: psum_in %0d psum_out %0d at k0 %0d", who, p.psum_in,
                                    p.psum_out, e.k0));
    end
    if (int'(p.out_line_offset) != col_bytes % 32) fail("post fields", {who, ": out_line_offset"});
    if (int'(p.vec_line_offset) != vec_pos % 32) fail("post fields", {who, ": vec_line_offset"});
    if (int'(p.out_row_lines) != g.out_row) fail("post fields", {who, ": out_row_lines"});
    if (p.out_base.half != 1'b0 || !(int'(p.out_base.line) == g.out0 + out_off ||
                                     int'(p.out_base.line) == g.out1 + out_off)) begin
      fail("post fields", $sformatf("%s: output tile at line %0d", who, p.out_base.line));
    end
    if (!e.last_chunk || !e.first_chunk) begin
      if (int'(p.psum_row_lines) != g.psum_row) fail("post fields", {who, ": psum_row_lines"});
      if (p.psum_base.half != 1'b0 ||
          int'(p.psum_base.line) != g.psum + e.mt * tm * g.psum_row + vec_pos / 32) begin
        fail("post fields", $sformatf("%s: partial sums at line %0d", who, p.psum_base.line));
      end
    end
    if ((j.bias_en || j.scale_en) &&
        (int'(p.bias_base.line) != g.bias + vec_pos / 32 ||
         int'(p.scale_base.line) != g.scale + vec_pos / 32)) begin
      fail("post fields", {who, ": vector lines"});
    end
  endfunction

  function automatic void post_write(mar_post_cmd_t p, tile_op t);
    job_cfg_t j = t.run.job.cfg;
    int tn = cols_of(j.shape);
    int ob = out_bytes(j.fmt_out);
    int acc[Dim*Dim];
    for (int i = 0; i < Dim * Dim; i++) acc[i] = t.acc[i];

    // combine
    if (p.psum_in) begin
      for (int r = 0; r < int'(p.m_valid); r++) begin
        for (int c = 0; c < int'(p.n_valid); c++) begin
          int pos = int'(p.vec_line_offset) + 4 * c;
          int line = int'(p.psum_base.line) + r * int'(p.psum_row_lines) + pos / 32;
          if (!in_window(j, line, line + 1)) fail("post outside window", "partial sum read");
          acc[r*Dim+c] += int'(spad[0][line][8*(pos%32)+:32]);
        end
      end
    end

    // spill, only the tile's own words of a shared line
    if (p.psum_out) begin
      for (int r = 0; r < int'(p.m_valid); r++) begin
        for (int c = 0; c < tn; c++) begin
          int pos = int'(p.vec_line_offset) + 4 * c;
          int line = int'(p.psum_base.line) + r * int'(p.psum_row_lines) + pos / 32;
          check_post_line(j, line, "partial sum");
          spad[0][line][8*(pos%32)+:32] = (c < int'(p.n_valid)) ? acc[r*Dim+c] : 0;
        end
      end
      return;
    end

    // outputs, only the tile's own bytes of a shared line
    for (int r = 0; r < int'(p.m_valid); r++) begin
      for (int c = 0; c < tn; c++) begin
        longint v = 0;
        if (c < int'(p.n_valid)) v = post_value(j, acc[r*Dim+c], lane_bias[c], lane_scale[c]);
        for (int b = 0; b < ob; b++) begin
          int pos = int'(p.out_line_offset) + c * ob + b;
          int line = int'(p.out_base.line) + r * int'(p.out_row_lines) + pos / 32;
          check_post_line(j, line, "output");
          spad[0][line][8*(pos%32)+:8] = v[8*b+:8];
        end
      end
    end
  endfunction

  task automatic step_post();
    int tn;
    run_c r;
    post_done_valid <= 1'b0;
    if (post_valid && post_ready) begin
      r = owner_of(int'(post_cmd.tag[TAG_W-1:SEQ_INST_LSB]), -1, "post command");
      posts_total++;
      if (r != null && !r.dispatched) fail("post of a standby job", run_text(r));
      if (r != null && r.dropped_tag.exists(int'(post_cmd.tag))) begin
        fail("post of a dropped tile", $sformatf("%s: tag %0h", run_text(r), post_cmd.tag));
      end
      post_wait.push_back(post_cmd);
      post_wait_run.push_back(r);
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
      r = post_wait_run.pop_front();
      post_tile = drain_q.pop_front();
      tn = cols_of(post_tile.run.job.cfg.shape);
      if (post_cur.tag != post_tile.cmd.tag || r != post_tile.run) begin
        fail("post order", $sformatf("post command %0h where tile %0h of %s drains", post_cur.tag,
                                     post_tile.cmd.tag, run_text(post_tile.run)));
      end
      if (post_cur.m_valid != post_tile.cmd.m_valid || post_cur.n_valid != post_tile.cmd.n_valid) begin
        fail("post fields", "post and tile edges differ");
      end
      check_post(post_tile.run, post_cur, post_tile.want);
      if (post_cur.lane_load) begin
        for (int c = 0; c < tn; c++) begin
          int pos = int'(post_cur.vec_line_offset) + 4 * c;
          int bl = int'(post_cur.bias_base.line) + pos / 32;
          int sl = int'(post_cur.scale_base.line) + pos / 32;
          lane_bias[c]  = spad[0][bl][8*(pos%32)+:32];
          lane_scale[c] = spad[0][sl][8*(pos%32)+:32];
          // after a failed vector load the lanes hold junk and the job retires as DMA_ERROR
          if (c >= int'(post_cur.n_valid) || post_tile.run.err_hit) continue;
          if (post_tile.run.job.cfg.bias_en && spad_owner[0][bl] != post_tile.run.id) begin
            fail("vector of another run", $sformatf("%s: bias line %0d filled by run %0d",
                                                     run_text(post_tile.run), bl, spad_owner[0][bl]));
          end
          if (post_tile.run.job.cfg.scale_en && spad_owner[0][sl] != post_tile.run.id) begin
            fail("vector of another run", $sformatf("%s: scale line %0d filled by run %0d",
                                                     run_text(post_tile.run), sl, spad_owner[0][sl]));
          end
        end
      end
      post_end = cycle + $urandom_range(140, 1);
    end
    post_ready <= (post_wait.size() < 2) && ($urandom_range(3, 0) != 0);
  endtask

  // quadrant power model
  int quad_delay;
  logic [QUADS-1:0] quad_on_was;

  task automatic step_quad();
    quad_on_was = quad_on;
    if (quad_on != quad_want) begin
      if (quad_delay == 0) quad_on <= quad_want;
      else quad_delay--;
    end else begin
      quad_delay = $urandom_range(40, 5);
    end
  endtask

  // jobs of every context
  job_c ctx_jobs[Contexts][$];
  int ctx_ids[Contexts];
  bit slot_used[Slots];
  int jobs_made;
  int jobs_finished;
  int jobs_ok;
  int jobs_aborted;
  int jobs_dma_error;
  int suspensions_total;
  int resumes_checked;
  int standby_taken;
  int standby_kept;
  int standby_dropped;
  int standby_retired;
  int first_tile_timed;
  longint first_tile_worst;
  int stops;
  int plain_while_preemptor;
  int standby_disabled;

  function automatic int odd_stride(int len);
    int s = len + 2 * $urandom_range(4, 0);
    return (s % 2 == 1) ? s : s + 1;
  endfunction

  function automatic bit window_fits(job_cfg_t j);
    regions_t r = regions(j);
    return r.lower_end <= j.win_base + j.win_lines && r.upper_end <= j.win_base + j.win_lines;
  endfunction

  function automatic longint place(ref job_cfg_t j, input int slot);
    int ob = out_bytes(j.fmt_out);
    longint at = longint'(slot) * SlotBytes + 64 + $urandom_range(31, 0);
    j.a_stride = odd_stride(stored_bytes(j.fmt_a, j.trans_a ? j.m : j.k));
    j.b_stride = odd_stride(stored_bytes(j.fmt_b, j.trans_b ? j.k : j.n));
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
    if (at >= longint'(slot + 1) * SlotBytes) $fatal(1, "job does not fit its memory slot");
    while (!window_fits(j)) begin
      if (j.mb > 1 && (j.mb >= j.nb || j.nb == 1)) j.mb--;
      else if (j.nb > 1) j.nb--;
      else $fatal(1, "job does not fit any window");
    end
    return at;
  endfunction

  function automatic void fill_memory(job_c jb);
    job_cfg_t j = jb.cfg;
    longint base = longint'(jb.slot) * SlotBytes;
    for (longint a = base; a < jb.mem_used; a++) begin
      mem[a] = 8'($urandom());
      wcount[a] = '0;
    end
    for (int x = 0; x < j.n; x++) begin
      mem[j.scale_addr+4*x+0] = 8'($urandom());
      mem[j.scale_addr+4*x+1] = 8'($urandom_range(255, 0));
      mem[j.scale_addr+4*x+2] = 8'($urandom_range(20, 6));
      mem[j.scale_addr+4*x+3] = 8'($urandom());
      {mem[j.bias_addr+4*x+3], mem[j.bias_addr+4*x+2], mem[j.bias_addr+4*x+1],
       mem[j.bias_addr+4*x+0]} = $urandom_range(400_000, 0) - 200_000;
    end
  endfunction

  // with partial set, only the bytes written are compared, each at most once
  function automatic void check_result(job_c jb, bit partial);
    job_cfg_t j = jb.cfg;
    int ob = out_bytes(j.fmt_out);
    int bad = 0;
    for (int r = 0; r < j.m; r++) begin
      for (int c = 0; c < j.n; c++) begin
        int acc = 0;
        longint want;
        longint base = j.c_addr + longint'(r) * j.c_stride + longint'(c) * ob;
        bit written = 1'b1;
        for (int b = 0; b < ob; b++) begin
          if (wcount[base+b] > 2'd1 || (!partial && wcount[base+b] != 2'd1)) begin
            if (bad++ < 3) begin
              fail("result", $sformatf("job %0d (%s): C(%0d,%0d) byte %0d written %0d times",
                                       jb.id, jb.name, r, c, b, wcount[base+b]));
            end
          end
          if (wcount[base+b] == 2'd0) written = 1'b0;
        end
        if (!written) continue;
        for (int k = 0; k < j.k; k++) begin
          acc += int'($signed(mem_a(j, r, k))) * int'($signed(mem_b(j, k, c)));
        end
        want = post_value(j, acc, mem_word(j.bias_addr + 4 * c), mem_word(j.scale_addr + 4 * c));
        if ((ob == 4 && mem_word(base) != int'(want)) || (ob == 1 && mem[base] != want[7:0])) begin
          if (bad++ < 3) begin
            fail("result", $sformatf("job %0d (%s): C(%0d,%0d) wrong, expected %0d", jb.id,
                                     jb.name, r, c, want));
          end
        end
      end
    end
    if (!partial && jb.bytes_stored != longint'(j.m) * j.n * ob) begin
      fail("result", $sformatf("job %0d (%s): %0d bytes stored for a %0d byte result", jb.id,
                               jb.name, jb.bytes_stored, j.m * j.n * ob));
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

  function automatic string job_text(job_cfg_t j);
    string shape = (j.shape == SHAPE_FULL) ? "full" : (j.shape == SHAPE_HALF) ? "half" : "quarter";
    return $sformatf(
        "M=%0d N=%0d K=%0d Kc=%0d Mb=%0d Nb=%0d fmt=%0d/%0d out=%0d %s trans=%0d%0d bias=%0d scale=%0d",
        j.m, j.n, j.k, j.kc, j.mb, j.nb, j.fmt_a, j.fmt_b, j.fmt_out, shape, j.trans_a, j.trans_b,
        j.bias_en, j.scale_en);
  endfunction

  // a GEMM of a context, in its own window and memory slot
  function automatic job_c make_job(int ci);
    int dims[6] = '{1, 31, 33, 64, 100, 130};
    int ks[5] = '{1, 32, 33, 100, 200};
    job_c jb = new();
    job_cfg_t j;
    int slot = -1;
    bit packed_k;
    for (int s = 0; s < Slots; s++) begin
      if (!slot_used[(jobs_made + s) % Slots]) begin
        slot = (jobs_made + s) % Slots;
        break;
      end
    end
    if (slot < 0) $fatal(1, "no free memory slot");
    slot_used[slot] = 1'b1;
    j.m = dims[$urandom_range(5, 0)];
    j.n = dims[$urandom_range(5, 0)];
    j.k = ks[$urandom_range(4, 0)];
    j.mb = $urandom_range(4, 1);
    j.nb = $urandom_range(4, 1);
    j.trans_a = 1'($urandom());
    j.trans_b = 1'($urandom());
    pick_mode(j, $urandom_range(3, 0));
    j.shape = mar_shape_e'($urandom_range(2, 0));
    case ($urandom_range(5, 0))
      0: j.kc = 32;
      1: j.kc = 33;
      2: j.kc = (j.k > 1) ? j.k - 1 : 0;
      3: j.kc = j.k;
      default: j.kc = 0;
    endcase
    packed_k = (j.fmt_a == FMT_INT4 && !j.trans_a) || (j.fmt_b == FMT_INT4 && j.trans_b);
    if (packed_k && j.kc % 2 == 1 && j.kc < j.k) j.kc = (j.kc + 1 < j.k) ? j.kc + 1 : 0;
    j.relu = 1'($urandom());
    j.bias_en = 1'($urandom());
    j.scale_en = 1'($urandom());
    j.clamp_en = 1'($urandom());
    j.clamp_min = -int'($urandom_range(100_000, 0));
    j.clamp_max = int'($urandom_range(100_000, 0));
    j.win_base = ci * WinLines;
    j.win_lines = WinLines;
    jb.mem_used = place(j, slot);
    jb.id = jobs_made++;
    jb.ctx = ctx_ids[ci];
    jb.slot = slot;
    jb.cfg = j;
    jb.name = job_text(j);
    jb.gemm = to_gemm(j, jb.ctx);
    jb.state = J_WAIT;
    jb.first_load = -1;
    jb.err_at = ($urandom_range(11, 0) == 0) ? $urandom_range(4, 1) : 0;
    plan_tiles(jb);
    fill_memory(jb);
    return jb;
  endfunction

  // each context has two GEMMs beyond the finished ones, so that memory slots are reused
  int jobs_per_ctx;

  function automatic void add_job(int ci);
    job_c jb;
    int n = ctx_jobs[ci].size();
    if (n >= jobs_per_ctx) return;
    jb = make_job(ci);
    if (n > 0) begin
      jb.prev = ctx_jobs[ci][n-1];
      ctx_jobs[ci][n-1].next = jb;
    end
    ctx_jobs[ci].push_back(jb);
  endfunction

  // scramble what a suspended job may lose: everything of its window but the outputs and sums
  function automatic void scramble_window(job_c jb);
    regions_t g = regions(jb.cfg);
    for (int h = 0; h < 2; h++) begin
      for (int l = jb.cfg.win_base; l < jb.cfg.win_base + jb.cfg.win_lines; l++) begin
        if (h == 0 && ((l >= g.out0 && l < g.bias) || (l >= g.psum && l < g.lower_end))) continue;
        spad[h][l] = junk_line();
        spad_owner[h][l] = -1;
      end
    end
  endfunction

  function automatic run_c new_run(job_c jb);
    run_c r = new();
    r.id = ++run_ids;
    r.job = jb;
    r.inst = -1;
    r.err_cycle = -1;
    r.last_load_done = -1;
    r.lane_fresh = 1'b1;
    r.stop_cycle = -1;
    jb.runs++;
    runs_live.push_back(r);
    return r;
  endfunction

  // scheduler state
  typedef enum int {
    SB_NONE,
    SB_OFFER,
    SB_HELD
  } sb_state_e;
  sb_state_e sb_state;
  job_c sb_job;
  run_c sb_run;
  // A held standby given up for another standby context while no instance is front stays in
  // the pool until one of the pool's drop conditions holds, and a new offer of its context is
  // then discarded.
  run_c sb_leaving;
  bit sb_preempt;
  int sb_timer;
  int sb_cmd_wait = -1;
  bit sb_early;
  int sb_gap;
  int sb_pause;
  bit sb_released;
  job_c disp_job;
  bit disp_plain;
  bit disp_wait_free;
  int disp_gap;
  bit job_hs;
  bit pre_hs;
  int pre_mode;
  int pre_timer;
  int pre_target;
  int pre_state;
  run_c pre_run;
  int ab_timer;
  bit ab_early;
  int ab_cmd_wait;
  bit ab_unissued;
  int ab_delay;
  run_c ab_run;
  int ab_ci;
  longint last_progress;
  // a context disabled while its standby is held and no job runs
  localparam int OffLimit = 1000;
  bit off_active;
  int off_ctx;
  longint off_quiet;

  // the next GEMM of a context that may be dispatched, behind a predecessor whose tiles have
  // all started
  function automatic job_c next_of_ctx(int ci);
    for (int k = 0; k < ctx_jobs[ci].size(); k++) begin
      job_c jb = ctx_jobs[ci][k];
      if (jb.state == J_DONE || jb.state == J_RETIRED) continue;
      if (jb.cur_run != null && !jb.cur_run.done) begin
        if (jb.cur_run.stopped && jb.plan.size() == 0 && !jb.abort && !jb.cur_run.err_hit) continue;
        return null;
      end
      return jb;
    end
    return null;
  endfunction

  // a standby is the head GEMM of a context whose predecessor has finished
  function automatic job_c head_of_ctx(int ci);
    for (int k = 0; k < ctx_jobs[ci].size(); k++) begin
      job_c jb = ctx_jobs[ci][k];
      if (jb.state == J_DONE || jb.state == J_RETIRED) continue;
      if (jb.cur_run != null && !jb.cur_run.done) return null;
      return jb;
    end
    return null;
  endfunction

  function automatic int ctx_index(int ctx);
    for (int ci = 0; ci < Contexts; ci++) if (ctx_ids[ci] == ctx) return ci;
    return -1;
  endfunction

  function automatic void mark_dropped(run_c r, longint at);
    r.dropped = 1'b1;
    r.drop_cycle = at;
    r.cmd_owed = 1'b1;
    standby_dropped++;
  endfunction

  function automatic void withdraw_standby(bit change = 1'b0);
    if (sb_job != null) note($sformatf("standby of job %0d withdrawn in state %0d", sb_job.id, sb_state));
    if (sb_state == SB_HELD && sb_run != null) begin
      if (change) sb_leaving = sb_run;
      else mark_dropped(sb_run, cycle + 1);
    end
    sb_state = SB_NONE;
    sb_run = null;
    sb_job = null;
    sb_released = 1'b0;
    sb_pause = 0;
    standby_valid = 1'b0;
    pre_valid = 1'b0;
    pre_job = '0;
    sb_gap = $urandom_range(300, 0);
  endfunction

  function automatic void offer_standby(job_c jb, bit preempt);
    note($sformatf("standby offer: job %0d context %0d, preempt %0d", jb.id, jb.ctx, preempt));
    sb_state = SB_OFFER;
    sb_job = jb;
    sb_run = null;
    sb_preempt = preempt;
    sb_released = 1'b0;
    sb_timer = preempt ? $urandom_range(4000, 1500) : $urandom_range(600, 50);
    standby_valid = 1'b1;
    standby_ctx = CTX_ID_W'(jb.ctx);
    standby_preempt = preempt;
    pre_valid = 1'b1;
    pre_job = jb.gemm;
  endfunction

  function automatic job_c standby_candidate();
    job_c c[$];
    for (int ci = 0; ci < Contexts; ci++) begin
      job_c jb = head_of_ctx(ci);
      if (jb == null || jb == disp_job) continue;
      if (front_run != null && front_run.job.ctx == jb.ctx) continue;
      if (abort_pend[jb.ctx]) continue;
      c.push_back(jb);
    end
    if (c.size() == 0) return null;
    return c[$urandom_range(c.size() - 1, 0)];
  endfunction

  function automatic void present_job(job_c jb, bit plain);
    disp_job = jb;
    disp_plain = plain;
    disp_wait_free = plain;
    if (!plain) begin
      job_valid = 1'b1;
      job = jb.gemm;
    end
  endfunction

  // Disable the context of the held standby while no job runs, and dispatch and offer nothing
  // until the pool is idle, which it can only be once it has dropped the standby.
  function automatic void disable_standby();
    off_ctx = sb_job.ctx;
    off_active = 1'b1;
    off_quiet = -1;
    ctx_enable[off_ctx] = 1'b0;
    note($sformatf("context %0d disabled with its standby held", off_ctx));
    withdraw_standby();
  endfunction

  function automatic void step_disabled();
    bit busy = 1'b0;
    if (!off_active) return;
    foreach (runs_live[i]) if (runs_live[i].dispatched && !runs_live[i].done) busy = 1'b1;
    if (idle) begin
      ctx_enable[off_ctx] = 1'b1;
      off_active = 1'b0;
      standby_disabled++;
      note($sformatf("context %0d enabled again", off_ctx));
    end else if (busy) begin
      off_quiet = -1;
    end else if (off_quiet < 0) begin
      off_quiet = cycle;
    end else if (cycle > off_quiet + OffLimit) begin
      fail("standby kept for a disabled context", $sformatf(
           "context %0d: pool not idle %0d cycles after the last job's done", off_ctx, OffLimit));
      ctx_enable[off_ctx] = 1'b1;
      off_active = 1'b0;
    end
  endfunction

  // dispatch: a held standby, or a plain next job once the pool is free
  function automatic void step_dispatch();
    job_c c[$];
    if (off_active) return;
    if (disp_job != null) begin
      if (disp_wait_free && free) begin
        disp_wait_free = 1'b0;
        job_valid = 1'b1;
        job = disp_job.gemm;
      end
      return;
    end
    if (disp_gap > 0) begin
      disp_gap--;
      return;
    end
    if (front_run != null || preempt_req) return;
    if (sb_state == SB_HELD && !abort_pend[sb_job.ctx] && $urandom_range(3, 0) == 0) begin
      disable_standby();
      return;
    end
    if (sb_state == SB_HELD && (sb_released || !sb_preempt || $urandom_range(1, 0) == 0)) begin
      present_job(sb_job, 1'b0);
      return;
    end
    if (sb_state == SB_OFFER && sb_released) begin
      job_c jb = sb_job;
      withdraw_standby();
      present_job(jb, 1'b1);
      return;
    end
    for (int ci = 0; ci < Contexts; ci++) begin
      job_c jb = next_of_ctx(ci);
      if (jb == null || abort_pend[jb.ctx]) continue;
      if (sb_state != SB_NONE && jb == sb_job) continue;
      c.push_back(jb);
    end
    if (c.size() == 0) begin
      if (sb_state == SB_HELD) present_job(sb_job, 1'b0);
      return;
    end
    // a plain job while a preemptor is held must go to another instance
    if (sb_state == SB_HELD && !sb_preempt) begin
      present_job(sb_job, 1'b0);
      return;
    end
    if (sb_state == SB_HELD) plain_while_preemptor++;
    present_job(c[$urandom_range(c.size() - 1, 0)], 1'b1);
  endfunction

  function automatic void step_standby();
    job_c jb;
    if (off_active) return;
    case (sb_state)
      SB_NONE: begin
        if (sb_gap > 0) begin
          sb_gap--;
          return;
        end
        jb = standby_candidate();
        if (jb == null) return;
        offer_standby(jb, front_run != null && !front_run.stopped && $urandom_range(9, 0) < 6);
      end
      SB_OFFER: begin
        if (disp_job == sb_job || pre_state != 0 || sb_released) return;
        if (sb_timer > 0) sb_timer--;
        else withdraw_standby();
      end
      default: begin
        if (sb_pause > 0) begin
          sb_pause--;
          if (sb_pause == 0) standby_valid = 1'b1;
          return;
        end
        if (disp_job == sb_job || pre_state == 2 || sb_released) return;
        // Some standby jobs are dropped as soon as one of their loads is accepted and not yet
        // issued, because the cancel must also meet commands inside the DMA.
        if (sb_early && sb_timer != 0 && sb_run != null && run_unissued(sb_run)) begin
          sb_early = 1'b0;
          sb_timer = 0;
          sb_cmd_wait = 0;
        end
        if (sb_timer > 0) begin
          sb_timer--;
          return;
        end
        if (sb_timer < 0) return;
        // half of the drops wait up to 100 cycles for the standby to hold a DMA command
        if (sb_cmd_wait < 0) sb_cmd_wait = ($urandom_range(1, 0) == 0) ? 100 : 0;
        if (sb_cmd_wait > 0 && !cmd_waiting(1'b1)) begin
          sb_cmd_wait--;
          return;
        end
        sb_cmd_wait = -1;
        hold_port(1'b1);
        // a pause of standby_valid keeps the standby; another standby or an ABORT drops it
        case ($urandom_range(2, 0))
          0: begin
            standby_valid = 1'b0;
            sb_pause = $urandom_range(50, 1);
            sb_timer = -1;
          end
          1: begin
            jb = standby_candidate();
            if (jb != null && jb != sb_job) begin
              withdraw_standby(1'b1);
              offer_standby(jb, sb_preempt);
            end
          end
          default: begin
            jb = sb_job;
            ctx_abort_valid = 1'b1;
            ctx_abort_ctx = CTX_ID_W'(jb.ctx);
            withdraw_standby();
            jb.state = J_RETIRED;
            standby_retired++;
            slot_used[jb.slot] = 1'b0;
            add_job(ctx_index(jb.ctx));
            jobs_finished++;
          end
        endcase
      end
    endcase
  endfunction

  // preemption of the front job on behalf of a would-be preemptor
  function automatic void step_preempt();
    case (pre_state)
      0: begin
        if (sb_state == SB_NONE || !sb_preempt || sb_released || front_run == null ||
            front_run.stopped || front_run.stop_req) begin
          return;
        end
        pre_run = front_run;
        pre_mode = $urandom_range(3, (sb_state == SB_HELD) ? 0 : 1);
        pre_timer = $urandom_range(2500, 0);
        pre_target = $urandom_range(pre_run.job.plan.size() + pre_run.tiles_run, 0);
        pre_state = 1;
      end
      1: begin
        bit fire = 1'b0;
        if (sb_state == SB_NONE || front_run != pre_run || pre_run.stopped) begin
          pre_state = 0;
          return;
        end
        case (pre_mode)
          0: begin
            if (sb_state == SB_HELD && sb_run != null && standby_loaded(sb_run)) begin
              if (pre_timer > 30) pre_timer = $urandom_range(30, 0);
              if (pre_timer == 0) fire = 1'b1;
              else pre_timer--;
            end
          end
          1: begin
            if (pre_timer == 0) fire = 1'b1;
            else pre_timer--;
          end
          2: if (pre_run.tiles_run > pre_target) fire = 1'b1;
          default: if (pre_run.starts_run > pre_target) fire = 1'b1;
        endcase
        if (fire) begin
          note($sformatf("preempt_req for %s, mode %0d, %0d accepted, %0d started", run_text(pre_run),
                         pre_mode, pre_run.tiles_run, pre_run.starts_run));
          preempt_req = 1'b1;
          pre_state = 2;
        end
      end
      default: begin
        if (pre_run.stopped) begin
          preempt_req = 1'b0;
          if (sb_state != SB_NONE) sb_released = 1'b1;
          pre_state = 0;
        end
      end
    endcase
  endfunction

  // aborts of a context's dispatched job, held until its done
  function automatic void step_abort();
    run_c c[$];
    if (ab_run != null) begin
      if (ab_run.done) begin
        abort_pend[ab_run.job.ctx] = 1'b0;
        abort_budget[ab_run.job.ctx] = 1'b0;
        ab_run = null;
        ab_timer = $urandom_range(20000, 6000);
        ab_early = $urandom_range(2, 0) == 0;
        ab_cmd_wait = ($urandom_range(1, 0) == 0) ? 300 : 0;
        ab_unissued = !ab_early && ab_cmd_wait == 0 && $urandom_range(1, 0) == 0;
        if (ab_unissued) ab_cmd_wait = 300;
        ab_delay = $urandom_range(60, 1);
      end
      return;
    end
    if (ab_timer > 0) begin
      ab_timer--;
      return;
    end
    // some aborts land in the setup or the pass-over of the next dispatched job
    if (ab_early && (front_run == null || cycle != front_run.dispatch_cycle + ab_delay)) return;
    // half of the other aborts wait up to 300 cycles for a dispatched job to hold a DMA command
    if (!ab_early && !ab_unissued && ab_cmd_wait > 0 && !cmd_waiting(1'b0)) begin
      ab_cmd_wait--;
      return;
    end
    foreach (runs_live[i]) begin
      run_c r = runs_live[i];
      int same = 0;
      if (!r.dispatched || r.done || (r.job.err_at != 0 && !r.job.err_done)) continue;
      foreach (runs_live[k]) begin
        if (runs_live[k].dispatched && !runs_live[k].done && runs_live[k].job.ctx == r.job.ctx) same++;
      end
      if (same == 1 && (!ab_early || r == front_run)) c.push_back(r);
    end
    if (c.size() == 0) return;
    // Some aborts wait up to 300 cycles for a job with an accepted command that has not issued,
    // and abort it by software so that the DMA cancels that command.
    if (ab_unissued) begin
      run_c u[$];
      foreach (c[i]) if (run_unissued(c[i])) u.push_back(c[i]);
      if (u.size() == 0 && ab_cmd_wait > 0) begin
        ab_cmd_wait--;
        return;
      end
      if (u.size() != 0) c = u;
    end
    ab_run = c[$urandom_range(c.size() - 1, 0)];
    hold_port(1'b0);
    abort_pend[ab_run.job.ctx] = 1'b1;
    abort_budget[ab_run.job.ctx] = ab_unissued ? 1'b0 : 1'($urandom());
    ab_run.job.abort = 1'b1;
    ab_run.job.abort_budget = abort_budget[ab_run.job.ctx];
    ab_run.job.abort_cycle = cycle + 1;
    note($sformatf("abort %s, budget %0d", run_text(ab_run), abort_budget[ab_run.job.ctx]));
    if (!abort_budget[ab_run.job.ctx]) begin
      ctx_abort_valid = 1'b1;
      ctx_abort_ctx = CTX_ID_W'(ab_run.job.ctx);
    end
  endfunction

  always @(negedge clk) begin
    if (running) begin
      ctx_abort_valid = 1'b0;
      if (job_hs) begin
        job_hs = 1'b0;
        job_valid = 1'b0;
        job = '0;
        if (disp_job == sb_job && sb_state == SB_HELD) begin
          sb_state = SB_NONE;
          sb_run = null;
          sb_job = null;
          sb_released = 1'b0;
          standby_valid = 1'b0;
          sb_pause = 0;
          sb_gap = $urandom_range(200, 0);
        end
        disp_job = null;
        disp_gap = ($urandom_range(2, 0) == 0) ? 0 : $urandom_range(30, 0);
      end
      if (pre_hs) begin
        pre_hs = 1'b0;
        pre_valid = 1'b0;
        pre_job = '0;
        sb_state = SB_HELD;
        sb_timer = ($urandom_range(1, 0) == 0) ? $urandom_range(600, 0) : -1;
        sb_early = $urandom_range(3, 0) == 0;
      end
      step_disabled();
      step_preempt();
      step_abort();
      step_standby();
      step_dispatch();
    end
  end

  // done of a run: status, resume record, tile count and result
  function automatic void finish_run(run_c r);
    job_c jb = r.job;
    bit abort_may;
    bit abort_must;
    bit aborted;
    string who = run_text(r);
    note($sformatf("done %s, status %0d suspended %0d", who, done.status, done.suspended));
    r.done = 1'b1;
    r.done_cycle = cycle;
    if (!r.stopped) fail("done before stop_valid", who);
    if (r.outstanding != 0) fail("done with DMA in flight", who);
    foreach (feed_wait[i]) if (feed_wait[i].run == r) fail("done with tiles in flight", who);
    foreach (drain_q[i]) if (drain_q[i].run == r) fail("done with tiles in flight", who);
    if (feed_cur != null && feed_cur.run == r) fail("done with tiles in flight", who);
    if (post_tile != null && post_tile.run == r) fail("done with tiles in flight", who);
    foreach (post_wait_run[i]) if (post_wait_run[i] == r) fail("done with tiles in flight", who);

    // which status the abort allows: a software abort always, an overrun only on the front job
    abort_may = jb.abort && jb.abort_cycle <= cycle;
    abort_must = jb.abort && cycle > jb.abort_cycle + 1;
    if (jb.abort && jb.abort_budget) begin
      // during a preemption's flush the job still holds the channel, and the overrun wins
      if (r.stop_cycle >= 0 && r.stop_cycle < jb.abort_cycle) begin
        abort_may  = 1'b0;
        abort_must = 1'b0;
      end else if ((r.stop_cycle >= 0 && r.stop_cycle <= jb.abort_cycle + 1) || !jb.abort_unsent) begin
        abort_must = 1'b0;
      end
    end
    aborted = abort_may && done.status == (jb.abort_budget ? ST_BUDGET_ABORT : ST_SW_ABORT);
    if (abort_must && !aborted) begin
      fail("abort status", $sformatf("%s: status %0d suspended %0d after an abort at cycle %0d",
                                     who, done.status, done.suspended, jb.abort_cycle));
    end

    // a job that is aborted or fails after its stop retires, and its record is cleared
    if (resume_held.exists(jb.ctx) && !done.suspended) begin
      if (done.status == ST_OK) fail("resume write for a job that completed", who);
      resume_held.delete(jb.ctx);
    end
    if (aborted) begin
      if (done.suspended) fail("aborted job suspended", who);
      if (r.cmds_after_err > 1 || r.tiles_after_err > 1) begin
        fail("commands after abort", $sformatf("%s: %0d commands and %0d tiles", who,
                                               r.cmds_after_err, r.tiles_after_err));
      end
      jobs_aborted++;
      check_result(jb, 1'b1);
      jb.state = J_DONE;
    end else if (r.err_hit) begin
      if (done.status != ST_DMA_ERROR || done.suspended) begin
        fail("DMA error status", $sformatf("%s: status %0d suspended %0d", who, done.status,
                                           done.suspended));
      end
      if (r.cmds_after_err > 1 || r.tiles_after_err > 1) begin
        fail("commands after error", $sformatf("%s: %0d commands and %0d tiles", who,
                                               r.cmds_after_err, r.tiles_after_err));
      end
      if (r.kept && r.err_cycle < r.dispatch_cycle && (r.cmds_dispatched != 0 || r.tiles_run != 0)) begin
        fail("failed standby sent work", $sformatf("%s: %0d commands and %0d tiles after dispatch",
                                                   who, r.cmds_dispatched, r.tiles_run));
      end
      jb.err_done = 1'b1;
      jobs_dma_error++;
      check_result(jb, 1'b1);
      jb.state = J_DONE;
    end else if (done.status != ST_OK) begin
      fail("status", $sformatf("%s: status %0d", who, done.status));
      jb.state = J_DONE;
    end else if (done.suspended) begin
      mar_resume_t rec = '0;
      suspensions_total++;
      jb.suspensions++;
      if (resume_held.exists(jb.ctx)) begin
        rec = resume_held[jb.ctx];
        resume_held.delete(jb.ctx);
      end
      if (rec.valid == 1'b0) begin
        fail("resume record", {who, ": suspended without a resume write"});
      end else if (jb.plan.size() == 0) begin
        fail("resume record", {who, ": suspended with no tile left"});
      end else begin
        tile_exp_t e = jb.plan[0];
        resumes_checked++;
        if (int'(rec.tile) != jb.tiles_net) begin
          fail("resume record", $sformatf("%s: tile count %0d after %0d tiles", who,
                                          rec.tile, jb.tiles_net));
        end
        if (int'(rec.n_block) != e.nblk || int'(rec.m_block) != e.mblk ||
            int'(rec.k_chunk) != e.kc || int'(rec.m_tile) != e.mt ||
            int'(rec.n_tile) != e.nt) begin
          fail("resume record", $sformatf(
               "%s: resume at %0d/%0d/%0d/%0d/%0d, first tile not started %0d/%0d/%0d/%0d/%0d",
               who, rec.n_block, rec.m_block, rec.k_chunk, rec.m_tile,
               rec.n_tile, e.nblk, e.mblk, e.kc, e.mt, e.nt));
        end
        if (!rec.valid || rec.desc_idx != jb.gemm.desc_idx) begin
          fail("resume record", {who, ": valid or descriptor index"});
        end
      end
      jb.gemm.resume = rec;
      jb.state = J_SUSP;
      scramble_window(jb);
    end else begin
      if (jb.tiles_net != jb.plan_total || jb.plan.size() != 0) begin
        fail("tile count", $sformatf("%s: %0d tiles sent over %0d runs, %0d expected", who,
                                     jb.tiles_net, jb.runs, jb.plan_total));
      end
      check_result(jb, 1'b0);
      jobs_ok++;
      jb.state = J_DONE;
    end
    if (jb.state == J_DONE) begin
      add_job(ctx_index(jb.ctx));
      jobs_finished++;
      slot_used[jb.slot] = 1'b0;
      $display("cycle %0d: job %0d context %0d done, status %0d, %0d runs, %0d tiles (%s)", cycle,
               jb.id, jb.ctx, done.status, jb.runs, jb.plan_total, jb.name);
    end
    jb.abort = 1'b0;
    last_progress = cycle;
  endfunction

  // monitors
  bit tile_was_valid;
  bit tile_was_taken;
  mar_tile_cmd_t tile_was;
  run_c timed_run;
  longint timed_cycle;
  bit job_waited;

  always @(posedge clk) begin
    if (!rst_n) begin
      dma_ready_q <= 1'b0;
      dma_done_valid <= 1'b0;
      dma_error <= '0;
      tile_ready <= 1'b0;
      feed_done_valid <= 1'b0;
      post_ready <= 1'b0;
      post_done_valid <= 1'b0;
      feed_flush_done <= 1'b0;
      feed_flush_dropped <= '0;
      feed_start_valid <= 1'b0;
      quad_on <= '0;
      cycle = 0;
      job_waited = 1'b0;
    end else begin
      run_c r;
      run_c m;
      job_c jb;
      longint wait_cycles;
      bit pool_front;
      bit pool_waited;
      bit waited;
      cycle++;

      // the front job leaves the tile channel
      if (stop_valid) begin
        stops++;
        if (front_run == null) begin
          fail("stop_valid without a front job", "");
        end else begin
          r = front_run;
          foreach (feed_wait[i]) begin
            if (feed_wait[i].run == r && !feed_wait[i].started) begin
              fail("stop before every tile started", run_text(r));
              break;
            end
          end
          if (feed_flush_req) fail("stop during the flush", run_text(r));
          if (!r.stop_req && r.job.plan.size() != 0 && !r.err_hit) begin
            fail("stop with tiles left", $sformatf("%s: %0d tiles not sent", run_text(r),
                                                   r.job.plan.size()));
          end
          if (!r.stop_req && !r.err_hit && r.tiles_run > 0 && cycle > r.last_start + 2) begin
            fail("stop late after the last tile start", $sformatf(
                 "%s: last tile started at cycle %0d", run_text(r), r.last_start));
          end
          r.stopped = 1'b1;
          r.stop_cycle = cycle;
          last_stopped = r;
          note($sformatf("stop_valid: %s, %0d tiles left", run_text(r), r.job.plan.size()));
          front_run = null;
          front_gone = cycle;
        end
      end

      // stop requests that reach the front job
      if (front_run != null && preempt_req && !front_run.stop_req) begin
        front_run.stop_req = 1'b1;
        front_run.stop_req_cycle = cycle;
      end
      foreach (runs_live[i]) begin
        r = runs_live[i];
        if (r.dispatched && !r.done && r.job.abort && cycle == r.job.abort_cycle) begin
          r.job.abort_unsent = r.job.plan.size() != 0 && !r.stop_req;
        end
        if (r.dispatched && !r.done && r.job.abort && abort_pend[r.job.ctx] &&
            (!r.job.abort_budget || !r.stopped) && !r.stop_req) begin
          r.stop_req = 1'b1;
          r.stop_req_cycle = cycle;
        end
      end

      // the resume record is written as the preempted job leaves the tile channel, and is kept
      // for its context until the job's done
      if (resume_wr_valid) begin
        if (!stop_valid || last_stopped == null || int'(resume_wr_ctx) != last_stopped.job.ctx) begin
          fail("resume write outside its job's stop", $sformatf("context %0d", resume_wr_ctx));
        end
        if (resume_held.exists(int'(resume_wr_ctx))) begin
          fail("resume write twice", $sformatf("context %0d", resume_wr_ctx));
        end
        resume_held[int'(resume_wr_ctx)] = resume_wr;
      end
      if (done_valid) begin
        m = null;
        foreach (runs_live[i]) begin
          if (runs_live[i].dispatched && !runs_live[i].done &&
              runs_live[i].job.ctx == int'(done.ctx)) begin
            m = runs_live[i];
            break;
          end
        end
        if (m == null) fail("done of no job", $sformatf("context %0d", done.ctx));
        else finish_run(m);
      end

      // the first tile start of every run is reported once, by the cycle after the feed's pulse
      if (start_valid) begin
        m = null;
        foreach (runs_live[i]) begin
          if (runs_live[i].job.ctx == int'(start_ctx) && runs_live[i].starts_run > 0 &&
              !runs_live[i].start_seen && cycle <= runs_live[i].first_start + 2) begin
            m = runs_live[i];
          end
        end
        if (m == null) fail("start_valid without a first tile start", $sformatf("context %0d", start_ctx));
        else m.start_seen = 1'b1;
      end
      foreach (runs_live[i]) begin
        if (runs_live[i].starts_run > 0 && !runs_live[i].start_seen &&
            cycle == runs_live[i].first_start + 3) begin
          fail("first tile start not reported", run_text(runs_live[i]));
        end
      end

      // pool state
      if (free && front_run != null) fail("free while a job holds the tile channel", run_text(front_run));
      if (feed_flush_req && front_run == null) fail("flush without a front job", "");
      if (idle) begin
        foreach (runs_live[i]) begin
          r = runs_live[i];
          if ((r.dispatched && !r.done) || (r.standby && !r.dispatched && !r.dropped) ||
              r.outstanding != 0) begin
            fail("idle with work", run_text(r));
            break;
          end
        end
        if (quad_want != '0) fail("quadrants wanted while idle", "");
        foreach (runs_live[i]) runs_live[i].cmd_owed = 1'b0;
      end
      // a context with loads in flight shows on ctx_busy
      foreach (runs_live[i]) begin
        r = runs_live[i];
        if (r.outstanding != 0 && !ctx_busy[r.job.ctx]) begin
          fail("context not busy with loads in flight", run_text(r));
          break;
        end
      end
      if (front_run == null && !free && !job_valid && cycle > front_gone + 2 &&
          instances_busy() < SEQ_INSTS) begin
        fail("free low with an instance idle", $sformatf("%0d instances busy", instances_busy()));
      end

      pool_front = front_run != null && front_run.dispatch_cycle < cycle;
      pool_waited = job_waited;

      // job handshake: a held standby continues, anything else is a new run
      if (job_valid && job_ready) begin
        jb = disp_job;
        job_hs = 1'b1;
        last_progress = cycle;
        if (front_run != null) fail("job taken while another holds the tile channel", run_text(front_run));
        if (jb == null || job != jb.gemm) $fatal(1, "job handshake without a presented job");
        if ((sb_state == SB_HELD && sb_job == jb && sb_run != null) ||
            (sb_leaving != null && sb_leaving.job == jb)) begin
          if (sb_leaving != null && sb_leaving.job == jb) begin
            r = sb_leaving;
            sb_leaving = null;
          end else begin
            r = sb_run;
          end
          r.kept = 1'b1;
          standby_kept++;
          if (r.inst >= 0 && inst_run[r.inst] != r) fail("standby lost its instance", run_text(r));
          // a loaded standby with its quadrants on sends its first tile at once
          if (standby_loaded(r) && !r.err_hit && (quad_on & quads_of(jb.cfg.shape)) == quads_of(jb.cfg.shape) &&
              (quad_on_was & quads_of(jb.cfg.shape)) == quads_of(jb.cfg.shape) && !abort_pend[jb.ctx]) begin
            timed_run = r;
            timed_cycle = cycle;
          end
        end else begin
          settle_dropped(jb.ctx);
          r = new_run(jb);
        end
        note($sformatf("dispatch %s%s, resume %0d at %0d/%0d/%0d/%0d/%0d", run_text(r),
                       r.kept ? " (kept standby)" : "", jb.gemm.resume.valid, jb.gemm.resume.n_block,
                       jb.gemm.resume.m_block, jb.gemm.resume.k_chunk, jb.gemm.resume.m_tile,
                       jb.gemm.resume.n_tile));
        r.dispatched = 1'b1;
        r.dispatch_cycle = cycle;
        r.lane_fresh = 1'b1;
        jb.cur_run = r;
        front_run = r;
        if (r.err_hit) r.stop_req = 1'b1;
      end
      // a job waits while its context is active elsewhere, and a plain job for an idle instance
      if (job_valid && free && !job_ready && disp_job != null && !ctx_active(disp_job.ctx) &&
          instances_busy() < SEQ_INSTS && cycle > front_gone + 2) begin
        fail("free but the job was refused", $sformatf("job %0d", disp_job.id));
      end
      // the standby match is registered, so a held standby takes its job in the second cycle
      if (job_valid && !job_ready && job_waited && front_run == null && sb_state == SB_HELD &&
          disp_job == sb_job) begin
        fail("held standby not taken in the cycle after its job was presented", run_text(sb_run));
      end
      job_waited = job_valid && !job_ready;

      // standby handshake
      if (pre_valid && pre_ready) begin
        jb = sb_job;
        pre_hs = 1'b1;
        if (sb_state != SB_OFFER || jb == null || pre_job != jb.gemm) begin
          $fatal(1, "standby handshake without an offer");
        end
        if (sb_leaving != null && sb_leaving.job.ctx == jb.ctx) begin
          // the pool still holds this context's standby, so the offer is discarded
          if (sb_leaving.job != jb) fail("offer of another job of a held context", $sformatf(
              "job %0d offered while %s is held", jb.id, run_text(sb_leaving)));
          r = sb_leaving;
          sb_leaving = null;
          r.preempt = sb_preempt;
          sb_run = r;
          note($sformatf("standby offer discarded, still held: %s, preempt %0d", run_text(r), r.preempt));
        end else begin
          settle_dropped(jb.ctx);
          r = new_run(jb);
          r.standby = 1'b1;
          r.preempt = sb_preempt;
          r.offer_cycle = cycle;
          if (jb.plan.size() == 0) $fatal(1, "standby of a job with no tile left");
          r.region = standby_region(jb.cfg, jb.plan[0]);
          sb_run = r;
          standby_taken++;
          note($sformatf("standby taken: %s, preempt %0d", run_text(r), r.preempt));
        end
      end

      // the drop conditions of the pool for a standby that the scheduler has given up, with the
      // pool's own idle flags, since an instance goes idle before its done is sent
      if (sb_leaving != null) begin
        r = sb_leaving;
        waited = pool_waited && job_valid && job == r.job.gemm;
        if ((standby_valid && int'(standby_ctx) != r.job.ctx && pool_front) ||
            (ctx_abort_valid && int'(ctx_abort_ctx) == r.job.ctx) ||
            (job_valid && pool_waited && !waited && int'(job.ctx) == r.job.ctx) ||
            (job_valid && (pool_waited || int'(job.ctx) != r.job.ctx) && !waited &&
             dut.seq_idle == '0 && !r.preempt) ||
            !ctx_enable[r.job.ctx]) begin
          note($sformatf("standby dropped after a change of standby: %s", run_text(r)));
          mark_dropped(r, cycle);
          sb_leaving = null;
        end
      end

      // the tile channel: one job presents, in dispatch order, and holds its command until taken
      if (tile_valid) begin
        r = inst_run[int'(tile.tag[TAG_W-1:SEQ_INST_LSB])];
        if (r == null || r.done || !r.dispatched || r.stopped) begin
          if (front_run == null || (front_run.inst >= 0 &&
                                    front_run.inst != int'(tile.tag[TAG_W-1:SEQ_INST_LSB]))) begin
            fail("tile from a job without the tile channel", $sformatf("tag %0h", tile.tag));
          end
        end else if (r != front_run) begin
          fail("tile from a job without the tile channel", run_text(r));
        end
        // after a preemption or abort only a command already presented may still be taken
        if (r != null && r.stop_req && r.stop_req_cycle > 0 && cycle > r.stop_req_cycle + 1 &&
            !(tile_was_valid && !tile_was_taken && tile == tile_was)) begin
          fail("tile presented after the stop", $sformatf("%s: tag %0h, stop at cycle %0d",
                                                          run_text(r), tile.tag, r.stop_req_cycle));
        end
        if (timed_run != null && (r == timed_run || r == null)) begin
          wait_cycles = cycle - timed_cycle;
          if (wait_cycles > first_tile_worst) first_tile_worst = wait_cycles;
          first_tile_timed++;
          timed_run = null;
        end
      end
      if (timed_run != null && cycle > timed_cycle + FirstTileBound) begin
        fail("standby start latency", $sformatf("%s: no tile %0d cycles after dispatch",
                                                run_text(timed_run), FirstTileBound));
        timed_run = null;
      end
      if (tile_was_valid && !tile_was_taken) begin
        if (!tile_valid || tile.tag != tile_was.tag) begin
          r = inst_run[int'(tile_was.tag[TAG_W-1:SEQ_INST_LSB])];
          if (tile_valid) fail("tile changed while waiting", $sformatf("%0h to %0h", tile_was.tag, tile.tag));
          else if (r == null || !(r.stop_req || r.err_hit)) fail("tile withdrawn without a stop", $sformatf("tag %0h", tile_was.tag));
          withdrawn_total++;
        end else if (tile != tile_was) begin
          fail("tile changed while waiting", $sformatf("tag %0h", tile.tag));
        end
      end
      tile_was_valid = tile_valid;
      tile_was_taken = tile_valid && tile_ready;
      tile_was = tile;

      step_flush();
      step_dma();
      step_feed();
      step_post();
      step_quad();

      // forget runs that can no longer send anything, a dropped standby only once its instance
      // has had the cycles to go idle after its last load
      for (int i = runs_live.size() - 1; i >= 0; i--) begin
        r = runs_live[i];
        if ((r.done && cycle > r.done_cycle + 4) ||
            (r.dropped && r.outstanding == 0 && !r.cmd_owed && cycle > r.drop_cycle + 600 &&
             cycle > r.last_load_done + 2)) begin
          runs_live.delete(i);
        end
      end
      if (cycle - last_progress > StallLimit) begin
        $display("front %s, standby state %0d, %0d live runs, %0d DMA in flight",
                 (front_run == null) ? "none" : run_text(front_run), sb_state, runs_live.size(),
                 dma_pending.size());
        $fatal(1, "no job taken or done for %0d cycles", StallLimit);
      end
    end
  end

  initial begin
    int per_ctx;
    job_c jb;
    errors = 0;
    cycle = 0;
    running = 1'b0;
    credits = 2;
    feed_cur = null;
    post_tile = null;
    front_run = null;
    front_gone = 0;
    timed_run = null;
    notice_exits = 0;
    notice_worst = 0;
    preempt_req = 1'b0;
    abort_pend = '0;
    abort_budget = '0;
    ctx_abort_valid = 1'b0;
    ctx_abort_ctx = '0;
    standby_valid = 1'b0;
    standby_ctx = '0;
    standby_preempt = 1'b0;
    ctx_enable = '1;
    off_active = 1'b0;
    pre_valid = 1'b0;
    pre_job = '0;
    job_valid = 1'b0;
    job = '0;
    sb_state = SB_NONE;
    sb_gap = 50;
    sb_pause = 0;
    last_stopped = null;
    disp_gap = 0;
    pre_state = 0;
    ab_timer = 3000;
    ab_cmd_wait = 300;
    ab_unissued = 1'b0;
    sb_early = 1'b0;
    ab_run = null;
    quad_delay = 0;
    quad_on_was = '0;
    ctx_ids = '{3, 9, 17, 30};
    for (int i = 0; i < (1 << SEQ_INST_W); i++) inst_tag[i] = 0;
    if (!$value$plusargs("jobs=%d", per_ctx)) per_ctx = 20;
    trace = $test$plusargs("trace");
    for (int h = 0; h < 2; h++) begin
      for (int l = 0; l < SpadLines; l++) begin
        spad[h][l] = junk_line();
        spad_owner[h][l] = -1;
      end
    end
    jobs_per_ctx = per_ctx;
    for (int ci = 0; ci < Contexts; ci++) begin
      add_job(ci);
      add_job(ci);
    end
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    running = 1'b1;
    last_progress = 0;

    while (jobs_finished < Contexts * per_ctx) @(negedge clk);
    running = 1'b0;
    standby_valid = 1'b0;
    pre_valid = 1'b0;
    repeat (2000) begin
      @(negedge clk);
      if (idle && dma_pending.size() == 0) break;
    end
    if (!idle) fail("not idle at the end", "");

    $display("jobs %0d: %0d exact, %0d aborted, %0d DMA errors, %0d retired as standby by ABORT",
             jobs_made, jobs_ok, jobs_aborted, jobs_dma_error, standby_retired);
    $display("suspensions %0d with %0d resume records checked, tiles %0d, dropped %0d, withdrawn %0d",
             suspensions_total, resumes_checked, tiles_total, dropped_total, withdrawn_total);
    $display("standby taken %0d, kept at dispatch %0d, dropped %0d, urgent loads %0d",
             standby_taken, standby_kept, standby_dropped, loads_urgent);
    $display("plain jobs dispatched with a preemptor held %0d, stops %0d, post commands %0d",
             plain_while_preemptor, stops, posts_total);
    $display("standby jobs dropped for a disabled context %0d", standby_disabled);
    $display("commands of dropped or aborted jobs: %0d discarded, %0d cancelled in the DMA",
             dma_discarded, dma_cancelled);
    if (dma_discarded == 0) fail("no command discarded", "no cancel met a command waiting");
    if (dma_cancelled == 0) fail("no command cancelled", "no cancel met an accepted command");
    $display("first tile of a loaded standby: worst %0d cycles over %0d dispatches", first_tile_worst,
             first_tile_timed);
    if (standby_taken == 0) fail("no standby taken", "the pool never took a standby job");
    if (first_tile_timed == 0) fail("no standby start timed", "no loaded standby was dispatched");
    if (dropped_total == 0) fail("no tile dropped", "no flush dropped a tile");
    if (suspensions_total == 0) fail("no suspension", "no job was preempted");
    if (standby_disabled == 0) fail("no standby disabled", "no held standby's context was disabled");
    $display("jobs that left the tile channel on an error notice %0d, at worst %0d cycles after it",
             notice_exits, notice_worst);
    if (notice_exits == 0) fail("no error notice timed", "no job held the tile channel at an error notice");
    foreach (fail_count[check]) $display("FAILED %s: %0d times", check, fail_count[check]);
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS tb_mar_seq_dual: %0d jobs", jobs_made);
    $finish;
  end

endmodule
