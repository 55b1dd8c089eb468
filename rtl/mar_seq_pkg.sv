package mar_seq_pkg;

  import mar_pkg::*;

  // job constants, settled during setup
  typedef struct packed {
    logic [TILE_CNT_W-1:0]  tile_rows;
    logic [TILE_CNT_W-1:0]  tile_cols;
    logic [1:0]             out_shift;
    logic [QUADS-1:0]       quad_need;
    mar_mode_e              mode;
    logic [DIM_W-1:0]       mb_rows;
    logic [DIM_W-1:0]       nb_cols;
    logic                   a_int4;
    logic                   b_int4;
    logic [DIM_W-1:0]       kc_eff;
    logic [SPAD_LINE_W-1:0] kc_lines;
    logic [SPAD_LINE_W-1:0] out_row_lines;
    logic [SPAD_LINE_W-1:0] psum_row_lines;
    logic [SPAD_LINE_W-1:0] a_strip_lines;
    logic [SPAD_LINE_W-1:0] b_strip_lines;
    logic [SPAD_LINE_W-1:0] out_m_step;
    logic [7:0]             out_n_bytes;
    logic [SPAD_LINE_W-1:0] psum_m_step;
    logic [7:0]             vec_n_bytes;
    logic [ADDR_W-1:0]      a_step;
    logic [ADDR_W-1:0]      b_step;
    logic [ADDR_W-1:0]      a_kstride;
    logic [ADDR_W-1:0]      b_kstride;
    logic [ADDR_W-1:0]      c_step;
    logic [ADDR_W-1:0]      c_col_step;
    logic [ADDR_W-1:0]      vec_ext_step;
    logic [SPAD_LINE_W-1:0] a1_line;
    logic [SPAD_LINE_W-1:0] out0_line;
    logic [SPAD_LINE_W-1:0] out1_line;
    logic [SPAD_LINE_W-1:0] bias_line;
    logic [SPAD_LINE_W-1:0] scale_line;
    logic [SPAD_LINE_W-1:0] psum_line;
  } mar_seq_const_t;

  // first visit of the walks, at the resume point or at the origin
  typedef struct packed {
    logic [DIM_W-1:0]   nblk;
    logic [DIM_W-1:0]   mblk;
    logic [DIM_W-1:0]   kc;
    logic [BLOCK_W-1:0] mt;
    logic [BLOCK_W-1:0] nt;
    logic [DIM_W-1:0]   tiles;
    logic               skip;
    logic [DIM_W-1:0]   k_first;
    logic [DIM_W-1:0]   m_rem;
    logic [DIM_W-1:0]   n_rem;
    logic               out_half;
    logic [ADDR_W-1:0]  a_ext;
    logic [ADDR_W-1:0]  a_kaddr;
    logic [ADDR_W-1:0]  b_ext;
    logic [ADDR_W-1:0]  b_kaddr;
    logic [ADDR_W-1:0]  c_row;
    logic [ADDR_W-1:0]  c_col;
    logic [ADDR_W-1:0]  bias;
    logic [ADDR_W-1:0]  scale;
  } mar_seq_start_t;

  // tile position and the tiles before it
  typedef struct packed {
    logic [DIM_W-1:0]   tiles;
    logic [DIM_W-1:0]   nblk;
    logic [DIM_W-1:0]   mblk;
    logic [DIM_W-1:0]   kc;
    logic [BLOCK_W-1:0] mt;
    logic [BLOCK_W-1:0] nt;
  } mar_seq_point_t;

  typedef struct packed {
    logic             a_release;
    logic             b_release;
    logic [TAG_W-1:0] tag;
  } mar_seq_feed_t;

  typedef struct packed {
    logic [SPAD_LINE_W-1:0] out_line;
    logic [4:0]             out_offset;
    logic                   psum_in;
    logic                   psum_out;
    logic [SPAD_LINE_W-1:0] psum_line;
    logic [4:0]             vec_offset;
    logic [TILE_CNT_W-1:0]  m_valid;
    logic [TILE_CNT_W-1:0]  n_valid;
    logic                   lane_load;
    logic [SPAD_LINE_W-1:0] bias_line;
    logic [SPAD_LINE_W-1:0] scale_line;
    logic [TAG_W-1:0]       tag;
    logic                   block_first;
    logic                   block_last;
    logic                   nblk_first;
    logic                   nblk_last;
    logic                   out_half;
  } mar_seq_post_t;

endpackage
