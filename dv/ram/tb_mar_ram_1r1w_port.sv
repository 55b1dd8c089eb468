module tb_mar_ram_1r1w_port #(
    parameter int unsigned WIDTH  = 256,
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned CYCLES = 20000
) (
    input  logic clk,
    output int   errors,
    output int   checks,
    output logic done
);
  timeunit 1ns; timeprecision 10ps;

  localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic             wr_en;
  logic [AddrW-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;
  logic             rd_en;
  logic [AddrW-1:0] rd_addr;
  logic [WIDTH-1:0] rd_data;

  mar_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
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
    wr_en = 0;
    rd_en = 0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    expect_valid = 0;
    expect_word = '0;
    for (int a = 0; a < DEPTH; a++) ref_written[a] = 0;
    for (int n = 0; n < CYCLES; n++) begin
      @(negedge clk);
      // the read of the previous cycle is only valid now
      if (expect_valid) begin
        checks++;
        if (rd_data !== expect_word) begin
          errors++;
          if (errors < 10)
            $display("FAIL 1r1w %0dx%0d read %h expected %h", DEPTH, WIDTH, rd_data, expect_word);
        end
      end
      expect_valid = 0;

      // the first half writes more often than it reads, so later reads find data
      wr_en = $urandom_range(0, 99) < ((n < CYCLES / 2) ? 70 : 30);
      wr_addr = AddrW'($urandom_range(0, DEPTH - 1));
      wr_data = random_word();
      rd_en = $urandom_range(0, 99) < 60;
      rd_addr = AddrW'($urandom_range(0, DEPTH - 1));
      if (wr_en && rd_en && rd_addr == wr_addr) rd_en = 0;
      if (rd_en && ref_written[rd_addr]) begin
        expect_valid = 1;
        expect_word  = ref_mem[rd_addr];
      end
      if (wr_en) begin
        ref_mem[wr_addr] = wr_data;
        ref_written[wr_addr] = 1;
      end
    end
    @(negedge clk);
    wr_en = 0;
    rd_en = 0;
    done  = 1;
  end

endmodule
