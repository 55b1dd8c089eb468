// behaviour shared by the fakeregfile macro models, which differ only in size
module fakeregfile_model #(
    parameter  int unsigned WORDS = 64,
    parameter  int unsigned BITS  = 64,
    localparam int unsigned AddrW = $clog2(WORDS)
) (
    input  logic             rclk,
    input  logic             ren_in,
    input  logic [AddrW-1:0] raddr_in,
    output logic [ BITS-1:0] rdata_out,
    input  logic             wclk,
    input  logic             wen_in,
    input  logic [AddrW-1:0] waddr_in,
    input  logic [ BITS-1:0] wdata_in,
    input  logic [ BITS-1:0] wmask_in
);

  logic [BITS-1:0] mem[WORDS];

  always_ff @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  // the output is only defined in the cycle after a read, and a read of the word being
  // written in the same cycle is undefined
  always_ff @(posedge rclk) begin
    if (ren_in && !(wen_in && waddr_in == raddr_in)) rdata_out <= mem[raddr_in];
    else rdata_out <= 'x;
  end

endmodule
