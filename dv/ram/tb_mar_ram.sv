module tb_mar_ram;
  timeunit 1ns; timeprecision 10ps;

  localparam int unsigned Ports = 5;
  localparam int unsigned Watchdog = 100000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  int   errors[Ports];
  int   checks[Ports];
  logic done  [Ports];

  // descriptor buffer sizes of both configurations, and a padded odd shape
  tb_mar_ram_1r1w_port #(
      .WIDTH(256),
      .DEPTH(256)
  ) u_1r1w_full (
      .clk   (clk),
      .errors(errors[0]),
      .checks(checks[0]),
      .done  (done[0])
  );

  tb_mar_ram_1r1w_port #(
      .WIDTH(256),
      .DEPTH(32)
  ) u_1r1w_small (
      .clk   (clk),
      .errors(errors[1]),
      .checks(checks[1]),
      .done  (done[1])
  );

  tb_mar_ram_1r1w_port #(
      .WIDTH(72),
      .DEPTH(384)
  ) u_1r1w_odd (
      .clk   (clk),
      .errors(errors[2]),
      .checks(checks[2]),
      .done  (done[2])
  );

  // scratchpad banks of both configurations
  tb_mar_ram_sp_port #(
      .WIDTH(256),
      .DEPTH(1024)
  ) u_sp_full (
      .clk   (clk),
      .errors(errors[3]),
      .checks(checks[3]),
      .done  (done[3])
  );

  tb_mar_ram_sp_port #(
      .WIDTH(256),
      .DEPTH(256)
  ) u_sp_small (
      .clk   (clk),
      .errors(errors[4]),
      .checks(checks[4]),
      .done  (done[4])
  );

  initial begin
    int total_errors;
    int total_checks;
    int cycles;
    cycles = 0;
    while (!(done[0] && done[1] && done[2] && done[3] && done[4])) begin
      @(posedge clk);
      cycles++;
      if (cycles > Watchdog) $fatal(1, "watchdog: ports not done after %0d cycles", Watchdog);
    end
    total_errors = 0;
    total_checks = 0;
    for (int p = 0; p < Ports; p++) begin
      total_errors += errors[p];
      total_checks += checks[p];
      if (checks[p] < 1000) begin
        total_errors++;
        $display("FAIL port %0d made only %0d checks", p, checks[p]);
      end
    end
`ifdef MAR_FAKERAM
    $display("macro models");
`else
    $display("flop models");
`endif
    if (total_errors == 0) $display("PASS tb_mar_ram checks=%0d", total_checks);
    else $fatal(1, "FAIL tb_mar_ram errors=%0d checks=%0d", total_errors, total_checks);
    $finish;
  end

endmodule
