// run for zero cycles to list every coverage point of the small build at a count
// of zero, including files that no unit test compiles
module mar_cov_points;

  // only the elaboration matters, so every output is left open
  /* verilator lint_off PINCONNECTEMPTY */
  mar_top_small u_top (
      .clk       (1'b0),
      .rst_n     (1'b0),
      .s_axil_req('0),
      .s_axil_rsp(),
      .m_axi_req (),
      .m_axi_rsp ('0),
      .irq       (),
      .irq_err   (),
      .qreq_n    (1'b1),
      .qaccept_n (),
      .qdeny     (),
      .qactive   (),
      .pwr_req   (),
      .pwr_ack   ('0),
      .trace     ()
  );

endmodule
