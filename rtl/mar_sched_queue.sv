module mar_sched_queue
  import mar_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    parameter int unsigned KEY_W = PRIO_W,
    parameter bit WRAP = 1'b0,
    localparam int unsigned NumCtx = CFG.NUM_CTX
) (
    input logic clk,
    input logic rst_n,

    // update port
    input logic                remove_valid,
    input logic [CTX_ID_W-1:0] remove_id,
    input logic                insert_valid,
    input logic [CTX_ID_W-1:0] insert_id,
    input logic [   KEY_W-1:0] insert_key,

    // contexts whose entry holds a live key
    input logic [NumCtx-1:0] live,

    // entries, best first
    output logic [  NumCtx-1:0] entry_valid,
    output logic [CTX_ID_W-1:0] entry_id   [NumCtx],
    output logic [   KEY_W-1:0] entry_key  [NumCtx]
);

  typedef struct packed {
    logic                valid;
    logic [KEY_W-1:0]    key;
    logic [CTX_ID_W-1:0] id;
  } entry_t;

  logic   [  NumCtx-1:0] valid_q;
  logic   [   KEY_W-1:0] key_q               [NumCtx];
  logic   [CTX_ID_W-1:0] id_q                [NumCtx];
  entry_t                entry_q             [NumCtx];
  entry_t                entry_next          [NumCtx];
  entry_t                shifted             [NumCtx];
  entry_t                incoming;
  logic   [    NumCtx:0] removed;
  logic   [  NumCtx-1:0] ahead;
  logic   [    NumCtx:0] goes_before;
  logic   [    NumCtx:0] goes_before_shifted;

  // order by key, then by lower id
  function automatic logic precedes(logic [KEY_W-1:0] key_a, logic [CTX_ID_W-1:0] id_a,
                                    logic [KEY_W-1:0] key_b, logic [CTX_ID_W-1:0] id_b);
    logic [KEY_W-1:0] diff;
    logic             key_less;
    diff = key_a - key_b;
    key_less = WRAP ? diff[KEY_W-1] : (key_a < key_b);
    return key_less || (key_a == key_b && id_a < id_b);
  endfunction

  assign incoming = '{valid: 1'b1, key: insert_key, id: insert_id};

  // one comparator per entry
  // An entry without a live key may lie anywhere on the wrapping time line, so it is not compared.
  // The insert goes behind the last live entry ahead of it, which keeps the live entries sorted.
  always_comb begin
    logic seen;
    logic later;
    seen = 1'b0;
    removed[0] = 1'b0;
    for (int i = 0; i < NumCtx; i++) begin
      seen = seen || (remove_valid && entry_q[i].valid && entry_q[i].id == remove_id);
      removed[i+1] = seen;
      ahead[i] = entry_q[i].valid && live[entry_q[i].id] &&
          !precedes(insert_key, insert_id, entry_q[i].key, entry_q[i].id);
    end
    later = 1'b0;
    goes_before[NumCtx] = 1'b1;
    for (int i = NumCtx - 1; i >= 0; i--) begin
      later = later || ahead[i];
      goes_before[i] = !later;
    end
  end

  // close the gap of a removed entry
  always_comb begin
    for (int i = 0; i < NumCtx; i++) begin
      if (removed[i+1]) begin
        shifted[i] = (i + 1 < NumCtx) ? entry_q[(i+1)%NumCtx] : '0;
        goes_before_shifted[i] = goes_before[i+1];
      end else begin
        shifted[i] = entry_q[i];
        goes_before_shifted[i] = goes_before[i];
      end
    end
    goes_before_shifted[NumCtx] = 1'b1;
  end

  // open a slot for the inserted entry
  always_comb begin
    for (int i = 0; i < NumCtx; i++) begin
      if (!insert_valid || !goes_before_shifted[i]) begin
        entry_next[i] = shifted[i];
      end else if (i > 0 && goes_before_shifted[(i+NumCtx-1)%NumCtx]) begin
        entry_next[i] = shifted[(i+NumCtx-1)%NumCtx];
      end else begin
        entry_next[i] = incoming;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NumCtx; i++) valid_q[i] <= 1'b0;
    end else begin
      for (int i = 0; i < NumCtx; i++) valid_q[i] <= entry_next[i].valid;
    end
  end

  // keys and ids are data, qualified by valid_q
  always_ff @(posedge clk) begin
    for (int i = 0; i < NumCtx; i++) begin
      key_q[i] <= entry_next[i].key;
      id_q[i]  <= entry_next[i].id;
    end
  end

  always_comb begin
    for (int i = 0; i < NumCtx; i++)
    entry_q[i] = '{valid: valid_q[i], key: key_q[i], id: id_q[i]};
  end

  always_comb begin
    for (int i = 0; i < NumCtx; i++) begin
      entry_valid[i] = entry_q[i].valid;
      entry_id[i] = entry_q[i].id;
      entry_key[i] = entry_q[i].key;
    end
  end

`ifndef SYNTHESIS
  logic [NumCtx-1:0] dup;
  logic [NumCtx-1:0] gap;
  logic [NumCtx-1:0] order;
  logic              insert_present;

  always_comb begin
    insert_present = 1'b0;
    for (int i = 0; i < NumCtx; i++) begin
      dup[i] = 1'b0;
      for (int j = i + 1; j < NumCtx; j++) begin
        dup[i] |= entry_q[i].valid && entry_q[j].valid && entry_q[i].id == entry_q[j].id;
      end
      gap[i]   = (i + 1 < NumCtx) && !entry_q[i].valid && entry_q[(i+1)%NumCtx].valid;
      order[i] = 1'b0;
      for (int j = i + 1; j < NumCtx; j++) begin
        order[i] |= entry_q[i].valid && live[entry_q[i].id] && entry_q[j].valid
            && live[entry_q[j].id]
            && !precedes(entry_q[i].key, entry_q[i].id, entry_q[j].key, entry_q[j].id);
      end
      insert_present |= entry_q[i].valid && entry_q[i].id == insert_id
          && !(remove_valid && remove_id == insert_id);
    end
  end

  // no id twice, valid entries form a prefix, live entries sorted
  assert property (@(posedge clk) disable iff (!rst_n) dup == '0);
  assert property (@(posedge clk) disable iff (!rst_n) gap == '0);
  assert property (@(posedge clk) disable iff (!rst_n) order == '0);
  assert property (@(posedge clk) disable iff (!rst_n) !(insert_valid && insert_present));

  // ids of valid entries name a context, which induction does not learn from the inserts
  logic [NumCtx-1:0] id_bad;

  always_comb begin
    for (int i = 0; i < NumCtx; i++) id_bad[i] = entry_q[i].valid && 32'(entry_q[i].id) >= NumCtx;
  end

  assert property (@(posedge clk) disable iff (!rst_n) id_bad == '0);
`endif

endmodule
