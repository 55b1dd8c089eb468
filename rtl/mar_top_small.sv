module mar_top_small
  import mar_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  mar_axil_req_t s_axil_req,
    output mar_axil_rsp_t s_axil_rsp,

    output mar_axi_req_t m_axi_req,
    input  mar_axi_rsp_t m_axi_rsp,

    output logic irq,
    output logic irq_err,

    input  logic qreq_n,
    output logic qaccept_n,
    output logic qdeny,
    output logic qactive,

    output logic [QUADS-1:0] pwr_req,
    input  logic [QUADS-1:0] pwr_ack,

    output mar_trace_t trace
);

  mar_top #(
      .CFG(MAR_CFG_SMALL)
  ) u_top (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_axil_req(s_axil_req),
      .s_axil_rsp(s_axil_rsp),
      .m_axi_req (m_axi_req),
      .m_axi_rsp (m_axi_rsp),
      .irq       (irq),
      .irq_err   (irq_err),
      .qreq_n    (qreq_n),
      .qaccept_n (qaccept_n),
      .qdeny     (qdeny),
      .qactive   (qactive),
      .pwr_req   (pwr_req),
      .pwr_ack   (pwr_ack),
      .trace     (trace)
  );

endmodule
