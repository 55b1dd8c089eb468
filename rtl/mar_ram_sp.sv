module mar_ram_sp #(
    parameter  int unsigned WIDTH = 256,
    parameter  int unsigned DEPTH = 1024,
    localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             en,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

  localparam int unsigned MacroWords = 256;
  localparam int unsigned MacroWidth = 256;
  localparam bit UseMacro = (WIDTH * DEPTH > 4096) && (WIDTH == MacroWidth)
      && (DEPTH % MacroWords == 0);

  // simulation keeps the flop model, so the macro test is only read with MAR_FAKERAM
`ifdef MAR_FAKERAM
  localparam bit MapMacro = UseMacro;
`else
  localparam bit MapMacro = UseMacro && 1'b0;
`endif

  if (MapMacro) begin : g_macro
    localparam int unsigned Macros = DEPTH / MacroWords;
    localparam int unsigned SelW = (Macros > 1) ? $clog2(Macros) : 1;

    logic [Macros-1:0][WIDTH-1:0] macro_rdata;
    logic [SelW-1:0] sel_q;

    for (genvar m = 0; m < Macros; m++) begin : g_bank
      logic macro_en;
      if (Macros > 1) begin : g_sel
        assign macro_en = en && (addr[AddrW-1-:SelW] == SelW'(m));
      end else begin : g_one
        assign macro_en = en;
      end
`ifdef MAR_FAKERAM
      fakeram7_256x256 u_ram (
          .clk(clk),
          .ce_in(macro_en),
          .we_in(we),
          .addr_in(addr[7:0]),
          .wd_in(wdata),
          .rd_out(macro_rdata[m])
      );
`endif
    end

    if (Macros > 1) begin : g_mux
      always_ff @(posedge clk) begin
        if (en) sel_q <= addr[AddrW-1-:SelW];
      end
    end else begin : g_nomux
      assign sel_q = '0;
    end

    assign rdata = macro_rdata[sel_q];
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) mem[addr] <= wdata;
        else rdata <= mem[addr];
      end
    end
  end

endmodule
