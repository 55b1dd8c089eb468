module mar_seq_loop
  import mar_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic stop,
    input logic advance,

    // job shape
    input logic [     DIM_W-1:0] m,
    input logic [   BLOCK_W-1:0] mb,
    input logic [   BLOCK_W-1:0] nb,
    input logic [TILE_CNT_W-1:0] tile_rows,
    input logic [TILE_CNT_W-1:0] tile_cols,
    input logic [     DIM_W-1:0] mb_rows,
    input logic [     DIM_W-1:0] nb_cols,
    input logic [     DIM_W-1:0] k,
    input logic [     DIM_W-1:0] kc_eff,

    // first visit, the start of a job or of a resumed one
    input logic [DIM_W-1:0] start_nblk,
    input logic [DIM_W-1:0] start_mblk,
    input logic [DIM_W-1:0] start_kc,
    input logic [DIM_W-1:0] start_k_first,
    input logic [DIM_W-1:0] start_m_rem,
    input logic [DIM_W-1:0] start_n_rem,
    input logic             start_out_half,

    // position
    output logic                  valid,
    output logic [     DIM_W-1:0] nblk,
    output logic [     DIM_W-1:0] mblk,
    output logic [     DIM_W-1:0] kc,
    output logic [     DIM_W-1:0] k_first,
    output logic [     DIM_W-1:0] k_len,
    output logic                  first_kc,
    output logic                  last_kc,
    output logic                  single_kc,
    output logic [   BLOCK_W-1:0] mt,
    output logic [   BLOCK_W-1:0] nt,
    output logic [TILE_CNT_W-1:0] m_valid,
    output logic [TILE_CNT_W-1:0] n_valid,
    output logic [     DIM_W-1:0] m_rem_blk,
    output logic [     DIM_W-1:0] n_rem_blk,
    output logic [     DIM_W-1:0] n_rem,
    output logic                  first_mblk,
    output logic                  first_nblk,
    output logic                  last_mt,
    output logic                  last_nt,
    output logic                  last_mblk,
    output logic                  last_nblk,
    output logic                  single_mblk,
    output logic                  a_half,
    output logic                  out_half
);

  logic               valid_q;
  logic [  DIM_W-1:0] nblk_q;
  logic [  DIM_W-1:0] mblk_q;
  logic [  DIM_W-1:0] kc_q;
  logic [  DIM_W-1:0] k_first_q;
  logic [  DIM_W-1:0] k_rem_q;
  logic               single_kc_q;
  logic [BLOCK_W-1:0] mt_q;
  logic [BLOCK_W-1:0] nt_q;
  logic [  DIM_W-1:0] m_rem_q;
  logic [  DIM_W-1:0] n_rem_q;
  logic [  DIM_W-1:0] m_rem_blk_q;
  logic [  DIM_W-1:0] n_rem_blk_q;
  logic               first_mblk_q;
  logic               first_nblk_q;
  logic               single_mblk_q;
  logic               a_half_q;
  logic               out_half_q;
  logic [  DIM_W-1:0] rows_wide;
  logic [  DIM_W-1:0] cols_wide;
  logic [  DIM_W-1:0] m_rem_next;
  logic [  DIM_W-1:0] n_rem_next;

  assign rows_wide = DIM_W'(tile_rows);
  assign cols_wide = DIM_W'(tile_cols);
  assign m_rem_next = m_rem_q - rows_wide;
  assign n_rem_next = n_rem_q - cols_wide;

  // block edges
  assign last_nt = (nt_q == nb - 1'b1) || (n_rem_q <= cols_wide);
  assign last_mt = (mt_q == mb - 1'b1) || (m_rem_q <= rows_wide);
  assign last_mblk = (m_rem_blk_q <= mb_rows);
  assign last_nblk = (n_rem_blk_q <= nb_cols);
  assign last_kc = (k_rem_q <= kc_eff);
  assign k_len = last_kc ? k_rem_q : kc_eff;

  // ragged edge tiles
  assign m_valid = (m_rem_q >= rows_wide) ? tile_rows : m_rem_q[TILE_CNT_W-1:0];
  assign n_valid = (n_rem_q >= cols_wide) ? tile_cols : n_rem_q[TILE_CNT_W-1:0];

  assign valid = valid_q;
  assign nblk = nblk_q;
  assign mblk = mblk_q;
  assign kc = kc_q;
  assign k_first = k_first_q;
  assign first_kc = (kc_q == '0);
  assign single_kc = single_kc_q;
  assign mt = mt_q;
  assign nt = nt_q;
  assign m_rem_blk = m_rem_blk_q;
  assign n_rem_blk = n_rem_blk_q;
  assign n_rem = n_rem_q;
  assign first_mblk = first_mblk_q;
  assign first_nblk = first_nblk_q;
  assign single_mblk = single_mblk_q;
  assign a_half = a_half_q;
  assign out_half = out_half_q;

  // N block, M block, K chunk, M tile, N tile
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      nblk_q <= '0;
      mblk_q <= '0;
      kc_q <= '0;
      k_first_q <= '0;
      k_rem_q <= '0;
      single_kc_q <= 1'b0;
      mt_q <= '0;
      nt_q <= '0;
      m_rem_q <= '0;
      n_rem_q <= '0;
      m_rem_blk_q <= '0;
      n_rem_blk_q <= '0;
      first_mblk_q <= 1'b0;
      first_nblk_q <= 1'b0;
      single_mblk_q <= 1'b0;
      a_half_q <= 1'b0;
      out_half_q <= 1'b0;
    end else if (start) begin
      valid_q <= 1'b1;
      nblk_q <= start_nblk;
      mblk_q <= start_mblk;
      kc_q <= start_kc;
      k_first_q <= start_k_first;
      k_rem_q <= k - start_k_first;
      single_kc_q <= (k <= kc_eff);
      mt_q <= '0;
      nt_q <= '0;
      m_rem_q <= start_m_rem;
      n_rem_q <= start_n_rem;
      m_rem_blk_q <= start_m_rem;
      n_rem_blk_q <= start_n_rem;
      first_mblk_q <= (start_mblk == '0);
      first_nblk_q <= (start_nblk == '0);
      single_mblk_q <= (m <= mb_rows);
      a_half_q <= 1'b0;
      out_half_q <= start_out_half;
    end else if (stop) begin
      valid_q <= 1'b0;
    end else if (advance && valid_q) begin
      if (!last_nt) begin
        nt_q <= nt_q + 1'b1;
        n_rem_q <= n_rem_next;
      end else begin
        nt_q <= '0;
        if (!last_mt) begin
          mt_q <= mt_q + 1'b1;
          m_rem_q <= m_rem_next;
          n_rem_q <= n_rem_blk_q;
        end else if (!last_kc) begin
          mt_q <= '0;
          m_rem_q <= m_rem_blk_q;
          n_rem_q <= n_rem_blk_q;
          kc_q <= kc_q + 1'b1;
          k_first_q <= k_first_q + kc_eff;
          k_rem_q <= k_rem_q - kc_eff;
          a_half_q <= !a_half_q;
        end else begin
          mt_q <= '0;
          kc_q <= '0;
          k_first_q <= '0;
          k_rem_q <= k;
          out_half_q <= !out_half_q;
          if (!last_mblk) begin
            mblk_q <= mblk_q + 1'b1;
            m_rem_q <= m_rem_next;
            m_rem_blk_q <= m_rem_next;
            n_rem_q <= n_rem_blk_q;
            first_mblk_q <= 1'b0;
            a_half_q <= !a_half_q;
          end else begin
            mblk_q <= '0;
            m_rem_q <= m;
            m_rem_blk_q <= m;
            first_mblk_q <= 1'b1;
            // a single M block of a single chunk keeps its A panel across N blocks
            if (!single_mblk_q || !single_kc_q) a_half_q <= !a_half_q;
            if (!last_nblk) begin
              nblk_q <= nblk_q + 1'b1;
              n_rem_q <= n_rem_next;
              n_rem_blk_q <= n_rem_next;
              first_nblk_q <= 1'b0;
            end else begin
              valid_q <= 1'b0;
            end
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) valid_q |-> mt_q < mb && nt_q < nb);
  assert property (@(posedge clk) disable iff (!rst_n) valid_q |-> m_valid != '0 && n_valid != '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q |-> m_rem_q <= m_rem_blk_q && n_rem_q <= n_rem_blk_q);
  assert property (@(posedge clk) disable iff (!rst_n) advance && first_mblk_q |-> m_rem_blk_q == m);
  assert property (@(posedge clk) disable iff (!rst_n) valid_q |-> k_len != '0);
  assert property (@(posedge clk) disable iff (!rst_n) valid_q && single_kc_q |-> first_kc && last_kc);
`endif

endmodule
