module mar_sched_decide
  import mar_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    localparam int unsigned NumCtx = CFG.NUM_CTX,
    localparam int unsigned TimeW = CFG.TIME_W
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

    // sorted arrays of the static disciplines
    input logic                  static_busy,
    input logic [    NumCtx-1:0] fp_valid,
    input logic [  CTX_ID_W-1:0] fp_id      [NumCtx],
    input logic [    PRIO_W-1:0] fp_key     [NumCtx],
    input logic [    NumCtx-1:0] rm_valid,
    input logic [  CTX_ID_W-1:0] rm_id      [NumCtx],
    input logic [REL_TIME_W-1:0] rm_key     [NumCtx],

    // EDF key of every context's head job as start plus DEADLINE
    input logic [     TimeW-1:0] edf_base[NumCtx],
    input logic [REL_TIME_W-1:0] dline   [NumCtx],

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

  // Under EDF every context takes part with its own key. The first stage picks the earliest of
  // each slice of contexts and the second stage the earliest of the slices.
  localparam int unsigned NumSlices = 4;
  localparam int unsigned SliceLen = NumCtx / NumSlices;
  localparam int unsigned PickW = REL_TIME_W;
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

  // decision start
  logic      view_ok;
  logic      changed;
  mar_disc_e disc_q;

  // Static keys not yet in the arrays hold back a decision, EDF keys never do.
  assign view_ok = disc == DISC_EDF || !static_busy;
  assign changed = (ready_now != ready_q) || (disc != disc_q) || (|arrive) || static_busy || rekey;
  assign fire = (changed || owed_q) && view_ok;

  // first stage, static disciplines: first ready entry of each array
  // ctx_pending enters each entry only through its own lookup, ANDed with a mask formed from
  // registers, and every find-first is a tree over the entries. The port is given 30% of the
  // period, and a find-first written as a chain of overrides missed the rest.
  logic               fp_any;
  logic               rm_any;
  logic  [NumCtx-1:0] fp_hit;
  logic  [NumCtx-1:0] rm_hit;
  pick_t              fp_item [NumCtx];
  pick_t              rm_item [NumCtx];
  pick_t              fp_pick;
  pick_t              rm_pick;

  always_comb begin
    for (int i = 0; i < NumCtx; i++) begin
      fp_hit[i]  = fp_valid[i] && pend_view[fp_id[i]] && base_ok[fp_id[i]];
      rm_hit[i]  = rm_valid[i] && pend_view[rm_id[i]] && base_ok[rm_id[i]];
      fp_item[i] = '{id: fp_id[i], key: PickW'(fp_key[i])};
      rm_item[i] = '{id: rm_id[i], key: PickW'(rm_key[i])};
    end
    first_hit(fp_hit, fp_item, fp_any, fp_pick);
    first_hit(rm_hit, rm_item, rm_any, rm_pick);
  end

  // first stage, EDF: earliest ready context of each slice
  // Every pair of a slice is compared once, and the lower context wins a tie. The keys are
  // formed from registers, so ctx_pending only enters the masks after the compares.
  logic    [ SliceLen-1:0] slice_win[NumSlices];
  logic    [NumSlices-1:0] cand_any;
  ctx_id_t                 cand_ctx [NumSlices];
  time_t                   cand_base[NumSlices];
  time_t                   cand_off [NumSlices];

  always_comb begin
    for (int s = 0; s < NumSlices; s++) begin
      logic [SliceLen-1:0] earlier[SliceLen];
      logic [SliceLen-1:0] beats  [SliceLen];
      for (int i = 0; i < SliceLen; i++) begin
        for (int j = 0; j < SliceLen; j++) begin
          time_t diff;
          diff = edf_base[s*SliceLen+i] + time_t'(dline[s*SliceLen+i]) - edf_base[s*SliceLen+j]
              - time_t'(dline[s*SliceLen+j]) - 1'b1;
          earlier[i][j] = i < j && diff[TimeW-1];
        end
      end
      for (int i = 0; i < SliceLen; i++) begin
        for (int j = 0; j < SliceLen; j++) begin
          logic first;
          first = i < j ? earlier[i][j] : !earlier[j][i];
          beats[i][j] = i == j || (ready_now[s*SliceLen+i] && (!ready_now[s*SliceLen+j] || first));
        end
        slice_win[s][i] = ready_now[s*SliceLen+i] && (&beats[i]);
      end
      cand_any[s]  = |ready_now[s*SliceLen+:SliceLen];
      cand_ctx[s]  = '0;
      cand_base[s] = '0;
      cand_off[s]  = '0;
      for (int i = 0; i < SliceLen; i++) begin
        if (slice_win[s][i]) begin
          cand_ctx[s] |= ctx_id_t'(s * SliceLen + i);
          cand_base[s] |= edf_base[s*SliceLen+i];
          cand_off[s] |= time_t'(dline[s*SliceLen+i]);
        end
      end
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
  logic      [ NumSlices-1:0] cand_any_q;
  ctx_id_t                    cand_ctx_q [NumSlices];
  time_t                      cand_base_q[NumSlices];
  time_t                      cand_off_q [NumSlices];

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
    fp_ctx_q <= fp_pick.id;
    fp_key_q <= fp_pick.key[PRIO_W-1:0];
    rm_any_q <= rm_any;
    rm_ctx_q <= rm_pick.id;
    rm_key_q <= rm_pick.key[REL_TIME_W-1:0];
    for (int s = 0; s < NumSlices; s++) begin
      cand_any_q[s]  <= cand_any[s];
      cand_ctx_q[s]  <= cand_ctx[s];
      cand_base_q[s] <= cand_base[s];
      cand_off_q[s]  <= cand_off[s];
    end
  end

  // decision, second stage: earliest edf candidate and discipline select
  logic    [NumSlices-1:0] beats      [NumSlices];
  logic                    edf_any;
  ctx_id_t                 edf_ctx;
  logic    [NumSlices-1:0] run_beaten;

  // Any candidate before the running deadline means the earliest one is, so no compare waits
  // for the pairwise result. Equal keys never preempt, so there is no tie-break here.
  always_comb begin
    for (int k = 0; k < NumSlices; k++) begin
      time_t diff;
      diff = cand_base_q[k] + cand_off_q[k] - run_abs_q;
      run_beaten[k] = cand_any_q[k] && diff[TimeW-1];
    end
  end

  always_comb begin
    for (int k = 0; k < NumSlices; k++) begin
      for (int j = 0; j < NumSlices; j++) begin
        time_t diff;
        // the lower slice holds the lower contexts and wins a tie, which takes one off
        diff = cand_base_q[k] + cand_off_q[k] - cand_base_q[j] - cand_off_q[j] - time_t'(k < j);
        beats[k][j] = (k == j) || (cand_any_q[k] && (!cand_any_q[j] || diff[TimeW-1]));
      end
    end
    edf_any = |cand_any_q;
    edf_ctx = '0;
    for (int k = NumSlices - 1; k >= 0; k--) begin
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
  initial assert (NumCtx % NumSlices == 0);
  assert property (@(posedge clk) disable iff (!rst_n) disc_a_q == disc_q);
  // exactly one winner in every slice with a ready context
  for (genvar s = 0; s < NumSlices; s++) begin : g_slice
    assert property (@(posedge clk) disable iff (!rst_n)
        cand_any[s] ? slice_win[s] != '0 && (slice_win[s] & (slice_win[s] - 1'b1)) == '0
        : slice_win[s] == '0);
  end
`endif

endmodule
