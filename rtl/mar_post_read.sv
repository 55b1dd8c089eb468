module mar_post_read
  import mar_pkg::*;
#(
    parameter type spad_req_t = mar_spad_req_t
) (
    input logic clk,
    input logic rst_n,

    // requesters, highest priority first
    input  logic           lane_req,
    output logic           lane_grant,
    input  mar_spad_addr_t lane_addr,
    input  logic           merge_req,
    output logic           merge_grant,
    input  mar_spad_addr_t merge_addr,
    input  logic           psum_req,
    output logic           psum_grant,
    input  mar_spad_addr_t psum_addr,

    // spad read port
    output logic      rd_valid,
    input  logic      rd_ready,
    output spad_req_t rd_req,
    input  logic      rd_rsp_valid,

    // owner of the response in this cycle
    output logic lane_rsp,
    output logic merge_rsp,
    output logic psum_rsp,

    output logic busy
);

  localparam int unsigned KindDepth = 4;

  typedef enum logic [1:0] {
    RD_LANE,
    RD_PSUM,
    RD_MERGE
  } rd_kind_e;

  logic           load;
  logic           valid_q;
  mar_spad_addr_t addr_q;
  rd_kind_e       kind_q;
  logic           kind_push_ready;
  logic           kind_valid;
  rd_kind_e       rsp_kind;

  // one output register, so a stalled request never changes
  assign load        = !valid_q || rd_ready;
  assign lane_grant  = load && lane_req;
  assign merge_grant = load && merge_req && !lane_req;
  assign psum_grant  = load && psum_req && !lane_req && !merge_req;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= 1'b0;
    else if (load) valid_q <= lane_req || merge_req || psum_req;
  end

  always_ff @(posedge clk) begin
    if (lane_grant) begin
      addr_q <= lane_addr;
      kind_q <= RD_LANE;
    end else if (merge_grant) begin
      addr_q <= merge_addr;
      kind_q <= RD_MERGE;
    end else if (psum_grant) begin
      addr_q <= psum_addr;
      kind_q <= RD_PSUM;
    end
  end

  assign rd_valid     = valid_q;
  assign rd_req.we    = 1'b0;
  assign rd_req.addr  = addr_q;
  assign rd_req.wdata = '0;

  // owners of outstanding reads, in order
  mar_fifo #(
      .data_t(rd_kind_e),
      .DEPTH (KindDepth)
  ) u_kinds (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rd_valid && rd_ready),
      .push_ready(kind_push_ready),
      .push_data (kind_q),
      .pop_valid (kind_valid),
      .pop_ready (rd_rsp_valid),
      .pop_data  (rsp_kind),
      /* verilator lint_off PINCONNECTEMPTY */
      // only the head of the owner queue is needed
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign lane_rsp  = rd_rsp_valid && (rsp_kind == RD_LANE);
  assign merge_rsp = rd_rsp_valid && (rsp_kind == RD_MERGE);
  assign psum_rsp  = rd_rsp_valid && (rsp_kind == RD_PSUM);
  assign busy      = valid_q || kind_valid;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) rd_rsp_valid |-> kind_valid);
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid && rd_ready |-> kind_push_ready);
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {lane_grant, merge_grant, psum_grant}
  ));
`endif

endmodule
