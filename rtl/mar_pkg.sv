package mar_pkg;

  // configuration
  typedef struct packed {
    int unsigned ARRAY_DIM;
    int unsigned NUM_CTX;
    int unsigned NUM_SEM;
    int unsigned SPAD_BANKS;
    int unsigned SPAD_BANK_LINES;
    int unsigned AXI_ADDR_W;
    int unsigned AXI_ID_W;
    int unsigned MAX_RD;
    int unsigned MAX_WR;
    int unsigned TIME_W;
  } mar_cfg_t;

  localparam mar_cfg_t MAR_CFG_FULL = '{
      ARRAY_DIM: 32,
      NUM_CTX: 32,
      NUM_SEM: 32,
      SPAD_BANKS: 16,
      SPAD_BANK_LINES: 1024,
      AXI_ADDR_W: 40,
      AXI_ID_W: 4,
      MAX_RD: 16,
      MAX_WR: 8,
      TIME_W: 48
  };

  localparam mar_cfg_t MAR_CFG_SMALL = '{
      ARRAY_DIM: 4,
      NUM_CTX: 4,
      NUM_SEM: 4,
      SPAD_BANKS: 4,
      SPAD_BANK_LINES: 256,
      AXI_ADDR_W: 40,
      AXI_ID_W: 4,
      MAX_RD: 4,
      MAX_WR: 2,
      TIME_W: 48
  };

  // widths shared by every configuration
  localparam int unsigned ADDR_W = 40;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned LINE_BYTES = 32;
  localparam int unsigned LINE_W = 8 * LINE_BYTES;
  localparam int unsigned AXIL_ADDR_W = 12;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam int unsigned CTX_ID_W = 5;
  localparam int unsigned SEM_ID_W = 5;
  localparam int unsigned RING_IDX_W = 16;
  localparam int unsigned RING_LOG2_W = 4;
  localparam int unsigned DIM_W = 16;
  localparam int unsigned BLOCK_W = 8;
  localparam int unsigned ACC_W = 32;
  localparam int unsigned PRIO_W = 8;
  localparam int unsigned REL_TIME_W = 32;
  // tile and low-port DMA tags carry the sequencer instance in their top bits
  localparam int unsigned SEQ_INST_W = 2;
  localparam int unsigned SEQ_INSTS = 3;
  localparam int unsigned TAG_W = 10;
  localparam int unsigned SEQ_INST_LSB = TAG_W - SEQ_INST_W;
  typedef logic [SEQ_INST_W-1:0] mar_seq_inst_t;
  // tile commands that the feed can hold before their first k-step
  localparam int unsigned FLUSH_CNT_W = 3;
  localparam int unsigned QUADS = 4;
  localparam int unsigned MAX_DIM = 32;
  localparam int unsigned TILE_CNT_W = 6;
  localparam int unsigned MAX_TIME_W = 48;

  // scratchpad line address: half select and line within the half
  localparam int unsigned SPAD_LINE_W = 13;
  localparam int unsigned SPAD_WIN_W = SPAD_LINE_W + 1;
  localparam int unsigned SPAD_RD_LAT = 2;

  typedef struct packed {
    logic                   half;
    logic [SPAD_LINE_W-1:0] line;
  } mar_spad_addr_t;

  localparam int unsigned SPAD_ADDR_W = $bits(mar_spad_addr_t);

  // spad requestors
  typedef enum int unsigned {
    SP_FEED_A0 = 0,
    SP_FEED_A1 = 1,
    SP_FEED_B0 = 2,
    SP_FEED_B1 = 3,
    SP_DMA_WR  = 4,
    SP_DMA_RD  = 5,
    SP_POST_RD = 6,
    SP_POST_WR = 7
  } mar_spad_port_e;

  localparam int unsigned SPAD_PORTS = 8;

  typedef struct packed {
    logic              we;
    mar_spad_addr_t    addr;
    logic [LINE_W-1:0] wdata;
  } mar_spad_req_t;

  typedef struct packed {logic [LINE_W-1:0] rdata;} mar_spad_rsp_t;

  // AXI4 master, 256-bit
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [2:0] AXI_SIZE_32B = 3'd5;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [ADDR_W-1:0]   addr;
    logic [7:0]          len;
    logic [2:0]          size;
    logic [1:0]          burst;
    logic [3:0]          cache;
    logic [2:0]          prot;
  } mar_axi_ax_t;

  typedef struct packed {
    logic [LINE_W-1:0]     data;
    logic [LINE_BYTES-1:0] strb;
    logic                  last;
  } mar_axi_w_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
  } mar_axi_b_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [LINE_W-1:0]   data;
    logic [1:0]          resp;
    logic                last;
  } mar_axi_r_t;

  typedef struct packed {
    mar_axi_ax_t aw;
    logic        aw_valid;
    mar_axi_w_t  w;
    logic        w_valid;
    logic        b_ready;
    mar_axi_ax_t ar;
    logic        ar_valid;
    logic        r_ready;
  } mar_axi_req_t;

  typedef struct packed {
    logic       aw_ready;
    logic       w_ready;
    mar_axi_b_t b;
    logic       b_valid;
    logic       ar_ready;
    mar_axi_r_t r;
    logic       r_valid;
  } mar_axi_rsp_t;

  // AXI4-Lite slave, 32-bit
  typedef struct packed {
    logic [AXIL_ADDR_W-1:0] addr;
    logic [2:0]             prot;
  } mar_axil_ax_t;

  typedef struct packed {
    logic [AXIL_DATA_W-1:0]   data;
    logic [AXIL_DATA_W/8-1:0] strb;
  } mar_axil_w_t;

  typedef struct packed {
    logic [AXIL_DATA_W-1:0] data;
    logic [1:0]             resp;
  } mar_axil_r_t;

  typedef struct packed {
    mar_axil_ax_t aw;
    logic         aw_valid;
    mar_axil_w_t  w;
    logic         w_valid;
    logic         b_ready;
    mar_axil_ax_t ar;
    logic         ar_valid;
    logic         r_ready;
  } mar_axil_req_t;

  typedef struct packed {
    logic        aw_ready;
    logic        w_ready;
    logic [1:0]  b_resp;
    logic        b_valid;
    logic        ar_ready;
    mar_axil_r_t r;
    logic        r_valid;
  } mar_axil_rsp_t;

  // operand and output formats
  typedef enum logic [1:0] {
    FMT_INT8 = 2'd0,
    FMT_INT4 = 2'd1,
    FMT_E4M3 = 2'd2,
    FMT_E5M2 = 2'd3
  } mar_fmt_e;

  typedef enum logic [2:0] {
    OUT_INT8  = 3'd0,
    OUT_INT32 = 3'd1,
    OUT_FP32  = 3'd2,
    OUT_E4M3  = 3'd3,
    OUT_E5M2  = 3'd4
  } mar_out_fmt_e;

  typedef enum logic [1:0] {
    SHAPE_FULL    = 2'd0,
    SHAPE_HALF    = 2'd1,
    SHAPE_QUARTER = 2'd2
  } mar_shape_e;

  // array operating mode, distributed with registered fan-out
  typedef enum logic [2:0] {
    MODE_I8I8 = 3'd0,
    MODE_I8I4 = 3'd1,
    MODE_I4I4 = 3'd2,
    MODE_FP8  = 3'd3
  } mar_mode_e;

  typedef enum logic [1:0] {
    DISC_FP  = 2'd0,
    DISC_RM  = 2'd1,
    DISC_EDF = 2'd2
  } mar_disc_e;

  // operand as carried from the feed into the array
  localparam int unsigned OPD_W = 13;

  typedef struct packed {
    logic             zero;
    logic [OPD_W-1:0] data;
  } mar_operand_t;

  // operand data by mode:
  //   MODE_I8I8  INT8 in data[7:0], sign-extended
  //   MODE_I8I4  A as INT8, B as INT4 sign-extended into data[7:0]
  //   MODE_I4I4  two INT4 of consecutive k, even k in data[3:0], odd k in data[7:4]
  //   MODE_FP8   mar_fp8_dec_t: value (-1)^sign * sig/8 * 2^exp, exp signed and
  //              unbiased, sig[3] the leading one, subnormals normalized
  // zero is set for a zero value (both nibbles in MODE_I4I4, either sign in FP8)
  typedef struct packed {
    logic       nan;
    logic       infinity;
    logic       sign;
    logic [5:0] exp;
    logic [3:0] sig;
  } mar_fp8_dec_t;

  // descriptors
  localparam int unsigned DESC_BYTES = 128;
  localparam int unsigned DESC_W = 8 * DESC_BYTES;
  localparam int unsigned DESC_BEATS = DESC_BYTES / LINE_BYTES;
  localparam int unsigned DESC_SLOTS = 2;
  // producer index moves kept per context for the pending time of the next job, a power of two
  localparam int unsigned PEND_MARKS = 4;
  localparam int unsigned RECORD_BYTES = 8;
  localparam int unsigned RECORD_OFFSET = DESC_BYTES - RECORD_BYTES;

  typedef enum logic [7:0] {
    DESC_NOP        = 8'd0,
    DESC_GEMM       = 8'd1,
    DESC_SEM_SIGNAL = 8'd2,
    DESC_SEM_WAIT   = 8'd3
  } mar_desc_type_e;

  localparam int unsigned FLAG_END_OF_JOB = 0;
  localparam int unsigned FLAG_IRQ = 1;
  localparam int unsigned FLAG_FENCE = 2;

  // descriptor word indices (32-bit words, little-endian in the slot)
  localparam int unsigned DW_CTRL = 0;
  localparam int unsigned DW_MN = 1;
  localparam int unsigned DW_K = 2;
  localparam int unsigned DW_BLOCK = 3;
  localparam int unsigned DW_CLAMP_MIN = 4;
  localparam int unsigned DW_CLAMP_MAX = 5;
  localparam int unsigned DW_A_LO = 6;
  localparam int unsigned DW_A_HI = 7;
  localparam int unsigned DW_A_STRIDE = 8;
  localparam int unsigned DW_B_LO = 9;
  localparam int unsigned DW_B_HI = 10;
  localparam int unsigned DW_B_STRIDE = 11;
  localparam int unsigned DW_C_LO = 12;
  localparam int unsigned DW_C_HI = 13;
  localparam int unsigned DW_C_STRIDE = 14;
  localparam int unsigned DW_BIAS_LO = 15;
  localparam int unsigned DW_BIAS_HI = 16;
  localparam int unsigned DW_SCALE_LO = 17;
  localparam int unsigned DW_SCALE_HI = 18;
  localparam int unsigned DW_SEM = 19;
  localparam int unsigned DW_SEM_TARGET = 20;
  localparam int unsigned DW_RECORD_LO = 30;
  localparam int unsigned DW_RECORD_HI = 31;

  // descriptor word 0
  typedef struct packed {
    logic         trans_b;
    logic         trans_a;
    mar_shape_e   shape;
    logic         rsvd;
    mar_out_fmt_e fmt_out;
    logic [1:0]   rsvd_b;
    mar_fmt_e     fmt_b;
    logic [1:0]   rsvd_a;
    mar_fmt_e     fmt_a;
    logic [7:0]   flags;
    logic [7:0]   desc_type;
  } mar_desc_ctrl_t;

  // descriptor word 3
  typedef struct packed {
    logic [11:0]        rsvd;
    logic               clamp_en;
    logic               scale_en;
    logic               bias_en;
    logic               relu;
    logic [BLOCK_W-1:0] nb;
    logic [BLOCK_W-1:0] mb;
  } mar_desc_block_t;

  // completion record status codes
  typedef enum logic [7:0] {
    ST_OK           = 8'd0,
    ST_DECODE_ERROR = 8'd1,
    ST_DMA_ERROR    = 8'd2,
    ST_BUDGET_ABORT = 8'd3,
    ST_SW_ABORT     = 8'd4,
    ST_SKIPPED      = 8'd5
  } mar_status_e;

  localparam int unsigned REC_DEADLINE_MISS = 8;

  // record: bits [7:0] status, [8] deadline miss, [31:16] descriptor index,
  // [63:32] low 32 bits of the time base at completion
  typedef struct packed {
    logic [31:0]           timestamp;
    logic [RING_IDX_W-1:0] desc_idx;
    logic [6:0]            rsvd;
    logic                  deadline_miss;
    mar_status_e           status;
  } mar_record_t;

  // resume point saved at preemption: linear tile count and the loop counters behind it
  typedef struct packed {
    logic                  valid;
    logic [RING_IDX_W-1:0] desc_idx;
    logic [DIM_W-1:0]      tile;
    logic [DIM_W-1:0]      n_block;
    logic [DIM_W-1:0]      m_block;
    logic [DIM_W-1:0]      k_chunk;
    logic [BLOCK_W-1:0]    m_tile;
    logic [BLOCK_W-1:0]    n_tile;
  } mar_resume_t;

  // decoded GEMM as handed from mar_cmd to mar_seq
  typedef struct packed {
    logic [CTX_ID_W-1:0]    ctx;
    logic [RING_IDX_W-1:0]  desc_idx;
    mar_fmt_e               fmt_a;
    mar_fmt_e               fmt_b;
    mar_out_fmt_e           fmt_out;
    mar_shape_e             shape;
    logic                   trans_a;
    logic                   trans_b;
    logic [DIM_W-1:0]       m;
    logic [DIM_W-1:0]       n;
    logic [DIM_W-1:0]       k;
    logic [DIM_W-1:0]       kc;
    logic [BLOCK_W-1:0]     mb;
    logic [BLOCK_W-1:0]     nb;
    logic                   relu;
    logic                   bias_en;
    logic                   scale_en;
    logic                   clamp_en;
    logic [31:0]            clamp_min;
    logic [31:0]            clamp_max;
    logic [ADDR_W-1:0]      a_addr;
    logic [31:0]            a_stride;
    logic [ADDR_W-1:0]      b_addr;
    logic [31:0]            b_stride;
    logic [ADDR_W-1:0]      c_addr;
    logic [31:0]            c_stride;
    logic [ADDR_W-1:0]      bias_addr;
    logic [ADDR_W-1:0]      scale_addr;
    logic [SPAD_LINE_W-1:0] win_base;
    logic [SPAD_WIN_W-1:0]  win_lines;
    mar_resume_t            resume;
  } mar_gemm_t;

  // suspended: the job stopped at a tile boundary for a preemption and is not retired
  typedef struct packed {
    logic [CTX_ID_W-1:0] ctx;
    mar_status_e         status;
    logic                suspended;
  } mar_job_done_t;

  // burst splits of the DMA read engine
  localparam int unsigned DMA_SPLITS = 3;
  localparam int unsigned DMA_SPLIT_W = $clog2(DMA_SPLITS);
  localparam int unsigned DMA_SPLIT_HI = 0;
  localparam int unsigned DMA_SPLIT_LO = 1;
  localparam int unsigned DMA_SPLIT_URGENT = 2;

  // DMA commands
  typedef enum logic [1:0] {
    DMA_LOAD   = 2'd0,
    DMA_STORE  = 2'd1,
    DMA_DESC   = 2'd2,
    DMA_RECORD = 2'd3
  } mar_dma_op_e;

  typedef struct packed {
    mar_dma_op_e               op;
    logic [TAG_W-1:0]          tag;
    logic [CTX_ID_W-1:0]       ctx;
    logic [ADDR_W-1:0]         ext_addr;
    logic [31:0]               ext_stride;
    logic [DIM_W-1:0]          rows;
    logic [DIM_W-1:0]          row_bytes;
    mar_spad_addr_t            spad_addr;
    logic [SPAD_LINE_W-1:0]    spad_stride;
    logic [8*RECORD_BYTES-1:0] imm;
    // a load of a would-be preemptor, served ahead of the other low-port loads
    logic                      urgent;
  } mar_dma_cmd_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic             error;
  } mar_dma_done_t;

  // descriptor beat returned to mar_cmd
  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    logic [1:0]        beat;
    logic [LINE_W-1:0] data;
  } mar_desc_beat_t;

  // one output tile of operand traffic, mar_seq to mar_feed
  typedef struct packed {
    mar_spad_addr_t         a_base;
    logic                   a_kmajor;
    logic [SPAD_LINE_W-1:0] a_row_lines;
    mar_spad_addr_t         b_base;
    logic                   b_kmajor;
    logic [SPAD_LINE_W-1:0] b_row_lines;
    logic [DIM_W-1:0]       k_len;
    logic [TILE_CNT_W-1:0]  m_valid;
    logic [TILE_CNT_W-1:0]  n_valid;
    mar_mode_e              mode;
    mar_fmt_e               fmt_a;
    mar_fmt_e               fmt_b;
    mar_shape_e             shape;
    logic                   a_release;
    logic                   b_release;
    logic [TAG_W-1:0]       tag;
  } mar_tile_cmd_t;

  // one output tile of post-processing, mar_seq to mar_post
  typedef struct packed {
    mar_spad_addr_t         out_base;
    logic [SPAD_LINE_W-1:0] out_row_lines;
    logic [TILE_CNT_W-1:0]  m_valid;
    logic [TILE_CNT_W-1:0]  n_valid;
    mar_out_fmt_e           fmt_out;
    logic                   acc_fp;
    logic [4:0]             out_line_offset;
    logic                   psum_in;
    logic                   psum_out;
    mar_spad_addr_t         psum_base;
    logic [SPAD_LINE_W-1:0] psum_row_lines;
    // byte of column 0 in the first bias, scale and partial-sum line, zero from 8 columns up
    logic [4:0]             vec_line_offset;
    logic                   relu;
    logic                   clamp_en;
    logic [31:0]            clamp_min;
    logic [31:0]            clamp_max;
    logic                   bias_en;
    logic                   scale_en;
    logic                   lane_load;
    mar_spad_addr_t         bias_base;
    mar_spad_addr_t         scale_base;
    logic [TAG_W-1:0]       tag;
  } mar_post_cmd_t;

  // observation port
  typedef struct packed {
    logic                decision_valid;
    logic                decision_none;
    logic [CTX_ID_W-1:0] decision_ctx;
    logic                dispatch_valid;
    logic [CTX_ID_W-1:0] dispatch_ctx;
    logic                kstep;
    logic                tile_start;
    logic                tile_end;
  } mar_trace_t;

  // register map
  localparam logic [31:0] MAR_ID_VALUE = 32'h4d41_5231;

  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] REG_CONFIG = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] REG_DISCIPLINE = 12'h00c;
  localparam logic [AXIL_ADDR_W-1:0] REG_PRESCALER = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] REG_TIME_LO = 12'h014;
  localparam logic [AXIL_ADDR_W-1:0] REG_TIME_HI = 12'h018;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS = 12'h01c;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_STATUS = 12'h020;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h024;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERR_STATUS = 12'h028;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERR_ENABLE = 12'h02c;
  localparam logic [AXIL_ADDR_W-1:0] REG_LEAD_TIME = 12'h030;
  localparam logic [AXIL_ADDR_W-1:0] REG_PERF_BUSY_LO = 12'h040;
  localparam logic [AXIL_ADDR_W-1:0] REG_PERF_BUSY_HI = 12'h044;
  localparam logic [AXIL_ADDR_W-1:0] REG_PERF_MAC_LO = 12'h048;
  localparam logic [AXIL_ADDR_W-1:0] REG_PERF_MAC_HI = 12'h04c;
  localparam logic [AXIL_ADDR_W-1:0] REG_SEM_BASE = 12'h100;
  localparam logic [AXIL_ADDR_W-1:0] REG_CTX_BASE = 12'h800;
  localparam int unsigned REG_CTX_STRIDE = 64;

  localparam logic [5:0] CTX_RING_BASE_LO = 6'h00;
  localparam logic [5:0] CTX_RING_BASE_HI = 6'h04;
  localparam logic [5:0] CTX_RING_SIZE = 6'h08;
  localparam logic [5:0] CTX_DOORBELL = 6'h0c;
  localparam logic [5:0] CTX_CONSUMER = 6'h10;
  localparam logic [5:0] CTX_PRIORITY = 6'h14;
  localparam logic [5:0] CTX_PERIOD = 6'h18;
  localparam logic [5:0] CTX_DEADLINE = 6'h1c;
  localparam logic [5:0] CTX_BUDGET = 6'h20;
  localparam logic [5:0] CTX_WINDOW = 6'h24;
  localparam logic [5:0] CTX_CONTROL = 6'h28;
  localparam logic [5:0] CTX_STATUS = 6'h2c;
  localparam logic [5:0] CTX_RESUME = 6'h30;
  localparam logic [5:0] CTX_ABORT = 6'h34;
  localparam logic [5:0] CTX_RESUME_TILE = 6'h38;

  // global error causes
  localparam int unsigned ERR_BUDGET_OVERRUN = 0;
  localparam int unsigned ERR_DEADLINE = 1;
  localparam int unsigned ERR_DMA = 2;
  localparam int unsigned ERR_DECODE = 3;
  localparam int unsigned ERR_CAUSES = 4;

  // static context configuration, held in mar_regs
  typedef struct packed {
    logic                   enable;
    logic                   periodic;
    logic                   overrun_abort;
    logic [ADDR_W-1:0]      ring_base;
    logic [RING_LOG2_W-1:0] ring_log2;
    logic [PRIO_W-1:0]      prio;
    logic [REL_TIME_W-1:0]  period;
    logic [REL_TIME_W-1:0]  deadline;
    logic [REL_TIME_W-1:0]  budget;
    logic [SPAD_LINE_W-1:0] win_base;
    logic [SPAD_WIN_W-1:0]  win_lines;
  } mar_ctx_cfg_t;

  // window layout of a GEMM, shared by validation in mar_cmd and placement in mar_seq
  typedef struct packed {
    logic [DIM_W-1:0]       kc_eff;
    logic [SPAD_LINE_W-1:0] kc_lines;
    logic [SPAD_WIN_W-1:0]  a_half_lines;
    logic [SPAD_WIN_W-1:0]  b_panel_lines;
    logic [SPAD_WIN_W-1:0]  out_row_lines;
    logic [SPAD_WIN_W-1:0]  out_half_lines;
    logic [SPAD_WIN_W-1:0]  vec_lines;
    logic                   chunked;
    logic [SPAD_WIN_W-1:0]  psum_row_lines;
    logic [SPAD_WIN_W-1:0]  psum_lines;
    logic [SPAD_WIN_W-1:0]  lower_lines;
    logic [SPAD_WIN_W-1:0]  upper_lines;
    logic                   fits;
  } mar_layout_t;

  // quadrants a tile of each shape uses: quadrant 1 holds the upper columns, 2 the upper rows
  function automatic logic [QUADS-1:0] mar_shape_quads(mar_shape_e shape);
    case (shape)
      SHAPE_HALF: mar_shape_quads = 4'b0011;
      SHAPE_QUARTER: mar_shape_quads = 4'b0001;
      default: mar_shape_quads = 4'b1111;
    endcase
  endfunction

  function automatic logic [2:0] out_bytes_log2(mar_out_fmt_e fmt);
    case (fmt)
      OUT_INT32, OUT_FP32: out_bytes_log2 = 3'd2;
      default: out_bytes_log2 = 3'd0;
    endcase
  endfunction

  // layout rule: lower half holds A0, A1, OUT0, OUT1, BIAS, SCALE, PSUM; upper half holds the B panel
  /* verilator lint_off UNUSEDSIGNAL */
  // the rule reads only the sizing fields of the job
  function automatic mar_layout_t mar_gemm_layout(input mar_gemm_t g, input int unsigned dim);
    /* verilator lint_on UNUSEDSIGNAL */
    mar_layout_t        l;
    logic        [31:0] kc_eff;
    logic        [31:0] kc_lines;
    logic        [31:0] tile_rows;
    logic        [31:0] tile_cols;
    logic        [31:0] a_half;
    logic        [31:0] b_panel;
    logic        [31:0] row_bytes;
    logic        [31:0] out_row;
    logic        [31:0] out_half;
    logic        [31:0] vec;
    logic               chunked;
    logic        [31:0] psum_row;
    logic        [31:0] psum;
    logic        [31:0] lower;
    logic        [31:0] upper;
    kc_eff = (g.kc == '0 || g.kc >= g.k) ? 32'(g.k) : 32'(g.kc);
    kc_lines = (kc_eff + LINE_BYTES - 1) >> $clog2(LINE_BYTES);
    tile_rows = (g.shape == SHAPE_FULL) ? dim : dim >> 1;
    tile_cols = (g.shape == SHAPE_QUARTER) ? dim >> 1 : dim;
    // a strip stored one row per k fills a line per k whatever the tile width
    a_half = 32'(g.mb) * (g.trans_a ? LINE_BYTES : tile_rows) * kc_lines;
    b_panel = 32'(g.nb) * (g.trans_b ? tile_cols : LINE_BYTES) * kc_lines;
    row_bytes = (32'(g.nb) * tile_cols) << out_bytes_log2(g.fmt_out);
    out_row = (row_bytes + LINE_BYTES - 1) >> $clog2(LINE_BYTES);
    out_half = 32'(g.mb) * tile_rows * out_row;
    vec = (32'(g.nb) * tile_cols * 4 + LINE_BYTES - 1) >> $clog2(LINE_BYTES);
    chunked = (g.kc != '0) && (g.kc < g.k);
    psum_row = vec;
    psum = chunked ? 32'(g.mb) * tile_rows * psum_row : '0;
    lower = 2 * a_half + 2 * out_half + 2 * vec + psum;
    upper = b_panel;
    l.kc_eff = DIM_W'(kc_eff);
    l.kc_lines = SPAD_LINE_W'(kc_lines);
    l.a_half_lines = SPAD_WIN_W'(a_half);
    l.b_panel_lines = SPAD_WIN_W'(b_panel);
    l.out_row_lines = SPAD_WIN_W'(out_row);
    l.out_half_lines = SPAD_WIN_W'(out_half);
    l.vec_lines = SPAD_WIN_W'(vec);
    l.chunked = chunked;
    l.psum_row_lines = SPAD_WIN_W'(psum_row);
    l.psum_lines = SPAD_WIN_W'(psum);
    l.lower_lines = SPAD_WIN_W'(lower);
    l.upper_lines = SPAD_WIN_W'(upper);
    l.fits = (lower <= 32'(g.win_lines)) && (upper <= 32'(g.win_lines))
        && (lower < 32'h1_0000) && (upper < 32'h1_0000);
    return l;
  endfunction

endpackage
