module tb_mar_ram_sp_port #(
    parameter int unsigned WIDTH  = 256,
    parameter int unsigned DEPTH  = 1024,
    parameter int unsigned CYCLES = 20000
) (
    input  logic clk,
    output int   errors,
    output int   checks,
    output logic done
);
  timeunit 1ns; timeprecision 10ps;

  localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic             en;
  logic             we;
  logic [AddrW-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  mar_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  // reference memory
  logic [WIDTH-1:0] ref_mem    [DEPTH];
  bit               ref_written[DEPTH];

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) word[i+:32] = $urandom;
    return word;
  endfunction

  initial begin
    bit               expect_valid;
    logic [WIDTH-1:0] expect_word;
    errors = 0;
    checks = 0;
    done = 0;
    en = 0;
    we = 0;
    addr = '0;
    wdata = '0;
    expect_valid = 0;
    expect_word = '0;
    for (int a = 0; a < DEPTH; a++) ref_written[a] = 0;
    for (int n = 0; n < CYCLES; n++) begin
      @(negedge clk);
      if (expect_valid) begin
        checks++;
        if (rdata !== expect_word) begin
          errors++;
          if (errors < 10)
            $display("FAIL sp %0dx%0d read %h expected %h", DEPTH, WIDTH, rdata, expect_word);
        end
      end
      expect_valid = 0;

      en = $urandom_range(0, 99) < 80;
      we = $urandom_range(0, 99) < ((n < CYCLES / 2) ? 70 : 30);
      addr = AddrW'($urandom_range(0, DEPTH - 1));
      wdata = random_word();
      if (en && !we && ref_written[addr]) begin
        expect_valid = 1;
        expect_word  = ref_mem[addr];
      end
      if (en && we) begin
        ref_mem[addr] = wdata;
        ref_written[addr] = 1;
      end
    end
    @(negedge clk);
    en   = 0;
    done = 1;
  end

endmodule
