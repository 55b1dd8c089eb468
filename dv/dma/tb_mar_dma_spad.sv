module tb_mar_dma_spad
  import mar_pkg::*;
  import tb_mar_dma_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          wr_valid,
    output logic          wr_ready,
    input  mar_spad_req_t wr,
    input  logic          rd_valid,
    output logic          rd_ready,
    input  mar_spad_req_t rd,
    output logic          rsp_valid,
    output mar_spad_rsp_t rsp
);

  int unsigned wr_ready_pct = 80;
  int unsigned rd_ready_pct = 80;
  int unsigned writes = 0;
  longint unsigned cycle = 0;
  longint unsigned last_write = 0;

  logic [SPAD_RD_LAT-1:0] pipe_valid;
  logic [LINE_W-1:0] pipe_data[SPAD_RD_LAT];

  assign rsp_valid = pipe_valid[SPAD_RD_LAT-1];
  assign rsp.rdata = pipe_data[SPAD_RD_LAT-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid <= '0;
      wr_ready   <= 1'b0;
      rd_ready   <= 1'b0;
    end else begin
      cycle++;
      if (wr_valid && wr_ready) begin
        if (!wr.we) $fatal(1, "spad fill without write enable");
        spad_mem[wr.addr.half][wr.addr.line] = wr.wdata;
        writes++;
        last_write = cycle;
      end

      // read data appears exactly SPAD_RD_LAT cycles after acceptance
      pipe_valid[0] <= rd_valid && rd_ready;
      pipe_data[0]  <= spad_mem[rd.addr.half][rd.addr.line];
      for (int i = 1; i < SPAD_RD_LAT; i++) begin
        pipe_valid[i] <= pipe_valid[i-1];
        pipe_data[i]  <= pipe_data[i-1];
      end
      if (rd_valid && rd_ready && rd.we) $fatal(1, "spad store read with write enable");

      wr_ready <= ($urandom_range(99) < wr_ready_pct);
      rd_ready <= ($urandom_range(99) < rd_ready_pct);
    end
  end

endmodule
