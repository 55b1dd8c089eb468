module mar_sched_decide
  import mar_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    localparam int unsigned NumCtx = CFG.NUM_CTX,
    localparam int unsigned TimeW = CFG.TIME_W,
    localparam int unsigned Slots = 3
) (
    input logic clk,
    input logic rst_n,

    input mar_disc_e disc,

    // ready set: base_ok from registers, pend_view from the ports
    input  logic [NumCtx-1:0] base_ok,
    input  logic [NumCtx-1:0] pend_view,
    input  logic [NumCtx-1:0] ready_now,
    output logic [NumCtx-1:0] ready_q,
    input  logic [NumCtx-1:0] arrive,
    input  logic              rekey,

    // sorted arrays of the static disciplines, and the contexts whose entries are moving with
    // their keys from the configuration
    input logic                  static_busy,
    input logic [    NumCtx-1:0] moving,
    input logic [     Slots-1:0] slot_valid,
    input logic [  CTX_ID_W-1:0] slot_id    [ Slots],
    input logic [    PRIO_W-1:0] slot_prio  [ Slots],
    input logic [REL_TIME_W-1:0] slot_period[ Slots],
    input logic [    NumCtx-1:0] fp_valid,
    input logic [  CTX_ID_W-1:0] fp_id      [NumCtx],
    input logic [    PRIO_W-1:0] fp_key     [NumCtx],
    input logic [    NumCtx-1:0] rm_valid,
    input logic [  CTX_ID_W-1:0] rm_id      [NumCtx],
    input logic [REL_TIME_W-1:0] rm_key     [NumCtx],

    // EDF key of every context's head job as start plus DEADLINE, with the start taken from
    // rel_time where key_on_rel is set and from key_base otherwise
    input logic [     TimeW-1:0] key_base  [NumCtx],
    input logic [     TimeW-1:0] rel_time  [NumCtx],
    input logic [    NumCtx-1:0] key_on_rel,
    input logic [REL_TIME_W-1:0] dline     [NumCtx],

    // keys of the running job, registered
    input logic [    PRIO_W-1:0] run_prio_q,
    input logic [REL_TIME_W-1:0] run_period_q,
    input logic [     TimeW-1:0] run_abs_q,

    // decision
    output logic                fire,
    output logic                fire_q,
    output logic                owed_q,
    output logic                best_any,
    output logic [CTX_ID_W-1:0] best_ctx,
    output logic                better,
    output logic                decision_valid,
    output logic                decision_none,
    output logic [CTX_ID_W-1:0] decision_ctx,
    output logic                decided_valid_q,
    output logic [CTX_ID_W-1:0] decided_ctx_q
);

  localparam int unsigned PickW = REL_TIME_W;

  typedef logic [TimeW-1:0] time_t;
  typedef logic [CTX_ID_W-1:0] ctx_id_t;

  typedef struct packed {
    ctx_id_t          id;
    logic [PickW-1:0] key;
  } pick_t;

  // decision start
  logic      view_ok;
  logic      changed;
  mar_disc_e disc_q;

  // A key write to a ready context starts a decision under the static disciplines, in every
  // cycle while the context moves and in the cycle after. A key written back to its old value
  // while the entry moves leaves the context settled with a key that the view before did not
  // have, so that last cycle needs a decision as well. Only a changed context that no slot holds
  // can hold a decision back, and EDF keys never do.
  logic      moving_ready;
  logic      moving_ready_q;

  assign moving_ready = disc != DISC_EDF && (|(moving & ready_now));
  assign view_ok = disc == DISC_EDF || !static_busy;
  assign changed = (ready_now != ready_q) || (disc != disc_q) || (|arrive) || moving_ready
      || moving_ready_q || rekey;
  assign fire = (changed || owed_q) && view_ok;

  // first stage, static disciplines: first ready entry of each array
  // ctx_pending enters each entry only through its own lookup, ANDed with a mask formed from
  // registers, and every find-first is a tree over the entries. The port is given 30% of the
  // period, and a find-first written as a chain of overrides missed the rest. Entries of moving
  // contexts are left out, because the slots carry their keys.
  logic  [NumCtx-1:0] static_ok;
  logic               fp_any;
  logic               rm_any;
  logic  [NumCtx-1:0] fp_hit;
  logic  [NumCtx-1:0] rm_hit;
  pick_t              fp_item   [NumCtx];
  pick_t              rm_item   [NumCtx];
  pick_t              fp_pick;
  pick_t              rm_pick;

  always_comb begin
    static_ok = base_ok & ~moving;
    for (int i = 0; i < NumCtx; i++) begin
      fp_hit[i]  = fp_valid[i] && pend_view[fp_id[i]] && static_ok[fp_id[i]];
      rm_hit[i]  = rm_valid[i] && pend_view[rm_id[i]] && static_ok[rm_id[i]];
      fp_item[i] = '{id: fp_id[i], key: PickW'(fp_key[i])};
      rm_item[i] = '{id: rm_id[i], key: PickW'(rm_key[i])};
    end
  end

  mar_sched_first #(
      .N     (NumCtx),
      .item_t(pick_t)
  ) u_fp_first (
      .hit (fp_hit),
      .item(fp_item),
      .any (fp_any),
      .pick(fp_pick)
  );

  mar_sched_first #(
      .N     (NumCtx),
      .item_t(pick_t)
  ) u_rm_first (
      .hit (rm_hit),
      .item(rm_item),
      .any (rm_any),
      .pick(rm_pick)
  );

  // first stage, EDF: key of every context
  // Both sums are formed and the release-time one is selected last, because its select waits for
  // the overdue compare of the chain. ctx_pending does not enter the keys, only the ready set.
  time_t key_q[NumCtx];

  always_ff @(posedge clk) begin
    for (int c = 0; c < NumCtx; c++) begin
      key_q[c] <= key_on_rel[c] ? rel_time[c] + time_t'(dline[c]) : key_base[c] + time_t'(dline[c]);
    end
  end

  // first stage registers
  mar_disc_e                  disc_a_q;
  logic                       fp_any_q;
  ctx_id_t                    fp_ctx_q;
  logic      [    PRIO_W-1:0] fp_key_q;
  logic                       rm_any_q;
  ctx_id_t                    rm_ctx_q;
  logic      [REL_TIME_W-1:0] rm_key_q;
  logic      [     Slots-1:0] slot_valid_q;
  ctx_id_t                    slot_id_q    [Slots];
  logic      [REL_TIME_W-1:0] slot_key_q   [Slots];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q        <= '0;
      disc_q         <= DISC_FP;
      owed_q         <= 1'b0;
      fire_q         <= 1'b0;
      disc_a_q       <= DISC_FP;
      slot_valid_q   <= '0;
      moving_ready_q <= 1'b0;
    end else begin
      ready_q        <= ready_now;
      disc_q         <= disc;
      owed_q         <= (changed || owed_q) && !view_ok;
      fire_q         <= fire;
      disc_a_q       <= disc;
      slot_valid_q   <= slot_valid;
      moving_ready_q <= moving_ready;
    end
  end

  always_ff @(posedge clk) begin
    fp_any_q <= fp_any;
    fp_ctx_q <= fp_pick.id;
    fp_key_q <= fp_pick.key[PRIO_W-1:0];
    rm_any_q <= rm_any;
    rm_ctx_q <= rm_pick.id;
    rm_key_q <= rm_pick.key[REL_TIME_W-1:0];
    for (int k = 0; k < Slots; k++) begin
      slot_id_q[k]  <= slot_id[k];
      slot_key_q[k] <= disc == DISC_RM ? slot_period[k] : REL_TIME_W'(slot_prio[k]);
    end
  end

  // second stage, static disciplines: array pick against the ready slots
  // The array pick and the slots name different contexts, so a pair needs one compare, and the
  // context number breaks a tie of keys as in the arrays.
  localparam int unsigned Cands = Slots + 1;

  logic    [     Cands-1:0] cand_valid;
  ctx_id_t                  cand_id    [Cands];
  logic    [REL_TIME_W-1:0] cand_key   [Cands];
  logic    [     Cands-1:0] cand_first [Cands];
  logic    [     Cands-1:0] cand_win;
  logic    [     Cands-1:0] cand_below;
  logic    [REL_TIME_W-1:0] run_key;
  logic                     static_any;
  ctx_id_t                  static_ctx;

  always_comb begin
    if (disc_a_q == DISC_RM) begin
      cand_valid[0] = rm_any_q;
      cand_id[0]    = rm_ctx_q;
      cand_key[0]   = rm_key_q;
      run_key       = run_period_q;
    end else begin
      cand_valid[0] = fp_any_q;
      cand_id[0]    = fp_ctx_q;
      cand_key[0]   = REL_TIME_W'(fp_key_q);
      run_key       = REL_TIME_W'(run_prio_q);
    end
    for (int k = 0; k < Slots; k++) begin
      cand_valid[k+1] = slot_valid_q[k] && ready_q[slot_id_q[k]];
      cand_id[k+1]    = slot_id_q[k];
      cand_key[k+1]   = slot_key_q[k];
    end
    for (int i = 0; i < Cands; i++) begin
      for (int j = 0; j < Cands; j++) begin
        cand_first[i][j] = i < j && (cand_key[i] < cand_key[j]
            || (cand_key[i] == cand_key[j] && cand_id[i] < cand_id[j]));
      end
    end
    static_any = |cand_valid;
    static_ctx = '0;
    for (int i = 0; i < Cands; i++) begin
      logic win;
      win = cand_valid[i];
      for (int j = 0; j < Cands; j++) begin
        if (j != i) win &= !cand_valid[j] || (i < j ? cand_first[i][j] : !cand_first[j][i]);
      end
      cand_win[i]   = win;
      cand_below[i] = cand_valid[i] && cand_key[i] < run_key;
      if (win) static_ctx |= cand_id[i];
    end
  end

  // decision, second stage: earliest ready EDF key and discipline select
  // Every pair of contexts is compared once on the registered keys, and the lower context wins a
  // tie. The wrap-safe test a <= b is the sign of a + ~b, so no equality test follows the add.
  logic    [NumCtx-1:0] edf_first  [NumCtx];
  logic    [NumCtx-1:0] edf_beats  [NumCtx];
  logic    [NumCtx-1:0] edf_win;
  logic    [NumCtx-1:0] run_beaten;
  logic                 edf_any;
  ctx_id_t              edf_ctx;

  always_comb begin
    for (int i = 0; i < NumCtx; i++) begin
      for (int j = 0; j < NumCtx; j++) begin
        time_t sum;
        sum = key_q[i] + ~key_q[j];
        edf_first[i][j] = i < j && sum[TimeW-1];
      end
    end
    for (int i = 0; i < NumCtx; i++) begin
      for (int j = 0; j < NumCtx; j++) begin
        logic first;
        first = i < j ? edf_first[i][j] : !edf_first[j][i];
        edf_beats[i][j] = i == j || !ready_q[j] || first;
      end
      edf_win[i] = ready_q[i] && (&edf_beats[i]);
    end
    edf_any = |ready_q;
    edf_ctx = '0;
    for (int i = 0; i < NumCtx; i++) begin
      if (edf_win[i]) edf_ctx |= ctx_id_t'(i);
    end
  end

  // Any ready key before the running deadline means the earliest one is, so this compare does
  // not wait for the choice. Equal keys never preempt, so there is no tie-break here.
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      time_t diff;
      diff = key_q[c] - run_abs_q;
      run_beaten[c] = ready_q[c] && diff[TimeW-1];
    end
  end

  always_comb begin
    case (disc_a_q)
      DISC_EDF: begin
        best_any = edf_any;
        best_ctx = edf_ctx;
        better   = |run_beaten;
      end
      default: begin
        best_any = static_any;
        best_ctx = static_ctx;
        better   = |cand_below;
      end
    endcase
  end


  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decision_valid  <= 1'b0;
      decision_none   <= 1'b0;
      decision_ctx    <= '0;
      decided_valid_q <= 1'b0;
      decided_ctx_q   <= '0;
    end else begin
      decision_valid <= fire_q;
      if (fire_q) begin
        decision_none   <= !best_any;
        decision_ctx    <= best_any ? best_ctx : '0;
        decided_valid_q <= best_any;
        decided_ctx_q   <= best_ctx;
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) disc_a_q == disc_q);
  // exactly one static winner whenever a candidate is valid
  assert property (@(posedge clk) disable iff (!rst_n) disc_a_q == DISC_EDF
      || (static_any ? cand_win != '0 && (cand_win & (cand_win - 1'b1)) == '0 : cand_win == '0));
  // exactly one EDF winner whenever a context is ready
  // Checked only while EDF is in force, the one discipline that uses the choice, because under the
  // static disciplines the property kept the bounded proofs from finishing.
  assert property (@(posedge clk) disable iff (!rst_n) disc_a_q != DISC_EDF
      || (edf_any ? edf_win != '0 && (edf_win & (edf_win - 1'b1)) == '0 : edf_win == '0));
`endif

endmodule
