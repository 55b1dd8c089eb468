package mar_cmd_pkg;

  import mar_pkg::*;

  // head descriptor as seen by the issue stage
  typedef enum logic [2:0] {
    HEAD_NOP       = 3'd0,
    HEAD_GEMM      = 3'd1,
    HEAD_SIGNAL    = 3'd2,
    HEAD_WAIT      = 3'd3,
    HEAD_BAD       = 3'd4,
    HEAD_FETCH_ERR = 3'd5
  } mar_cmd_kind_e;

  typedef struct packed {
    mar_cmd_kind_e       kind;
    logic                end_of_job;
    logic                irq;
    logic                fence;
    logic [SEM_ID_W-1:0] sem;
    logic [31:0]         target;
  } mar_cmd_head_t;

  // completion entry, one per issued descriptor without a record response
  typedef struct packed {
    logic                valid;
    mar_status_e         status;
    logic                end_of_job;
    logic                irq;
    logic                signal;
    logic [SEM_ID_W-1:0] sem;
  } mar_cmd_entry_t;

  // high-port tag: record flag, context, descriptor slot
  localparam int unsigned TAG_RECORD_BIT = TAG_W - 1;
  localparam int unsigned TAG_CTX_LSB = 1;
  localparam int unsigned TAG_SLOT_BIT = 0;

  function automatic logic [TAG_W-1:0] cmd_tag(logic record, logic [CTX_ID_W-1:0] ctx, logic slot);
    logic [TAG_W-1:0] tag;
    tag = '0;
    tag[TAG_RECORD_BIT] = record;
    tag[TAG_CTX_LSB+:CTX_ID_W] = ctx;
    tag[TAG_SLOT_BIT] = slot;
    return tag;
  endfunction

  // descriptor words 0 to 23 as read from the first three beats
  localparam int unsigned DESC_READ_BEATS = 3;
  localparam int unsigned DESC_READ_W = DESC_READ_BEATS * LINE_W;

  function automatic logic [31:0] desc_word(logic [DESC_READ_W-1:0] desc, int unsigned w);
    return desc[32*w+:32];
  endfunction

endpackage
