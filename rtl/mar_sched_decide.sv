module mar_sched_decide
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

    input mar_disc_e              disc,
    input logic      [NumCtx-1:0] enable,
    input logic      [NumCtx-1:0] blocked,
    input logic      [NumCtx-1:0] running_q,
    input logic      [NumCtx-1:0] drain_q,
    input logic      [NumCtx-1:0] release_ok,
    input logic      [ TimeW-1:0] time_now,

    // arrivals and the ready set
    input  logic [NumCtx-1:0] pending_in,
    input  logic [NumCtx-1:0] pending_q,
    input  logic [NumCtx-1:0] chained,
    input  logic [NumCtx-1:0] arrive,
    input  logic [NumCtx-1:0] next_job,
    input  logic [NumCtx-1:0] job_end,
    input  logic [NumCtx-1:0] ready_now,
    output logic [NumCtx-1:0] ready_q,

    // arrival groups and sorted arrays
    input logic                  static_busy,
    input logic [    NumCtx-1:0] edf_fresh_q,
    input logic [    NumCtx-1:0] group_q     [NumGroups],
    input logic [     TimeW-1:0] group_time_q[NumGroups],
    input logic [    NumCtx-1:0] late_pick   [  NumLate],
    input logic [  CTX_ID_W-1:0] late_id     [  NumLate],
    input logic [     TimeW-1:0] late_time   [  NumLate],
    input logic [     TimeW-1:0] late_off    [  NumLate],
    input logic [    NumCtx-1:0] fp_valid,
    input logic [  CTX_ID_W-1:0] fp_id       [   NumCtx],
    input logic [    PRIO_W-1:0] fp_key      [   NumCtx],
    input logic [    NumCtx-1:0] rm_valid,
    input logic [  CTX_ID_W-1:0] rm_id       [   NumCtx],
    input logic [REL_TIME_W-1:0] rm_key      [   NumCtx],
    input logic [    NumCtx-1:0] rel_valid,
    input logic [  CTX_ID_W-1:0] rel_id      [   NumCtx],
    input logic [REL_TIME_W-1:0] rel_key     [   NumCtx],
    input logic [    NumCtx-1:0] edf_valid,
    input logic [  CTX_ID_W-1:0] edf_id      [   NumCtx],
    input logic [     TimeW-1:0] edf_key     [   NumCtx],

    // keys of the running job, registered
    input logic                  run_rekey,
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

  localparam int unsigned NumCand = NumGroups + 2 + NumLate;
  localparam int unsigned CandNow = NumGroups + 1;
  localparam int unsigned CandLate = NumGroups + 2;
  localparam int unsigned PickW = TimeW > REL_TIME_W ? TimeW : REL_TIME_W;
  localparam int unsigned TreeLevels = $clog2(NumCtx);
  localparam int unsigned TreeW = 1 << TreeLevels;

  typedef logic [TimeW-1:0] time_t;
  typedef logic [CTX_ID_W-1:0] ctx_id_t;

  typedef struct packed {
    ctx_id_t          id;
    logic [PickW-1:0] key;
  } pick_t;

  // lowest hit entry, as a tree of pairs
  function automatic void first_hit(input logic [NumCtx-1:0] hit, input pick_t item[NumCtx],
                                    output logic any, output pick_t pick);
    logic  [TreeW-1:0] node_hit;
    pick_t             node     [TreeW];
    for (int i = 0; i < TreeW; i++) begin
      node_hit[i] = i < NumCtx ? hit[i] : 1'b0;
      node[i]     = i < NumCtx ? item[i] : '0;
    end
    for (int level = 0; level < TreeLevels; level++) begin
      for (int i = 0; i < (TreeW >> (level + 1)); i++) begin
        node[i]     = node_hit[2*i] ? node[2*i] : node[2*i+1];
        node_hit[i] = node_hit[2*i] || node_hit[2*i+1];
      end
    end
    any  = node_hit[0];
    pick = node[0];
  endfunction

  logic [NumCtx-1:0] arrive_now;

  assign arrive_now = arrive & ~chained;

  // decision, first stage: head of every array
  logic      [    NumCtx-1:0] fresh_view;
  logic      [    NumCtx-1:0] orphan;
  logic                       view_ok;
  logic                       changed;
  mar_disc_e                  disc_q;
  logic                       fp_any;
  ctx_id_t                    fp_ctx;
  logic      [    PRIO_W-1:0] fp_best_key;
  logic                       rm_any;
  ctx_id_t                    rm_ctx;
  logic      [REL_TIME_W-1:0] rm_best_key;
  logic      [   NumCand-1:0] cand_any;
  ctx_id_t                    cand_ctx    [  NumCand];
  time_t                      cand_base   [  NumCand];
  time_t                      cand_off    [  NumCand];

  logic      [    NumCtx-1:0] group_dec   [NumGroups];
  logic      [    NumCtx-1:0] covered;

  // Arrivals of this cycle compete directly, so the view does not wait for their groups.
  always_comb begin
    covered = arrive_now | late_pick[0] | late_pick[1];
    for (int g = 0; g < NumGroups; g++) begin
      group_dec[g] = group_q[g] & ~arrive;
      covered |= group_dec[g];
    end
  end

  assign fresh_view = edf_fresh_q & ~arrive;
  assign orphan = ready_now & ~fresh_view & ~covered;
  assign view_ok = !static_busy && (disc != DISC_EDF || orphan == '0);
  assign changed = (ready_now != ready_q) || (disc != disc_q) || (|arrive) || static_busy
      || run_rekey;
  assign fire = (changed || owed_q) && view_ok;

  // ctx_pending enters each entry only through its own lookup, ANDed with a mask formed from
  // registers, and every find-first is a tree over the entries. The port is given 30% of the
  // period, and a find-first written as a chain of overrides missed the rest.
  logic  [NumCtx-1:0] base_ok;
  logic  [NumCtx-1:0] fresh_ok;
  logic  [NumCtx-1:0] now_ok;
  logic  [NumCtx-1:0] group_ok    [NumGroups];
  logic  [NumCtx-1:0] fp_hit;
  logic  [NumCtx-1:0] rm_hit;
  logic  [NumCtx-1:0] edf_hit;
  logic  [NumCtx-1:0] now_hit;
  logic  [NumCtx-1:0] group_hit   [NumGroups];
  pick_t              fp_item     [   NumCtx];
  pick_t              rm_item     [   NumCtx];
  pick_t              edf_item    [   NumCtx];
  pick_t              rel_item    [   NumCtx];
  pick_t              fp_pick;
  pick_t              rm_pick;
  pick_t              edf_pick;
  pick_t              now_pick;
  pick_t              group_pick  [NumGroups];
  logic  [NumCtx-1:0] fp_pending;
  logic  [NumCtx-1:0] rm_pending;
  logic  [NumCtx-1:0] rel_pending;
  logic  [NumCtx-1:0] edf_pending;

  // ready_now without ctx_pending, and the views that hold a pending context back from arriving
  always_comb begin
    base_ok  = enable & ~blocked & ~running_q & ~drain_q & release_ok;
    fresh_ok = base_ok & edf_fresh_q & pending_q & ~next_job;
    now_ok   = base_ok & ~chained & (~pending_q | job_end);
    for (int g = 0; g < NumGroups; g++) group_ok[g] = base_ok & group_q[g] & pending_q & ~next_job;
  end

  always_comb begin
    for (int i = 0; i < NumCtx; i++) begin
      fp_pending[i]  = pending_in[fp_id[i]];
      rm_pending[i]  = pending_in[rm_id[i]];
      rel_pending[i] = pending_in[rel_id[i]];
      edf_pending[i] = pending_in[edf_id[i]];
      fp_hit[i]      = fp_valid[i] && fp_pending[i] && base_ok[fp_id[i]];
      rm_hit[i]      = rm_valid[i] && rm_pending[i] && base_ok[rm_id[i]];
      edf_hit[i]     = edf_valid[i] && edf_pending[i] && fresh_ok[edf_id[i]];
      now_hit[i]     = rel_valid[i] && rel_pending[i] && now_ok[rel_id[i]];
      for (int g = 0; g < NumGroups; g++) begin
        group_hit[g][i] = rel_valid[i] && rel_pending[i] && group_ok[g][rel_id[i]];
      end
      fp_item[i]  = '{id: fp_id[i], key: PickW'(fp_key[i])};
      rm_item[i]  = '{id: rm_id[i], key: PickW'(rm_key[i])};
      edf_item[i] = '{id: edf_id[i], key: PickW'(edf_key[i])};
      rel_item[i] = '{id: rel_id[i], key: PickW'(rel_key[i])};
    end
    first_hit(fp_hit, fp_item, fp_any, fp_pick);
    first_hit(rm_hit, rm_item, rm_any, rm_pick);
    fp_ctx      = fp_pick.id;
    fp_best_key = fp_pick.key[PRIO_W-1:0];
    rm_ctx      = rm_pick.id;
    rm_best_key = rm_pick.key[REL_TIME_W-1:0];
  end

  // edf array head, the best of each arrival group and of this cycle's arrivals in relative
  // deadline order, and the jobs of running chains that arrive in this cycle
  always_comb begin
    first_hit(edf_hit, edf_item, cand_any[0], edf_pick);
    cand_ctx[0]  = edf_pick.id;
    cand_base[0] = edf_pick.key[TimeW-1:0];
    cand_off[0]  = '0;
    for (int g = 0; g < NumGroups; g++) begin
      first_hit(group_hit[g], rel_item, cand_any[g+1], group_pick[g]);
      cand_ctx[g+1]  = group_pick[g].id;
      cand_base[g+1] = group_time_q[g];
      cand_off[g+1]  = group_pick[g].key[TimeW-1:0];
    end
    first_hit(now_hit, rel_item, cand_any[CandNow], now_pick);
    cand_ctx[CandNow]  = now_pick.id;
    cand_base[CandNow] = time_now;
    cand_off[CandNow]  = now_pick.key[TimeW-1:0];
    // with a single such arrival both picks name it, and the pairwise compare needs it once
    for (int k = 0; k < NumLate; k++) begin
      cand_any[CandLate+k]  = |(late_pick[k] & ready_now)
          && (k == 0 || late_pick[k] != late_pick[0]);
      cand_ctx[CandLate+k] = late_id[k];
      cand_base[CandLate+k] = late_time[k];
      cand_off[CandLate+k] = late_off[k];
    end
  end

  mar_disc_e                  disc_a_q;
  logic                       fp_any_q;
  ctx_id_t                    fp_ctx_q;
  logic      [    PRIO_W-1:0] fp_key_q;
  logic                       rm_any_q;
  ctx_id_t                    rm_ctx_q;
  logic      [REL_TIME_W-1:0] rm_key_q;
  logic      [   NumCand-1:0] cand_any_q;
  ctx_id_t                    cand_ctx_q [NumCand];
  time_t                      cand_base_q[NumCand];
  time_t                      cand_off_q [NumCand];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q  <= '0;
      disc_q   <= DISC_FP;
      owed_q   <= 1'b0;
      fire_q   <= 1'b0;
      disc_a_q <= DISC_FP;
    end else begin
      ready_q  <= ready_now;
      disc_q   <= disc;
      owed_q   <= (changed || owed_q) && !view_ok;
      fire_q   <= fire;
      disc_a_q <= disc;
    end
  end

  always_ff @(posedge clk) begin
    fp_any_q <= fp_any;
    fp_ctx_q <= fp_ctx;
    fp_key_q <= fp_best_key;
    rm_any_q <= rm_any;
    rm_ctx_q <= rm_ctx;
    rm_key_q <= rm_best_key;
    for (int k = 0; k < NumCand; k++) begin
      cand_any_q[k]  <= cand_any[k];
      cand_ctx_q[k]  <= cand_ctx[k];
      cand_base_q[k] <= cand_base[k];
      cand_off_q[k]  <= cand_off[k];
    end
  end


  // decision, second stage: earliest edf candidate and discipline select
  logic    [NumCand-1:0] beats      [NumCand];
  logic                  edf_any;
  ctx_id_t               edf_ctx;
  logic    [NumCand-1:0] run_beaten;

  // Any candidate before the running deadline means the earliest one is, so no compare waits
  // for the pairwise result. Equal keys never preempt, so there is no tie-break here.
  always_comb begin
    for (int k = 0; k < NumCand; k++) begin
      time_t diff;
      diff = cand_base_q[k] + cand_off_q[k] - run_abs_q;
      run_beaten[k] = cand_any_q[k] && diff[TimeW-1];
    end
  end

  always_comb begin
    for (int k = 0; k < NumCand; k++) begin
      for (int j = 0; j < NumCand; j++) begin
        time_t diff;
        // the lower context wins a tie, which takes one off the difference
        diff = cand_base_q[k] + cand_off_q[k] - cand_base_q[j] - cand_off_q[j]
            - time_t'(cand_ctx_q[k] < cand_ctx_q[j]);
        beats[k][j] = (k == j) || (cand_any_q[k] && (!cand_any_q[j] || diff[TimeW-1]));
      end
    end
    edf_any = |cand_any_q;
    edf_ctx = '0;
    for (int k = NumCand - 1; k >= 0; k--) begin
      if (&beats[k]) edf_ctx = cand_ctx_q[k];
    end
    case (disc_a_q)
      DISC_RM: begin
        best_any = rm_any_q;
        best_ctx = rm_ctx_q;
        better   = rm_any_q && rm_key_q < run_period_q;
      end
      DISC_EDF: begin
        best_any = edf_any;
        best_ctx = edf_ctx;
        better   = |run_beaten;
      end
      default: begin
        best_any = fp_any_q;
        best_ctx = fp_ctx_q;
        better   = fp_any_q && fp_key_q < run_prio_q;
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
`endif

endmodule
