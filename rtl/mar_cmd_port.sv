module mar_cmd_port
  import mar_pkg::*;
  import mar_cmd_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    localparam int unsigned NumCtx = CFG.NUM_CTX,
    localparam int unsigned CtxW = (NumCtx > 1) ? $clog2(NumCtx) : 1
) (
    input logic clk,
    input logic rst_n,

    input mar_ctx_cfg_t ctx_cfg[NumCtx],

    // descriptor fetches
    input  logic [    NumCtx-1:0] fetch_req,
    input  logic [RING_IDX_W-1:0] fetch_idx  [NumCtx],
    output logic                  fetch_take,
    output logic [    NumCtx-1:0] fetch_grant,

    // completion records
    input  logic           [    NumCtx-1:0] rec_req,
    input  logic           [RING_IDX_W-1:0] cons_idx       [NumCtx],
    input  mar_cmd_entry_t                  entry          [NumCtx][DESC_SLOTS],
    input  logic           [    NumCtx-1:0] deadline_passed,
    input  logic           [          31:0] time_low,
    output logic                            rec_take,
    output logic           [    NumCtx-1:0] rec_grant,
    output logic           [      CtxW-1:0] rec_gidx,

    // DMA, high-priority port
    output logic         dma_cmd_valid,
    input  logic         dma_cmd_ready,
    output mar_dma_cmd_t dma_cmd,
    input  logic         dma_done_valid,

    output logic idle
);

  localparam int unsigned OutW = $clog2(3 * NumCtx + 1);
  localparam int unsigned CmdDepth = 2;
  localparam int unsigned SlotShift = $clog2(DESC_BYTES);
  localparam int unsigned SlotAddrW = ADDR_W - SlotShift;

  logic                         fetch_gv;
  logic        [      CtxW-1:0] fetch_gidx;
  logic                         rec_gv;
  logic                         credit_ok;
  logic                         prefer_rec_q;
  logic                         pick_rec;
  logic                         cmd_grant;
  logic                         s1_valid_q;
  logic                         s1_record_q;
  logic        [      CtxW-1:0] s1_ctx_q;
  logic        [RING_IDX_W-1:0] s1_idx_q;
  logic        [ SlotAddrW-1:0] s1_ring_base;
  logic        [RING_IDX_W-1:0] s1_mask;
  mar_record_t                  s1_record_data;
  logic                         cmd_empty;
  logic        [      OutW-1:0] out_cnt_q;

  // arbiters
  mar_cmd_arbiter #(
      .N(NumCtx)
  ) u_fetch_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (fetch_req),
      .accept     (fetch_take),
      .grant_valid(fetch_gv),
      .grant      (fetch_grant),
      .grant_idx  (fetch_gidx)
  );

  mar_cmd_arbiter #(
      .N(NumCtx)
  ) u_rec_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (rec_req),
      .accept     (rec_take),
      .grant_valid(rec_gv),
      .grant      (rec_grant),
      .grant_idx  (rec_gidx)
  );

  // fetch and record commands share the port, alternating when both wait
  assign pick_rec   = rec_gv && (!fetch_gv || prefer_rec_q);
  assign cmd_grant  = credit_ok && (rec_gv || fetch_gv);
  assign rec_take   = cmd_grant && pick_rec;
  assign fetch_take = cmd_grant && !pick_rec;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_rec_q <= 1'b0;
      s1_valid_q   <= 1'b0;
      s1_record_q  <= 1'b0;
      s1_ctx_q     <= '0;
      s1_idx_q     <= '0;
    end else begin
      if (cmd_grant) prefer_rec_q <= !pick_rec;
      s1_valid_q <= cmd_grant;
      if (cmd_grant) begin
        s1_record_q <= pick_rec;
        s1_ctx_q    <= pick_rec ? rec_gidx : fetch_gidx;
        s1_idx_q    <= pick_rec ? cons_idx[rec_gidx] : fetch_idx[fetch_gidx];
      end
    end
  end

  // slot offset and record
  assign s1_ring_base = ctx_cfg[s1_ctx_q].ring_base[ADDR_W-1:SlotShift];
  assign s1_mask      = ~({RING_IDX_W{1'b1}} << ctx_cfg[s1_ctx_q].ring_log2);

  always_comb begin
    s1_record_data               = '0;
    s1_record_data.status        = entry[s1_ctx_q][s1_idx_q[0]].status;
    s1_record_data.deadline_miss = deadline_passed[s1_ctx_q];
    s1_record_data.desc_idx      = s1_idx_q;
    s1_record_data.timestamp     = time_low;
  end

  mar_cmd_dma #(
      .DEPTH(CmdDepth)
  ) u_dma (
      .clk           (clk),
      .rst_n         (rst_n),
      .reserve       (cmd_grant),
      .credit_ok     (credit_ok),
      .in_valid      (s1_valid_q),
      .in_record     (s1_record_q),
      .in_ctx        (CTX_ID_W'(s1_ctx_q)),
      .in_slot       (s1_idx_q[0]),
      .in_ring_base  (s1_ring_base),
      .in_offset     (s1_idx_q & s1_mask),
      .in_record_data(s1_record_data),
      .dma_cmd_valid (dma_cmd_valid),
      .dma_cmd_ready (dma_cmd_ready),
      .dma_cmd       (dma_cmd),
      .empty         (cmd_empty)
  );

  // outstanding commands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_cnt_q <= '0;
    end else begin
      out_cnt_q <= out_cnt_q + OutW'(cmd_grant) - OutW'(dma_done_valid);
    end
  end

  assign idle = (out_cnt_q == '0) && cmd_empty;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({rec_take, fetch_take}));
  assert property (@(posedge clk) disable iff (!rst_n) rec_take |-> rec_req[rec_gidx]);
  assert property (@(posedge clk) disable iff (!rst_n) fetch_take |-> fetch_req[fetch_gidx]);
  assert property (@(posedge clk) disable iff (!rst_n) dma_done_valid |-> out_cnt_q != '0);
  assert property (@(posedge clk) disable iff (!rst_n) dma_cmd_valid && !dma_cmd_ready
                   |=> dma_cmd_valid && $stable(
      dma_cmd
  ));
`endif

endmodule
