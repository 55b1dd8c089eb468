module tb_mar_seq_dual;
  import mar_pkg::*;

  localparam mar_cfg_t CFG = MAR_CFG_FULL;
  localparam int NumCtx = CFG.NUM_CTX;
  localparam int Dim = CFG.ARRAY_DIM;
  localparam int Insts = 2;
  localparam longint Timeout = 400_000;

  // one job of a context and what the walk owes
  typedef struct {
    mar_gemm_t g;
    int total;
    int started;
    int runs;
    bit aborted;
    mar_status_e abort_status;
    longint abort_cycle;
    bit errored;
  } job_t;

  typedef struct {
    logic [TAG_W-1:0] tag;
    longint due;
  } event_t;

  typedef struct {
    mar_job_done_t done;
    logic resume_valid;
    logic [CTX_ID_W-1:0] resume_ctx;
    mar_resume_t resume;
  } done_t;

  logic clk;
  logic rst_n;
  longint cycle;
  int errors;

  // dut ports
  logic job_valid;
  logic job_ready;
  mar_gemm_t job;
  logic done_valid;
  mar_job_done_t done;
  logic idle;
  logic free;
  logic stop_valid;
  logic preempt_req;
  logic [NumCtx-1:0] abort_pend;
  logic [NumCtx-1:0] abort_budget;
  logic ctx_abort_valid;
  logic [CTX_ID_W-1:0] ctx_abort_ctx;
  logic tile_boundary;
  logic resume_wr_valid;
  logic [CTX_ID_W-1:0] resume_wr_ctx;
  mar_resume_t resume_wr;
  logic pre_valid;
  logic pre_ready;
  mar_gemm_t pre_job;
  logic [NumCtx-1:0] ctx_preloaded;
  logic feed_flush_req;
  logic feed_flush_done;
  logic [FLUSH_CNT_W-1:0] feed_flush_dropped;
  logic feed_start_valid;
  logic [TAG_W-1:0] feed_start_tag;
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

  mar_seq_dual #(
      .CFG(CFG)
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
      .stop_valid        (stop_valid),
      .preempt_req       (preempt_req),
      .abort_pend        (abort_pend),
      .abort_budget      (abort_budget),
      .ctx_abort_valid   (ctx_abort_valid),
      .ctx_abort_ctx     (ctx_abort_ctx),
      .tile_boundary     (tile_boundary),
      .resume_wr_valid   (resume_wr_valid),
      .resume_wr_ctx     (resume_wr_ctx),
      .resume_wr         (resume_wr),
      .pre_valid         (pre_valid),
      .pre_ready         (pre_ready),
      .pre_job           (pre_job),
      .ctx_preloaded     (ctx_preloaded),
      .feed_flush_req    (feed_flush_req),
      .feed_flush_done   (feed_flush_done),
      .feed_flush_dropped(feed_flush_dropped),
      .feed_start_valid  (feed_start_valid),
      .feed_start_tag    (feed_start_tag),
      .dma_cmd_valid     (dma_cmd_valid),
      .dma_cmd_ready     (dma_cmd_ready),
      .dma_cmd           (dma_cmd),
      .dma_done_valid    (dma_done_valid),
      .dma_done          (dma_done),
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
      .quad_on           (quad_on)
  );

  // instance ports, as the reference model sees them
  logic [Insts-1:0] s_idle;
  logic [Insts-1:0] s_front;
  logic [Insts-1:0] s_pre_held;
  logic [Insts-1:0] s_pre_loaded;
  logic [Insts-1:0] s_pre_ready;
  logic [Insts-1:0] s_pre_valid;
  logic [Insts-1:0] s_pre_drop;
  logic [Insts-1:0] s_job_valid;
  logic [Insts-1:0] s_job_ready;
  logic [Insts-1:0] s_done_valid;
  logic [Insts-1:0] s_tile_valid;
  logic [Insts-1:0] s_dma_valid;
  logic [Insts-1:0] s_preempt;
  logic [Insts-1:0] s_abort;
  logic [Insts-1:0] s_flush_req;
  logic [Insts-1:0] s_resume_valid;
  logic [CTX_ID_W-1:0] s_pre_ctx[Insts];
  mar_status_e s_abort_status[Insts];
  mar_job_done_t s_done[Insts];
  mar_resume_t s_resume[Insts];
  logic [CTX_ID_W-1:0] s_resume_ctx[Insts];
  mar_tile_cmd_t s_tile[Insts];
  mar_dma_cmd_t s_dma_cmd[Insts];
  logic [QUADS-1:0] s_quad_want[Insts];

  `define TB_INST_PORTS(I) \
    assign s_idle[I] = dut.g_inst[I].u_seq.idle; \
    assign s_front[I] = dut.g_inst[I].u_seq.front; \
    assign s_pre_held[I] = dut.g_inst[I].u_seq.pre_held; \
    assign s_pre_loaded[I] = dut.g_inst[I].u_seq.pre_loaded; \
    assign s_pre_ready[I] = dut.g_inst[I].u_seq.pre_ready; \
    assign s_pre_valid[I] = dut.g_inst[I].u_seq.pre_valid; \
    assign s_pre_drop[I] = dut.g_inst[I].u_seq.pre_drop; \
    assign s_job_valid[I] = dut.g_inst[I].u_seq.job_valid; \
    assign s_job_ready[I] = dut.g_inst[I].u_seq.job_ready; \
    assign s_done_valid[I] = dut.g_inst[I].u_seq.done_valid; \
    assign s_tile_valid[I] = dut.g_inst[I].u_seq.tile_valid; \
    assign s_dma_valid[I] = dut.g_inst[I].u_seq.dma_cmd_valid; \
    assign s_preempt[I] = dut.g_inst[I].u_seq.preempt_req; \
    assign s_abort[I] = dut.g_inst[I].u_seq.abort_req; \
    assign s_flush_req[I] = dut.g_inst[I].u_seq.feed_flush_req; \
    assign s_resume_valid[I] = dut.g_inst[I].u_seq.resume_wr_valid; \
    assign s_pre_ctx[I] = dut.g_inst[I].u_seq.pre_ctx; \
    assign s_abort_status[I] = dut.g_inst[I].u_seq.abort_status; \
    assign s_done[I] = dut.g_inst[I].u_seq.done; \
    assign s_resume[I] = dut.g_inst[I].u_seq.resume_wr; \
    assign s_resume_ctx[I] = dut.g_inst[I].u_seq.resume_wr_ctx; \
    assign s_tile[I] = dut.g_inst[I].u_seq.tile; \
    assign s_dma_cmd[I] = dut.g_inst[I].u_seq.dma_cmd; \
    assign s_quad_want[I] = dut.g_inst[I].u_seq.quad_want;

  `TB_INST_PORTS(0)
  `TB_INST_PORTS(1)

  // stimulus state
  job_t jobs[NumCtx];
  bit job_live[NumCtx];
  int ctx_queue[$];
  int pending_preemptor;
  bit stop_seen;
  int standby_ctx;
  int ready_pct;
  int dma_err_pct;
  int dispatches;
  int completions;
  int suspensions;
  int aborts;
  int standbys_taken;
  int standbys_discarded;
  int drops_seen;
  int inst_jobs[Insts];
  int overlap_cycles;
  int merged_dones;
  int flush_waits;
  int post_waits;

  // model state
  bit m_busy[Insts];
  int m_busy_ctx[Insts];
  bit m_dropping[Insts];
  int m_drop_ctx[Insts];
  bit m_drop_next[Insts];
  logic [Insts-1:0] m_front_q;
  done_t m_done_hold[$];
  int m_held[Insts];
  bit m_dma_lock;
  int m_dma_grant;
  int m_dma_last;

  // feed, post and DMA models
  event_t feed_held[$];
  event_t feed_running[$];
  logic [TAG_W-1:0] start_order[$];
  logic [TAG_W-1:0] post_open[$];
  bit feed_done_seen[logic [TAG_W-1:0]];
  event_t dma_open[$];
  int credits_used;
  int dma_hold_inst;
  bit quad_block;
  int standby_races;
  longint flush_at;
  bit flush_done_wait;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic void fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  function automatic int ceil_div(int a, int b);
    return (a + b - 1) / b;
  endfunction

  function automatic int tiles_of(mar_gemm_t g);
    int rows = (g.shape == SHAPE_FULL) ? Dim : Dim / 2;
    int cols = (g.shape == SHAPE_QUARTER) ? Dim / 2 : Dim;
    int kc = (g.kc == 0 || g.kc >= g.k) ? int'(g.k) : int'(g.kc);
    return ceil_div(int'(g.m), rows) * ceil_div(int'(g.n), cols) * ceil_div(int'(g.k), kc);
  endfunction

  function automatic mar_gemm_t random_gemm(int ctx, bit tiny = 1'b0);
    mar_gemm_t g = '0;
    int fmts = $urandom_range(3, 0);
    g.ctx = CTX_ID_W'(ctx);
    g.desc_idx = RING_IDX_W'($urandom());
    g.shape = mar_shape_e'($urandom_range(2, 0));
    case (fmts)
      0: {g.fmt_a, g.fmt_b} = {FMT_INT8, FMT_INT8};
      1: {g.fmt_a, g.fmt_b} = {FMT_INT8, FMT_INT4};
      2: {g.fmt_a, g.fmt_b} = {FMT_INT4, FMT_INT4};
      default: {g.fmt_a, g.fmt_b} = {FMT_E4M3, FMT_E5M2};
    endcase
    g.fmt_out = (fmts == 3) ? OUT_FP32 : ($urandom_range(1, 0) != 0 ? OUT_INT8 : OUT_INT32);
    g.trans_a = 1'($urandom());
    g.trans_b = 1'($urandom());
    g.m = DIM_W'($urandom_range(80, 1));
    g.n = DIM_W'($urandom_range(80, 1));
    g.k = DIM_W'($urandom_range(70, 1));
    // chunks are even, so that K-contiguous INT4 rows start on a byte
    g.kc = ($urandom_range(2, 0) == 0 && g.k > 8) ? DIM_W'(2 * $urandom_range(int'(g.k) / 2 - 1, 2)) : '0;
    g.mb = BLOCK_W'($urandom_range(4, 1));
    g.nb = BLOCK_W'($urandom_range(4, 1));
    g.relu = 1'($urandom());
    g.bias_en = 1'($urandom());
    g.scale_en = 1'($urandom());
    g.a_addr = ADDR_W'(64'h1000 + 64'($urandom()) * 64);
    g.b_addr = ADDR_W'(64'h4000_0000 + 64'($urandom_range(1 << 20, 0)) * 64);
    g.c_addr = ADDR_W'(64'h8000_0000 + 64'($urandom_range(1 << 20, 0)) * 64);
    g.bias_addr = ADDR_W'(64'h2_0000_0000 + 64'($urandom_range(1 << 16, 0)) * 4);
    g.scale_addr = ADDR_W'(64'h3_0000_0000 + 64'($urandom_range(1 << 16, 0)) * 4);
    g.a_stride = 128 + 2 * $urandom_range(64, 0);
    g.b_stride = 128 + 2 * $urandom_range(64, 0);
    g.c_stride = 512;
    g.win_base = SPAD_LINE_W'($urandom_range(600, 0));
    g.win_lines = SPAD_WIN_W'((1 << SPAD_LINE_W) - int'(g.win_base));
    while (!mar_gemm_layout(g, Dim).fits) begin
      if (g.mb > 1) g.mb--;
      else if (g.nb > 1) g.nb--;
      else g.kc = DIM_W'(2);
    end
    if (tiny) begin
      g.m = DIM_W'($urandom_range(16, 1));
      g.n = DIM_W'($urandom_range(16, 1));
      g.k = DIM_W'($urandom_range(16, 1));
      g.kc = '0;
    end
    // keep a walk well inside the 256 tile tags of one instance
    while (tiles_of(g) > 160) g.k = DIM_W'(int'(g.k) / 2 + 1);
    return g;
  endfunction

  // reference model of the routing rules, from the instance ports

  function automatic bit claims(int i);
    return s_pre_held[i] || m_dropping[i];
  endfunction

  function automatic int claim_ctx(int i);
    return m_dropping[i] ? m_drop_ctx[i] : int'(s_pre_ctx[i]);
  endfunction

  function automatic bit open_inst(int i);
    return s_idle[i] && !claims(i);
  endfunction

  // both instances ask for the DMA port and round robin alone would not pick the standby
  function automatic bit grant_rr_differs(int last);
    return s_pre_held[last] && !s_pre_held[1-last];
  endfunction

  // instance that the presented job goes to, -1 for none
  function automatic int job_target();
    for (int i = 0; i < Insts; i++) if (claims(i) && claim_ctx(i) == int'(job.ctx)) return i;
    for (int i = 0; i < Insts; i++) if (open_inst(i)) return i;
    return -1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < Insts; i++) begin
        m_busy[i] <= 1'b0;
        m_dropping[i] <= 1'b0;
        m_drop_next[i] <= 1'b0;
        m_held[i] <= 0;
      end
      m_front_q <= '0;
      m_done_hold.delete();
      m_dma_lock <= 1'b0;
      m_dma_last <= 1;
    end else begin
      int target;
      bit any_drop;
      bit want_pre_discard;
      bit want_pre_wait;
      int pre_target;
      logic [NumCtx-1:0] preloaded;
      bit exp_free;
      int grant;
      logic [Insts-1:0] dma_req;
      done_t d;

      // job routing
      target = job_target();
      for (int i = 0; i < Insts; i++) begin
        automatic bit want = job_valid && (target == i) && !m_dropping[i];
        if (s_job_valid[i] !== want) fail($sformatf("instance %0d job_valid %b, expected %b", i, s_job_valid[i], want));
      end
      if (job_valid && job_ready !== (target >= 0 && !m_dropping[target] && s_job_ready[target])) begin
        fail("job_ready does not follow the target instance");
      end

      // drops decided this cycle show as pre_drop from the next
      any_drop = m_dropping[0] || m_dropping[1];
      for (int i = 0; i < Insts; i++) begin
        automatic bit taken = job_valid && target == i && !m_dropping[i] && s_job_ready[i];
        automatic bit drop = 1'b0;
        if (job_valid && target == i && !m_dropping[i] && s_pre_held[i] && !s_job_ready[i]) drop = 1'b1;
        if (job_valid && target < 0 && !any_drop && !m_busy[0] && !m_busy[1] && s_pre_held[i]
            && (i == 0 || !s_pre_held[0])) begin
          drop = 1'b1;
        end
        if (ctx_abort_valid && s_pre_held[i] && !m_dropping[i] && s_pre_ctx[i] == ctx_abort_ctx && !taken) drop = 1'b1;
        if (s_pre_drop[i] !== (m_dropping[i] && s_pre_held[i])) fail($sformatf("instance %0d pre_drop", i));
        if (drop) begin
          m_dropping[i] <= 1'b1;
          m_drop_ctx[i] <= int'(s_pre_ctx[i]);
          drops_seen++;
        end else if (s_idle[i] && !s_pre_held[i]) begin
          m_dropping[i] <= 1'b0;
        end
        if (taken) begin
          inst_jobs[i]++;
          m_busy[i] <= 1'b1;
          m_busy_ctx[i] <= int'(job.ctx);
        end else if (s_done_valid[i]) begin
          m_busy[i] <= 1'b0;
        end
      end

      // standby taking
      want_pre_discard = job_valid && job.ctx == pre_job.ctx;
      want_pre_wait = 1'b0;
      for (int i = 0; i < Insts; i++) begin
        if (claims(i) && claim_ctx(i) == int'(pre_job.ctx)) begin
          if (m_dropping[i]) want_pre_wait = 1'b1;
          else want_pre_discard = 1'b1;
        end
        if (m_busy[i] && m_busy_ctx[i] == int'(pre_job.ctx)) want_pre_discard = 1'b1;
      end
      pre_target = -1;
      if (!want_pre_discard && !want_pre_wait) begin
        for (int i = Insts - 1; i >= 0; i--) begin
          if (open_inst(i) && !(job_valid && target == i)) pre_target = i;
        end
      end
      for (int i = 0; i < Insts; i++) begin
        automatic bit want = pre_valid && pre_target == i;
        if (s_pre_valid[i] !== want) fail($sformatf("instance %0d pre_valid %b, expected %b", i, s_pre_valid[i], want));
      end
      if (pre_valid && pre_ready !== ((want_pre_discard && !want_pre_wait) || (pre_target >= 0 && s_pre_ready[pre_target]))) begin
        fail("pre_ready");
      end
      if (pre_valid && pre_ready) begin
        if (pre_target >= 0) standbys_taken++;
        else standbys_discarded++;
      end
      preloaded = '0;
      for (int i = 0; i < Insts; i++) begin
        if (s_pre_held[i] && s_pre_loaded[i] && !m_dropping[i]) preloaded[s_pre_ctx[i]] = 1'b1;
      end
      if (ctx_preloaded !== preloaded) fail("ctx_preloaded");

      // state towards the scheduler
      exp_free = !(|s_front) && (open_inst(0) || open_inst(1)
          || (s_pre_held[0] && !m_dropping[0]) || (s_pre_held[1] && !m_dropping[1]));
      if (free !== exp_free) fail($sformatf("free %b, expected %b", free, exp_free));
      if (stop_valid !== |(m_front_q & ~s_front)) fail("stop_valid");
      m_front_q <= s_front;
      if (idle !== (&s_idle && !claims(0) && !claims(1) && m_done_hold.size() == 0)) fail("idle");
      if (quad_want !== (s_quad_want[0] | s_quad_want[1])) fail("quad_want");

      // preemption and abort go to the right instance
      for (int i = 0; i < Insts; i++) begin
        automatic bit want_abort = m_busy[i] && abort_pend[m_busy_ctx[i]];
        if (s_preempt[i] !== (preempt_req && s_front[i])) fail($sformatf("instance %0d preempt_req", i));
        if (s_abort[i] !== want_abort) fail($sformatf("instance %0d abort_req", i));
        if (want_abort && s_abort_status[i] !== (abort_budget[m_busy_ctx[i]] ? ST_BUDGET_ABORT : ST_SW_ABORT)) begin
          fail($sformatf("instance %0d abort status", i));
        end
      end

      // tile channel
      if (tile_valid !== |s_tile_valid) fail("tile_valid");
      for (int i = 0; i < Insts; i++) begin
        if (s_tile_valid[i]) begin
          if (!s_front[i]) fail($sformatf("instance %0d presents a tile without the tile channel", i));
          if (tile !== s_tile[i]) fail("tile payload");
          if (tile.tag[SEQ_INST_BIT] !== 1'(i)) fail("tile tag instance bit");
        end
      end

      // a flush must find no unstarted tile of the other instance in the feed
      for (int i = 0; i < Insts; i++) begin
        m_held[i] <= m_held[i] + int'(tile_valid && tile_ready && tile.tag[SEQ_INST_BIT] == 1'(i))
            - int'(feed_start_valid && feed_start_tag[SEQ_INST_BIT] == 1'(i))
            - ((feed_flush_done && s_flush_req[i]) ? int'(feed_flush_dropped) : 0);
      end
      if (feed_flush_req !== |s_flush_req) fail("feed_flush_req");
      for (int i = 0; i < Insts; i++) begin
        if (s_flush_req[i] && m_held[1-i] != 0) fail($sformatf("flush of instance %0d with tiles of the other in the feed", i));
      end

      // low DMA port: standby first, then round robin, held until the transfer
      if (!m_dma_lock && &s_dma_valid && s_pre_held != '0 && grant_rr_differs(m_dma_last)) standby_races++;
      // loads of the other instance wait while a standby job still loads
      for (int i = 0; i < Insts; i++) begin
        dma_req[i] = s_dma_valid[i] && !(s_pre_held[1-i] && !s_pre_loaded[1-i] && !m_dropping[1-i]
            && !s_pre_held[i] && s_dma_cmd[i].op == DMA_LOAD);
      end
      if (m_dma_lock) grant = m_dma_grant;
      else if (dma_req[0] && s_pre_held[0]) grant = 0;
      else if (dma_req[1] && s_pre_held[1]) grant = 1;
      else if (&dma_req) grant = 1 - m_dma_last;
      else grant = dma_req[1] ? 1 : 0;
      if (dma_cmd_valid !== (m_dma_lock ? s_dma_valid[grant] : dma_req[grant])) fail("dma_cmd_valid");
      if (dma_cmd_valid && dma_cmd !== s_dma_cmd[grant]) fail("dma_cmd payload");
      if (dma_cmd_valid && dma_cmd.tag[SEQ_INST_BIT] !== 1'(grant)) fail("DMA tag instance bit");
      m_dma_lock <= dma_cmd_valid && !dma_cmd_ready;
      m_dma_grant <= grant;
      if (dma_cmd_valid && dma_cmd_ready) m_dma_last <= grant;

      // how often the shared channels were contended
      if (m_busy[0] && m_busy[1]) overlap_cycles++;
      if (&s_done_valid) merged_dones++;
      if (|s_flush_req && m_held[0] + m_held[1] != 0) flush_waits++;
      if (dut.g_inst[0].u_seq.post_valid && dut.g_inst[1].u_seq.post_valid) post_waits++;

      // done merge: instance 0 first, at most one cycle late
      for (int i = 0; i < Insts; i++) begin
        if (s_done_valid[i]) begin
          d.done = s_done[i];
          d.resume_valid = s_resume_valid[i];
          d.resume_ctx = s_resume_ctx[i];
          d.resume = s_resume[i];
          m_done_hold.push_back(d);
        end
      end
      if (m_done_hold.size() > 0) begin
        d = m_done_hold.pop_front();
        if (!done_valid || done !== d.done || resume_wr_valid !== d.resume_valid
            || (d.resume_valid && (resume_wr_ctx !== d.resume_ctx || resume_wr !== d.resume))) begin
          fail("done or resume record out of the merge");
        end
      end else if (done_valid) begin
        fail("done with no instance done");
      end
      if (m_done_hold.size() > 1) fail("done merge holds more than one");
    end
  end

  // feed, post and DMA models

  always @(posedge clk) begin
    if (!rst_n) begin
      feed_held.delete();
      feed_running.delete();
      start_order.delete();
      post_open.delete();
      feed_done_seen.delete();
      dma_open.delete();
      credits_used <= 0;
      flush_at <= -1;
      flush_done_wait <= 1'b0;
      tile_ready <= 1'b0;
      post_ready <= 1'b0;
      dma_cmd_ready <= 1'b0;
      feed_start_valid <= 1'b0;
      feed_done_valid <= 1'b0;
      feed_flush_done <= 1'b0;
      post_done_valid <= 1'b0;
      dma_done_valid <= 1'b0;
      quad_on <= '0;
    end else begin
      event_t e;
      automatic int used = credits_used;
      feed_start_valid <= 1'b0;
      feed_done_valid <= 1'b0;
      feed_flush_done <= 1'b0;
      post_done_valid <= 1'b0;
      dma_done_valid <= 1'b0;
      quad_on <= quad_block ? '0 : quad_want;

      // tiles in, with a flush that drops the ones not started
      if (tile_valid && tile_ready) begin
        e.tag = tile.tag;
        e.due = longint'(tile.k_len < 24 ? tile.k_len : 24) + $urandom_range(6, 1);
        feed_held.push_back(e);
      end
      if (feed_flush_req && !flush_done_wait && flush_at < 0) flush_at <= cycle + $urandom_range(5, 1);
      if (flush_at >= 0 && cycle >= flush_at) begin
        feed_flush_done <= 1'b1;
        feed_flush_dropped <= FLUSH_CNT_W'(feed_held.size() - (tile_valid && tile_ready ? 1 : 0));
        if (tile_valid && tile_ready) fail("tile accepted during a flush");
        feed_held.delete();
        flush_at <= -1;
        flush_done_wait <= 1'b1;
      end
      if (!feed_flush_req) flush_done_wait <= 1'b0;
      tile_ready <= !feed_flush_req && flush_at < 0 && feed_held.size() < 3
          && $urandom_range(99, 0) < ready_pct;

      // starts in tile order, two drain registers
      if (feed_held.size() > 0 && !feed_flush_req && flush_at < 0 && used < 2
          && $urandom_range(3, 0) == 0 && !(tile_valid && tile_ready && feed_held.size() == 1)) begin
        e = feed_held.pop_front();
        feed_start_valid <= 1'b1;
        feed_start_tag <= e.tag;
        start_order.push_back(e.tag);
        e.due = cycle + e.due;
        feed_running.push_back(e);
        used++;
      end
      if (feed_running.size() > 0 && cycle >= feed_running[0].due) begin
        e = feed_running.pop_front();
        feed_done_valid <= 1'b1;
        feed_done_tag <= e.tag;
        feed_done_seen[e.tag] = 1'b1;
      end

      // post commands in start order, done in command order after the feed
      if (post_valid && post_ready) begin
        if (start_order.size() == 0) fail("post command before its tile started");
        else if (post_cmd.tag !== start_order[0]) begin
          fail($sformatf("post tag %h, the next started tile is %h", post_cmd.tag, start_order[0]));
        end else begin
          void'(start_order.pop_front());
        end
        post_open.push_back(post_cmd.tag);
      end
      if (post_open.size() > 0 && feed_done_seen.exists(post_open[0]) && $urandom_range(2, 0) == 0) begin
        post_done_valid <= 1'b1;
        post_done_tag <= post_open[0];
        feed_done_seen.delete(post_open[0]);
        void'(post_open.pop_front());
        used--;
      end
      credits_used <= used;
      post_ready <= $urandom_range(99, 0) < ready_pct;

      // DMA, completing out of order
      if (dma_cmd_valid && dma_cmd_ready) begin
        e.tag = dma_cmd.tag;
        e.due = cycle + $urandom_range(80, 4);
        dma_open.push_back(e);
      end
      if (dma_open.size() > 0) begin
        automatic int pick = $urandom_range(dma_open.size() - 1, 0);
        if (cycle >= dma_open[pick].due && int'(dma_open[pick].tag[SEQ_INST_BIT]) != dma_hold_inst) begin
          dma_done_valid <= 1'b1;
          dma_done.tag <= dma_open[pick].tag;
          dma_done.error <= ($urandom_range(999, 0) < dma_err_pct);
          dma_open.delete(pick);
        end
      end
      dma_cmd_ready <= $urandom_range(99, 0) < ready_pct;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // scheduler and command processor

  // per-context results: tiles started and the done of each run
  always @(posedge clk) begin
    if (rst_n) begin
      if (feed_start_valid) begin
        automatic int inst = int'(feed_start_tag[SEQ_INST_BIT]);
        if (!m_busy[inst]) fail("tile start of an instance without a job");
        else jobs[m_busy_ctx[inst]].started++;
      end
      if (done_valid) begin
        automatic int c = int'(done.ctx);
        if (!job_live[c]) begin
          fail($sformatf("done of context %0d with no job", c));
        end else begin
          automatic job_t j = jobs[c];
          automatic mar_status_e want = ST_OK;
          if (j.aborted && cycle - j.abort_cycle > 3) want = j.abort_status;
          if (done.suspended) begin
            if (done.status != ST_OK || !resume_wr_valid || resume_wr_ctx != done.ctx) fail("suspension");
            else if (int'(resume_wr.tile) != j.started || resume_wr.desc_idx != j.g.desc_idx) begin
              fail($sformatf("context %0d resume at tile %0d after %0d started", c, resume_wr.tile, j.started));
            end
            if (j.aborted && cycle - j.abort_cycle > 3) fail("an aborted job was suspended");
            jobs[c].g.resume = resume_wr;
            suspensions++;
            ctx_queue.push_back(c);
          end else begin
            if (resume_wr_valid) fail("resume record for a finished job");
            if (done.status == ST_DMA_ERROR) begin
              if (!j.errored) fail($sformatf("context %0d DMA_ERROR with no error", c));
            end else if (done.status != want && !(j.aborted && done.status == j.abort_status)) begin
              fail($sformatf("context %0d status %0d, expected %0d", c, done.status, want));
            end
            if (done.status == ST_OK && j.started != j.total) begin
              fail($sformatf("context %0d finished after %0d of %0d tiles", c, j.started, j.total));
            end
            if (j.aborted) begin
              abort_pend[c] <= 1'b0;
              aborts++;
            end
            job_live[c] = 1'b0;
            completions++;
          end
        end
      end
      if (dma_done_valid && dma_done.error) begin
        automatic int inst = int'(dma_done.tag[SEQ_INST_BIT]);
        if (m_busy[inst]) jobs[m_busy_ctx[inst]].errored = 1'b1;
        else if (s_pre_held[inst]) jobs[s_pre_ctx[inst]].errored = 1'b1;
      end
    end
  end

  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  task automatic wait_free();
    longint t0 = cycle;
    while (!free) begin
      tick();
      if (cycle - t0 > Timeout) $fatal(1, "free never rose");
    end
  endtask

  task automatic wait_stop();
    longint t0 = cycle;
    while (!stop_valid) begin
      tick();
      if (cycle - t0 > Timeout) $fatal(1, "the front job never left the tile channel");
    end
  endtask

  task automatic dispatch(int c);
    longint t0 = cycle;
    job_valid = 1'b1;
    job = jobs[c].g;
    jobs[c].runs++;
    do begin
      @(posedge clk);
      if (cycle - t0 > Timeout) $fatal(1, "job of context %0d never taken", c);
    end while (!(job_valid && job_ready));
    #1;
    job_valid = 1'b0;
    dispatches++;
  endtask

  task automatic new_job(int c, bit tiny = 1'b0);
    jobs[c].g = random_gemm(c, tiny);
    jobs[c].total = tiles_of(jobs[c].g);
    jobs[c].started = 0;
    jobs[c].runs = 0;
    jobs[c].aborted = 1'b0;
    jobs[c].errored = 1'b0;
    job_live[c] = 1'b1;
  endtask

  // present a standby job and hold it until taken
  task automatic present_standby(mar_gemm_t g);
    longint t0 = cycle;
    pre_valid = 1'b1;
    pre_job = g;
    do begin
      @(posedge clk);
      if (cycle - t0 > Timeout) $fatal(1, "standby job never taken");
    end while (!pre_ready);
    #1;
    pre_valid = 1'b0;
  endtask

  // a preemption of the front job, then the preemptor
  task automatic preempt_with(int c, bit standby);
    longint t0 = cycle;
    if (standby) present_standby(jobs[c].g);
    if (|s_front) begin
      preempt_req = 1'b1;
      while (!stop_valid) begin
        tick();
        if (cycle - t0 > Timeout) $fatal(1, "no stop after the preemption");
      end
      preempt_req = 1'b0;
    end
    wait_free();
    dispatch(c);
  endtask

  task automatic drain_all();
    longint t0 = cycle;
    while (ctx_queue.size() > 0 || !idle || job_live.sum() with (int'(item)) != 0) begin
      if (ctx_queue.size() > 0 && free) begin
        int c = ctx_queue.pop_front();
        dispatch(c);
      end else begin
        tick();
      end
      if (cycle - t0 > Timeout) $fatal(1, "jobs never finished");
    end
  endtask

  // back-to-back jobs of several contexts, the next dispatched once the previous leaves the tile
  // channel, with preemptions, standby jobs and aborts
  task automatic run_traffic(int count, int preempt_pct, int standby_pct, int abort_pct,
                             bit tiny = 1'b0);
    int c;
    for (int n = 0; n < count; n++) begin
      // suspended jobs keep their contexts busy, so let them finish before more arrive
      if (job_live.sum() with (int'(item)) > NumCtx / 2) drain_all();
      do c = $urandom_range(NumCtx - 1, 0); while (job_live[c]);
      new_job(c, tiny);
      wait_free();
      dispatch(c);
      // a stop soon after the dispatch finds the previous job's tiles still in the feed
      repeat (($urandom_range(1, 0) != 0) ? $urandom_range(30, 16) : $urandom_range(60, 0)) tick();
      if ($urandom_range(99, 0) < abort_pct && job_live[c]) begin
        jobs[c].aborted = 1'b1;
        jobs[c].abort_status = ($urandom_range(1, 0) != 0) ? ST_BUDGET_ABORT : ST_SW_ABORT;
        jobs[c].abort_cycle = cycle;
        abort_budget[c] = jobs[c].abort_status == ST_BUDGET_ABORT;
        abort_pend[c] = 1'b1;
      end
      if ($urandom_range(99, 0) < preempt_pct) begin
        int p;
        do p = $urandom_range(NumCtx - 1, 0); while (job_live[p]);
        new_job(p, tiny);
        preempt_with(p, $urandom_range(99, 0) < standby_pct);
      end
      // a resumed job goes again once the scheduler sees the tile channel free
      while (ctx_queue.size() > 0 && free && $urandom_range(1, 0) == 0) begin
        c = ctx_queue.pop_front();
        dispatch(c);
      end
    end
    drain_all();
  endtask

  // one-tile jobs back to back, so that both instances finish in one cycle now and then
  task automatic run_tiny(int count);
    int c;
    for (int n = 0; n < count; n++) begin
      do c = $urandom_range(NumCtx - 1, 0); while (job_live[c]);
      new_job(c, 1'b1);
      wait_free();
      dispatch(c);
    end
    drain_all();
  endtask

  // Both instances finish in one cycle only when their last events differ, so one job is
  // aborted while it waits for its quadrants and the other one's last completions are released
  // at offsets around the abort.
  task automatic run_merge(int trials);
    for (int n = 0; n < trials; n++) begin
      int a;
      int b;
      int inst_a;
      do a = $urandom_range(NumCtx - 1, 0); while (job_live[a]);
      new_job(a, 1'b1);
      wait_free();
      dispatch(a);
      inst_a = (m_busy[1] && m_busy_ctx[1] == a) ? 1 : 0;
      wait_stop();
      dma_hold_inst = inst_a;
      quad_block = 1'b1;
      do b = $urandom_range(NumCtx - 1, 0); while (job_live[b]);
      new_job(b, 1'b1);
      wait_free();
      dispatch(b);
      repeat (150) tick();
      jobs[b].aborted = 1'b1;
      jobs[b].abort_status = ST_SW_ABORT;
      jobs[b].abort_cycle = cycle;
      abort_budget[b] = 1'b0;
      abort_pend[b] = 1'b1;
      repeat (n % 12) tick();
      dma_hold_inst = -1;
      drain_all();
      quad_block = 1'b0;
    end
  endtask

  // standby cases: matching dispatch, mismatching dispatch, eviction and register abort
  task automatic run_standby(int count);
    for (int n = 0; n < count; n++) begin
      int a;
      int s;
      int kind = $urandom_range(3, 0);
      do a = $urandom_range(NumCtx - 1, 0); while (job_live[a]);
      new_job(a);
      wait_free();
      dispatch(a);
      do s = $urandom_range(NumCtx - 1, 0); while (job_live[s]);
      new_job(s);
      // a standby job of a context that is already dispatched is taken and discarded
      if ((m_busy[0] && m_busy_ctx[0] == a) || (m_busy[1] && m_busy_ctx[1] == a)) begin
        int discarded = standbys_discarded;
        present_standby(jobs[a].g);
        if (standbys_discarded != discarded + 1) fail("standby job of a dispatched context was not discarded");
      end
      present_standby(jobs[s].g);
      repeat ($urandom_range(200, 0)) tick();
      case (kind)
        0: preempt_with(s, 1'b0);
        1: begin
          // the descriptor moved on since the standby read
          jobs[s].g.desc_idx++;
          preempt_with(s, 1'b0);
        end
        2: begin
          // another context waits for the instance that drains, or takes a free one
          int o;
          do o = $urandom_range(NumCtx - 1, 0); while (job_live[o] || o == s);
          new_job(o);
          ctx_queue.push_back(o);
          ctx_queue.push_back(s);
        end
        default: begin
          ctx_abort_valid = 1'b1;
          ctx_abort_ctx = CTX_ID_W'(s);
          tick();
          ctx_abort_valid = 1'b0;
          ctx_queue.push_back(s);
        end
      endcase
      drain_all();
    end
  endtask

  initial begin
    errors = 0;
    rst_n = 1'b0;
    job_valid = 1'b0;
    job = '0;
    pre_valid = 1'b0;
    pre_job = '0;
    preempt_req = 1'b0;
    abort_pend = '0;
    abort_budget = '0;
    ctx_abort_valid = 1'b0;
    ctx_abort_ctx = '0;
    ready_pct = 70;
    dma_err_pct = 0;
    dispatches = 0;
    completions = 0;
    suspensions = 0;
    aborts = 0;
    standbys_taken = 0;
    standbys_discarded = 0;
    drops_seen = 0;
    inst_jobs = '{0, 0};
    dma_hold_inst = -1;
    quad_block = 1'b0;
    standby_races = 0;
    overlap_cycles = 0;
    merged_dones = 0;
    flush_waits = 0;
    post_waits = 0;
    for (int c = 0; c < NumCtx; c++) job_live[c] = 1'b0;
    repeat (5) @(posedge clk);
    #1;
    rst_n = 1'b1;
    tick();

    run_traffic(12, 0, 0, 0);
    $display("plain: %0d dispatches, %0d jobs", dispatches, completions);
    run_tiny(100);
    run_traffic(200, 50, 0, 10, 1'b1);
    run_merge(48);
    $display("one-tile jobs: %0d merged dones", merged_dones);
    if (merged_dones == 0) fail("no two dones in one cycle, so the done merge went untested");
    run_traffic(16, 60, 0, 0);
    $display("preemption: %0d dispatches, %0d suspensions", dispatches, suspensions);
    run_traffic(16, 40, 0, 40);
    $display("aborts: %0d aborted", aborts);
    run_standby(40);
    $display("standby: %0d taken, %0d discarded, %0d drops", standbys_taken, standbys_discarded, drops_seen);
    ready_pct = 30;
    run_traffic(16, 50, 50, 20);
    $display("backpressure: %0d dispatches", dispatches);
    ready_pct = 90;
    dma_err_pct = 4;
    run_traffic(10, 30, 30, 10);
    dma_err_pct = 0;

    // reset under traffic
    new_job(0);
    fork
      dispatch(0);
    join_none
    repeat (300) tick();
    disable fork;
    rst_n = 1'b0;
    job_valid = 1'b0;
    preempt_req = 1'b0;
    abort_pend = '0;
    ctx_queue.delete();
    for (int c = 0; c < NumCtx; c++) job_live[c] = 1'b0;
    repeat (3) tick();
    rst_n = 1'b1;
    tick();
    run_traffic(6, 50, 50, 0);

    $display("%0d cycles in which the standby instance wins the DMA port against round robin", standby_races);
    $display("jobs per instance %0d and %0d, %0d cycles with both busy, %0d merged dones, %0d cycles of a flush with tiles in the feed, %0d with post commands of both instances",
             inst_jobs[0], inst_jobs[1], overlap_cycles, merged_dones, flush_waits, post_waits);
    if (errors == 0 && completions > 0) begin
      $display("PASS tb_mar_seq_dual: %0d dispatches, %0d jobs, %0d suspensions, %0d aborted, %0d standby taken",
               dispatches, completions, suspensions, aborts, standbys_taken);
    end else begin
      $display("FAIL tb_mar_seq_dual: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #(64'd400_000_000);
    $fatal(1, "simulation time limit");
  end

endmodule
