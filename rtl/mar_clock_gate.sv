module mar_clock_gate (
    input  logic clk,
    input  logic en,
    input  logic test_en,
    output logic gclk
);

`ifdef MAR_ASAP7_ICG
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (en),
      .SE  (test_en),
      .GCLK(gclk)
  );
`else
  logic en_latch;

  // latch is transparent while the clock is low
  always_latch begin
    if (!clk) en_latch = en || test_en;
  end

  assign gclk = clk & en_latch;
`endif

endmodule
