module mar_sched_order
  import mar_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    localparam int unsigned NumCtx = CFG.NUM_CTX,
    localparam int unsigned Slots = 3
) (
    input logic clk,
    input logic rst_n,

    // configuration, registered, and ENABLE from the port
    input logic [    NumCtx-1:0] enable_port,
    input logic [    NumCtx-1:0] enable,
    input logic [    PRIO_W-1:0] prio       [NumCtx],
    input logic [REL_TIME_W-1:0] period     [NumCtx],
    input logic [    NumCtx-1:0] ready_now,

    // contexts whose entries may hold old keys, the moving ones and their keys from the
    // configuration, and a ready moving context that no slot covers
    output logic [    NumCtx-1:0] moving,
    output logic [     Slots-1:0] slot_valid,
    output logic [  CTX_ID_W-1:0] slot_id    [Slots],
    output logic [    PRIO_W-1:0] slot_prio  [Slots],
    output logic [REL_TIME_W-1:0] slot_period[Slots],
    output logic                  static_busy,

    // sorted arrays
    output logic [    NumCtx-1:0] fp_valid,
    output logic [  CTX_ID_W-1:0] fp_id   [NumCtx],
    output logic [    PRIO_W-1:0] fp_key  [NumCtx],
    output logic [    NumCtx-1:0] rm_valid,
    output logic [  CTX_ID_W-1:0] rm_id   [NumCtx],
    output logic [REL_TIME_W-1:0] rm_key  [NumCtx]
);

  typedef logic [CTX_ID_W-1:0] ctx_id_t;

  // maintenance copies
  logic    [    NumCtx-1:0] member_q;
  logic    [    PRIO_W-1:0] prio_q       [NumCtx];
  logic    [REL_TIME_W-1:0] period_q     [NumCtx];
  logic    [    NumCtx-1:0] static_dirty;
  logic    [    NumCtx-1:0] enable_early;
  logic    [    NumCtx-1:0] in_flight;
  logic    [    NumCtx-1:0] candidate;
  logic    [    NumCtx-1:0] static_wait;
  logic                     pick_valid;
  ctx_id_t                  pick_id;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      static_dirty[c] = (enable[c] != member_q[c])
          || (enable[c] && (prio[c] != prio_q[c] || period[c] != period_q[c]));
    end
  end

  // An ENABLE write is usually the last one before the context's first doorbell, so its update
  // is selected from the port a cycle before the registered copy changes. Fetch then reads the
  // registered copy.
  always_comb begin
    for (int c = 0; c < NumCtx; c++) enable_early[c] = enable_port[c] != member_q[c];
  end

  // select, fetch and apply stages
  logic                     sel_valid_q;
  ctx_id_t                  sel_id_q;
  logic                     op_valid_q;
  ctx_id_t                  op_id_q;
  logic                     op_member_q;
  logic    [    PRIO_W-1:0] op_prio_q;
  logic    [REL_TIME_W-1:0] op_period_q;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      in_flight[c] = (sel_valid_q && sel_id_q == ctx_id_t'(c))
          || (op_valid_q && op_id_q == ctx_id_t'(c));
    end
  end

  assign candidate = (static_dirty | enable_early) & ~in_flight;

  // moving contexts
  // A context is moving from the cycle its registered keys differ from its entries until its
  // update has been applied. The decision leaves its entries out and reads its keys from the
  // configuration instead, through one of three slots: the lowest changed context not yet
  // selected, the select stage and the apply stage. Register writes come at least two cycles
  // apart, so no second changed context waits for the select, and the decision is not held.
  typedef struct packed {
    ctx_id_t               id;
    logic [PRIO_W-1:0]     prio;
    logic [REL_TIME_W-1:0] period;
  } slot_t;

  logic  [NumCtx-1:0] fresh;
  logic  [NumCtx-1:0] fresh_rest;
  slot_t              fresh_item [NumCtx];
  logic               fresh_any;
  slot_t              fresh_pick;

  assign moving = static_dirty | in_flight;
  assign fresh  = static_dirty & ~in_flight;

  // lowest fresh context with its keys
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      fresh_item[c] = '{id: ctx_id_t'(c), prio: prio[c], period: period[c]};
    end
  end

  mar_sched_first #(
      .N     (NumCtx),
      .item_t(slot_t)
  ) u_fresh_first (
      .hit (fresh),
      .item(fresh_item),
      .any (fresh_any),
      .pick(fresh_pick)
  );

  always_comb begin
    slot_valid[0]  = fresh_any;
    slot_id[0]     = fresh_pick.id;
    slot_prio[0]   = fresh_pick.prio;
    slot_period[0] = fresh_pick.period;
    slot_valid[1]  = sel_valid_q;
    slot_id[1]     = sel_id_q;
    slot_prio[1]   = prio[sel_id_q];
    slot_period[1] = period[sel_id_q];
    slot_valid[2]  = op_valid_q;
    slot_id[2]     = op_id_q;
    slot_prio[2]   = prio[op_id_q];
    slot_period[2] = period[op_id_q];
  end

  // A changed ready context that no slot holds is not in the decision, so decisions wait for it.
  always_comb begin
    fresh_rest = fresh;
    fresh_rest[fresh_pick.id] = 1'b0;
  end

  assign static_wait = fresh_rest;
  assign static_busy = |(static_wait & ready_now);

  // lowest context with a change
  always_comb begin
    pick_valid = |candidate;
    pick_id = '0;
    for (int c = NumCtx - 1; c >= 0; c--) begin
      if (candidate[c]) pick_id = ctx_id_t'(c);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid_q <= 1'b0;
      sel_id_q    <= '0;
      op_valid_q  <= 1'b0;
      op_id_q     <= '0;
      member_q    <= '0;
      for (int c = 0; c < NumCtx; c++) begin
        prio_q[c]   <= '0;
        period_q[c] <= '0;
      end
    end else begin
      sel_valid_q <= pick_valid;
      sel_id_q    <= pick_id;
      op_valid_q  <= sel_valid_q;
      op_id_q     <= sel_id_q;
      if (sel_valid_q) begin
        member_q[sel_id_q] <= enable[sel_id_q];
        prio_q[sel_id_q]   <= prio[sel_id_q];
        period_q[sel_id_q] <= period[sel_id_q];
      end
    end
  end

  always_ff @(posedge clk) begin
    op_member_q <= enable[sel_id_q];
    op_prio_q   <= prio[sel_id_q];
    op_period_q <= period[sel_id_q];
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

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(sel_id_q) < NumCtx && 32'(op_id_q) < NumCtx);

  // array contents against the maintenance copies
  logic [NumCtx-1:0] ref_present[2];
  logic [NumCtx-1:0] ref_key_ok [2];
  logic [NumCtx-1:0] settled;

  always_comb begin
    for (int a = 0; a < 2; a++) begin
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
    end
  end

  always_comb begin
    for (int c = 0; c < NumCtx; c++) settled[c] = !(op_valid_q && op_id_q == ctx_id_t'(c));
  end

  // every moving context is held by a slot or holds decisions back
  logic [NumCtx-1:0] slot_mask;

  always_comb begin
    slot_mask = '0;
    for (int k = 0; k < Slots; k++) if (slot_valid[k]) slot_mask[slot_id[k]] = 1'b1;
  end

  assert property (@(posedge clk) disable iff (!rst_n) (moving & ~slot_mask & ~static_wait) == '0);

  // entries are neither lost nor stale
  for (genvar a = 0; a < 2; a++) begin : g_member
    assert property (@(posedge clk) disable iff (!rst_n)
        ((ref_present[a] ^ member_q) & settled) == '0);
    assert property (@(posedge clk) disable iff (!rst_n)
        (~ref_key_ok[a] & member_q & settled) == '0);
  end
`endif

endmodule
