module mar_ram_1r1w #(
    parameter  int unsigned WIDTH = 256,
    parameter  int unsigned DEPTH = 64,
    localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             wr_en,
    input  logic [AddrW-1:0] wr_addr,
    input  logic [WIDTH-1:0] wr_data,
    input  logic             rd_en,
    input  logic [AddrW-1:0] rd_addr,
    output logic [WIDTH-1:0] rd_data
);

  // read data is left undriven and made free by the proof script, which
  // covers every descriptor content without storing the buffer
  logic unused;

  assign unused = clk ^ wr_en ^ (^wr_addr) ^ (^wr_data) ^ rd_en ^ (^rd_addr);

endmodule
