module mar_tb_pwr #(
    parameter int unsigned Quads = 4
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [Quads-1:0] pwr_req,
    output logic [Quads-1:0] pwr_ack,
    output logic             qreq_n,
    input  logic             qaccept_n,
    input  logic             qdeny
);

  // switch delay in picoseconds, so acknowledges land anywhere in a cycle
  int unsigned max_delay_ps = 20000;
  int          settled = 0;
  int          failures = 0;
  int          reset_edges = 0;

  initial begin
    pwr_ack = '0;
    qreq_n  = 1'b1;
  end

  for (genvar q = 0; q < Quads; q++) begin : g_switch
    always begin
      wait (pwr_ack[q] !== pwr_req[q] && (pwr_req[q] === 1'b0 || pwr_req[q] === 1'b1));
      #($urandom_range(max_delay_ps, 100) * 1ps);
      pwr_ack[q] = pwr_req[q];
    end
  end

  // outputs are checked in reset from its second clock edge, as in the memory model
  always @(posedge clk) reset_edges <= rst_n ? 0 : reset_edges + 1;

  // qreq_n stays high, so the device must stay in run
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled <= 0;
    end else begin
      if (settled < 4) settled <= settled + 1;
      if (settled >= 3 && (qaccept_n !== 1'b1 || qdeny !== 1'b0)) begin
        failures++;
        $display("%%Error: q-channel left run: qaccept_n %b qdeny %b", qaccept_n, qdeny);
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) !rst_n && reset_edges != 0 |-> pwr_req == '0)
  else begin
    failures++;
    $display("%%Error: pwr_req raised during reset");
  end
`endif

endmodule
