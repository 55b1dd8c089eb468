module mar_sched_first #(
    parameter int unsigned N = 32,
    parameter type item_t = logic
) (
    input  logic  [N-1:0] hit,
    input  item_t         item[N],
    output logic          any,
    output item_t         pick
);

  localparam int unsigned Levels = $clog2(N);
  localparam int unsigned TreeW = 1 << Levels;

  // lowest hit entry, as a tree of pairs
  always_comb begin
    logic  [TreeW-1:0] node_hit;
    item_t             node     [TreeW];
    for (int i = 0; i < TreeW; i++) begin
      node_hit[i] = i < N ? hit[i] : 1'b0;
      node[i]     = i < N ? item[i] : '0;
    end
    for (int level = 0; level < Levels; level++) begin
      for (int i = 0; i < (TreeW >> (level + 1)); i++) begin
        node[i]     = node_hit[2*i] ? node[2*i] : node[2*i+1];
        node_hit[i] = node_hit[2*i] || node_hit[2*i+1];
      end
    end
    any  = node_hit[0];
    pick = node[0];
  end

`ifndef SYNTHESIS
  // the pick is the lowest hit entry
  always_comb begin
    int first;
    first = -1;
    for (int i = N - 1; i >= 0; i--) if (hit[i]) first = i;
    assert (any == (first >= 0));
    assert (first < 0 || pick == item[first]);
  end
`endif

endmodule
