module mar_sched_order
  import mar_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    localparam int unsigned NumCtx = CFG.NUM_CTX,
    localparam int unsigned TimeW = CFG.TIME_W,
    localparam int unsigned NumGroups = 4,
    localparam int unsigned NumLate = 2
) (
    input logic clk,
    input logic rst_n,

    // configuration, registered, and ENABLE from the port
    input logic [    NumCtx-1:0] enable_port,
    input logic [    NumCtx-1:0] enable,
    input logic [    PRIO_W-1:0] prio       [NumCtx],
    input logic [REL_TIME_W-1:0] period     [NumCtx],
    input logic [REL_TIME_W-1:0] dline      [NumCtx],

    // arrivals and job starts
    input logic [ TimeW-1:0] time_now,
    input logic [NumCtx-1:0] pending_q,
    input logic [NumCtx-1:0] arrive,
    input logic [NumCtx-1:0] chained,
    input logic [ TimeW-1:0] release_time[NumCtx],
    input logic [ TimeW-1:0] start_q     [NumCtx],
    input logic [NumCtx-1:0] ready_now,

    // arrival groups and this cycle's late arrivals
    output logic [  NumCtx-1:0] group_q     [NumGroups],
    output logic [   TimeW-1:0] group_time_q[NumGroups],
    output logic [  NumCtx-1:0] late_pick   [  NumLate],
    output logic [CTX_ID_W-1:0] late_id     [  NumLate],
    output logic [   TimeW-1:0] late_time   [  NumLate],
    output logic [   TimeW-1:0] late_off    [  NumLate],

    // sorted arrays
    output logic                  static_busy,
    output logic [    NumCtx-1:0] edf_fresh_q,
    output logic [    NumCtx-1:0] fp_valid,
    output logic [  CTX_ID_W-1:0] fp_id      [NumCtx],
    output logic [    PRIO_W-1:0] fp_key     [NumCtx],
    output logic [    NumCtx-1:0] rm_valid,
    output logic [  CTX_ID_W-1:0] rm_id      [NumCtx],
    output logic [REL_TIME_W-1:0] rm_key     [NumCtx],
    output logic [    NumCtx-1:0] rel_valid,
    output logic [  CTX_ID_W-1:0] rel_id     [NumCtx],
    output logic [REL_TIME_W-1:0] rel_key    [NumCtx],
    output logic [    NumCtx-1:0] edf_valid,
    output logic [  CTX_ID_W-1:0] edf_id     [NumCtx],
    output logic [     TimeW-1:0] edf_key    [NumCtx]
);

  localparam int unsigned GroupW = $clog2(NumGroups);

  typedef logic [TimeW-1:0] time_t;
  typedef logic [CTX_ID_W-1:0] ctx_id_t;

  function automatic time_t to_time(logic [REL_TIME_W-1:0] value);
    return TimeW'(value);
  endfunction


  // arrival groups
  logic  [   GroupW-1:0] young_q;
  logic  [NumGroups-1:0] group_busy;
  logic  [NumGroups-1:0] group_match;
  logic                  group_join;
  logic                  group_alloc;
  logic  [   GroupW-1:0] group_target;
  logic  [   NumCtx-1:0] group_view     [NumGroups];
  time_t                 group_time_view[NumGroups];
  logic  [   NumCtx-1:0] grouped_q;
  logic  [   NumCtx-1:0] group_leave;
  logic  [   NumCtx-1:0] arrive_now;
  logic  [   NumCtx-1:0] arrive_late;
  logic  [  NumLate-1:0] late_alloc;
  logic  [   GroupW-1:0] late_target    [  NumLate];

  // Arrivals that start now share a group. A job of a running release chain starts at its
  // release time instead, so the lowest and the highest such arrival each take a free group of
  // their own, and any other one waits for its insert. A doorbell and an END_OF_JOB issue
  // usually bring at most two such arrivals in one cycle.
  assign arrive_now  = arrive & ~chained;
  assign arrive_late = arrive & chained;

  always_comb begin
    for (int k = 0; k < NumLate; k++) begin
      late_pick[k] = '0;
      late_time[k] = '0;
      late_id[k]   = '0;
      late_off[k]  = '0;
    end
    for (int c = NumCtx - 1; c >= 0; c--) begin
      if (arrive_late[c]) begin
        late_pick[0]    = '0;
        late_pick[0][c] = 1'b1;
        late_time[0]    = release_time[c];
        late_id[0]      = ctx_id_t'(c);
        late_off[0]     = to_time(dline[c]);
      end
    end
    for (int c = 0; c < NumCtx; c++) begin
      if (arrive_late[c]) begin
        late_pick[1]    = '0;
        late_pick[1][c] = 1'b1;
        late_time[1]    = release_time[c];
        late_id[1]      = ctx_id_t'(c);
        late_off[1]     = to_time(dline[c]);
      end
    end
  end

  always_comb begin
    group_join   = 1'b0;
    group_alloc  = 1'b0;
    group_target = '0;
    late_alloc   = '0;
    for (int k = 0; k < NumLate; k++) late_target[k] = '0;
    for (int g = 0; g < NumGroups; g++) begin
      group_busy[g]  = |group_q[g];
      group_match[g] = group_busy[g] && group_time_q[g] == time_now;
    end
    for (int g = NumGroups - 1; g >= 0; g--) begin
      if (!group_busy[g]) begin
        group_alloc  = 1'b1;
        group_target = GroupW'(g);
      end
    end
    for (int g = NumGroups - 1; g >= 0; g--) begin
      if (group_match[g]) begin
        group_join   = 1'b1;
        group_target = GroupW'(g);
      end
    end
    if (group_join || !(|arrive_now)) group_alloc = 1'b0;
    for (int g = 0; g < NumGroups; g++) begin
      if (!group_busy[g] && !(group_alloc && group_target == GroupW'(g))) begin
        late_alloc[1]  = late_alloc[0];
        late_target[1] = late_target[0];
        late_alloc[0]  = 1'b1;
        late_target[0] = GroupW'(g);
      end
    end
    late_alloc[0] = late_alloc[0] && (|arrive_late);
    late_alloc[1] = late_alloc[1] && (late_pick[1] != late_pick[0]) && (|arrive_late);
  end

  always_comb begin
    grouped_q = '0;
    for (int g = 0; g < NumGroups; g++) begin
      group_view[g] = group_q[g] & ~arrive;
      if ((group_join || group_alloc) && group_target == GroupW'(g)) group_view[g] |= arrive_now;
      group_time_view[g] = group_time_q[g];
      if (group_alloc && group_target == GroupW'(g)) group_time_view[g] = time_now;
      for (int k = 0; k < NumLate; k++) begin
        if (late_alloc[k] && late_target[k] == GroupW'(g)) begin
          group_view[g] |= late_pick[k];
          group_time_view[g] = late_time[k];
        end
      end
      grouped_q |= group_q[g];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      young_q <= '0;
      for (int g = 0; g < NumGroups; g++) group_q[g] <= '0;
    end else begin
      if (group_alloc) young_q <= group_target;
      else if (late_alloc[0]) young_q <= late_target[0];
      for (int g = 0; g < NumGroups; g++) group_q[g] <= group_view[g] & ~group_leave;
    end
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < NumGroups; g++) group_time_q[g] <= group_time_view[g];
  end

  // queue maintenance state
  logic    [    NumCtx-1:0] member_q;
  logic    [    PRIO_W-1:0] prio_q       [NumCtx];
  logic    [REL_TIME_W-1:0] period_q     [NumCtx];
  logic    [REL_TIME_W-1:0] dline_q      [NumCtx];
  logic    [    NumCtx-1:0] edf_member_q;
  logic    [    NumCtx-1:0] edf_sync_q;
  logic    [    NumCtx-1:0] edf_held_q;
  logic    [    NumCtx-1:0] edf_live;
  logic    [    NumCtx-1:0] static_dirty;
  logic    [    NumCtx-1:0] dirty;
  logic    [    NumCtx-1:0] in_flight;
  logic    [    NumCtx-1:0] candidate;
  logic    [    NumCtx-1:0] urgent;
  logic    [    NumCtx-1:0] pick_set;
  logic                     pick_valid;
  ctx_id_t                  pick_id;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      static_dirty[c] = (enable[c] != member_q[c]) || (enable[c]
          && (prio[c] != prio_q[c] || period[c] != period_q[c] || dline[c] != dline_q[c]));
    end
  end

  // select, fetch and apply stages
  logic                     sel_valid_q;
  ctx_id_t                  sel_id_q;
  logic                     op_valid_q;
  ctx_id_t                  op_id_q;
  logic                     op_static_q;
  logic                     op_member_q;
  logic                     op_edf_member_q;
  logic    [    PRIO_W-1:0] op_prio_q;
  logic    [REL_TIME_W-1:0] op_period_q;
  logic    [REL_TIME_W-1:0] op_dline_q;
  time_t                    op_edf_key_q;
  logic    [    NumCtx-1:0] op_select;
  logic                     edf_insert;
  logic    [    NumCtx-1:0] static_wait;
  logic    [    NumCtx-1:0] enable_early;

  // An ENABLE write is usually the last one before the context's first doorbell, so its update
  // is selected from the port a cycle before the registered copy changes. Fetch then reads the
  // registered copy.
  always_comb begin
    for (int c = 0; c < NumCtx; c++) enable_early[c] = enable_port[c] != member_q[c];
  end

  assign dirty = static_dirty | enable_early | (pending_q ^ edf_member_q)
      | (pending_q & ~edf_sync_q);
  assign candidate = dirty & ~in_flight;
  assign urgent = candidate & (static_dirty | enable_early
      | (pending_q & ~edf_sync_q & ~grouped_q));
  // Only a ready context with keys not yet applied holds back decisions, because the arrays are
  // read through the ready set. A write to an idle context then does not delay a doorbell.
  always_comb begin
    static_wait = static_dirty;
    if (op_valid_q && op_static_q) static_wait[op_id_q] = 1'b1;
  end

  assign static_busy = |(static_wait & ready_now);

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      in_flight[c] = (sel_valid_q && sel_id_q == ctx_id_t'(c))
          || (op_valid_q && op_id_q == ctx_id_t'(c));
      op_select[c] = op_valid_q && op_id_q == ctx_id_t'(c);
      group_leave[c] = op_select[c] && edf_sync_q[c] && !arrive[c];
    end
  end

  // A key left by an ended job may lie outside the wrap-safe window of the live keys. The EDF
  // array leaves such entries out of its compares until they are removed.
  assign edf_live   = edf_held_q & edf_fresh_q & pending_q;
  assign edf_insert = op_valid_q && op_edf_member_q;

  // contexts that hold back decisions go first, then the youngest group
  always_comb begin
    pick_set = candidate;
    for (int k = NumGroups - 1; k >= 0; k--) begin
      if (|(candidate & group_q[GroupW'(young_q+GroupW'(k))])) begin
        pick_set = candidate & group_q[GroupW'(young_q+GroupW'(k))];
      end
    end
    if (|urgent) pick_set = urgent;
    pick_valid = |pick_set;
    pick_id = '0;
    for (int c = NumCtx - 1; c >= 0; c--) begin
      if (pick_set[c]) pick_id = ctx_id_t'(c);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid_q  <= 1'b0;
      sel_id_q     <= '0;
      op_valid_q   <= 1'b0;
      op_id_q      <= '0;
      op_static_q  <= 1'b0;
      member_q     <= '0;
      edf_member_q <= '0;
      edf_sync_q   <= '0;
      edf_fresh_q  <= '0;
      edf_held_q   <= '0;
      for (int c = 0; c < NumCtx; c++) begin
        prio_q[c]   <= '0;
        period_q[c] <= '0;
        dline_q[c]  <= '0;
      end
    end else begin
      sel_valid_q <= pick_valid;
      sel_id_q <= pick_id;
      op_valid_q <= sel_valid_q;
      op_id_q <= sel_id_q;
      op_static_q <= sel_valid_q && static_dirty[sel_id_q];
      if (sel_valid_q) begin
        member_q[sel_id_q]     <= enable[sel_id_q];
        prio_q[sel_id_q]       <= prio[sel_id_q];
        period_q[sel_id_q]     <= period[sel_id_q];
        dline_q[sel_id_q]      <= dline[sel_id_q];
        edf_member_q[sel_id_q] <= pending_q[sel_id_q];
      end
      if (op_valid_q) edf_held_q[op_id_q] <= edf_insert;
      for (int c = 0; c < NumCtx; c++) begin
        if (arrive[c]) begin
          edf_sync_q[c]  <= 1'b0;
          edf_fresh_q[c] <= 1'b0;
        end else begin
          if (sel_valid_q && sel_id_q == ctx_id_t'(c)) edf_sync_q[c] <= 1'b1;
          if (op_select[c]) edf_fresh_q[c] <= edf_sync_q[c] && edf_insert;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    op_member_q     <= enable[sel_id_q];
    op_edf_member_q <= pending_q[sel_id_q];
    op_prio_q       <= prio[sel_id_q];
    op_period_q     <= period[sel_id_q];
    op_dline_q      <= dline[sel_id_q];
    op_edf_key_q    <= start_q[sel_id_q] + to_time(dline[sel_id_q]);
  end

  // sorted shift arrays

  mar_sched_queue #(
      .CFG  (CFG),
      .KEY_W(PRIO_W),
      .WRAP (1'b0)
  ) u_fp_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .remove_valid(op_valid_q),
      .remove_id   (op_id_q),
      .insert_valid(op_valid_q && op_member_q),
      .insert_id   (op_id_q),
      .insert_key  (op_prio_q),
      .live        ('1),
      .entry_valid (fp_valid),
      .entry_id    (fp_id),
      .entry_key   (fp_key)
  );

  mar_sched_queue #(
      .CFG  (CFG),
      .KEY_W(REL_TIME_W),
      .WRAP (1'b0)
  ) u_rm_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .remove_valid(op_valid_q),
      .remove_id   (op_id_q),
      .insert_valid(op_valid_q && op_member_q),
      .insert_id   (op_id_q),
      .insert_key  (op_period_q),
      .live        ('1),
      .entry_valid (rm_valid),
      .entry_id    (rm_id),
      .entry_key   (rm_key)
  );

  mar_sched_queue #(
      .CFG  (CFG),
      .KEY_W(REL_TIME_W),
      .WRAP (1'b0)
  ) u_rel_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .remove_valid(op_valid_q),
      .remove_id   (op_id_q),
      .insert_valid(op_valid_q && op_member_q),
      .insert_id   (op_id_q),
      .insert_key  (op_dline_q),
      .live        ('1),
      .entry_valid (rel_valid),
      .entry_id    (rel_id),
      .entry_key   (rel_key)
  );

  mar_sched_queue #(
      .CFG  (CFG),
      .KEY_W(TimeW),
      .WRAP (1'b1)
  ) u_edf_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .remove_valid(op_valid_q),
      .remove_id   (op_id_q),
      .insert_valid(edf_insert),
      .insert_id   (op_id_q),
      .insert_key  (op_edf_key_q),
      .live        (edf_live),
      .entry_valid (edf_valid),
      .entry_id    (edf_id),
      .entry_key   (edf_key)
  );


`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(sel_id_q) < NumCtx && 32'(op_id_q) < NumCtx);

  // array contents against the maintenance copies
  logic [NumCtx-1:0] ref_present[4];
  logic [NumCtx-1:0] ref_key_ok [4];
  logic [NumCtx-1:0] settled;

  always_comb begin
    for (int a = 0; a < 4; a++) begin
      ref_present[a] = '0;
      ref_key_ok[a]  = '1;
    end
    for (int i = 0; i < NumCtx; i++) begin
      if (fp_valid[i]) begin
        ref_present[0][fp_id[i]] = 1'b1;
        ref_key_ok[0][fp_id[i]]  = fp_key[i] == prio_q[fp_id[i]];
      end
      if (rm_valid[i]) begin
        ref_present[1][rm_id[i]] = 1'b1;
        ref_key_ok[1][rm_id[i]]  = rm_key[i] == period_q[rm_id[i]];
      end
      if (rel_valid[i]) begin
        ref_present[2][rel_id[i]] = 1'b1;
        ref_key_ok[2][rel_id[i]]  = rel_key[i] == dline_q[rel_id[i]];
      end
      if (edf_valid[i]) ref_present[3][edf_id[i]] = 1'b1;
    end
  end

  always_comb begin
    for (int c = 0; c < NumCtx; c++) settled[c] = !(op_valid_q && op_id_q == ctx_id_t'(c));
  end

  // entries are neither lost nor stale
  for (genvar a = 0; a < 3; a++) begin : g_static_member
    assert property (@(posedge clk) disable iff (!rst_n)
        ((ref_present[a] ^ member_q) & settled) == '0);
    assert property (@(posedge clk) disable iff (!rst_n)
        (~ref_key_ok[a] & member_q & settled) == '0);
  end
  assert property (@(posedge clk) disable iff (!rst_n)
      ((ref_present[3] ^ edf_member_q) & settled) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) ref_present[3] == edf_held_q);
  assert property (@(posedge clk) disable iff (!rst_n) (edf_fresh_q & ~edf_held_q) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) (edf_fresh_q & grouped_q) == '0);
`endif

endmodule
