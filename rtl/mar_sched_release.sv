module mar_sched_release
  import mar_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    localparam int unsigned NumCtx = CFG.NUM_CTX,
    localparam int unsigned TimeW = CFG.TIME_W
) (
    input logic clk,
    input logic rst_n,

    input logic [     TimeW-1:0] time_now,
    input logic [    NumCtx-1:0] periodic,
    input logic [REL_TIME_W-1:0] period  [NumCtx],
    input logic [    NumCtx-1:0] pending,

    // first job of a chain and issue of each job's last descriptor, from the port
    input logic [NumCtx-1:0] chain_start,
    input logic [ TimeW-1:0] chain_time [NumCtx],
    input logic [NumCtx-1:0] late_start,
    input logic [NumCtx-1:0] job_issued,
    // pending time of the next job's first descriptor, registered
    input logic [NumCtx-1:0] pend_valid,
    input logic [ TimeW-1:0] pend_time  [NumCtx],

    output logic [NumCtx-1:0] chained,
    output logic [ TimeW-1:0] release_time[NumCtx],
    output logic [NumCtx-1:0] released,
    output logic [NumCtx-1:0] next_due,
    output logic [NumCtx-1:0] overdue,
    // the pending time, or else the time base, a period or more past the release time, a cycle
    // later
    output logic [NumCtx-1:0] pend_late,

    // standby ahead of a release
    input  logic [   TimeW-1:0] horizon,
    input  logic [  NumCtx-1:0] standby_want,
    output logic                standby_valid,
    output logic [CTX_ID_W-1:0] standby_ctx
);

  typedef logic [TimeW-1:0] time_t;
  typedef logic [CTX_ID_W-1:0] ctx_id_t;

  function automatic logic time_before(time_t a, time_t b);
    time_t diff;
    diff = a - b;
    return diff[TimeW-1];
  endfunction

  // Time a is not before b + p, with a - b - p in carry-save form: for the sum s and carry k of
  // a, ~b and ~p it is s + 2k + 2, which is s - ~{k, 1}, so one adder follows the operands.
  function automatic logic time_reached(time_t a, time_t b, time_t p);
    time_t             sum;
    logic  [TimeW-2:0] carry;
    time_t             diff;
    sum   = a ^ ~b ^ ~p;
    carry = (TimeW - 1)'((a & ~b) | (a & ~p) | (~b & ~p));
    diff  = sum - ~{carry, 1'b1};
    return !diff[TimeW-1];
  endfunction

  // release chain per context
  logic  [NumCtx-1:0] chain_q;
  logic  [NumCtx-1:0] released_q;
  time_t              rel_q      [NumCtx];
  time_t              rel_sum    [NumCtx];
  logic  [NumCtx-1:0] rekey;
  logic  [NumCtx-1:0] due;

  assign rekey = chain_start | (job_issued & chain_q);

  always_comb begin
    for (int c = 0; c < NumCtx; c++) rel_sum[c] = rel_q[c] + time_t'(period[c]);
  end

  // An issue moves the release on by PERIOD and keeps the chain released when the new release
  // has already come, so a chain that runs behind its releases never leaves the ready set.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_q    <= '0;
      released_q <= '0;
      for (int c = 0; c < NumCtx; c++) rel_q[c] <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (!periodic[c]) begin
          chain_q[c]    <= 1'b0;
          released_q[c] <= 1'b0;
        end else if (chain_start[c]) begin
          chain_q[c]    <= 1'b1;
          // a time base written back since the job became pending leaves it to its release check
          released_q[c] <= !late_start[c] || !time_before(time_now, chain_time[c]);
          rel_q[c]      <= chain_time[c];
        end else if (job_issued[c] && chain_q[c]) begin
          released_q[c] <= next_due[c];
          rel_q[c]      <= rel_sum[c];
        end else if (due[c]) begin
          released_q[c] <= 1'b1;
        end
      end
    end
  end

  // next release due, also a job rung a period or more after its release
  // The compare is formed from registers only, so it settles before the issue port that it masks
  // arrives, and no PERIOD or time base write reaches it from the ports.
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      next_due[c] = time_reached(time_now, rel_q[c], time_t'(period[c]));
      overdue[c]  = chain_q[c] && next_due[c];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_late <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        pend_late[c] <= pend_valid[c] ? time_reached(pend_time[c], rel_q[c], time_t'(period[c])) :
            next_due[c];
      end
    end
  end

  // release queue maintenance: select, fetch and apply
  logic    [NumCtx-1:0] want;
  logic    [NumCtx-1:0] member_q;
  logic    [NumCtx-1:0] sync_q;
  logic    [NumCtx-1:0] fresh_q;
  logic    [NumCtx-1:0] placed_q;
  logic    [NumCtx-1:0] dirty;
  logic    [NumCtx-1:0] in_flight;
  logic                 pick_valid;
  ctx_id_t              pick_id;
  logic                 sel_valid_q;
  ctx_id_t              sel_id_q;
  logic                 op_valid_q;
  ctx_id_t              op_id_q;
  logic                 op_want_q;
  logic                 op_pending_q;
  time_t                op_key_q;

  assign want  = chain_q & ~released_q;
  assign dirty = (want ^ member_q) | (want & ~sync_q) | (want & pending & ~placed_q);

  always_comb begin
    pick_valid = 1'b0;
    pick_id    = '0;
    for (int c = 0; c < NumCtx; c++) begin
      in_flight[c] = (sel_valid_q && sel_id_q == ctx_id_t'(c))
          || (op_valid_q && op_id_q == ctx_id_t'(c));
    end
    for (int c = NumCtx - 1; c >= 0; c--) begin
      if (dirty[c] && !in_flight[c]) begin
        pick_valid = 1'b1;
        pick_id    = ctx_id_t'(c);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid_q <= 1'b0;
      sel_id_q    <= '0;
      op_valid_q  <= 1'b0;
      op_id_q     <= '0;
      member_q    <= '0;
      sync_q      <= '0;
      fresh_q     <= '0;
      placed_q    <= '0;
    end else begin
      sel_valid_q <= pick_valid;
      sel_id_q    <= pick_id;
      op_valid_q  <= sel_valid_q;
      op_id_q     <= sel_id_q;
      for (int c = 0; c < NumCtx; c++) begin
        if (rekey[c] || !periodic[c]) begin
          sync_q[c]  <= 1'b0;
          fresh_q[c] <= 1'b0;
        end else begin
          if (sel_valid_q && sel_id_q == ctx_id_t'(c)) sync_q[c] <= 1'b1;
          if (op_valid_q && op_id_q == ctx_id_t'(c)) fresh_q[c] <= sync_q[c] && op_want_q;
        end
        if (!pending[c]) placed_q[c] <= 1'b0;
        else if (op_valid_q && op_id_q == ctx_id_t'(c)) placed_q[c] <= op_pending_q;
        if (sel_valid_q && sel_id_q == ctx_id_t'(c)) member_q[c] <= want[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    op_want_q    <= want[sel_id_q];
    op_pending_q <= pending[sel_id_q];
    op_key_q  <= rel_q[sel_id_q];
  end

  // sorted release queue, one due compare per entry
  logic    [NumCtx-1:0] entry_valid;
  ctx_id_t              entry_id    [NumCtx];
  time_t                entry_key   [NumCtx];
  logic    [NumCtx-1:0] placed_live;
  logic    [NumCtx-1:0] live;

  // Only releases of pending jobs still to come are compared, because the specification keeps
  // them in one half of the wrap. A context placed while idle is placed again when work arrives.
  // The queue compares entries by the registered part of the mask alone, which keeps the pending
  // port out of the insert position. placed_q falls a cycle after the pending bit, so the only
  // extra entry is one whose job ended in this cycle, with the key it held while it was live.
  assign placed_live = fresh_q & want & placed_q;
  assign live = placed_live & pending;

  mar_sched_queue #(
      .CFG  (CFG),
      .KEY_W(TimeW),
      .WRAP (1'b1)
  ) u_release_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .remove_valid(op_valid_q),
      .remove_id   (op_id_q),
      .insert_valid(op_valid_q && op_want_q),
      .insert_id   (op_id_q),
      .insert_key  (op_key_q),
      .live        (placed_live),
      .entry_valid (entry_valid),
      .entry_id    (entry_id),
      .entry_key   (entry_key)
  );

  // The due compare reads each chain's own release time rather than the queue, so a release
  // that has come before its entry is inserted is not held back, also across a time base write.
  always_comb begin
    for (int c = 0; c < NumCtx; c++) due[c] = want[c] && !time_before(time_now, rel_q[c]);
  end

  // standby: the first queued release up to the horizon among the wanted contexts
  logic    [NumCtx-1:0] near_q;
  logic                 near_any;
  ctx_id_t              near_ctx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      near_q <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        near_q[c] <= live[c] && standby_want[c] && !time_before(horizon, rel_q[c]);
      end
    end
  end

  always_comb begin
    near_any = 1'b0;
    near_ctx = '0;
    for (int i = NumCtx - 1; i >= 0; i--) begin
      if (entry_valid[i] && near_q[entry_id[i]]) begin
        near_any = 1'b1;
        near_ctx = entry_id[i];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      standby_valid <= 1'b0;
      standby_ctx   <= '0;
    end else begin
      standby_valid <= near_any;
      standby_ctx   <= near_ctx;
    end
  end

  assign chained      = chain_q;
  assign release_time = rel_q;
  assign released     = released_q;

`ifndef SYNTHESIS
  logic [NumCtx-1:0] near_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) near_prev_q <= '0;
    else near_prev_q <= near_q;
  end

  // the carry-save compare against the plain one with the next release
  logic [NumCtx-1:0] due_direct;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) due_direct[c] = !time_before(time_now, rel_sum[c]);
  end

  assert property (@(posedge clk) disable iff (!rst_n) next_due == due_direct);

  // a running chain starts again only when its job is rung a period or more late
  assert property (@(posedge clk) disable iff (!rst_n)
      (chain_start & chain_q & ~overdue & ~late_start) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) (released_q & ~chain_q) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) (live & ~member_q) == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(sel_id_q) < NumCtx && 32'(op_id_q) < NumCtx);

  // a live entry holds its chain's release time, which the standby order relies on
  logic [NumCtx-1:0] key_bad;

  always_comb begin
    key_bad = '0;
    for (int i = 0; i < NumCtx; i++) begin
      key_bad[i] = entry_valid[i] && live[entry_id[i]] && entry_key[i] != rel_q[entry_id[i]];
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) key_bad == '0);

  // the standby context was near a cycle before
  assert property (@(posedge clk) disable iff (!rst_n)
      !standby_valid || (int'(standby_ctx) < NumCtx && near_prev_q[standby_ctx]));
`endif

endmodule
