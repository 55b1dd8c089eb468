`timescale 1ns / 1ps

`ifndef MAR_POWER_DIM
`define MAR_POWER_DIM 8
`endif

module tb_mar_power;

  localparam int unsigned DIM = `MAR_POWER_DIM;
  parameter int unsigned K = 256;
  parameter int unsigned TILES = 4;

  // widths from mar_pkg, restated here because the netlist run compiles no package
  localparam int unsigned DataW = 13;
  localparam int unsigned OpdW = DataW + 1;
  localparam int unsigned AccW = 32;
  localparam int unsigned RowW = 6;
  localparam int unsigned Quads = 4;
  localparam int unsigned ModeW = 3;
  localparam logic [ModeW-1:0] ModeInt8 = '0;

  // two short dense tiles load every datapath flop before the measured tiles, because
  // unreset flops would otherwise leave X in the gate-level run
  localparam int unsigned WarmTiles = 2;
  localparam int unsigned WarmK = 8;
  localparam int unsigned WarmGap = 4 * DIM + 32;
  localparam int unsigned MeasureStart = WarmTiles * WarmK + WarmGap;
  localparam int unsigned AllTiles = WarmTiles + TILES;
  localparam int unsigned AllSteps = WarmTiles * WarmK + TILES * K;

  localparam int unsigned Credits = 2;
  localparam int unsigned CycleLimit = MeasureStart + TILES * K + 8 * DIM + 200;
  localparam real HalfPeriod = 0.938;

  logic                       clk;
  logic                       rst_n;
  logic [ModeW-1:0]           mode;
  logic [  DIM-1:0][OpdW-1:0] a_opd;
  logic [  DIM-1:0]           a_valid;
  logic [  DIM-1:0]           a_first;
  logic [  DIM-1:0]           a_last;
  logic [  DIM-1:0][OpdW-1:0] b_opd;
  logic [  DIM-1:0]           b_valid;
  logic                       drain_valid;
  logic                       drain_ready;
  logic [  DIM-1:0][AccW-1:0] drain_data;
  logic [ RowW-1:0]           drain_row;
  logic                       drain_last;
  logic                       drain_done;
  logic [Quads-1:0]           quad_rst_n;
  logic [Quads-1:0]           quad_iso;
  logic [Quads-1:0]           quad_clk_en;
  logic [Quads-1:0]           quad_busy;
  logic                       busy;

  // the size comes from MAR_POWER_DIM because the netlist takes no parameter
  mar_array_power u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .mode       (mode),
      .a_opd      (a_opd),
      .a_valid    (a_valid),
      .a_first    (a_first),
      .a_last     (a_last),
      .b_opd      (b_opd),
      .b_valid    (b_valid),
      .drain_valid(drain_valid),
      .drain_ready(drain_ready),
      .drain_data (drain_data),
      .drain_row  (drain_row),
      .drain_last (drain_last),
      .drain_done (drain_done),
      .quad_rst_n (quad_rst_n),
      .quad_iso   (quad_iso),
      .quad_clk_en(quad_clk_en),
      .quad_busy  (quad_busy),
      .busy       (busy)
  );

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = !clk;
  end

  // tile plan, data and reference sums
  int unsigned        tile_k    [        AllTiles];
  int unsigned        tile_start[        AllTiles];
  int unsigned        step_base [        AllTiles];
  int unsigned        a_base    [        AllTiles];
  int unsigned        b_base    [        AllTiles];
  logic        [ 7:0] a_val     [    DIM*AllSteps];
  bit                 a_zero    [    DIM*AllSteps];
  logic        [ 7:0] b_val     [    DIM*AllSteps];
  logic        [31:0] sums      [AllTiles*DIM*DIM];
  int unsigned        a_zeros;
  int unsigned        zero_pct;
  int unsigned        seed;

  function automatic logic [31:0] xorshift(input logic [31:0] x);
    logic [31:0] y;
    y = x ^ (x << 13);
    y = y ^ (y >> 17);
    y = y ^ (y << 5);
    return y;
  endfunction

  task automatic plan_tiles();
    for (int t = 0; t < AllTiles; t++) begin
      tile_k[t] = (t < WarmTiles) ? WarmK : K;
      tile_start[t] = (t == 0) ? 0 : tile_start[t-1] + tile_k[t-1];
      if (t == WarmTiles) tile_start[t] = MeasureStart;
      step_base[t] = (t == 0) ? 0 : step_base[t-1] + tile_k[t-1];
      a_base[t] = (t == 0) ? 0 : a_base[t-1] + DIM * tile_k[t-1];
      b_base[t] = a_base[t];
    end
  endtask

  task automatic make_tiles();
    logic [31:0] a_state;
    logic [31:0] mask_state;
    logic [31:0] b_state;
    logic [31:0] sum;
    int          a_int;
    int          b_int;
    int          a_index;
    int          b_index;
    a_state    = 32'h1234_5678 ^ seed;
    mask_state = 32'h9e37_79b9 ^ seed;
    b_state    = 32'h85eb_ca6b ^ seed;
    a_zeros    = 0;

    // the mask stream is drawn in both runs, so dense and sparse share every nonzero value
    for (int n = 0; n < int'(DIM * AllSteps); n++) begin
      a_state = xorshift(a_state);
      mask_state = xorshift(mask_state);
      b_state = xorshift(b_state);
      a_val[n] = a_state[7:0];
      b_val[n] = b_state[7:0];
      a_zero[n] = (a_val[n] == 8'd0);
      if (n >= int'(a_base[WarmTiles])) begin
        if ((mask_state >> 8) % 100 < zero_pct) a_zero[n] = 1'b1;
        if (a_zero[n]) a_zeros++;
      end
    end

    for (int t = 0; t < AllTiles; t++) begin
      for (int i = 0; i < DIM; i++) begin
        for (int j = 0; j < DIM; j++) begin
          sum = '0;
          for (int k = 0; k < int'(tile_k[t]); k++) begin
            a_index = a_base[t] + i * tile_k[t] + k;
            b_index = b_base[t] + k * DIM + j;
            if (!a_zero[a_index]) begin
              a_int = {{24{a_val[a_index][7]}}, a_val[a_index]};
              b_int = {{24{b_val[b_index][7]}}, b_val[b_index]};
              sum   = sum + a_int * b_int;
            end
          end
          sums[(t*DIM+i)*DIM+j] = sum;
        end
      end
    end
  endtask

  // outputs are checked and inputs driven at the falling edge, away from the netlist flops
  int          cycle;
  bit          running;
  int unsigned tiles_started;
  int unsigned drains_done;
  int unsigned rows_checked;
  int unsigned drain_tile;
  int unsigned drain_row_expect;

  task automatic check_drain();
    int unsigned row;
    row = drain_row_expect;
    if (drain_done) drains_done++;
    if (drain_valid && drain_ready) begin
      if (drain_tile >= AllTiles) $fatal(1, "drain row with no tile at cycle %0d", cycle);
      if (int'(drain_row) != row) begin
        $fatal(1, "tile %0d drain_row %0d, expected %0d", drain_tile, drain_row, row);
      end
      if (drain_last !== (row == DIM - 1)) begin
        $fatal(1, "tile %0d row %0d drain_last %0b", drain_tile, row, drain_last);
      end
      for (int j = 0; j < DIM; j++) begin
        if (drain_data[j] !== sums[(drain_tile*DIM+row)*DIM+j]) begin
          $fatal(1, "tile %0d sum (%0d,%0d) is %0h, expected %0h", drain_tile, row, j,
                 drain_data[j], sums[(drain_tile*DIM+row)*DIM+j]);
        end
      end
      rows_checked++;
      if (row == DIM - 1) begin
        drain_row_expect = 0;
        drain_tile++;
      end else begin
        drain_row_expect++;
      end
    end
    if (cycle > int'(CycleLimit)) $fatal(1, "drain not finished by cycle %0d", cycle);
  endtask

  // edge operands, kept per lane because the netlist simulator cannot write a slice of a_opd
  logic [DataW-1:0] a_data_lane[DIM];
  logic [DataW-1:0] b_data_lane[DIM];
  bit               a_zero_lane[DIM];
  bit               b_zero_lane[DIM];

  for (genvar i = 0; i < DIM; i++) begin : g_lane
    assign a_opd[i] = {a_zero_lane[i], a_data_lane[i]};
    assign b_opd[i] = {b_zero_lane[i], b_data_lane[i]};
  end

  // row 0 issues the steps in order, and row i and column j see them i and j cycles later
  localparam int unsigned HistoryLen = CycleLimit + 2 * DIM + 8;

  int          issued    [HistoryLen];
  int unsigned next_step;
  int unsigned credits;
  int unsigned stalls;

  function automatic int tile_of(int step);
    int t;
    t = -1;
    for (int n = 0; n < AllTiles; n++) begin
      if (step >= int'(step_base[n]) && step < int'(step_base[n] + tile_k[n])) t = n;
    end
    return t;
  endfunction

  // the last k-step of a tile waits for a drain credit, and every drain_done returns one
  task automatic issue_step();
    int t;
    int k;
    issued[cycle] = -1;
    if (drain_done) credits++;
    if (credits > Credits) $fatal(1, "drain_done with no credit spent at cycle %0d", cycle);
    if (next_step < AllSteps) begin
      t = tile_of(next_step);
      k = next_step - step_base[t];
      if (k != 0 || cycle >= int'(tile_start[t])) begin
        if (k == int'(tile_k[t]) - 1 && credits == 0) begin
          stalls++;
        end else begin
          if (k == int'(tile_k[t]) - 1) credits--;
          if (k == 0) tiles_started++;
          issued[cycle] = next_step;
          next_step++;
        end
      end
    end
  endtask

  task automatic drive_edges();
    for (int i = 0; i < DIM; i++) begin
      int step;
      int t;
      int k;
      int a_index;
      int b_index;
      step = (cycle >= i) ? issued[cycle-i] : -1;
      t = (step >= 0) ? tile_of(step) : -1;

      if (t >= 0) begin
        k = step - step_base[t];
        a_index = a_base[t] + i * tile_k[t] + k;
        b_index = b_base[t] + k * DIM + i;
        a_valid[i] = 1'b1;
        a_first[i] = (k == 0);
        a_last[i] = (k == tile_k[t] - 1);
        a_zero_lane[i] = a_zero[a_index];
        b_valid[i] = 1'b1;
        b_zero_lane[i] = (b_val[b_index] == 8'd0);

        // a zero operand keeps the lane's data bits, as the feed skew does
        if (!a_zero[a_index]) a_data_lane[i] = {{(DataW - 8) {a_val[a_index][7]}}, a_val[a_index]};
        if (b_val[b_index] != 8'd0)
          b_data_lane[i] = {{(DataW - 8) {b_val[b_index][7]}}, b_val[b_index]};
      end else begin
        a_valid[i] = 1'b0;
        a_first[i] = 1'b0;
        a_last[i] = 1'b0;
        a_zero_lane[i] = 1'b1;
        b_valid[i] = 1'b0;
        b_zero_lane[i] = 1'b1;
      end
    end
  endtask

  // activity is recorded from the first measured k-step to the end of the last drain
  string dump_file;

  task automatic start_window();
    if (busy !== 1'b0 || drain_tile != WarmTiles) begin
      $fatal(1, "array not idle after the warm-up tiles at cycle %0d", cycle);
    end
    if (dump_file != "") begin
      $dumpfile(dump_file);
      $dumpvars(0, u_dut);
    end
    $display("window_start_ps %0d", longint'($realtime * 1000.0));
  endtask

  always @(negedge clk) begin
    if (running) begin
      check_drain();
      if (cycle == int'(MeasureStart)) start_window();
      issue_step();
      drive_edges();
      cycle++;
    end
  end

  initial begin
    running          = 1'b0;
    cycle            = 0;
    tiles_started    = 0;
    drains_done      = 0;
    rows_checked     = 0;
    drain_tile       = 0;
    drain_row_expect = 0;
    next_step        = 0;
    credits          = Credits;
    stalls           = 0;
    if (!$value$plusargs("zero_pct=%d", zero_pct)) zero_pct = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("vcd=%s", dump_file)) dump_file = "";
    plan_tiles();
    make_tiles();

    rst_n       = 1'b0;
    mode        = ModeInt8;
    a_valid     = '0;
    a_first     = '0;
    a_last      = '0;
    b_valid     = '0;
    drain_ready = 1'b1;
    quad_rst_n  = '1;
    quad_iso    = '0;
    quad_clk_en = '1;
    for (int i = 0; i < DIM; i++) begin
      a_data_lane[i] = '0;
      a_zero_lane[i] = 1'b1;
      b_data_lane[i] = '0;
      b_zero_lane[i] = 1'b1;
    end
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);
    running = 1'b1;

    while (drain_tile < AllTiles || busy !== 1'b0) @(negedge clk);
    @(posedge clk);
    if (dump_file != "") $dumpflush;

    if (drains_done != AllTiles) begin
      $fatal(1, "%0d drain_done pulses for %0d tiles", drains_done, AllTiles);
    end
    if (quad_busy !== '0) $fatal(1, "quad_busy %b after the last drain", quad_busy);
    if (credits != Credits) $fatal(1, "%0d drain credits after the last drain", credits);
    if (tiles_started != AllTiles) $fatal(1, "%0d of %0d tiles started", tiles_started, AllTiles);
    $display("window_cycles %0d", cycle - int'(MeasureStart));
    $display("a_zero_fraction %0.4f", real'(a_zeros) / real'(TILES * DIM * K));
    $display("credit_stalls %0d", stalls);
    $display("PASS tb_mar_power dim %0d, %0d tiles of k %0d, %0d percent zero A, %0d rows checked",
             DIM, TILES, K, zero_pct, rows_checked);
    $finish;
  end

endmodule
