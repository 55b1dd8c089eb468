module tb_mar_pwr;
  import mar_pkg::*;

  parameter int unsigned SEED = 1;
  parameter int unsigned CYCLES = 200000;

  localparam int unsigned AckDelayMax = 6;
  localparam int unsigned UpBound = AckDelayMax + 8;
  localparam int unsigned IdleCycles = 4096;
  localparam int unsigned EpochCycles = 25000;

  logic             clk;
  logic             rst_n;
  logic             qreq_n;
  logic             qaccept_n;
  logic             qdeny;
  logic             qactive;
  logic [QUADS-1:0] pwr_req;
  logic [QUADS-1:0] pwr_ack;
  logic [QUADS-1:0] quad_want;
  logic [QUADS-1:0] quad_on;
  logic [QUADS-1:0] quad_busy;
  logic [QUADS-1:0] quad_rst_n;
  logic [QUADS-1:0] quad_iso;
  logic [QUADS-1:0] quad_clk_en;
  logic             work_pending;
  logic             release_armed;
  logic             dma_idle;
  logic             axil_busy;
  logic             axil_valid_any;
  logic             axil_hold;
  logic             dispatch_hold;

  mar_pwr #(
      .CFG(MAR_CFG_FULL)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .qreq_n        (qreq_n),
      .qaccept_n     (qaccept_n),
      .qdeny         (qdeny),
      .qactive       (qactive),
      .pwr_req       (pwr_req),
      .pwr_ack       (pwr_ack),
      .quad_want     (quad_want),
      .quad_on       (quad_on),
      .quad_busy     (quad_busy),
      .quad_rst_n    (quad_rst_n),
      .quad_iso      (quad_iso),
      .quad_clk_en   (quad_clk_en),
      .work_pending  (work_pending),
      .release_armed (release_armed),
      .dma_idle      (dma_idle),
      .axil_busy     (axil_busy),
      .axil_valid_any(axil_valid_any),
      .axil_hold     (axil_hold),
      .dispatch_hold (dispatch_hold)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // power switch model: ack follows req after a random delay
  int unsigned ack_timer     [QUADS];

  // quadrant phase as seen at the switch controls, 0 off to 4 on
  int unsigned phase         [QUADS];
  int unsigned want_age      [QUADS];
  int unsigned idle_age      [QUADS];
  bit          going_down    [QUADS];
  int unsigned idle_run      [QUADS];

  longint      cycle;
  bit          run_now;
  int unsigned accepts;
  int unsigned denies;
  int unsigned power_ups;
  int unsigned power_downs;
  int unsigned busy_cycles;
  int unsigned q_wait;
  int unsigned busy_wait;
  bit          q_requested;
  bit          run_stable;
  bit          steady;
  int unsigned wakes;
  int unsigned idle_expiries;
  int unsigned late_accepts;

  function automatic int unsigned phase_of(int q);
    case ({
      pwr_req[q], quad_rst_n[q], quad_clk_en[q], quad_iso[q]
    })
      4'b0001: return 0;
      4'b1001: return 1;
      4'b1101: return 2;
      4'b1111: return 3;
      4'b1110: return 4;
      default: return 99;
    endcase
  endfunction

  function automatic bit settled_now();
    return !work_pending && !release_armed && dma_idle && !axil_busy;
  endfunction

  function automatic bit quiet_now();
    bit all_off;
    all_off = 1'b1;
    for (int q = 0; q < QUADS; q++) all_off &= (phase_of(q) == 0) && !pwr_ack[q];
    return settled_now() && all_off;
  endfunction

  // checks on the state left by the last clock edge
  task automatic check();
    if (qactive !== (work_pending || release_armed || axil_busy || axil_valid_any)) begin
      $fatal(1, "cycle %0d: qactive wrong", cycle);
    end
    if (!qaccept_n && qdeny) $fatal(1, "cycle %0d: accept and deny together", cycle);
    if (!qaccept_n && !qreq_n && !(axil_hold && dispatch_hold && quiet_now())) begin
      $fatal(1, "cycle %0d: stopped without holds or with work", cycle);
    end

    // a request is denied only for pending work, a transfer or a wanted quadrant
    if (q_requested && qdeny && settled_now() && quad_want == '0) begin
      $fatal(1, "cycle %0d: request denied with nothing pending", cycle);
    end

    for (int q = 0; q < QUADS; q++) begin
      int unsigned now;
      now = phase_of(q);
      if (now == 99) $fatal(1, "cycle %0d: quadrant %0d switch state illegal", cycle, q);

      // one step at a time, up in order and down in reverse
      if (now > phase[q] + 1 || phase[q] > now + 1) begin
        $fatal(1, "cycle %0d: quadrant %0d jumped from phase %0d to %0d", cycle, q, phase[q], now);
      end
      if (now == 2 && phase[q] == 1 && !pwr_ack[q]) begin
        $fatal(1, "cycle %0d: quadrant %0d left reset without ack", cycle, q);
      end
      if (now > phase[q] && now == 1 && !quad_want[q]) begin
        $fatal(1, "cycle %0d: quadrant %0d powered up unwanted", cycle, q);
      end
      if (now == 1 && phase[q] == 0) power_ups++;
      if (now == 0 && phase[q] == 1) power_downs++;

      // an unused quadrant stops its clock at once and then waits powered
      if (phase[q] == 4 && now == 4 && !quad_want[q] && !quad_busy[q]) begin
        $fatal(1, "cycle %0d: quadrant %0d kept its clock unused", cycle, q);
      end
      if (phase[q] == 3 && now != 2 && going_down[q]) begin
        $fatal(1, "cycle %0d: quadrant %0d did not stop its clock after isolation", cycle, q);
      end
      if (phase[q] == 2 && going_down[q]) begin
        if (now == 1) begin
          if (quad_want[q]) $fatal(1, "cycle %0d: quadrant %0d powered down wanted", cycle, q);
          if ((work_pending || release_armed) && idle_run[q] < IdleCycles) begin
            $fatal(1, "cycle %0d: quadrant %0d powered down after %0d idle cycles with work due",
                   cycle, q, idle_run[q]);
          end
          if (work_pending || release_armed) idle_expiries++;
        end else if (now == 2) begin
          if (!quad_want[q] && (!(work_pending || release_armed) || idle_run[q] >= IdleCycles)) begin
            $fatal(1, "cycle %0d: quadrant %0d stayed powered after %0d idle cycles", cycle, q,
                   idle_run[q]);
          end
          if (quad_want[q] && run_stable) begin
            $fatal(1, "cycle %0d: quadrant %0d not woken from idle", cycle, q);
          end
        end else begin
          wakes++;
        end
      end

      if (now < phase[q]) going_down[q] = 1'b1;
      else if (now > phase[q]) going_down[q] = 1'b0;
      idle_run[q] = (now == 2 && going_down[q]) ? idle_run[q] + 1 : 0;
      phase[q] = now;

      if (quad_on[q] !== (now == 4)) $fatal(1, "cycle %0d: quad_on[%0d] wrong", cycle, q);
      if (quad_busy[q] && now != 4) $fatal(1, "cycle %0d: quadrant %0d gated busy", cycle, q);

      // progress bounds
      want_age[q] = (quad_want[q] && now != 4 && qaccept_n) ? want_age[q] + 1 : 0;
      idle_age[q] = (!quad_want[q] && !quad_busy[q] && now != 0) ? idle_age[q] + 1 : 0;
      if (want_age[q] > 2 * UpBound + 8) $fatal(1, "cycle %0d: quadrant %0d never on", cycle, q);
      if (idle_age[q] > IdleCycles + 2 * UpBound + 8) begin
        $fatal(1, "cycle %0d: quadrant %0d never off", cycle, q);
      end
    end

    // power-up is allowed from the second cycle of a run with no request open
    run_stable = run_now;
    run_now = qreq_n && qaccept_n && !qdeny;
    run_stable &= run_now;
  endtask

  task automatic drive();
    bit held;
    held = axil_hold;

    // steady epochs keep work pending with rare shape changes, so idle quadrants time out
    if (cycle % EpochCycles == 0) steady = !steady;

    for (int q = 0; q < QUADS; q++) begin
      // busy starts only in a quadrant that is on and ends at random
      if (quad_busy[q]) quad_busy[q] = ($urandom_range(9) != 0);
      else if (quad_on[q] && quad_want[q]) quad_busy[q] = ($urandom_range(3) == 0);
      if (quad_busy[q]) busy_cycles++;
      if ($urandom_range(steady ? 2999 : 29) == 0) quad_want[q] = !quad_want[q];

      if (pwr_ack[q] != pwr_req[q]) begin
        if (ack_timer[q] == 0) ack_timer[q] = $urandom_range(1, AckDelayMax);
        else if (--ack_timer[q] == 0) pwr_ack[q] = pwr_req[q];
      end
    end

    // system activity, none of which can start while the register slave is held
    if (work_pending) work_pending = steady || ($urandom_range(7) != 0);
    else if (!held) work_pending = steady || ($urandom_range(15) == 0);
    if (release_armed) release_armed = ($urandom_range(7) != 0);
    else if (!held) release_armed = ($urandom_range(31) == 0);
    if (axil_busy) axil_busy = ($urandom_range(3) != 0);
    else if (!held) axil_busy = ($urandom_range(15) == 0);
    if (!dma_idle) dma_idle = ($urandom_range(5) == 0);
    else if (!held) dma_idle = ($urandom_range(15) != 0);
    axil_valid_any = ($urandom_range(9) == 0);

    // controller side of the Q-channel, whose answer also waits for the drain of a busy quadrant
    if (q_requested && quad_busy != '0) busy_wait++;
    if (qreq_n && qaccept_n && !qdeny && $urandom_range(steady ? 19999 : 19) == 0) begin
      if ($urandom_range(1) == 0) begin
        quad_want = '0;
        work_pending = 1'b0;
      end
      qreq_n = 1'b0;
      q_requested = 1'b1;
      q_wait = 0;
      busy_wait = 0;
    end else if (!qreq_n && (!qaccept_n || qdeny)) begin
      if (q_requested) begin
        if (!qaccept_n) accepts++;
        else denies++;
        if (!qaccept_n && q_wait > 2) late_accepts++;
        q_requested = 1'b0;
      end
      if ($urandom_range(7) == 0) qreq_n = 1'b1;
    end else if (!qreq_n && ++q_wait > 2 * UpBound + 12 + busy_wait) begin
      $fatal(1, "cycle %0d: no answer to a Q-channel request", cycle);
    end
  endtask

  task automatic reset_state();
    for (int q = 0; q < QUADS; q++) begin
      ack_timer[q] = 0;
      phase[q] = 0;
      want_age[q] = 0;
      idle_age[q] = 0;
      going_down[q] = 1'b0;
      idle_run[q] = 0;
    end
    run_now = 1'b0;
    run_stable = 1'b0;
    pwr_ack = '0;
    quad_want = '0;
    quad_busy = '0;
    qreq_n = 1'b1;
    q_requested = 1'b0;
    work_pending = 1'b0;
    release_armed = 1'b0;
    dma_idle = 1'b1;
    axil_busy = 1'b0;
    axil_valid_any = 1'b0;
  endtask

  initial begin
    int unsigned seed_value;
    seed_value = SEED;
    void'($urandom(seed_value));
    steady = 1'b1;
    reset_state();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      check();

      // reset in mid-traffic: every switch opens at once
      if (cycle == CYCLES / 2) begin
        rst_n = 1'b0;
        @(negedge clk);
        if (pwr_req != '0 || quad_rst_n != '0 || quad_clk_en != '0 || quad_iso != '1
            || !qaccept_n || qdeny) begin
          $fatal(1, "outputs not off in reset");
        end
        reset_state();
        @(negedge clk);
        rst_n = 1'b1;
        @(negedge clk);
        check();
      end
      drive();
    end

    if (accepts == 0 || denies == 0 || power_ups == 0 || power_downs == 0 || busy_cycles == 0
        || wakes == 0 || idle_expiries == 0 || late_accepts == 0) begin
      $fatal(
          1,
          "stimulus too weak: %0d accepts, %0d late, %0d denies, %0d ups, %0d downs, %0d wakes, %0d expiries",
          accepts, late_accepts, denies, power_ups, power_downs, wakes, idle_expiries);
    end
    $display("cycles %0d", cycle);
    $display(
        "PASS tb_mar_pwr: %0d accepts (%0d after a power-down), %0d denies, %0d power-ups, %0d power-downs, %0d wakes from idle, %0d idle time-outs",
        accepts, late_accepts, denies, power_ups, power_downs, wakes, idle_expiries);
    $finish;
  end

endmodule
