module mar_pwr
  import mar_pkg::*;
  import mar_regs_pkg::PWR_LIMIT_W;
#(
    // four quadrants in every configuration
    /* verilator lint_off UNUSEDPARAM */
    parameter mar_cfg_t CFG = MAR_CFG_FULL
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk,
    input logic rst_n,

    // Q-channel, qreq_n already synchronized
    input  logic qreq_n,
    output logic qaccept_n,
    output logic qdeny,
    output logic qactive,

    // power switches, pwr_ack already synchronized
    output logic [QUADS-1:0] pwr_req,
    input  logic [QUADS-1:0] pwr_ack,

    // quadrant control
    input  logic [QUADS-1:0] quad_want,
    output logic [QUADS-1:0] quad_on,
    input  logic [QUADS-1:0] quad_busy,
    output logic [QUADS-1:0] quad_rst_n,
    output logic [QUADS-1:0] quad_iso,
    output logic [QUADS-1:0] quad_clk_en,

    // tiles in flight: accepted by the feed, drained, or dropped at a flush
    input logic [QUADS-1:0]                  tile_take,
    input logic [QUADS-1:0]                  tile_drain,
    input logic                              drop_valid,
    input logic [QUADS-1:0][FLUSH_CNT_W-1:0] tile_drop,

    // acknowledge timeout in units of 16 cycles, and failed quadrants
    input  logic [PWR_LIMIT_W-1:0] ack_limit,
    output logic [      QUADS-1:0] quad_failed,
    input  logic [      QUADS-1:0] fail_clear,

    // quiescence
    input  logic work_pending,
    input  logic release_armed,
    input  logic dma_idle,
    input  logic axil_busy,
    input  logic axil_valid_any,
    output logic axil_hold,
    output logic dispatch_hold
);

  // An unused quadrant stays powered with its clock stopped for at most this many cycles while
  // work is pending, so that a following GEMM of the same shape skips the switch handshake.
  localparam int unsigned IdleCycles = 4096;
  localparam int unsigned IdleW = $clog2(IdleCycles);

  // acknowledge wait, in cycles
  localparam int unsigned AckUnitW = 4;
  localparam int unsigned AckWaitW = PWR_LIMIT_W + AckUnitW;
  localparam int unsigned AckWaitMax = ((2 ** PWR_LIMIT_W) - 1) * (2 ** AckUnitW);

  // Tiles in flight per quadrant: seven accepted and not started, the one being issued and two
  // waiting to drain.
  localparam int unsigned TilesMax = 10;
  localparam int unsigned TilesW = $clog2(TilesMax + 1);

  typedef enum logic [3:0] {
    PWR_OFF,
    PWR_UP_ACK,
    PWR_UP_RESET,
    PWR_UP_CLOCK,
    PWR_ON,
    PWR_DOWN_ISO,
    PWR_IDLE,
    PWR_DOWN_RESET,
    PWR_DOWN_ACK,
    PWR_FAILED
  } pwr_state_e;

  typedef enum logic [2:0] {
    Q_RUN,
    Q_REQUEST,
    Q_STOPPED,
    Q_EXIT,
    Q_DENIED,
    Q_CONTINUE
  } q_state_e;

  typedef struct packed {
    logic req;
    logic rst_n;
    logic clk_en;
    logic iso;
  } switch_t;

  function automatic switch_t switch_of(pwr_state_e state);
    case (state)
      PWR_OFF, PWR_DOWN_ACK, PWR_FAILED: begin
        return '{req: 1'b0, rst_n: 1'b0, clk_en: 1'b0, iso: 1'b1};
      end
      PWR_UP_ACK, PWR_DOWN_RESET: return '{req: 1'b1, rst_n: 1'b0, clk_en: 1'b0, iso: 1'b1};
      PWR_UP_RESET, PWR_IDLE:     return '{req: 1'b1, rst_n: 1'b1, clk_en: 1'b0, iso: 1'b1};
      PWR_UP_CLOCK, PWR_DOWN_ISO: return '{req: 1'b1, rst_n: 1'b1, clk_en: 1'b1, iso: 1'b1};
      default:                    return '{req: 1'b1, rst_n: 1'b1, clk_en: 1'b1, iso: 1'b0};
    endcase
  endfunction

  q_state_e                   q_state_q;
  q_state_e                   q_state_next;
  logic                       qaccept_n_q;
  logic                       qdeny_q;
  logic                       settled;
  logic                       quiet;
  logic                       up_allowed;
  logic                       nothing_due;
  logic     [      QUADS-1:0] quad_off;
  logic     [      QUADS-1:0] quad_loaded;
  logic     [PWR_LIMIT_W-1:0] ack_limit_last;

  // a limit of 0 acts as 1
  assign ack_limit_last = (ack_limit == '0) ? '0 : ack_limit - 1'b1;

  // quadrant sequencers
  for (genvar q = 0; q < QUADS; q++) begin : g_quad
    pwr_state_e                state_q;
    pwr_state_e                state_next;
    switch_t                   switch_q;
    logic       [   IdleW-1:0] idle_count_q;
    logic                      idle_done;
    logic       [AckWaitW-1:0] ack_count_q;
    logic                      ack_waiting;
    logic                      ack_expired;
    logic       [  TilesW-1:0] tiles_q;
    logic       [  TilesW-1:0] tiles_down;

    assign idle_done = (idle_count_q == IdleW'(IdleCycles - 1));

    // A powered-down quadrant that may start and is wanted while the switch still acknowledges
    // an old request waits too. The wait expires at the end of its 16 x limit cycle, or at the
    // next 16-cycle step once a lowered limit is already passed.
    assign ack_waiting = (state_q == PWR_UP_ACK) || (state_q == PWR_DOWN_ACK)
        || (state_q == PWR_OFF && quad_want[q] && pwr_ack[q] && up_allowed);
    assign ack_expired = ack_waiting && (&ack_count_q[AckUnitW-1:0])
        && (ack_count_q[AckWaitW-1:AckUnitW] >= ack_limit_last);

    always_comb begin
      state_next = state_q;
      case (state_q)
        PWR_OFF: begin
          if (quad_want[q] && !pwr_ack[q] && up_allowed) state_next = PWR_UP_ACK;
          else if (ack_expired) state_next = PWR_FAILED;
        end
        PWR_UP_ACK: begin
          if (pwr_ack[q]) state_next = PWR_UP_RESET;
          else if (ack_expired) state_next = PWR_FAILED;
        end
        PWR_UP_RESET:   state_next = PWR_UP_CLOCK;
        PWR_UP_CLOCK:   state_next = PWR_ON;
        PWR_ON: begin
          if (!quad_want[q] && !quad_busy[q] && !quad_loaded[q]) state_next = PWR_DOWN_ISO;
        end
        PWR_DOWN_ISO:   state_next = PWR_IDLE;
        PWR_IDLE: begin
          if (quad_want[q]) begin
            if (up_allowed) state_next = PWR_UP_CLOCK;
          end else if (nothing_due || idle_done) begin
            state_next = PWR_DOWN_RESET;
          end
        end
        PWR_DOWN_RESET: state_next = PWR_DOWN_ACK;
        PWR_DOWN_ACK: begin
          if (!pwr_ack[q]) state_next = PWR_OFF;
          else if (ack_expired) state_next = PWR_FAILED;
        end
        PWR_FAILED:     if (fail_clear[q]) state_next = PWR_OFF;
        default:        state_next = PWR_DOWN_ISO;
      endcase
    end

    // switch controls come straight from flops because quad_rst_n is an asynchronous reset
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q  <= PWR_OFF;
        switch_q <= switch_of(PWR_OFF);
      end else begin
        state_q  <= state_next;
        switch_q <= switch_of(state_next);
      end
    end

    // idle time with the clock stopped
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) idle_count_q <= '0;
      else if (state_q == PWR_IDLE) idle_count_q <= idle_count_q + 1'b1;
      else idle_count_q <= '0;
    end

    // acknowledge wait
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) ack_count_q <= '0;
      else if (ack_waiting && state_next == state_q) ack_count_q <= ack_count_q + 1'b1;
      else ack_count_q <= '0;
    end

    // A tile counts from its acceptance by the feed until its drain or its drop. The array's busy
    // is kept as a second condition, because it also covers the last drain shifts.
    assign tiles_down = TilesW'(tile_drain[q]) + (drop_valid ? TilesW'(tile_drop[q]) : '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) tiles_q <= '0;
      else tiles_q <= tiles_q + TilesW'(tile_take[q]) - tiles_down;
    end

    assign quad_loaded[q] = (tiles_q != '0);

    assign pwr_req[q]     = switch_q.req;
    assign quad_rst_n[q]  = switch_q.rst_n;
    assign quad_clk_en[q] = switch_q.clk_en;
    assign quad_iso[q]    = switch_q.iso;
    assign quad_on[q]     = (state_q == PWR_ON);
    assign quad_off[q]    = (state_q == PWR_OFF);
    assign quad_failed[q] = (state_q == PWR_FAILED);
  end

  // power-down policy
  assign nothing_due = !work_pending && !release_armed;

  // Q-channel
  assign settled = nothing_due && dma_idle && !axil_busy;
  assign quiet = settled && (&quad_off);

  // no quadrant starts up while a request is being decided or granted
  assign up_allowed = (q_state_q == Q_RUN) || (q_state_q == Q_DENIED) || (q_state_q == Q_CONTINUE);

  always_comb begin
    q_state_next = q_state_q;
    case (q_state_q)
      Q_RUN:      if (!qreq_n) q_state_next = Q_REQUEST;
      Q_REQUEST: begin
        // unwanted quadrants are still powering down, so the answer waits for them
        if (quiet) q_state_next = Q_STOPPED;
        else if (!settled || (|quad_want) || (|quad_loaded) || (|quad_failed)) begin
          q_state_next = Q_DENIED;
        end
      end
      Q_STOPPED:  if (qreq_n) q_state_next = Q_EXIT;
      Q_EXIT:     q_state_next = Q_RUN;
      Q_DENIED:   if (qreq_n) q_state_next = Q_CONTINUE;
      Q_CONTINUE: q_state_next = Q_RUN;
      default:    q_state_next = Q_RUN;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_state_q   <= Q_RUN;
      qaccept_n_q <= 1'b1;
      qdeny_q     <= 1'b0;
    end else begin
      q_state_q   <= q_state_next;
      qaccept_n_q <= !(q_state_next == Q_STOPPED || q_state_next == Q_EXIT);
      qdeny_q     <= (q_state_next == Q_DENIED || q_state_next == Q_CONTINUE);
    end
  end

  assign qaccept_n     = qaccept_n_q;
  assign qdeny         = qdeny_q;
  assign axil_hold     = (q_state_q == Q_REQUEST) || (q_state_q == Q_STOPPED);
  assign dispatch_hold = (q_state_q == Q_STOPPED);

  // the register slave's valids wake the clock controller without a flop in the path
  assign qactive       = work_pending || release_armed || axil_busy || axil_valid_any;

`ifndef SYNTHESIS
  logic [QUADS-1:0]      clocked_unused;
  logic [QUADS-1:0][2:0] clocked_unused_q;
  logic [QUADS-1:0]      down_allowed;
  logic [QUADS-1:0]      down_allowed_q;

  assign clocked_unused = quad_clk_en & ~quad_want & ~quad_busy & ~quad_loaded;

  for (genvar q = 0; q < QUADS; q++) begin : g_history
    assign down_allowed[q] = !quad_want[q] && (nothing_due || g_quad[q].idle_done);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        clocked_unused_q[q] <= '0;
        down_allowed_q[q]   <= 1'b0;
      end else begin
        clocked_unused_q[q] <= {clocked_unused_q[q][1:0], clocked_unused[q]};
        down_allowed_q[q]   <= down_allowed[q];
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) $fell(qaccept_n) |-> $past(quiet));
  assert property (@(posedge clk) disable iff (!rst_n) !qaccept_n && !qreq_n |-> quiet);
  assert property (@(posedge clk) disable iff (!rst_n) !(qdeny && !qaccept_n));
  assert property (@(posedge clk) disable iff (!rst_n) $rose(qdeny) |-> $past(!quiet));

  for (genvar q = 0; q < QUADS; q++) begin : g_check
    assert property (@(posedge clk) disable iff (!rst_n)
        quad_busy[q] |-> quad_clk_en[q] && quad_rst_n[q] && pwr_req[q]);
    assert property (@(posedge clk) disable iff (!rst_n) $fell(
        pwr_req[q]
    ) |-> quad_iso[q] && !quad_clk_en[q] && !quad_rst_n[q]);
    assert property (@(posedge clk) disable iff (!rst_n)
        quad_clk_en[q] |-> quad_rst_n[q] && pwr_req[q]);
    assert property (@(posedge clk) disable iff (!rst_n) !quad_iso[q] |-> quad_on[q]);
    assert property (@(posedge clk) disable iff (!rst_n)
        quad_on[q] |-> pwr_ack[q] && quad_clk_en[q] && !quad_iso[q]);

    // a failed quadrant is safe, never requested, and fails only on a missing acknowledge
    assert property (@(posedge clk) disable iff (!rst_n)
        quad_failed[q] |-> !pwr_req[q] && quad_iso[q] && !quad_rst_n[q] && !quad_clk_en[q]);
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        pwr_req[q]
    ) |-> $past(
        !quad_failed[q]
    ));
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        quad_failed[q]
    ) |-> $past(
        pwr_ack[q] != pwr_req[q]
    ));
    assert property (@(posedge clk) disable iff (!rst_n)
        g_quad[q].ack_count_q < AckWaitW'(AckWaitMax));

    // tiles in flight enter only an on quadrant, never underflow or overflow, and are gone once
    // the engine has settled
    assert property (@(posedge clk) disable iff (!rst_n) tile_take[q] |-> quad_on[q]);
    assert property (@(posedge clk) disable iff (!rst_n)
        {1'b0, g_quad[q].tiles_q} + (TilesW + 1)'(tile_take[q])
        >= {1'b0, g_quad[q].tiles_down});
    assert property (@(posedge clk) disable iff (!rst_n)
        {1'b0, g_quad[q].tiles_q} + (TilesW + 1)'(tile_take[q])
        <= (TilesW + 1)'(TilesMax) + {1'b0, g_quad[q].tiles_down});
    assert property (@(posedge clk) disable iff (!rst_n) settled |-> !quad_loaded[q]);
    assert property (@(posedge clk) disable iff (!rst_n) quad_loaded[q] |-> quad_on[q]);

    // an unused quadrant is clocked for at most three cycles
    assert property (@(posedge clk) disable iff (!rst_n)
        !(clocked_unused[q] && (&clocked_unused_q[q])));
    assert property (@(posedge clk) disable iff (!rst_n) $fell(
        quad_rst_n[q]
    ) |-> down_allowed_q[q]);
  end
`endif

endmodule
