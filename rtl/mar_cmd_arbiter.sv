module mar_cmd_arbiter #(
    parameter int unsigned N = 32,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic [   N-1:0] req,
    input  logic            accept,
    output logic            grant_valid,
    output logic [   N-1:0] grant,
    output logic [IdxW-1:0] grant_idx
);

  logic [N-1:0] last_q;
  logic [N-1:0] above_last;
  logic [N-1:0] req_above;
  logic [N-1:0] pick_from;

  // inclusive prefix or from bit 0 upward, log depth
  function automatic logic [N-1:0] prefix_or(logic [N-1:0] x);
    logic [N-1:0] y;
    y = x;
    for (int s = 1; s < N; s = s << 1) begin
      y = y | (y << s);
    end
    return y;
  endfunction

  function automatic logic [IdxW-1:0] encode(logic [N-1:0] onehot);
    logic [IdxW-1:0] idx;
    idx = '0;
    for (int i = 0; i < N; i++) begin
      if (onehot[i]) idx = idx | IdxW'(i);
    end
    return idx;
  endfunction

  // requests above the last grant go first
  assign above_last = ~prefix_or(last_q);
  assign req_above = req & above_last;
  assign pick_from = (req_above != '0) ? req_above : req;
  assign grant = pick_from & ~(prefix_or(pick_from) << 1);
  assign grant_valid = (req != '0);
  assign grant_idx = encode(grant);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q <= '0;
    end else if (accept && grant_valid) begin
      last_q <= grant;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid == (grant != '0));
`endif

endmodule
