package mar_regs_pkg;

  import mar_pkg::*;

  // identification
  localparam logic [31:0] MAR_VERSION_VALUE = 32'h0000_0100;

  // feature bits
  localparam int unsigned FEAT_INT8 = 0;
  localparam int unsigned FEAT_INT4 = 1;
  localparam int unsigned FEAT_FP8 = 2;
  localparam int unsigned FEAT_SHAPES = 3;
  localparam int unsigned FEAT_K_CHUNKS = 4;
  localparam int unsigned FEAT_WIDE_OUT = 5;
  localparam int unsigned FEAT_PREEMPT = 6;
  localparam int unsigned FEAT_PERIODIC = 7;
  localparam int unsigned FEAT_OVERRUN_ABORT = 8;
  localparam int unsigned FEAT_SW_ABORT = 9;

  // the functions this release carries
  localparam logic [31:0] MAR_FEATURES_VALUE = (32'(1) << FEAT_INT8) | (32'(1) << FEAT_INT4)
      | (32'(1) << FEAT_FP8) | (32'(1) << FEAT_SHAPES) | (32'(1) << FEAT_K_CHUNKS)
      | (32'(1) << FEAT_WIDE_OUT) | (32'(1) << FEAT_PREEMPT) | (32'(1) << FEAT_PERIODIC)
      | (32'(1) << FEAT_OVERRUN_ABORT) | (32'(1) << FEAT_SW_ABORT);

  // global registers beyond those of mar_pkg
  localparam logic [AXIL_ADDR_W-1:0] REG_VERSION = 12'h034;
  localparam logic [AXIL_ADDR_W-1:0] REG_FEATURES = 12'h038;
  localparam logic [AXIL_ADDR_W-1:0] REG_SPAD_CONFIG = 12'h03c;
  localparam logic [AXIL_ADDR_W-1:0] REG_PERF_BASE = 12'h040;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_MASKED = 12'h070;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_LINES = 12'h074;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERR_MASKED = 12'h078;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERR_CAPTURE = 12'h080;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERR_ADDR_LO = 12'h084;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERR_ADDR_HI = 12'h088;
  localparam logic [AXIL_ADDR_W-1:0] REG_PWR_TIMEOUT = 12'h08c;
  localparam logic [AXIL_ADDR_W-1:0] REG_PWR_FAILED = 12'h090;
  localparam logic [AXIL_ADDR_W-1:0] REG_RUN_CYCLES_BASE = 12'h200;

  localparam logic [5:0] CTX_JOBS = 6'h3c;

  // power switch acknowledge timeout, in units of 16 cycles
  localparam int unsigned PWR_LIMIT_W = 16;
  localparam logic [PWR_LIMIT_W-1:0] PWR_TIMEOUT_RESET = 16'h0400;

  // error causes raised inside the register block follow those of mar_pkg
  localparam int unsigned ERR_POWER = ERR_CAUSES;
  localparam int unsigned ERR_ALL_CAUSES = ERR_CAUSES + 1;

  // performance counters, 64 bits at REG_PERF_BASE + 8p
  localparam int unsigned PERF_BUSY = 0;
  localparam int unsigned PERF_MAC = 1;
  localparam int unsigned PERF_STALL_OPERAND = 2;
  localparam int unsigned PERF_STALL_DRAIN = 3;
  localparam int unsigned PERF_STALL_DMA = 4;
  localparam int unsigned PERF_STALL_POWER = 5;
  localparam int unsigned MAR_PERF_COUNTERS = 6;

  // context state in STATUS[6:4]
  typedef enum logic [2:0] {
    CTX_IDLE      = 3'd0,
    CTX_WAITING   = 3'd1,
    CTX_READY     = 3'd2,
    CTX_RUNNING   = 3'd3,
    CTX_SUSPENDED = 3'd4,
    CTX_BLOCKED   = 3'd5
  } mar_ctx_state_e;

  // first failing descriptor and first AXI error response
  typedef struct packed {
    logic                  valid;
    logic [CTX_ID_W-1:0]   ctx;
    logic [RING_IDX_W-1:0] desc_idx;
    mar_status_e           status;
    logic                  addr_valid;
    logic [CTX_ID_W-1:0]   addr_ctx;
    logic [ADDR_W-1:0]     addr;
  } mar_err_capture_t;

endpackage
