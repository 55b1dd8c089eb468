package mar_tb_pkg;
  import mar_pkg::*;

  typedef longint unsigned addr_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    addr_t               addr;
    int unsigned         len;
    int unsigned         beat;
    longint unsigned     due;
    logic [1:0]          resp;
  } burst_t;

  typedef struct {
    addr_t      lo;
    addr_t      hi;
    bit         on_read;
    bit         on_write;
    logic [1:0] resp;
  } error_range_t;

  // write burst handshakes as seen by the monitors, in order
  typedef struct {
    bit                  is_aw;
    longint unsigned     cycle;
    logic [AXI_ID_W-1:0] id;
    addr_t               addr;
    int unsigned         len;
    logic [1:0]          resp;
  } write_event_t;

  // read data beats as taken by the master
  typedef struct {
    longint unsigned cycle;
    addr_t           line;
  } read_event_t;

endpackage
