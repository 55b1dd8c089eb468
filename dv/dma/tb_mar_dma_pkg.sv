package tb_mar_dma_pkg;
  import mar_pkg::*;

  localparam logic [ADDR_W-1:0] Base = 40'h0f_fff0_0000;
  localparam int unsigned MemBytes = 1 << 21;
  localparam int unsigned SpadLines = 1 << SPAD_LINE_W;
  localparam int unsigned PortHi = 0;
  localparam int unsigned PortLo = 1;

  // memory behind the AXI slave and the scratchpad lines
  logic [7:0] axi_mem[MemBytes];
  logic [LINE_W-1:0] spad_mem[2][SpadLines];

  typedef enum int {
    ERR_NONE,
    ERR_YES,
    ERR_ANY
  } err_e;

  typedef struct {
    bit                live;
    bit                accepted;
    mar_dma_cmd_t      cmd;
    err_e              err;
    logic [ADDR_W-1:0] err_beat;
    int unsigned       beats;
    logic [LINE_W-1:0] desc[DESC_BEATS];
    bit                watch;
    bit                on_bus;
    longint unsigned   bus_cycle;
    bit                abortable;
    longint unsigned   abort_cycle;
    // a cancel met the command: taken at the port and discarded, or accepted with its burst
    // handed over (issued) or not
    bit                cancel;
    bit                discarded;
    bit                issued;
  } expect_t;

  // outcome of a command that an abort may have cancelled
  typedef struct {
    mar_dma_cmd_t    cmd;
    bit              error;
    bit              on_bus;
    longint unsigned bus_cycle;
    longint unsigned abort_cycle;
    bit              cancel;
    bit              issued;
  } abort_outcome_t;

  function automatic int unsigned mem_index(logic [ADDR_W-1:0] addr);
    logic [ADDR_W-1:0] offset;
    offset = addr - Base;
    if (offset >= ADDR_W'(MemBytes)) $fatal(1, "address %h outside the memory window", addr);
    return int'(offset);
  endfunction

  // byte-level expectation of memory and spad, and the open commands of both ports
  class scoreboard;
    logic [7:0] exp_mem[MemBytes];
    logic [7:0] old_mem[MemBytes];
    bit mem_either[MemBytes];
    logic [LINE_W-1:0] exp_spad[2][SpadLines];
    logic [LINE_W-1:0] old_spad[2][SpadLines];
    bit spad_either[2][SpadLines];
    expect_t expect_q[2][256];
    mar_dma_cmd_t drive_q[2][$];
    mar_dma_cmd_t urgent_q[$];
    logic [7:0] tag_next[2];
    int unsigned live;
    int unsigned done_total;
    int unsigned errors_seen;
    int unsigned ext_ptr;
    int unsigned spad_ptr[2];
    logic [ADDR_W-1:0] err_addr;
    logic [CTX_ID_W-1:0] watch_ctx;
    bit watching;
    abort_outcome_t outcomes[$];
    int unsigned cancelled_total;
    int unsigned kept_total;
    int unsigned kept_on_bus_total;
    int unsigned discarded_total;
    // sequencer instance put in the tag of every command issued
    int unsigned issue_inst;

    function new();
      live = 0;
      done_total = 0;
      errors_seen = 0;
      tag_next[0] = '0;
      tag_next[1] = '0;
      err_addr = '1;
      watching = 0;
      watch_ctx = '0;
      cancelled_total = 0;
      kept_total = 0;
      kept_on_bus_total = 0;
      discarded_total = 0;
      issue_inst = 0;
      for (int i = 0; i < int'(MemBytes); i++) begin
        axi_mem[i] = 8'($urandom());
      end
      for (int h = 0; h < 2; h++) begin
        for (int l = 0; l < int'(SpadLines); l++) begin
          for (int w = 0; w < LINE_W / 32; w++) spad_mem[h][l][32*w+:32] = $urandom();
        end
      end
      resync();
    endfunction

    // take the memories as they are
    function void resync();
      for (int i = 0; i < int'(MemBytes); i++) begin
        exp_mem[i] = axi_mem[i];
        mem_either[i] = 0;
      end
      for (int h = 0; h < 2; h++) begin
        for (int l = 0; l < int'(SpadLines); l++) begin
          exp_spad[h][l] = spad_mem[h][l];
          spad_either[h][l] = 0;
        end
      end
    endfunction

    function void forget();
      urgent_q.delete();
      for (int p = 0; p < 2; p++) begin
        drive_q[p].delete();
        for (int t = 0; t < 256; t++) begin
          expect_q[p][t].live = 0;
          expect_q[p][t].discarded = 0;
        end
      end
      live = 0;
    endfunction

    function logic [ADDR_W-1:0] row_addr(mar_dma_cmd_t c, int r);
      return c.ext_addr + ADDR_W'(longint'(r) * longint'(c.ext_stride));
    endfunction

    // AR bursts of a load: a new burst at every page, and two one-beat bursts for a line whose
    // bytes straddle a page boundary
    function int unsigned burst_count(mar_dma_cmd_t c);
      int unsigned count;
      count = 0;
      for (int r = 0; r < int'(c.rows); r++) begin
        logic [ ADDR_W-1:0] row_first;
        logic [ ADDR_W-1:0] row_last;
        bit                 open;
        logic [ADDR_W-13:0] page;
        row_first = row_addr(c, r);
        row_last = row_first + ADDR_W'(c.row_bytes) - 1;
        open = 0;
        page = '0;
        for (int l = 0; l < (int'(c.row_bytes) + 31) / 32; l++) begin
          logic [ADDR_W-1:0] first;
          logic [ADDR_W-1:0] last;
          first = row_first + ADDR_W'(32 * l);
          last  = (first + 31 < row_last) ? first + 31 : row_last;
          if (first[ADDR_W-1:12] != last[ADDR_W-1:12]) begin
            count += 2;
            open = 0;
          end else if (!open || first[ADDR_W-1:12] != page) begin
            count++;
            open = 1;
            page = first[ADDR_W-1:12];
          end
        end
      end
      return count;
    endfunction

    // the open low-port command that a burst reads for, or -1
    function int owner(mar_axi_ax_t ax);
      logic [ADDR_W-1:0] first;
      logic [ADDR_W-1:0] last;
      first = ax.addr;
      last  = ax.addr + ADDR_W'(32 * (int'(ax.len) + 1) - 1);
      for (int t = 0; t < 256; t++) begin
        expect_t e;
        e = expect_q[PortLo][t];
        if (!e.live || !e.accepted || e.cmd.op != DMA_LOAD) continue;
        for (int r = 0; r < int'(e.cmd.rows); r++) begin
          logic [ADDR_W-1:0] row_first;
          row_first = row_addr(e.cmd, r);
          if (row_first <= last && row_first + ADDR_W'(e.cmd.row_bytes) - 1 >= first) return t;
        end
      end
      return -1;
    endfunction

    function int unsigned spad_line(mar_dma_cmd_t c, int r, int l);
      return (int'(c.spad_addr.line) + r * int'(c.spad_stride) + l) % SpadLines;
    endfunction

    function bit hits_error(mar_dma_cmd_t c, logic [ADDR_W-1:0] beat);
      int unsigned rows;
      int unsigned bytes;
      rows  = (c.op == DMA_LOAD || c.op == DMA_STORE) ? c.rows : 1;
      bytes = (c.op == DMA_DESC) ? DESC_BYTES : (c.op == DMA_RECORD) ? RECORD_BYTES : c.row_bytes;
      if (bytes == 0) return 0;
      for (int r = 0; r < int'(rows); r++) begin
        logic [ADDR_W-1:0] first;
        logic [ADDR_W-1:0] last;
        first = row_addr(c, r);
        last  = first + ADDR_W'(bytes - 1);
        if (first <= beat + 31 && last >= beat) return 1;
      end
      return 0;
    endfunction

    // a line read after the failing beat in the same burst is never written
    function bit after_error(mar_dma_cmd_t c, int r, int l, err_e err);
      logic [ADDR_W-1:0] first;
      logic [ADDR_W-1:0] last;
      logic [ADDR_W-1:0] row_end;
      if (err != ERR_YES || err_addr == '1) return 0;
      row_end = row_addr(c, r) + ADDR_W'(c.row_bytes) - 1;
      if (row_addr(c, r) > err_addr + 31 || row_end < err_addr) return 0;
      first = row_addr(c, r) + ADDR_W'(32 * l);
      last  = (first + 31 < row_end) ? first + 31 : row_end;
      return last >= err_addr && first[ADDR_W-1:12] == err_addr[ADDR_W-1:12]
          && last[ADDR_W-1:12] == err_addr[ADDR_W-1:12];
    endfunction

    function void model(mar_dma_cmd_t c, int port, err_e err);
      bit maybe;
      maybe = (err != ERR_NONE);
      case (c.op)
        DMA_LOAD: begin
          for (int r = 0; r < int'(c.rows); r++) begin
            int unsigned lines;
            lines = (int'(c.row_bytes) + 31) / 32;
            for (int l = 0; l < int'(lines); l++) begin
              logic [LINE_W-1:0] value;
              int unsigned line;
              value = '0;
              for (int b = 0; b < 32; b++) begin
                if (32 * l + b < int'(c.row_bytes))
                  value[8*b+:8] = exp_mem[mem_index(row_addr(c, r)+ADDR_W'(32*l+b))];
              end
              line = spad_line(c, r, l);
              if (!after_error(c, r, l, err)) begin
                old_spad[c.spad_addr.half][line] = exp_spad[c.spad_addr.half][line];
                spad_either[c.spad_addr.half][line] = maybe;
                exp_spad[c.spad_addr.half][line] = value;
              end
            end
          end
        end
        DMA_STORE: begin
          for (int r = 0; r < int'(c.rows); r++) begin
            for (int b = 0; b < int'(c.row_bytes); b++) begin
              int unsigned i;
              logic [LINE_W-1:0] src;
              i = mem_index(row_addr(c, r) + ADDR_W'(b));
              src = exp_spad[c.spad_addr.half][spad_line(c, r, b/32)];
              old_mem[i] = exp_mem[i];
              mem_either[i] = maybe;
              exp_mem[i] = src[8*(b%32)+:8];
            end
          end
        end
        DMA_DESC: begin
          for (int k = 0; k < int'(DESC_BEATS); k++) begin
            for (int b = 0; b < 32; b++) begin
              expect_q[port][c.tag[7:0]].desc[k][8*b+:8] =
                  exp_mem[mem_index(c.ext_addr+ADDR_W'(32*k+b))];
            end
          end
        end
        default: begin
          for (int b = 0; b < int'(RECORD_BYTES); b++) begin
            int unsigned i;
            i = mem_index(c.ext_addr + ADDR_W'(b));
            old_mem[i] = exp_mem[i];
            mem_either[i] = maybe;
            exp_mem[i] = c.imm[8*b+:8];
          end
        end
      endcase
    endfunction

    // an error is expected when the command touches the marked beat
    function void issue(int port, mar_dma_cmd_t c, err_e err = ERR_NONE);
      while (expect_q[port][tag_next[port]].live || expect_q[port][tag_next[port]].discarded)
        tag_next[port]++;
      c.tag = TAG_W'(tag_next[port]) | (TAG_W'(issue_inst) << SEQ_INST_LSB);
      tag_next[port]++;
      if (err == ERR_NONE && err_addr != '1 && hits_error(c, err_addr)) err = ERR_YES;
      expect_q[port][c.tag[7:0]].live = 1;
      expect_q[port][c.tag[7:0]].accepted = 0;
      expect_q[port][c.tag[7:0]].cmd = c;
      expect_q[port][c.tag[7:0]].err = err;
      expect_q[port][c.tag[7:0]].err_beat = (err == ERR_YES) ? err_addr : '1;
      expect_q[port][c.tag[7:0]].beats = 0;
      expect_q[port][c.tag[7:0]].watch = watching && port == int'(PortLo) && c.ctx == watch_ctx;
      expect_q[port][c.tag[7:0]].on_bus = 0;
      expect_q[port][c.tag[7:0]].bus_cycle = 0;
      expect_q[port][c.tag[7:0]].abortable = 0;
      expect_q[port][c.tag[7:0]].abort_cycle = 0;
      expect_q[port][c.tag[7:0]].cancel = 0;
      expect_q[port][c.tag[7:0]].discarded = 0;
      expect_q[port][c.tag[7:0]].issued = 0;
      if (expect_q[port][c.tag[7:0]].watch) err = ERR_ANY;
      expect_q[port][c.tag[7:0]].err = err;
      model(c, port, err);
      if (c.urgent) urgent_q.push_back(c);
      else drive_q[port].push_back(c);
      live++;
    endfunction

    function void accepted(int port, logic [TAG_W-1:0] tag);
      expect_q[port][tag[7:0]].accepted = 1;
    endfunction

    function void done(int port, mar_dma_done_t d);
      expect_t e;
      e = expect_q[port][d.tag[7:0]];
      if (e.discarded) $fatal(1, "port %0d done for tag %0d that was discarded", port, d.tag);
      if (!e.live) $fatal(1, "port %0d done for tag %0d that is not open", port, d.tag);
      if (e.err == ERR_NONE && d.error)
        $fatal(1, "port %0d tag %0d %s reported an error", port, d.tag, e.cmd.op.name());
      if (e.err == ERR_YES && !d.error)
        $fatal(1, "port %0d tag %0d %s missed its error", port, d.tag, e.cmd.op.name());
      if (e.cmd.op == DMA_DESC && !d.error && e.beats != DESC_BEATS)
        $fatal(1, "descriptor tag %0d done after %0d beats", d.tag, e.beats);
      if (e.watch && d.error && !e.abortable)
        $fatal(1, "port %0d tag %0d %s failed without an abort", port, d.tag, e.cmd.op.name());
      if (e.abortable) begin
        abort_outcome_t o;
        o.cmd = e.cmd;
        o.error = d.error;
        o.on_bus = e.on_bus;
        o.bus_cycle = e.bus_cycle;
        o.abort_cycle = e.abort_cycle;
        o.cancel = e.cancel;
        o.issued = e.issued;
        outcomes.push_back(o);
      end
      if (d.error && !e.abortable) errors_seen++;
      expect_q[port][d.tag[7:0]].live = 0;
      live--;
      done_total++;
    endfunction

    function void desc_beat(mar_desc_beat_t beat);
      expect_t e;
      e = expect_q[PortHi][beat.tag[7:0]];
      if (!e.live || e.cmd.op != DMA_DESC)
        $fatal(1, "descriptor beat for tag %0d that is not an open fetch", beat.tag);
      if (32'(beat.beat) != e.beats)
        $fatal(1, "descriptor tag %0d beat %0d, expected %0d", beat.tag, beat.beat, e.beats);
      if (e.cmd.ext_addr + ADDR_W'(32 * beat.beat) >= e.err_beat)
        $fatal(1, "descriptor tag %0d beat %0d delivered after its error", beat.tag, beat.beat);
      if (beat.data != e.desc[beat.beat])
        $fatal(1, "descriptor tag %0d beat %0d data mismatch", beat.tag, beat.beat);
      expect_q[PortHi][beat.tag[7:0]].beats++;
    endfunction

    // an abort may cancel every open low-port command of ctx, and the outcome is checked once
    // the command is done
    function void abort(logic [CTX_ID_W-1:0] ctx, longint unsigned cycle);
      for (int t = 0; t < 256; t++) begin
        if (expect_q[PortLo][t].live && expect_q[PortLo][t].accepted
            && expect_q[PortLo][t].cmd.ctx == ctx) begin
          expect_q[PortLo][t].abortable   = 1;
          expect_q[PortLo][t].abort_cycle = cycle;
        end
      end
    endfunction

    // A cancel of inst marks its accepted low-port commands, each with whether it had handed a
    // burst to an address queue by the cancel cycle, which the caller sets.
    function void cancel(int unsigned inst, longint unsigned cycle);
      for (int t = 0; t < 256; t++) begin
        if (expect_q[PortLo][t].live && expect_q[PortLo][t].accepted
            && int'(expect_q[PortLo][t].cmd.tag[SEQ_INST_LSB+:SEQ_INST_W]) == int'(inst)) begin
          expect_q[PortLo][t].abortable   = 1;
          expect_q[PortLo][t].abort_cycle = cycle;
          expect_q[PortLo][t].cancel      = 1;
        end
      end
    endfunction

    // a low-port command taken while its instance is cancelled is discarded: it never reaches
    // the bus, changes nothing and reports no done
    function void discard(logic [TAG_W-1:0] tag, longint unsigned cycle);
      abort_outcome_t o;
      expect_t e;
      e = expect_q[PortLo][tag[7:0]];
      if (!e.live || e.accepted) $fatal(1, "discard of tag %0d that is not waiting", tag);
      o.cmd = e.cmd;
      o.error = 1;
      o.on_bus = 0;
      o.bus_cycle = 0;
      o.abort_cycle = cycle;
      o.cancel = 1;
      o.issued = 0;
      outcomes.push_back(o);
      expect_q[PortLo][tag[7:0]].live = 0;
      expect_q[PortLo][tag[7:0]].discarded = 1;
      live--;
      discarded_total++;
    endfunction

    // discarded tags may be used again once their round is checked
    function void settle();
      for (int t = 0; t < 256; t++) expect_q[PortLo][t].discarded = 0;
    endfunction

    // the first cycle a burst of each watched command is presented on AR or AW
    function void bus(mar_axi_ax_t ax, longint unsigned cycle);
      logic [ADDR_W-1:0] first;
      logic [ADDR_W-1:0] last;
      first = ax.addr;
      last  = ax.addr + ADDR_W'(32 * (int'(ax.len) + 1) - 1);
      for (int t = 0; t < 256; t++) begin
        expect_t e;
        e = expect_q[PortLo][t];
        if (!e.live || !e.accepted || !e.watch || e.on_bus) continue;
        for (int r = 0; r < int'(e.cmd.rows); r++) begin
          logic [ADDR_W-1:0] row_first;
          logic [ADDR_W-1:0] row_last;
          row_first = row_addr(e.cmd, r);
          row_last  = row_first + ADDR_W'(e.cmd.row_bytes) - 1;
          if (row_first <= last && row_last >= first) begin
            expect_q[PortLo][t].on_bus = 1;
            expect_q[PortLo][t].bus_cycle = cycle;
            break;
          end
        end
      end
    endfunction

    // a cancelled command never reached the bus and changed nothing, any other completed in
    // full, and a command on the bus by the abort cycle was not cancelled
    function void check_abort(string name);
      foreach (outcomes[n]) begin
        abort_outcome_t o;
        mar_dma_cmd_t c;
        int unsigned bad;
        o   = outcomes[n];
        c   = o.cmd;
        bad = 0;
        if (o.error && o.on_bus)
          $fatal(
              1,
              "%s: %s at %h cancelled after its burst at cycle %0d",
              name,
              c.op.name(),
              c.ext_addr,
              o.bus_cycle
          );
        if (o.cancel && !o.error && !o.issued)
          $fatal(
              1,
              "%s: %s at %h kept by a cancel without a burst handed over by then",
              name,
              c.op.name(),
              c.ext_addr
          );
        if (o.error) cancelled_total++;
        else kept_total++;
        if (!o.error && o.on_bus && o.bus_cycle <= o.abort_cycle) kept_on_bus_total++;
        for (int r = 0; r < int'(c.rows); r++) begin
          if (c.op == DMA_LOAD) begin
            for (int l = 0; l < (int'(c.row_bytes) + 31) / 32; l++) begin
              int unsigned line;
              logic [LINE_W-1:0] want;
              line = spad_line(c, r, l);
              want = o.error ? old_spad[c.spad_addr.half][line] : exp_spad[c.spad_addr.half][line];
              if (spad_mem[c.spad_addr.half][line] !== want) bad++;
            end
          end else begin
            for (int b = 0; b < int'(c.row_bytes); b++) begin
              int unsigned i;
              i = mem_index(row_addr(c, r) + ADDR_W'(b));
              if (axi_mem[i] !== (o.error ? old_mem[i] : exp_mem[i])) bad++;
            end
          end
        end
        if (bad != 0)
          $fatal(
              1,
              "%s: %s at %h %s with %0d wrong lines or bytes",
              name,
              c.op.name(),
              c.ext_addr,
              o.error ? "cancelled" : "completed",
              bad
          );
      end
      outcomes.delete();
    endfunction

    function void check(string name);
      int unsigned bad;
      bad = 0;
      for (int i = 0; i < int'(MemBytes); i++) begin
        logic [7:0] act;
        act = axi_mem[i];
        if (act !== exp_mem[i] && !(mem_either[i] && act === old_mem[i])) begin
          if (bad < 8)
            $display("%s: memory %h is %h, expected %h", name, Base + ADDR_W'(i), act, exp_mem[i]);
          bad++;
        end
      end
      for (int h = 0; h < 2; h++) begin
        for (int l = 0; l < int'(SpadLines); l++) begin
          logic [LINE_W-1:0] act;
          act = spad_mem[h][l];
          if (act !== exp_spad[h][l] && !(spad_either[h][l] && act === old_spad[h][l])) begin
            if (bad < 8)
              $display("%s: spad %0d:%0d is %h, expected %h", name, h, l, act, exp_spad[h][l]);
            bad++;
          end
        end
      end
      if (bad != 0) $fatal(1, "%s: %0d mismatches", name, bad);
      resync();
      $display("%s: ok, %0d commands done, %0d with error", name, done_total, errors_seen);
    endfunction

    // address allocation keeps the commands of one phase apart
    function void new_phase(int unsigned ext_start = 0);
      ext_ptr = ext_start;
      spad_ptr[0] = 0;
      spad_ptr[1] = 0;
      err_addr = '1;
    endfunction

    function logic [ADDR_W-1:0] take_ext(int unsigned bytes, int unsigned align);
      int unsigned start;
      start = ext_ptr + $urandom_range(96);
      start = (start + align - 1) / align * align;
      if (start + bytes + 64 > MemBytes) $fatal(1, "test memory exhausted");
      ext_ptr = start + bytes;
      return Base + ADDR_W'(start);
    endfunction

    function int unsigned take_spad(int half, int unsigned lines);
      int unsigned start;
      start = spad_ptr[half] + $urandom_range(3);
      if (start + lines > SpadLines) $fatal(1, "test spad exhausted");
      spad_ptr[half] = start + lines;
      return start;
    endfunction

    function mar_dma_cmd_t make_2d(mar_dma_op_e op, int unsigned rows, int unsigned bytes,
                                   int unsigned stride, int unsigned offset,
                                   int unsigned extra_lines);
      mar_dma_cmd_t c;
      int unsigned  lines;
      c = '0;
      c.op = op;
      c.ctx = CTX_ID_W'($urandom_range(3));
      c.rows = DIM_W'(rows);
      c.row_bytes = DIM_W'(bytes);
      c.ext_stride = stride;
      c.ext_addr = take_ext((rows - 1) * stride + bytes + offset, 4096) + ADDR_W'(offset);
      lines = (bytes + 31) / 32;
      c.spad_stride = SPAD_LINE_W'(lines + extra_lines);
      c.spad_addr.half = 1'($urandom_range(1));
      c.spad_addr.line = SPAD_LINE_W'(take_spad(c.spad_addr.half, rows * (lines + extra_lines)));
      return c;
    endfunction

    function mar_dma_cmd_t make_random_2d(mar_dma_op_e op);
      int unsigned rows;
      int unsigned bytes;
      int unsigned pick;
      pick = $urandom_range(99);
      rows = $urandom_range(6, 1);
      if (pick < 30) bytes = $urandom_range(40, 1);
      else if (pick < 70) bytes = $urandom_range(400, 1);
      else if (pick < 92) bytes = $urandom_range(1100, 900);
      else begin
        bytes = $urandom_range(9000, 4000);
        rows  = $urandom_range(2, 1);
      end
      return make_2d(
          op, rows, bytes, bytes + $urandom_range(70), $urandom_range(4095), $urandom_range(2)
      );
    endfunction

    function mar_dma_cmd_t make_desc();
      mar_dma_cmd_t c;
      c = '0;
      c.op = DMA_DESC;
      c.ctx = CTX_ID_W'($urandom_range(3));
      c.ext_addr = take_ext(DESC_BYTES, DESC_BYTES);
      return c;
    endfunction

    function mar_dma_cmd_t make_record();
      mar_dma_cmd_t c;
      c = '0;
      c.op = DMA_RECORD;
      c.ctx = CTX_ID_W'($urandom_range(3));
      c.ext_addr = take_ext(RECORD_BYTES, RECORD_BYTES);
      c.imm = {$urandom(), $urandom()};
      return c;
    endfunction

    function void random_mix(int unsigned count);
      for (int n = 0; n < int'(count); n++) begin
        int unsigned pick;
        pick = $urandom_range(99);
        if (pick < 45) issue(PortLo, make_random_2d(DMA_LOAD));
        else if (pick < 80) issue(PortLo, make_random_2d(DMA_STORE));
        else if (pick < 90) issue(PortHi, make_desc());
        else issue(PortHi, make_record());
      end
    endfunction
  endclass

endpackage
