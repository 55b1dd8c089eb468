module mar_spad
  import mar_pkg::*;
#(
    parameter mar_cfg_t CFG = MAR_CFG_FULL,
    parameter type spad_req_t = mar_spad_req_t,
    parameter type spad_rsp_t = mar_spad_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input  logic      [SPAD_PORTS-1:0] req_valid,
    output logic      [SPAD_PORTS-1:0] req_ready,
    input  spad_req_t                  req      [SPAD_PORTS],
    output logic      [SPAD_PORTS-1:0] rsp_valid,
    output spad_rsp_t                  rsp      [SPAD_PORTS]
);

  localparam int unsigned Banks = CFG.SPAD_BANKS;
  localparam int unsigned HalfBanks = Banks / 2;
  localparam int unsigned BankSelW = $clog2(HalfBanks);
  localparam int unsigned BankW = BankSelW + 1;
  localparam int unsigned IndexW = $clog2(CFG.SPAD_BANK_LINES);
  localparam int unsigned HalfLineW = BankSelW + IndexW;
  localparam int unsigned FeedPorts = 4;
  localparam int unsigned OtherPorts = SPAD_PORTS - FeedPorts;
  localparam int unsigned Classes = FeedPorts + 3 * OtherPorts;
  localparam int unsigned AgeLimit = 8;
  localparam int unsigned AgeW = $clog2(AgeLimit + 1);

  // bank hash
  function automatic logic [BankSelW-1:0] bank_hash(logic [HalfLineW-1:0] line);
    logic [BankSelW-1:0] hash;
    hash = '0;
    for (int i = 0; i < HalfLineW; i++) begin
      hash[i%BankSelW] ^= line[i];
    end
    return hash;
  endfunction

  logic                                          live_q;
  logic [        SPAD_PORTS-1:0][     BankW-1:0] port_bank;
  logic [        SPAD_PORTS-1:0][    IndexW-1:0] port_index;
  logic [        SPAD_PORTS-1:0][      AgeW-1:0] age_q;
  logic [SPAD_PORTS-1:FeedPorts]                 urgent;
  logic [             Banks-1:0][SPAD_PORTS-1:0] grant;
  logic [        SPAD_PORTS-1:0]                 accept;
  logic [        SPAD_PORTS-1:0]                 rd_accept;

  logic [             Banks-1:0]                 bank_valid_q;
  logic [             Banks-1:0]                 bank_we_q;
  logic [             Banks-1:0][    IndexW-1:0] bank_index_q;
  logic [             Banks-1:0][    LINE_W-1:0] bank_wdata_q;
  logic [             Banks-1:0][    LINE_W-1:0] bank_rdata;

  logic [        SPAD_PORTS-1:0]                 rd1_valid_q;
  logic [        SPAD_PORTS-1:0][     BankW-1:0] rd1_bank_q;
  logic [        SPAD_PORTS-1:0]                 rd2_valid_q;
  logic [        SPAD_PORTS-1:0][     BankW-1:0] rd2_bank_q;

  // ports stay closed until the first cycle out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  // address decode
  for (genvar p = 0; p < SPAD_PORTS; p++) begin : g_decode
    assign port_bank[p]  = {req[p].addr.half, bank_hash(req[p].addr.line[HalfLineW-1:0])};
    assign port_index[p] = req[p].addr.line[HalfLineW-1:BankSelW];
  end

  // wait age of the non-feed ports
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= '0;
    end else begin
      for (int p = FeedPorts; p < SPAD_PORTS; p++) begin
        if (!req_valid[p] || req_ready[p]) age_q[p] <= '0;
        else if (age_q[p] != AgeW'(AgeLimit)) age_q[p] <= age_q[p] + 1'b1;
      end
    end
  end

  for (genvar p = FeedPorts; p < SPAD_PORTS; p++) begin : g_urgent
    assign urgent[p] = (age_q[p] == AgeW'(AgeLimit));
  end

  // bank arbitration
  for (genvar b = 0; b < Banks; b++) begin : g_arb
    logic [SPAD_PORTS-1:0] hit;
    logic [OtherPorts-1:0] normal;
    logic [OtherPorts-1:0] after_q;
    logic [   Classes-1:0] candidate;
    logic [   Classes-1:0] winner;
    logic [OtherPorts-1:0] normal_grant;

    for (genvar p = 0; p < SPAD_PORTS; p++) begin : g_hit
      assign hit[p] = req_valid[p] && (port_bank[p] == BankW'(b));
    end

    // urgent non-feed ports first, then feed ports, then the other non-feed ports in turn
    assign normal = hit[SPAD_PORTS-1:FeedPorts] & ~urgent;
    assign candidate = {
      normal & ~after_q, normal & after_q, hit[FeedPorts-1:0], hit[SPAD_PORTS-1:FeedPorts] & urgent
    };
    assign winner = candidate & (~candidate + 1'b1);
    assign normal_grant = winner[Classes-1-:OtherPorts] | winner[Classes-1-OtherPorts-:OtherPorts];

    assign grant[b] = {winner[OtherPorts-1:0] | normal_grant, winner[OtherPorts+:FeedPorts]};

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) after_q <= '1;
      else if (normal_grant != '0) after_q <= ~((normal_grant << 1) - 1'b1);
    end
  end

  always_comb begin
    accept = '0;
    for (int b = 0; b < Banks; b++) begin
      accept |= grant[b];
    end
  end

  for (genvar p = 0; p < SPAD_PORTS; p++) begin : g_ready
    assign req_ready[p] = live_q && accept[p];
    assign rd_accept[p] = req_valid[p] && req_ready[p] && !req[p].we;
  end

  // bank request register
  for (genvar b = 0; b < Banks; b++) begin : g_bank
    logic              granted;
    logic              sel_we;
    logic [IndexW-1:0] sel_index;
    logic [LINE_W-1:0] sel_wdata;

    assign granted = live_q && (grant[b] != '0);

    always_comb begin
      sel_we    = 1'b0;
      sel_index = '0;
      sel_wdata = '0;
      for (int p = 0; p < SPAD_PORTS; p++) begin
        if (grant[b][p]) begin
          sel_we |= req[p].we;
          sel_index |= port_index[p];
          sel_wdata |= req[p].wdata;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) bank_valid_q[b] <= 1'b0;
      else bank_valid_q[b] <= granted;
    end

    always_ff @(posedge clk) begin
      if (granted) begin
        bank_we_q[b]    <= sel_we;
        bank_index_q[b] <= sel_index;
      end
      if (granted && sel_we) bank_wdata_q[b] <= sel_wdata;
    end

    mar_ram_sp #(
        .WIDTH(LINE_W),
        .DEPTH(CFG.SPAD_BANK_LINES)
    ) u_ram (
        .clk  (clk),
        .en   (bank_valid_q[b]),
        .we   (bank_we_q[b]),
        .addr (bank_index_q[b]),
        .wdata(bank_wdata_q[b]),
        .rdata(bank_rdata[b])
    );
  end

  // read return
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd1_valid_q <= '0;
      rd2_valid_q <= '0;
    end else begin
      rd1_valid_q <= rd_accept;
      rd2_valid_q <= rd1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < SPAD_PORTS; p++) begin
      if (rd_accept[p]) rd1_bank_q[p] <= port_bank[p];
      if (rd1_valid_q[p]) rd2_bank_q[p] <= rd1_bank_q[p];
    end
  end

  for (genvar p = 0; p < SPAD_PORTS; p++) begin : g_rsp
    assign rsp_valid[p] = rd2_valid_q[p];
    assign rsp[p].rdata = bank_rdata[rd2_bank_q[p]];
  end

`ifndef SYNTHESIS
  logic [SPAD_PORTS-1:0][7:0] wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else begin
      for (int p = 0; p < SPAD_PORTS; p++) begin
        if (!req_valid[p] || req_ready[p]) wait_q[p] <= '0;
        else if (wait_q[p] != '1) wait_q[p] <= wait_q[p] + 1'b1;
      end
    end
  end

  initial begin
    assert (HalfBanks >= 2 && (1 << BankSelW) == HalfBanks);
    assert ((1 << IndexW) == CFG.SPAD_BANK_LINES);
    assert (HalfLineW <= SPAD_LINE_W);
  end

  for (genvar p = 0; p < SPAD_PORTS; p++) begin : g_port_sva
    logic      stalled_q;
    spad_req_t held_q;

    // registered history keeps the check independent of when the requestor drives its inputs
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) stalled_q <= 1'b0;
      else stalled_q <= req_valid[p] && !req_ready[p];
    end

    always_ff @(posedge clk) begin
      held_q <= req[p];
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[p] |-> 32'(req[p].addr.line) < (32'd1 << HalfLineW));
    assert property (@(posedge clk) disable iff (!rst_n)
        stalled_q |-> req_valid[p] && req[p] == held_q);
    assert property (@(posedge clk) disable iff (!rst_n) rd_accept[p] |-> ##2 rsp_valid[p]);
    assert property (@(posedge clk) disable iff (!rst_n) rsp_valid[p] |-> $past(rd_accept[p], 2));
    if (p >= FeedPorts) begin : g_bound
      assert property (@(posedge clk) disable iff (!rst_n) wait_q[p] <= 8'(AgeLimit + OtherPorts - 1));
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank_sva
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant[b]));
  end
`endif

endmodule
