module mar_cmd_dma
  import mar_pkg::*;
  import mar_cmd_pkg::*;
#(
    parameter int unsigned DEPTH = 2,
    localparam int unsigned CreditW = $clog2(DEPTH + 1),
    localparam int unsigned SlotShift = $clog2(DESC_BYTES),
    localparam int unsigned SlotAddrW = ADDR_W - SlotShift
) (
    input logic clk,
    input logic rst_n,

    // a grant takes a credit, the command leaving returns it
    input  logic reserve,
    output logic credit_ok,

    // command fields
    input logic                         in_valid,
    input logic                         in_record,
    input logic        [  CTX_ID_W-1:0] in_ctx,
    input logic                         in_slot,
    input logic        [ SlotAddrW-1:0] in_ring_base,
    input logic        [RING_IDX_W-1:0] in_offset,
    input mar_record_t                  in_record_data,

    // high-priority DMA port
    output logic         dma_cmd_valid,
    input  logic         dma_cmd_ready,
    output mar_dma_cmd_t dma_cmd,

    output logic empty
);

  logic                          s2_valid_q;
  logic                          s2_record_q;
  logic         [  CTX_ID_W-1:0] s2_ctx_q;
  logic                          s2_slot_q;
  logic         [ SlotAddrW-1:0] s2_base_q;
  logic         [RING_IDX_W-1:0] s2_offset_q;
  mar_record_t                   s2_record_data_q;
  logic         [ SlotAddrW-1:0] slot_addr;
  mar_dma_cmd_t                  cmd;
  logic                          push_ready;
  logic                          pop;
  logic         [   CreditW-1:0] credits_q;
  logic         [   CreditW-1:0] fifo_count;

  // address stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      s2_record_q      <= in_record;
      s2_ctx_q         <= in_ctx;
      s2_slot_q        <= in_slot;
      s2_base_q        <= in_ring_base;
      s2_offset_q      <= in_offset;
      s2_record_data_q <= in_record_data;
    end
  end

  assign slot_addr = s2_base_q + SlotAddrW'(s2_offset_q);

  always_comb begin
    cmd      = '0;
    cmd.tag  = cmd_tag(s2_record_q, s2_ctx_q, s2_slot_q);
    cmd.ctx  = s2_ctx_q;
    cmd.rows = DIM_W'(1);
    if (s2_record_q) begin
      cmd.op        = DMA_RECORD;
      cmd.ext_addr  = {slot_addr, SlotShift'(RECORD_OFFSET)};
      cmd.row_bytes = DIM_W'(RECORD_BYTES);
      cmd.imm       = s2_record_data_q;
    end else begin
      cmd.op        = DMA_DESC;
      cmd.ext_addr  = {slot_addr, SlotShift'(0)};
      cmd.row_bytes = DIM_W'(DESC_BYTES);
    end
  end

  mar_fifo #(
      .data_t(mar_dma_cmd_t),
      .DEPTH (DEPTH)
  ) u_cmd_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(s2_valid_q),
      .push_ready(push_ready),
      .push_data (cmd),
      .pop_valid (dma_cmd_valid),
      .pop_ready (dma_cmd_ready),
      .pop_data  (dma_cmd),
      .count     (fifo_count)
  );

  // credits cover both stages and the queue
  assign pop = dma_cmd_valid && dma_cmd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_q <= CreditW'(DEPTH);
    end else begin
      credits_q <= credits_q - CreditW'(reserve) + CreditW'(pop);
    end
  end

  assign credit_ok = (credits_q != '0);
  assign empty = (credits_q == CreditW'(DEPTH));

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid_q |-> push_ready);
  assert property (@(posedge clk) disable iff (!rst_n) reserve |-> credit_ok);
  assert property (@(posedge clk) disable iff (!rst_n) credits_q <= CreditW'(DEPTH));
  assert property (@(posedge clk) disable iff (!rst_n) dma_cmd_valid && !dma_cmd_ready
                   |=> dma_cmd_valid && $stable(
      dma_cmd
  ));
  assert property (@(posedge clk) disable iff (!rst_n) 32'(fifo_count) + 32'(s2_valid_q)
                   + 32'(in_valid) + 32'(credits_q) == DEPTH);
`endif

endmodule
