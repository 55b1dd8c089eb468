module mar_seq_out
  import mar_pkg::*;
#(
    parameter int unsigned STORE_DEPTH = 4,
    parameter logic [1:0] STREAM_VEC = 2'd2,
    parameter logic [1:0] STREAM_STORE = 2'd3,
    parameter mar_seq_inst_t INST = '0
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic halt,
    input logic stop_quiet,

    // job constants
    input logic [   CTX_ID_W-1:0] ctx,
    input logic [      DIM_W-1:0] n,
    input logic [      DIM_W-1:0] nb_cols,
    input logic                   bias_en,
    input logic                   scale_en,
    input logic [     ADDR_W-1:0] bias_addr,
    input logic [     ADDR_W-1:0] scale_addr,
    input logic [     ADDR_W-1:0] vec_ext_step,
    input logic [           31:0] c_stride,
    input logic [SPAD_LINE_W-1:0] out_row_lines,
    input logic [SPAD_LINE_W-1:0] out0_line,
    input logic [SPAD_LINE_W-1:0] out1_line,
    input logic [SPAD_LINE_W-1:0] bias_line,
    input logic [SPAD_LINE_W-1:0] scale_line,
    input logic                   dma_quiet,

    // output blocks from mar_seq_issue
    input  logic              store_push,
    output logic              store_space,
    input  logic [ADDR_W-1:0] store_c_row,
    input  logic [ADDR_W-1:0] store_c_col,
    input  logic [ DIM_W-1:0] store_rows,
    input  logic [ DIM_W-1:0] store_row_bytes,
    input  logic              store_half,

    // post order
    input  logic post_head_block_first,
    input  logic post_head_nblk_first,
    input  logic post_head_half,
    output logic post_gate,
    input  logic block_first_sent,
    input  logic nblk_first_sent,
    input  logic block_posted,
    input  logic nblk_posted,

    input logic vec_done,
    input logic store_done,
    input logic done_half,

    output logic         store_valid,
    input  logic         store_ready,
    output mar_dma_cmd_t store_cmd,
    output logic         vec_valid,
    input  logic         vec_ready,
    output mar_dma_cmd_t vec_cmd,
    output logic         vec_first_done,

    output logic quiet
);

  typedef struct packed {
    logic [ADDR_W-1:0] c_row;
    logic [ADDR_W-1:0] c_col;
    logic [DIM_W-1:0]  rows;
    logic [DIM_W-1:0]  row_bytes;
    logic              half;
  } store_entry_t;

  localparam int unsigned StoreCountW = $clog2(STORE_DEPTH + 1);
  localparam int unsigned TagIndexW = SEQ_INST_LSB - 2;

  // stores
  store_entry_t                   store_next;
  store_entry_t                   store_head;
  logic                           store_pop_valid;
  logic         [StoreCountW-1:0] store_count;
  logic                           store_issue;
  logic                           store_drop;
  logic                           store_valid_q;
  mar_dma_cmd_t                   store_cmd_q;
  mar_dma_cmd_t                   store_cmd_next;
  logic         [      DIM_W-1:0] blocks_posted_q;
  logic         [      DIM_W-1:0] stores_q;
  logic         [            1:0] out_busy_q;

  // bias and scale vectors
  logic                           vec_en;
  logic                           vec_issue;
  logic                           vec_is_bias;
  logic                           vec_last;
  logic                           bias_sent_q;
  logic                           vec_valid_q;
  mar_dma_cmd_t                   vec_cmd_q;
  mar_dma_cmd_t                   vec_next;
  logic         [      DIM_W-1:0] vec_rem_q;
  logic         [      DIM_W-1:0] vec_cols;
  logic         [     ADDR_W-1:0] bias_ext_q;
  logic         [     ADDR_W-1:0] scale_ext_q;
  logic         [      DIM_W-1:0] vec_blocks_q;
  logic         [      DIM_W-1:0] vec_loaded_q;
  logic         [            1:0] vec_out_q;
  logic         [      DIM_W-1:0] nblk_posted_q;
  logic         [      DIM_W-1:0] post_nblk_q;
  logic                           head_out_free;
  logic                           head_vec_ready;

  // one store per block, in block order
  assign store_next.c_row = store_c_row;
  assign store_next.c_col = store_c_col;
  assign store_next.rows = store_rows;
  assign store_next.row_bytes = store_row_bytes;
  assign store_next.half = store_half;

  mar_fifo #(
      .data_t(store_entry_t),
      .DEPTH (STORE_DEPTH)
  ) u_store_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(store_push),
      .push_ready(store_space),
      .push_data (store_next),
      .pop_valid (store_pop_valid),
      .pop_ready (store_issue || store_drop),
      .pop_data  (store_head),
      .count     (store_count)
  );

  assign store_issue = !halt && !store_valid_q && store_pop_valid && (blocks_posted_q != stores_q);
  // blocks of a failed job are never stored, nor the incomplete block of a suspended one
  assign store_drop = store_pop_valid
      && (halt || (stop_quiet && !store_valid_q && (blocks_posted_q == stores_q)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_valid_q <= 1'b0;
      blocks_posted_q <= '0;
      stores_q <= '0;
      out_busy_q <= '0;
    end else if (start) begin
      store_valid_q <= 1'b0;
      blocks_posted_q <= '0;
      stores_q <= '0;
      out_busy_q <= '0;
    end else begin
      if (halt) store_valid_q <= 1'b0;
      else if (store_issue) store_valid_q <= 1'b1;
      else if (store_ready) store_valid_q <= 1'b0;
      if (store_issue) stores_q <= stores_q + 1'b1;
      if (block_posted) blocks_posted_q <= blocks_posted_q + 1'b1;
      for (int h = 0; h < 2; h++) begin
        if (block_first_sent && (post_head_half == h[0])) out_busy_q[h] <= 1'b1;
        else if (store_done && (done_half == h[0])) out_busy_q[h] <= 1'b0;
      end
    end
  end

  always_comb begin
    store_cmd_next = '0;
    store_cmd_next.op = DMA_STORE;
    store_cmd_next.tag = {INST, STREAM_STORE, TagIndexW'(store_head.half)};
    store_cmd_next.ctx = ctx;
    store_cmd_next.ext_addr = store_head.c_row + store_head.c_col;
    store_cmd_next.ext_stride = c_stride;
    store_cmd_next.rows = store_head.rows;
    store_cmd_next.row_bytes = store_head.row_bytes;
    store_cmd_next.spad_addr.half = 1'b0;
    store_cmd_next.spad_addr.line = store_head.half ? out1_line : out0_line;
    store_cmd_next.spad_stride = out_row_lines;
  end

  always_ff @(posedge clk) begin
    if (store_issue) store_cmd_q <= store_cmd_next;
  end

  assign store_valid = store_valid_q;
  assign store_cmd = store_cmd_q;

  // vectors of an N block load once the previous N block is fully posted
  assign vec_en = bias_en || scale_en;
  assign vec_is_bias = bias_en && !bias_sent_q;
  assign vec_last = !vec_is_bias || !scale_en;
  assign vec_cols = (vec_rem_q >= nb_cols) ? nb_cols : vec_rem_q;
  assign vec_issue = !halt && !vec_valid_q && vec_en && (vec_rem_q != '0) &&
      (vec_blocks_q == nblk_posted_q);

  always_comb begin
    vec_next = '0;
    vec_next.op = DMA_LOAD;
    vec_next.tag = {INST, STREAM_VEC, TagIndexW'(!vec_is_bias)};
    vec_next.ctx = ctx;
    vec_next.ext_addr = vec_is_bias ? bias_ext_q : scale_ext_q;
    vec_next.rows = DIM_W'(1);
    vec_next.row_bytes = vec_cols << 2;
    vec_next.spad_addr.half = 1'b0;
    vec_next.spad_addr.line = vec_is_bias ? bias_line : scale_line;
    vec_next.spad_stride = SPAD_LINE_W'(1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_valid_q <= 1'b0;
      bias_sent_q <= 1'b0;
      vec_rem_q <= '0;
      bias_ext_q <= '0;
      scale_ext_q <= '0;
      vec_blocks_q <= '0;
      vec_loaded_q <= '0;
      vec_out_q <= '0;
      nblk_posted_q <= '0;
      post_nblk_q <= '0;
    end else if (start) begin
      vec_valid_q <= 1'b0;
      bias_sent_q <= 1'b0;
      vec_rem_q <= n;
      bias_ext_q <= bias_addr;
      scale_ext_q <= scale_addr;
      vec_blocks_q <= '0;
      vec_loaded_q <= '0;
      vec_out_q <= '0;
      nblk_posted_q <= '0;
      post_nblk_q <= '0;
    end else begin
      if (halt) vec_valid_q <= 1'b0;
      else if (vec_issue) vec_valid_q <= 1'b1;
      else if (vec_ready) vec_valid_q <= 1'b0;

      if (vec_issue) begin
        if (vec_last) begin
          bias_sent_q <= 1'b0;
          vec_blocks_q <= vec_blocks_q + 1'b1;
          vec_rem_q <= vec_rem_q - vec_cols;
          bias_ext_q <= bias_ext_q + vec_ext_step;
          scale_ext_q <= scale_ext_q + vec_ext_step;
        end else begin
          bias_sent_q <= 1'b1;
        end
      end

      vec_out_q <= vec_out_q + 2'(vec_valid_q && vec_ready) - 2'(vec_done);
      if ((vec_loaded_q != vec_blocks_q) && (vec_out_q == '0) && !vec_valid_q) begin
        vec_loaded_q <= vec_loaded_q + 1'b1;
      end

      if (nblk_posted) nblk_posted_q <= nblk_posted_q + 1'b1;
      if (nblk_first_sent) post_nblk_q <= post_nblk_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (vec_issue) vec_cmd_q <= vec_next;
  end

  assign vec_valid = vec_valid_q;
  assign vec_cmd = vec_cmd_q;

  // output half stored and vectors present
  assign head_out_free = !post_head_block_first || !out_busy_q[post_head_half];
  assign head_vec_ready = !post_head_nblk_first || !vec_en || (vec_loaded_q != post_nblk_q);
  assign post_gate = (head_out_free && head_vec_ready) || (halt && dma_quiet);

  // vectors of the first N block have landed, all that a standby job loads
  assign vec_first_done = !vec_en || (vec_loaded_q != '0);

  assign quiet = (store_count == '0) && !store_valid_q && !vec_valid_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      store_valid && !store_ready && !halt |=> store_valid && $stable(
      store_cmd
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      vec_valid && !vec_ready && !halt |=> vec_valid && $stable(
      vec_cmd
  ));
  assert property (@(posedge clk) disable iff (!rst_n) store_push |-> store_space);
  assert property (@(posedge clk) disable iff (!rst_n)
      block_first_sent && !halt |-> !out_busy_q[post_head_half]);
  assert property (@(posedge clk) disable iff (!rst_n) vec_done |-> vec_out_q != '0);
  assert property (@(posedge clk) disable iff (!rst_n) store_done |-> out_busy_q[done_half]);
  assert property (@(posedge clk) disable iff (!rst_n) $signed(stores_q - blocks_posted_q) <= 0);
`endif

endmodule
