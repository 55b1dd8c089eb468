module mar_pwr_formal
  import mar_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              qreq_n,
    input logic [QUADS-1:0]                  pwr_ack,
    input logic [QUADS-1:0]                  quad_want,
    input logic [QUADS-1:0]                  quad_busy,
    input logic                              work_pending,
    input logic                              release_armed,
    input logic                              dma_idle,
    input logic                              axil_busy,
    input logic                              axil_valid_any,
    input logic [     15:0]                  ack_limit,
    input logic [QUADS-1:0]                  fail_clear,
    input logic [QUADS-1:0]                  tile_take,
    input logic [QUADS-1:0]                  tile_drain,
    input logic                              drop_valid,
    input logic [QUADS-1:0][FLUSH_CNT_W-1:0] tile_drop
);

  localparam int unsigned TilesMax = 10;
  localparam int unsigned TilesW = 4;

  logic             qaccept_n;
  logic             qdeny;
  logic             qactive;
  logic [QUADS-1:0] pwr_req;
  logic [QUADS-1:0] quad_on;
  logic [QUADS-1:0] quad_rst_n;
  logic [QUADS-1:0] quad_iso;
  logic [QUADS-1:0] quad_clk_en;
  logic             axil_hold;
  logic             dispatch_hold;
  logic [QUADS-1:0] quad_failed;

  mar_pwr #(
      .CFG(MAR_CFG_SMALL)
  ) u_pwr (
      .clk           (clk),
      .rst_n         (rst_n),
      .qreq_n        (qreq_n),
      .qaccept_n     (qaccept_n),
      .qdeny         (qdeny),
      .qactive       (qactive),
      .pwr_req       (pwr_req),
      .pwr_ack       (pwr_ack),
      .quad_want     (quad_want),
      .quad_on       (quad_on),
      .quad_busy     (quad_busy),
      .quad_rst_n    (quad_rst_n),
      .quad_iso      (quad_iso),
      .quad_clk_en   (quad_clk_en),
      .tile_take     (tile_take),
      .tile_drain    (tile_drain),
      .drop_valid    (drop_valid),
      .tile_drop     (tile_drop),
      .ack_limit     (ack_limit),
      .quad_failed   (quad_failed),
      .fail_clear    (fail_clear),
      .work_pending  (work_pending),
      .release_armed (release_armed),
      .dma_idle      (dma_idle),
      .axil_busy     (axil_busy),
      .axil_valid_any(axil_valid_any),
      .axil_hold     (axil_hold),
      .dispatch_hold (dispatch_hold)
  );

  // a quadrant is off when every switch control is off
  logic [QUADS-1:0] quad_off;
  logic             quiet;

  assign quad_off = ~pwr_req & quad_iso & ~quad_clk_en & ~quad_rst_n;
  assign quiet = !work_pending && !release_armed && dma_idle && (&quad_off) && !axil_busy;

  // registered history
  logic                        started_q = 1'b0;
  logic                        out_of_reset_q;
  logic                        qaccept_n_q;
  logic                        quiet_q;
  logic                        hold_q;
  logic                        work_pending_q;
  logic                        release_armed_q;
  logic                        dma_idle_q;
  logic                        axil_busy_q;
  logic [QUADS-1:0]            busy_q;
  logic [QUADS-1:0]            pwr_req_q;
  logic [QUADS-1:0]            quad_rst_n_q;
  logic [QUADS-1:0]            want_q;
  logic [QUADS-1:0]            ack_q;
  logic [QUADS-1:0]            failed_q;
  logic [QUADS-1:0]            unused;
  logic [QUADS-1:0]            gated_late;
  logic [      2:0][QUADS-1:0] gated_late_q;
  logic                        checked;

  always_ff @(posedge clk) begin
    started_q       <= 1'b1;
    out_of_reset_q  <= rst_n;
    qaccept_n_q     <= qaccept_n;
    quiet_q         <= quiet;
    hold_q          <= axil_hold;
    work_pending_q  <= work_pending;
    release_armed_q <= release_armed;
    dma_idle_q      <= dma_idle;
    axil_busy_q     <= axil_busy;
    busy_q          <= quad_busy & {QUADS{rst_n}};
    pwr_req_q       <= pwr_req;
    quad_rst_n_q    <= quad_rst_n;
    want_q          <= quad_want;
    ack_q           <= pwr_ack;
    failed_q        <= quad_failed;
    gated_late_q    <= rst_n ? {gated_late_q[1:0], gated_late} : '0;
  end

  // tiles in flight, as the feed reports them
  logic [QUADS-1:0][TilesW-1:0] tiles_q;
  logic [QUADS-1:0][TilesW-1:0] tiles_down;
  logic [QUADS-1:0]             loaded;

  for (genvar q = 0; q < QUADS; q++) begin : g_tiles
    assign tiles_down[q] = TilesW'(tile_drain[q]) + (drop_valid ? TilesW'(tile_drop[q]) : '0);
    assign loaded[q] = tiles_q[q] != '0;

    always_ff @(posedge clk) begin
      if (!rst_n) tiles_q[q] <= '0;
      else tiles_q[q] <= tiles_q[q] + TilesW'(tile_take[q]) - tiles_down[q];
    end

    // a tile enters only a quadrant that is on and wanted, and no more leave than are in flight
    assume property (@(posedge clk) !(rst_n && tile_take[q]) || (quad_on[q] && quad_want[q]));
    assume property (@(posedge clk) !rst_n
        || ({1'b0, tiles_q[q]} + 5'(tile_take[q]) >= {1'b0, tiles_down[q]}
        && {1'b0, tiles_q[q]} + 5'(tile_take[q]) <= 5'(TilesMax) + {1'b0, tiles_down[q]}));
  end

  assign unused = ~quad_want & ~quad_busy & ~loaded;
  assign gated_late = unused & quad_clk_en;

  assign checked = started_q && rst_n && out_of_reset_q;

  // reset in the first cycle
  assume property (@(posedge clk) started_q || !rst_n);

  // the array only starts work in a quadrant that is on
  assume property (@(posedge clk) !rst_n || &(~quad_busy | busy_q | quad_on));

  // while AXI4-Lite is held off no new work, transaction or release can appear
  assume property (@(posedge clk) !(rst_n && hold_q)
      || ((!work_pending || work_pending_q) && (!release_armed || release_armed_q)
      && (!axil_busy || axil_busy_q) && (dma_idle || !dma_idle_q)));

  // Q-channel
  assert property (@(posedge clk) !(checked && qaccept_n_q && !qaccept_n) || quiet_q);
  assert property (@(posedge clk) !(checked && !qaccept_n && !qreq_n) || quiet);
  assert property (@(posedge clk) !(checked && !qaccept_n && qdeny));
  assert property (@(posedge clk) !(checked && !qaccept_n && !qreq_n && work_pending));

  // quadrant switches
  assert property (@(posedge clk) !rst_n || &(~quad_busy | (quad_clk_en & quad_rst_n & pwr_req)));
  assert property (@(posedge clk) !checked || &(~(pwr_req_q & ~pwr_req) | (quad_iso & ~quad_clk_en)));
  assert property (@(posedge clk) !rst_n || &(~quad_clk_en | (quad_rst_n & pwr_req)));
  assert property (@(posedge clk) !rst_n || &(quad_iso | quad_on));
  assert property (@(posedge clk) !rst_n || &(~loaded | quad_on));

  // an unused quadrant is clocked for at most the three cycles of a sequence that runs to its
  // end, and it leaves power only while unwanted
  assert property (@(posedge clk) !rst_n
      || &(~gated_late | ~gated_late_q[0] | ~gated_late_q[1] | ~gated_late_q[2]));
  assert property (@(posedge clk) !checked || &(~(quad_rst_n_q & ~quad_rst_n) | ~want_q));

  // acknowledge timeout, with any limit and any clear at any time: a failed quadrant is off and
  // never requested, it fails only on a switch that disagrees, and the channel never stops with it
  assert property (@(posedge clk) !rst_n
      || &(~quad_failed | (~pwr_req & quad_iso & ~quad_clk_en & ~quad_rst_n & ~quad_on)));
  assert property (@(posedge clk) !checked || &(~failed_q | ~pwr_req));
  assert property (@(posedge clk) !checked || &(~(quad_failed & ~failed_q) | (pwr_req_q ^ ack_q)));
  assert property (@(posedge clk) !(checked && !qaccept_n && (|quad_failed)));

endmodule
