module mar_tb_axi_mem
  import mar_pkg::*;
  import mar_tb_pkg::*;
#(
    parameter type axi_req_t = mar_axi_req_t,
    parameter type axi_rsp_t = mar_axi_rsp_t
) (
    input  logic     clk,
    input  logic     rst_n,
    input  axi_req_t req,
    output axi_rsp_t rsp
);

  localparam int unsigned MaxReads = 16;
  localparam int unsigned MaxWrites = 8;
  localparam int unsigned PageBytes = 4096;

  // settings
  int unsigned                      read_latency = 1;
  int unsigned                      write_latency = 1;
  // upper ends of a latency drawn per burst, unused while at or below the fixed value
  int unsigned                      read_latency_max = 0;
  int unsigned                      write_latency_max = 0;
  int unsigned                      backpressure = 0;
  bit                               reorder = 0;
  bit                               interleave = 0;
  error_range_t                     errors            [     $];

  // storage
  logic            [    LINE_W-1:0] mem               [addr_t];
  logic            [LINE_BYTES-1:0] written           [addr_t];

  burst_t                           reads             [     $];
  burst_t                           writes            [     $];
  burst_t                           responses         [     $];
  mar_axi_w_t                       wbeats            [     $];
  write_event_t                     events            [     $];
  read_event_t                      read_events       [     $];
  longint unsigned                  cycle = 0;
  int                               read_current;
  int                               failures;
  longint unsigned                  read_beats;
  longint unsigned                  write_beats;

  function automatic logic [LINE_W-1:0] line_read(addr_t line);
    return mem.exists(line) ? mem[line] : '0;
  endfunction

  function automatic void write32(addr_t addr, logic [31:0] data);
    logic [LINE_W-1:0] line;
    for (int i = 0; i < 4; i++) begin
      line = line_read((addr + i) >> 5);
      line[8*((addr+i)%LINE_BYTES)+:8] = data[8*i+:8];
      mem[(addr+i)>>5] = line;
    end
  endfunction

  function automatic void clear_written();
    written.delete();
  endfunction

  function automatic logic [1:0] error_resp(addr_t lo, addr_t hi, bit is_read);
    foreach (errors[i]) begin
      if ((is_read ? errors[i].on_read : errors[i].on_write) && lo < errors[i].hi && errors[i].lo < hi) begin
        return errors[i].resp;
      end
    end
    return AXI_RESP_OKAY;
  endfunction

  function automatic int unsigned draw_latency(int unsigned low, int unsigned high);
    return high > low ? $urandom_range(high, low) : low;
  endfunction

  function automatic bit stalled();
    return backpressure != 0 && $urandom_range(99) < backpressure;
  endfunction

  function automatic void fail(string text);
    failures++;
    $display("%%Error: axi memory cycle=%0d %s", cycle, text);
  endfunction

  function automatic void check_ax(mar_axi_ax_t ax, string channel);
    addr_t first = addr_t'(ax.addr);
    addr_t last = ((first >> 5) << 5) + 32 * (addr_t'(ax.len) + 1) - 1;
    if ((first >> 12) != (last >> 12)) begin
      fail($sformatf("%s burst at %h len %0d crosses 4 KiB", channel, ax.addr, ax.len));
    end
    if (ax.cache != 4'b0011 || ax.prot != 3'b000) begin
      fail($sformatf("%s cache %b prot %b", channel, ax.cache, ax.prot));
    end
  endfunction

  // index of the burst that may send next: the oldest of each ID only
  function automatic int pick(ref burst_t queue[$], input bit any_order);
    int candidates[$];
    bit seen[int unsigned];
    foreach (queue[i]) begin
      if (!seen.exists(int'(queue[i].id))) begin
        seen[int'(queue[i].id)] = 1;
        if (queue[i].due <= cycle) candidates.push_back(i);
      end
      if (!any_order) break;
    end
    if (candidates.size() == 0) return -1;
    return any_order ? candidates[$urandom_range(candidates.size()-1)] : candidates[0];
  endfunction

  function automatic void reset_state();
    reads.delete();
    writes.delete();
    responses.delete();
    wbeats.delete();
    events.delete();
    read_events.delete();
    read_current = -1;
  endfunction

  // write beats are matched to AWs in AW order, and may arrive first
  function automatic void drain_wbeats();
    while (writes.size() != 0 && wbeats.size() != 0) begin
      mar_axi_w_t beat = wbeats.pop_front();
      addr_t line = (writes[0].addr >> 5) + writes[0].beat;
      if (writes[0].beat == 0) begin
        for (int b = 0; b < int'(writes[0].addr % LINE_BYTES); b++) begin
          if (beat.strb[b]) fail($sformatf("strobe below start address %h", writes[0].addr));
        end
      end
      if (beat.last != (writes[0].beat == writes[0].len)) begin
        fail($sformatf(
             "wlast %0d on beat %0d of len %0d at %h",
             beat.last,
             writes[0].beat,
             writes[0].len,
             writes[0].addr
             ));
      end
      if (beat.strb != '0) begin
        written[line] = (written.exists(line) ? written[line] : '0) | beat.strb;
      end
      if (writes[0].resp == AXI_RESP_OKAY && beat.strb != '0) begin
        logic [LINE_W-1:0] data = line_read(line);
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (beat.strb[b]) data[8*b+:8] = beat.data[8*b+:8];
        end
        mem[line] = data;
      end
      write_beats++;
      writes[0].beat++;
      if (writes[0].beat > writes[0].len) begin
        burst_t done = writes.pop_front();
        done.due = cycle + draw_latency(write_latency, write_latency_max);
        responses.push_back(done);
      end
    end
  endfunction

  // free-running cycle count, read before its update by every process at an edge
  always @(posedge clk) cycle <= cycle + 1;

  // from random initial state an internal reset can start low and give no edge, so async-reset flops
  // clear only at the first clock edge, and outputs are checked in reset from the second edge on
  int reset_edges = 0;
  always @(posedge clk) reset_edges <= rst_n ? 0 : reset_edges + 1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_state();
      rsp <= '0;
    end else begin
      // retire first, so that an ID or slot freed at this edge may be reused at it
      if (rsp.r_valid && req.r_ready) begin
        read_events.push_back('{cycle: cycle, line: (reads[read_current].addr >> 5) + reads[read_current].beat});
        read_beats++;
        reads[read_current].beat++;
        if (reads[read_current].beat > reads[read_current].len) begin
          reads.delete(read_current);
          read_current = -1;
        end
      end

      if (rsp.b_valid && req.b_ready) begin
        int index;
        write_event_t event_b;
        index = -1;
        foreach (responses[i]) begin
          if (index < 0 && responses[i].id == rsp.b.id) index = i;
        end
        event_b.is_aw = 1'b0;
        event_b.cycle = cycle;
        event_b.id = responses[index].id;
        event_b.addr = responses[index].addr;
        event_b.len = responses[index].len;
        event_b.resp = responses[index].resp;
        events.push_back(event_b);
        responses.delete(index);
      end

      // read address
      if (req.ar_valid && rsp.ar_ready) begin
        burst_t burst;
        check_ax(req.ar, "read");
        // one ID carries a second read only for the far half of a line split at 4 KiB
        foreach (reads[i]) begin
          if (reads[i].id == req.ar.id
              && !(reads[i].len == 0 && req.ar.len == 0 && req.ar.addr[11:0] == 12'h000))
            fail($sformatf("read ID %0d reused while outstanding", req.ar.id));
        end
        if (reads.size() >= MaxReads) fail("more than 16 reads outstanding");
        burst.id   = req.ar.id;
        burst.addr = addr_t'(req.ar.addr);
        burst.len  = int'(req.ar.len);
        burst.beat = 0;
        burst.due  = cycle + draw_latency(read_latency, read_latency_max);
        burst.resp = error_resp(burst.addr, ((burst.addr >> 5) + burst.len + 1) << 5, 1'b1);
        reads.push_back(burst);
      end

      // write address
      if (req.aw_valid && rsp.aw_ready) begin
        burst_t burst;
        write_event_t event_aw;
        check_ax(req.aw, "write");
        if (writes.size() + responses.size() >= MaxWrites) fail("more than 8 writes outstanding");
        burst.id   = req.aw.id;
        burst.addr = addr_t'(req.aw.addr);
        burst.len  = int'(req.aw.len);
        burst.beat = 0;
        burst.due  = 0;
        burst.resp = error_resp(burst.addr, ((burst.addr >> 5) + burst.len + 1) << 5, 1'b0);
        writes.push_back(burst);
        event_aw.is_aw = 1'b1;
        event_aw.cycle = cycle;
        event_aw.id = burst.id;
        event_aw.addr = burst.addr;
        event_aw.len = burst.len;
        event_aw.resp = burst.resp;
        events.push_back(event_aw);
      end

      // write data
      if (req.w_valid && rsp.w_ready) wbeats.push_back(req.w);
      drain_wbeats();

      // next read beat
      if (!(rsp.r_valid && !req.r_ready)) begin
        mar_axi_r_t beat;
        int index;
        index = (read_current >= 0 && !interleave) ? read_current :
            pick(reads, reorder || interleave);
        if (index >= 0 && !stalled()) begin
          read_current = index;
          beat.id = reads[index].id;
          beat.data = line_read((reads[index].addr >> 5) + reads[index].beat);
          beat.resp = reads[index].resp;
          beat.last = reads[index].beat == reads[index].len;
          rsp.r <= beat;
          rsp.r_valid <= 1'b1;
        end else begin
          if (!interleave && index < 0) read_current = -1;
          rsp.r_valid <= 1'b0;
        end
      end

      // next write response
      if (!(rsp.b_valid && !req.b_ready)) begin
        int index;
        index = pick(responses, reorder);
        if (index >= 0 && !stalled()) begin
          mar_axi_b_t b;
          b.id   = responses[index].id;
          b.resp = responses[index].resp;
          rsp.b <= b;
          rsp.b_valid <= 1'b1;
        end else begin
          rsp.b_valid <= 1'b0;
        end
      end

      rsp.ar_ready <= !stalled();
      rsp.aw_ready <= !stalled();
      rsp.w_ready  <= wbeats.size() < 64 && !stalled();
    end
  end

`ifndef SYNTHESIS
  // master channel rules
  property p_stable_ax(logic valid, logic ready, mar_axi_ax_t ax);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        ax
    );
  endproperty

  assert property (p_stable_ax(req.ar_valid, rsp.ar_ready, req.ar))
  else fail("ar changed while stalled");
  assert property (p_stable_ax(req.aw_valid, rsp.aw_ready, req.aw))
  else fail("aw changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) req.w_valid && !rsp.w_ready |=> req.w_valid && $stable(
      req.w
  ))
  else fail("w changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) req.ar_valid |-> req.ar.size == AXI_SIZE_32B && req.ar.burst ==
      AXI_BURST_INCR)
  else fail("read burst not INCR of 32-byte beats");
  assert property (@(posedge clk) disable iff (!rst_n) req.aw_valid |-> req.aw.size == AXI_SIZE_32B && req.aw.burst ==
      AXI_BURST_INCR)
  else fail("write burst not INCR of 32-byte beats");
  assert property (@(posedge clk) !rst_n && reset_edges != 0 |-> !req.ar_valid && !req.aw_valid && !req.w_valid)
  else fail("master valid during reset");
`endif

endmodule
