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

  // shallow arrays take the 32-word register file, which packs them tighter than the 64-word one
  localparam int unsigned MacroWidth = (DEPTH <= 32) ? 46 : 64;
  localparam int unsigned MacroDepth = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam bit UseMacro = (WIDTH * DEPTH > 4096)
      && ((DEPTH <= MacroDepth) || (DEPTH % MacroDepth == 0));

  // simulation keeps the flop model, so the macro test is only read with MAR_FAKERAM
`ifdef MAR_FAKERAM
  localparam bit MapMacro = UseMacro;
`else
  localparam bit MapMacro = UseMacro && 1'b0;
`endif

  if (MapMacro) begin : g_macro
    localparam int unsigned Cols = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadW = Cols * MacroWidth;

    logic [MacroAddrW-1:0] macro_wr_addr;
    logic [MacroAddrW-1:0] macro_rd_addr;
    logic [RowW-1:0] wr_row;
    logic [RowW-1:0] rd_row;
    logic [RowW-1:0] rd_row_q;
    logic [PadW-1:0] wr_data_pad;
    logic [Rows-1:0][PadW-1:0] row_rdata;

    // word address split
    if (Rows > 1) begin : g_rows
      assign macro_wr_addr = wr_addr[MacroAddrW-1:0];
      assign macro_rd_addr = rd_addr[MacroAddrW-1:0];
      assign wr_row = RowW'(wr_addr[AddrW-1:MacroAddrW]);
      assign rd_row = RowW'(rd_addr[AddrW-1:MacroAddrW]);
    end else begin : g_one_row
      assign macro_wr_addr = MacroAddrW'(wr_addr);
      assign macro_rd_addr = MacroAddrW'(rd_addr);
      assign wr_row = '0;
      assign rd_row = '0;
    end

    assign wr_data_pad = PadW'(wr_data);

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic row_wr_en;
      logic row_rd_en;

      assign row_wr_en = wr_en && (wr_row == RowW'(r));
      assign row_rd_en = rd_en && (rd_row == RowW'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
`ifdef MAR_FAKERAM
        if (MacroDepth == 32) begin : g_32
          fakeregfile_32x46 u_ram (
              .rclk     (clk),
              .ren_in   (row_rd_en),
              .raddr_in (macro_rd_addr),
              .rdata_out(row_rdata[r][c*MacroWidth+:MacroWidth]),
              .wclk     (clk),
              .wen_in   (row_wr_en),
              .waddr_in (macro_wr_addr),
              .wdata_in (wr_data_pad[c*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}})
          );
        end else if (MacroDepth == 64) begin : g_64
          fakeregfile_64x64 u_ram (
              .rclk     (clk),
              .ren_in   (row_rd_en),
              .raddr_in (macro_rd_addr),
              .rdata_out(row_rdata[r][c*MacroWidth+:MacroWidth]),
              .wclk     (clk),
              .wen_in   (row_wr_en),
              .waddr_in (macro_wr_addr),
              .wdata_in (wr_data_pad[c*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}})
          );
        end else begin : g_128
          fakeregfile_128x64 u_ram (
              .rclk     (clk),
              .ren_in   (row_rd_en),
              .raddr_in (macro_rd_addr),
              .rdata_out(row_rdata[r][c*MacroWidth+:MacroWidth]),
              .wclk     (clk),
              .wen_in   (row_wr_en),
              .waddr_in (macro_wr_addr),
              .wdata_in (wr_data_pad[c*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}})
          );
        end
`endif
      end
    end

    // read row select
    if (Rows > 1) begin : g_mux
      always_ff @(posedge clk) begin
        if (rd_en) rd_row_q <= rd_row;
      end
    end else begin : g_nomux
      assign rd_row_q = '0;
    end

    /* verilator lint_off UNUSEDSIGNAL */
    // the padding columns of the last macro are never read
    logic [PadW-1:0] rd_word;
    /* verilator lint_on UNUSEDSIGNAL */
    assign rd_word = row_rdata[rd_row_q];
    assign rd_data = rd_word[WIDTH-1:0];
  end else begin : g_flops
    // read returns the old word when both ports hit one address in a cycle
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) mem[wr_addr] <= wr_data;
    end

    always_ff @(posedge clk) begin
      if (rd_en) rd_data <= mem[rd_addr];
    end
  end

`ifndef SYNTHESIS
  // the macro leaves a read of the word being written undefined
  if (MapMacro) begin : g_macro_checks
    assert property (@(posedge clk) !(wr_en && rd_en && wr_addr == rd_addr));
  end
`endif

endmodule
