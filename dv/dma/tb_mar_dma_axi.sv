module tb_mar_dma_axi
  import mar_pkg::*;
  import tb_mar_dma_pkg::*;
#(
    parameter int unsigned MAX_RD = 16,
    parameter int unsigned MAX_WR = 8
) (
    input  logic         clk,
    input  logic         rst_n,
    input  mar_axi_req_t req,
    output mar_axi_rsp_t rsp
);

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [ADDR_W-1:0]   addr;
    int unsigned         len;
    int unsigned         beat;
    longint unsigned     due;
    logic [1:0]          resp;
  } burst_t;

  // knobs, set by the testbench
  int unsigned lat_min = 1;
  int unsigned lat_max = 20;
  int unsigned long_pct = 10;
  int unsigned long_lat = 200;
  int unsigned ar_ready_pct = 80;
  int unsigned aw_ready_pct = 80;
  int unsigned w_ready_pct = 80;
  int unsigned r_valid_pct = 80;
  int unsigned b_valid_pct = 80;
  int unsigned switch_pct = 50;
  logic [ADDR_W-1:0] err_beat[$];

  // a failing store writes nothing with strobes once its error response has settled
  logic [ADDR_W-1:0] poison_lo = '1;
  logic [ADDR_W-1:0] poison_hi = '0;
  longint unsigned poison_since = 0;
  int unsigned poison_beats = 0;
  int unsigned poison_zero_beats = 0;
  logic [1:0] err_resp[$];
  // address of every error response sent: the beat for reads, the burst for writes
  logic [ADDR_W-1:0] err_sent_addr[$];

  // observation
  longint unsigned cycle = 0;
  int unsigned rd_out = 0;
  int unsigned wr_out = 0;
  int unsigned rd_out_max = 0;
  int unsigned wr_out_max = 0;
  int unsigned r_beats = 0;
  longint unsigned first_r = 0;
  longint unsigned last_r = 0;
  int unsigned errors_sent = 0;

  burst_t rd_q[$];
  burst_t aw_q[$];
  burst_t b_q[$];
  int cur_rd = -1;
  int cur_b = -1;

  function automatic int unsigned latency();
    if ($urandom_range(99) < long_pct) return long_lat;
    return $urandom_range(lat_max, lat_min);
  endfunction

  function automatic logic [1:0] beat_resp(logic [ADDR_W-1:0] addr);
    for (int i = 0; i < err_beat.size(); i++) begin
      if (err_beat[i] == {addr[ADDR_W-1:5], 5'b0}) return err_resp[i];
    end
    return AXI_RESP_OKAY;
  endfunction

  function automatic void check_ax(mar_axi_ax_t ax, string kind);
    if (ax.size != AXI_SIZE_32B || ax.burst != AXI_BURST_INCR || ax.cache != 4'b0011
        || ax.prot != 3'b000)
      $fatal(1, "%s attributes %p", kind, ax);
    if (ax.addr[4:0] != '0) $fatal(1, "%s address %h not beat aligned", kind, ax.addr);
    if (32'(ax.addr[11:0]) + 32 * (32'(ax.len) + 1) > 4096)
      $fatal(1, "%s crosses 4 KiB: addr %h len %0d", kind, ax.addr, ax.len);
    void'(mem_index(ax.addr));
    void'(mem_index(ax.addr + ADDR_W'(32 * (32'(ax.len) + 1) - 1)));
  endfunction

  // oldest burst of each id is the only one allowed to answer
  function automatic bit eligible(ref burst_t q[$], input int k);
    if (q[k].due > cycle) return 0;
    for (int j = 0; j < k; j++) begin
      if (q[j].id == q[k].id) return 0;
    end
    return 1;
  endfunction

  function automatic int pick(ref burst_t q[$]);
    int cand[$];
    for (int k = 0; k < q.size(); k++) begin
      if (eligible(q, k)) cand.push_back(k);
    end
    if (cand.size() == 0) return -1;
    return cand[$urandom_range(cand.size()-1)];
  endfunction

  function automatic mar_axi_r_t read_beat(int k);
    mar_axi_r_t beat;
    logic [ADDR_W-1:0] addr;
    addr = rd_q[k].addr + ADDR_W'(32 * rd_q[k].beat);
    beat.id = rd_q[k].id;
    beat.resp = beat_resp(addr);
    beat.last = (rd_q[k].beat == rd_q[k].len);
    for (int b = 0; b < 32; b++) begin
      beat.data[8*b+:8] = (beat.resp == AXI_RESP_OKAY) ? axi_mem[mem_index(addr)+b] : 8'hee;
    end
    return beat;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_q.delete();
      aw_q.delete();
      b_q.delete();
      cur_rd = -1;
      cur_b  = -1;
      rd_out = 0;
      wr_out = 0;
      rsp <= '0;
    end else begin
      cycle++;

      // address channels
      if (req.ar_valid && rsp.ar_ready) begin
        burst_t bu;
        check_ax(req.ar, "AR");
        bu.id   = req.ar.id;
        bu.addr = req.ar.addr;
        bu.len  = req.ar.len;
        bu.beat = 0;
        bu.due  = cycle + latency();
        bu.resp = AXI_RESP_OKAY;
        rd_q.push_back(bu);
        rd_out++;
        if (rd_out > MAX_RD) $fatal(1, "%0d reads outstanding", rd_out);
        if (rd_out > rd_out_max) rd_out_max = rd_out;
      end
      if (req.aw_valid && rsp.aw_ready) begin
        burst_t bu;
        check_ax(req.aw, "AW");
        bu.id   = req.aw.id;
        bu.addr = req.aw.addr;
        bu.len  = req.aw.len;
        bu.beat = 0;
        bu.due  = 0;
        bu.resp = AXI_RESP_OKAY;
        for (int i = 0; i <= int'(req.aw.len); i++) begin
          if (beat_resp(req.aw.addr + ADDR_W'(32 * i)) != AXI_RESP_OKAY)
            bu.resp = beat_resp(req.aw.addr + ADDR_W'(32 * i));
        end
        aw_q.push_back(bu);
        wr_out++;
        if (wr_out > MAX_WR) $fatal(1, "%0d writes outstanding", wr_out);
        if (wr_out > wr_out_max) wr_out_max = wr_out;
      end

      // write data in AW order, a failed burst leaves memory alone
      if (req.w_valid && rsp.w_ready) begin
        logic [ADDR_W-1:0] addr;
        if (aw_q.size() == 0) $fatal(1, "W beat without AW");
        addr = aw_q[0].addr + ADDR_W'(32 * aw_q[0].beat);
        if (req.w.last != (aw_q[0].beat == aw_q[0].len))
          $fatal(1, "W last %0d on beat %0d of len %0d", req.w.last, aw_q[0].beat, aw_q[0].len);
        // two beats may already sit in the master's W buffer when the error returns
        // and only as the first beats after the error
        if (poison_since != 0 && addr >= poison_lo && addr <= poison_hi) begin
          if (req.w.strb == '0) begin
            poison_zero_beats++;
          end else begin
            poison_beats++;
            if (poison_beats > 2 || poison_zero_beats > 0)
              $fatal(1, "W beat at %h carries strobes after its command failed", addr);
          end
        end
        if (aw_q[0].resp == AXI_RESP_OKAY) begin
          for (int b = 0; b < 32; b++) begin
            if (req.w.strb[b]) axi_mem[mem_index(addr)+b] = req.w.data[8*b+:8];
          end
        end
        aw_q[0].beat++;
        if (req.w.last) begin
          burst_t bu;
          bu = aw_q.pop_front();
          bu.due = cycle + latency();
          b_q.push_back(bu);
        end
      end

      // read data, interleaved across ids
      if (rsp.r_valid && req.r_ready) begin
        r_beats++;
        if (first_r == 0) first_r = cycle;
        last_r = cycle;
        if (rsp.r.resp != AXI_RESP_OKAY) begin
          errors_sent++;
          err_sent_addr.push_back(rd_q[cur_rd].addr + ADDR_W'(32 * rd_q[cur_rd].beat));
        end
        if (rd_q[cur_rd].beat == rd_q[cur_rd].len) begin
          rd_q.delete(cur_rd);
          rd_out--;
          cur_rd = -1;
        end else begin
          rd_q[cur_rd].beat++;
          if ($urandom_range(99) < switch_pct) cur_rd = -1;
        end
        rsp.r_valid <= 1'b0;
      end
      if (!rsp.r_valid || req.r_ready) begin
        if (cur_rd < 0) cur_rd = pick(rd_q);
        if (cur_rd >= 0 && $urandom_range(99) < r_valid_pct) begin
          rsp.r <= read_beat(cur_rd);
          rsp.r_valid <= 1'b1;
        end else begin
          rsp.r_valid <= 1'b0;
        end
      end

      // write responses
      if (rsp.b_valid && req.b_ready) begin
        if (b_q[cur_b].resp != AXI_RESP_OKAY) begin
          errors_sent++;
          err_sent_addr.push_back(b_q[cur_b].addr);
          if (poison_since == 0 && b_q[cur_b].addr >= poison_lo && b_q[cur_b].addr <= poison_hi)
            poison_since = cycle;
        end
        b_q.delete(cur_b);
        wr_out--;
        cur_b = -1;
        rsp.b_valid <= 1'b0;
      end
      if (!rsp.b_valid || req.b_ready) begin
        if (cur_b < 0) cur_b = pick(b_q);
        if (cur_b >= 0 && $urandom_range(99) < b_valid_pct) begin
          rsp.b.id <= b_q[cur_b].id;
          rsp.b.resp <= b_q[cur_b].resp;
          rsp.b_valid <= 1'b1;
        end else begin
          rsp.b_valid <= 1'b0;
        end
      end

      rsp.ar_ready <= ($urandom_range(99) < ar_ready_pct);
      rsp.aw_ready <= ($urandom_range(99) < aw_ready_pct);
      rsp.w_ready  <= (aw_q.size() > 0) && ($urandom_range(99) < w_ready_pct);
    end
  end

endmodule
