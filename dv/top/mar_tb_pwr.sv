module mar_tb_pwr #(
    parameter int unsigned Quads = 4
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [Quads-1:0] pwr_req,
    output logic [Quads-1:0] pwr_ack,
    input  logic             qreq_n,
    input  logic             qaccept_n,
    input  logic             qdeny
);

  // switch delay in picoseconds, drawn per request, so acknowledges land anywhere in a cycle
  int unsigned     min_delay_ps = 100;
  int unsigned     max_delay_ps = 20000;
  int              settled = 0;
  int              failures = 0;
  int              reset_edges = 0;
  longint unsigned requests = 0;

  // A broken switch stops answering at the given request edge (1 is the first), counted per
  // quadrant and direction, and never answers again. 0 keeps the switch working.
  int unsigned     stuck_rise_at[Quads];
  int unsigned     stuck_fall_at[Quads];
  int unsigned     rises[Quads];
  int unsigned     falls[Quads];
  bit              stuck[Quads];

  // acknowledge timeout of the engine in cycles, kept by the testbench from PWR_TIMEOUT writes
  longint unsigned timeout_cycles = 16 * 1024;
  longint unsigned cycle = 0;
  longint unsigned req_edge[Quads];

  logic            qreq_n_seen;
  logic            qaccept_n_seen;
  logic            qdeny_seen;
  logic [Quads-1:0] pwr_req_seen;
  logic [Quads-1:0] pwr_ack_seen;

  initial begin
    pwr_ack = '0;
    for (int q = 0; q < Quads; q++) begin
      stuck_rise_at[q] = 0;
      stuck_fall_at[q] = 0;
      rises[q] = 0;
      falls[q] = 0;
      stuck[q] = 1'b0;
    end
  end

  for (genvar q = 0; q < Quads; q++) begin : g_switch
    always begin
      wait (!stuck[q] && pwr_ack[q] !== pwr_req[q] && (pwr_req[q] === 1'b0 || pwr_req[q] === 1'b1));
      requests++;
      if (pwr_req[q]) rises[q]++;
      else falls[q]++;
      if (pwr_req[q] ? stuck_rise_at[q] != 0 && rises[q] >= stuck_rise_at[q] :
          stuck_fall_at[q] != 0 && falls[q] >= stuck_fall_at[q]) begin
        stuck[q] = 1'b1;
        $display("power switch %0d stuck with pwr_ack %b", q, pwr_ack[q]);
      end else begin
        #($urandom_range(max_delay_ps, min_delay_ps) * 1ps);
        pwr_ack[q] = pwr_req[q];
      end
    end
  end

  function automatic void fail(string text);
    failures++;
    $display("%%Error: power %s", text);
  endfunction

  // outputs are checked in reset from its second clock edge, as in the memory model
  always @(posedge clk) reset_edges <= rst_n ? 0 : reset_edges + 1;

  always @(posedge clk) cycle <= cycle + 1;

  // q-channel device rules, against the values at the previous edge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled <= 0;
      qreq_n_seen <= 1'b1;
      qaccept_n_seen <= 1'b1;
      qdeny_seen <= 1'b0;
      pwr_req_seen <= '0;
      pwr_ack_seen <= '0;
    end else begin
      if (settled < 4) settled <= settled + 1;
      if (settled >= 3) begin
        if (qaccept_n !== 1'b1 && qaccept_n !== 1'b0) fail("qaccept_n unknown");
        if (qdeny !== 1'b1 && qdeny !== 1'b0) fail("qdeny unknown");
        if (!qaccept_n && qdeny) fail("qaccept_n and qdeny both asserted");
        if (qaccept_n_seen && !qaccept_n && qreq_n_seen) fail("qaccept_n fell without a request");
        if (!qaccept_n_seen && qaccept_n && !qreq_n_seen)
          fail("qaccept_n rose while qreq_n was low");
        if (!qdeny_seen && qdeny && (qreq_n_seen || !qaccept_n_seen))
          fail("qdeny rose outside a request");
        if (qdeny_seen && !qdeny && !qreq_n_seen) fail("qdeny fell while qreq_n was low");
        if (qreq_n_seen && qaccept_n_seen && !qdeny_seen && (!qaccept_n || qdeny))
          fail($sformatf("q-channel left run: qaccept_n %b qdeny %b", qaccept_n, qdeny));
      end
      for (int q = 0; q < Quads; q++) begin
        // a power-up that the switch never acknowledges is given up after exactly the timeout
        if (pwr_req[q] !== pwr_req_seen[q] && pwr_ack_seen[q] !== pwr_req_seen[q]) begin
          if (stuck[q] && pwr_req_seen[q] && !pwr_req[q]) begin
            $display("power switch %0d power-up given up %0d cycles after pwr_req rose", q,
                     cycle - req_edge[q]);
            if (cycle - req_edge[q] != timeout_cycles) begin
              fail($sformatf("pwr_req[%0d] fell %0d cycles after it rose without an acknowledge, not %0d",
                             q, cycle - req_edge[q], timeout_cycles));
            end
          end else begin
            fail($sformatf("pwr_req[%0d] changed before its acknowledge", q));
          end
        end
        if (pwr_req[q] !== pwr_req_seen[q]) req_edge[q] <= cycle;
      end
      qreq_n_seen <= qreq_n;
      qaccept_n_seen <= qaccept_n;
      qdeny_seen <= qdeny;
      pwr_req_seen <= pwr_req;
      pwr_ack_seen <= pwr_ack;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) !rst_n && reset_edges != 0 |-> pwr_req == '0)
  else fail("pwr_req raised during reset");
`endif

endmodule
