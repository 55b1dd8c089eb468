module tb_mar_pwr;
  import mar_pkg::*;

  parameter int unsigned SEED = 1;
  parameter int unsigned CYCLES = 200000;

  localparam int unsigned AckDelayMax = 6;
  localparam int unsigned UpBound = AckDelayMax + 8;
  localparam int unsigned IdleCycles = 4096;
  localparam int unsigned EpochCycles = 25000;
  localparam int unsigned RandomLimit = 2;
  localparam int unsigned LimitMax = 65535;
  localparam int unsigned TilesMax = 10;
  localparam int unsigned DropMax = 7;

  logic                              clk;
  logic                              rst_n;
  logic                              qreq_n;
  logic                              qaccept_n;
  logic                              qdeny;
  logic                              qactive;
  logic [QUADS-1:0]                  pwr_req;
  logic [QUADS-1:0]                  pwr_ack;
  logic [QUADS-1:0]                  quad_want;
  logic [QUADS-1:0]                  quad_on;
  logic [QUADS-1:0]                  quad_busy;
  logic [QUADS-1:0]                  quad_rst_n;
  logic [QUADS-1:0]                  quad_iso;
  logic [QUADS-1:0]                  quad_clk_en;
  logic                              work_pending;
  logic                              release_armed;
  logic                              dma_idle;
  logic                              axil_busy;
  logic                              axil_valid_any;
  logic                              axil_hold;
  logic                              dispatch_hold;
  logic [     15:0]                  ack_limit;
  logic [QUADS-1:0]                  quad_failed;
  logic [QUADS-1:0]                  fail_clear;
  logic [QUADS-1:0]                  tile_take;
  logic [QUADS-1:0]                  tile_drain;
  logic                              drop_valid;
  logic [QUADS-1:0][FLUSH_CNT_W-1:0] tile_drop;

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
      .tile_take     (tile_take),
      .tile_drain    (tile_drain),
      .drop_valid    (drop_valid),
      .tile_drop     (tile_drop),
      .ack_limit     (ack_limit),
      .quad_failed   (quad_failed),
      .fail_clear    (fail_clear),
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

  // power switch model: ack follows req after a random delay, unless the switch is stuck
  int unsigned             ack_timer     [QUADS];
  bit                      stuck         [QUADS];

  // quadrant phase as seen at the switch controls, 0 off to 4 on
  int unsigned             phase         [QUADS];
  int unsigned             want_age      [QUADS];
  int unsigned             idle_age      [QUADS];
  bit                      going_down    [QUADS];
  int unsigned             idle_run      [QUADS];

  longint                  cycle;
  bit                      run_now;
  int unsigned             accepts;
  int unsigned             denies;
  int unsigned             power_ups;
  int unsigned             power_downs;
  int unsigned             busy_cycles;
  int unsigned             q_wait;
  int unsigned             busy_wait;
  bit                      q_requested;
  bit                      run_stable;
  bit                      steady;
  int unsigned             wakes;
  int unsigned             idle_expiries;
  int unsigned             late_accepts;

  // Tiles in flight, oldest first, as the feed reports them: taken into quadrants that are on
  // and wanted, drained from the front and dropped from the back. tiles_before holds the counts
  // that the unit saw at the last clock edge.
  logic        [QUADS-1:0] flight        [    $];
  int unsigned             tiles         [QUADS];
  int unsigned             tiles_before  [QUADS];
  int unsigned             tile_takes;
  int unsigned             tile_drops;
  int unsigned             held_by_tiles;

  function automatic logic [QUADS-1:0] loaded(bit earlier);
    logic [QUADS-1:0] mask;
    for (int q = 0; q < QUADS; q++) mask[q] = earlier ? (tiles_before[q] != 0) : (tiles[q] != 0);
    return mask;
  endfunction

  function automatic void count_tiles();
    for (int q = 0; q < QUADS; q++) begin
      tiles_before[q] = tiles[q];
      tiles[q] = 0;
      foreach (flight[n]) tiles[q] += int'(flight[n][q]);
    end
  endfunction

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
    if (quad_failed != '0) $fatal(1, "cycle %0d: quadrant failed on a working switch", cycle);
    if (!qaccept_n && !qreq_n && !(axil_hold && dispatch_hold && quiet_now())) begin
      $fatal(1, "cycle %0d: stopped without holds or with work", cycle);
    end

    // a request is denied only for pending work, a transfer, a wanted quadrant or a tile in flight
    if (q_requested && qdeny && settled_now() && quad_want == '0 && loaded(1'b1) == '0) begin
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

      // an unused quadrant stops its clock at once and then waits powered, and a quadrant with a
      // tile in flight stays on
      if (phase[q] == 4 && now == 4 && !quad_want[q] && !quad_busy[q] && tiles_before[q] == 0) begin
        $fatal(1, "cycle %0d: quadrant %0d kept its clock unused", cycle, q);
      end
      if (tiles[q] != 0 && now != 4) begin
        $fatal(1, "cycle %0d: quadrant %0d not on with %0d tiles in flight", cycle, q, tiles[q]);
      end
      if (tiles[q] != 0 && !quad_want[q] && !quad_busy[q]) held_by_tiles++;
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
      idle_age[q] = (!quad_want[q] && !quad_busy[q] && tiles[q] == 0 && now != 0) ? idle_age[q] + 1 : 0;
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

    end
    follow_switches();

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
        work_pending = (loaded(1'b0) != '0 || loaded(1'b1) != '0);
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

    // the sequencer stays busy while a tile is in flight
    drive_tiles();
    if (loaded(1'b0) != '0 || loaded(1'b1) != '0) work_pending = 1'b1;
  endtask

  // tiles are taken only into quadrants that are on and wanted, as the sequencer issues them
  task automatic drive_tiles();
    logic [QUADS-1:0] shapes[3] = '{4'b1111, 4'b0011, 4'b0001};
    int unsigned drop;
    tile_take = '0;
    tile_drain = '0;
    drop_valid = 1'b0;
    tile_drop = '0;
    drop = 0;
    if (flight.size() > 1 && $urandom_range(steady ? 1999 : 149) == 0) begin
      drop = $urandom_range((flight.size() - 1 < DropMax) ? flight.size() - 1 : DropMax, 1);
      drop_valid = 1'b1;
      repeat (drop) begin
        logic [QUADS-1:0] mask;
        mask = flight.pop_back();
        for (int q = 0; q < QUADS; q++) tile_drop[q] += FLUSH_CNT_W'(mask[q]);
      end
      tile_drops += drop;
    end
    if (flight.size() > 0 && $urandom_range(steady ? 99 : 7) == 0) tile_drain = flight.pop_front();
    if (flight.size() < TilesMax && $urandom_range(steady ? 49 : 5) == 0) begin
      logic [QUADS-1:0] mask;
      mask = shapes[$urandom_range(2)];
      if ((quad_on & quad_want & mask) == mask) begin
        tile_take = mask;
        flight.push_back(mask);
        tile_takes++;
      end
    end
    count_tiles();
  endtask

  task automatic follow_switches();
    for (int q = 0; q < QUADS; q++) begin
      if (pwr_ack[q] != pwr_req[q] && !stuck[q]) begin
        if (ack_timer[q] == 0) ack_timer[q] = $urandom_range(1, AckDelayMax);
        else if (--ack_timer[q] == 0) pwr_ack[q] = pwr_req[q];
      end
    end
  endtask

  task automatic reset_state();
    for (int q = 0; q < QUADS; q++) begin
      ack_timer[q] = 0;
      stuck[q] = 1'b0;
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
    ack_limit = 16'(RandomLimit);
    fail_clear = '0;
    tile_take = '0;
    tile_drain = '0;
    drop_valid = 1'b0;
    tile_drop = '0;
    flight.delete();
    for (int q = 0; q < QUADS; q++) begin
      tiles[q] = 0;
      tiles_before[q] = 0;
    end
  endtask

  // directed switch failures

  int unsigned failures_seen;

  function automatic int unsigned limit_cycles(int unsigned limit);
    return 16 * ((limit == 0) ? 1 : limit);
  endfunction

  // one cycle of a directed case, with the checks that hold in every state
  task automatic tick();
    @(negedge clk);
    cycle++;
    if (!qaccept_n && qdeny) $fatal(1, "cycle %0d: accept and deny together", cycle);
    for (int q = 0; q < QUADS; q++) begin
      if (quad_failed[q] && (pwr_req[q] || !quad_iso[q] || quad_rst_n[q] || quad_clk_en[q])) begin
        $fatal(1, "cycle %0d: failed quadrant %0d not safe", cycle, q);
      end
    end
    if (!qaccept_n && quad_failed != '0) begin
      $fatal(1, "cycle %0d: accepted with a failed quadrant", cycle);
    end
    follow_switches();
  endtask

  task automatic ticks(int unsigned count);
    repeat (count) tick();
  endtask

  typedef enum {
    SIG_REQ,
    SIG_ACK,
    SIG_ON,
    SIG_DENY,
    SIG_ACCEPT_N
  } signal_e;

  function automatic logic probe(signal_e signal, int unsigned q);
    case (signal)
      SIG_REQ:  return pwr_req[q];
      SIG_ACK:  return pwr_ack[q];
      SIG_ON:   return quad_on[q];
      SIG_DENY: return qdeny;
      default:  return qaccept_n;
    endcase
  endfunction

  task automatic wait_for(string what, int unsigned bound, signal_e signal, int unsigned q,
                          logic level);
    int unsigned waited;
    waited = 0;
    while (probe(
        signal, q
    ) !== level) begin
      if (++waited > bound) $fatal(1, "cycle %0d: %s not seen in %0d cycles", cycle, what, bound);
      tick();
    end
  endtask

  task automatic restart(int unsigned limit);
    rst_n = 1'b0;
    reset_state();
    ack_limit = 16'(limit);
    @(negedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    ticks(2);
  endtask

  // a request while a switch stalls is held, with the register slave, until the failure denies it
  task automatic request_during_stall(int unsigned q, longint edge_cycle, int unsigned limit);
    longint fail_cycle;
    qreq_n = 1'b0;
    tick();
    while (!quad_failed[q]) begin
      if (!qaccept_n || qdeny) $fatal(1, "cycle %0d: request answered during the stall", cycle);
      if (!axil_hold) $fatal(1, "cycle %0d: register slave not held during the stall", cycle);
      if (cycle - edge_cycle > limit_cycles(limit)) begin
        $fatal(1, "cycle %0d: quadrant %0d not failed after %0d cycles", cycle, q, limit_cycles(
               limit));
      end
      tick();
    end
    fail_cycle = cycle;
    if (fail_cycle - edge_cycle != limit_cycles(limit)) begin
      $fatal(1, "quadrant %0d failed %0d cycles after the pwr_req edge, expected %0d", q,
             fail_cycle - edge_cycle, limit_cycles(limit));
    end
    if (qdeny || !axil_hold) $fatal(1, "cycle %0d: denied in the cycle of the failure", cycle);
    tick();
    if (!qdeny || !qaccept_n || axil_hold) begin
      $fatal(1, "cycle %0d: request not denied, or slave still held, after the failure", cycle);
    end
    failures_seen++;
  endtask

  // the controller withdraws its request after a denial
  task automatic withdraw_request();
    qreq_n = 1'b1;
    wait_for("qdeny low", 8, SIG_DENY, 0, 1'b0);
    ticks(2);
  endtask

  // a failed quadrant stays off when wanted, and every request is denied
  task automatic check_failed_held(int unsigned q);
    quad_want[q] = 1'b1;
    work_pending = 1'b1;
    repeat (3 * 16) begin
      tick();
      if (pwr_req[q] || !quad_failed[q])
        $fatal(1, "cycle %0d: failed quadrant %0d requested", cycle, q);
    end
    quad_want[q] = 1'b0;
    work_pending = 1'b0;
    ticks(2);
    qreq_n = 1'b0;
    wait_for("denial with a failed quadrant", 4, SIG_DENY, 0, 1'b1);
    withdraw_request();
  endtask

  task automatic clear_failure(int unsigned q);
    if (!quad_failed[q]) $fatal(1, "cycle %0d: quadrant %0d not failed before the clear", cycle, q);
    fail_clear[q] = 1'b1;
    tick();
    fail_clear[q] = 1'b0;
    if (quad_failed[q] || pwr_req[q]) begin
      $fatal(1, "cycle %0d: quadrant %0d not powered down by the clear", cycle, q);
    end
  endtask

  // normal operation after a clear: power up, run, power down and stop the clock
  task automatic check_normal(int unsigned q);
    quad_want[q] = 1'b1;
    work_pending = 1'b1;
    wait_for("quadrant on after the clear", 2 * UpBound, SIG_ON, q, 1'b1);
    quad_busy[q] = 1'b1;
    ticks(5);
    quad_busy[q] = 1'b0;
    quad_want[q] = 1'b0;
    work_pending = 1'b0;
    wait_for("power-down after the clear", 2 * UpBound + 8, SIG_REQ, q, 1'b0);
    wait_for("switch released", 2 * UpBound, SIG_ACK, q, 1'b0);
    ticks(2);
    qreq_n = 1'b0;
    wait_for("accept after the clear", 8, SIG_ACCEPT_N, 0, 1'b0);
    if (!axil_hold || !dispatch_hold) $fatal(1, "cycle %0d: stopped without holds", cycle);
    qreq_n = 1'b1;
    wait_for("exit after the clear", 8, SIG_ACCEPT_N, 0, 1'b1);
    ticks(2);
    if (quad_failed != '0) $fatal(1, "cycle %0d: failure after the clear", cycle);
  endtask

  // power-up with the acknowledge stuck low
  task automatic stuck_low(int unsigned q, int unsigned limit);
    longint rise_cycle;
    restart(limit);
    stuck[q] = 1'b1;
    quad_want[q] = 1'b1;
    work_pending = 1'b1;
    wait_for("power-up request", 4, SIG_REQ, q, 1'b1);
    rise_cycle   = cycle;

    // the job goes away and the controller asks to stop while the switch hangs
    quad_want[q] = 1'b0;
    work_pending = 1'b0;
    request_during_stall(q, rise_cycle, limit);
    if (pwr_ack[q]) $fatal(1, "switch model acknowledged while stuck");
    withdraw_request();
    check_failed_held(q);

    // the switch is repaired before the clear
    stuck[q] = 1'b0;
    clear_failure(q);
    check_normal(q);
  endtask

  // power-down with the acknowledge stuck high
  task automatic stuck_high(int unsigned q, int unsigned limit);
    longint fall_cycle;
    restart(limit);
    quad_want[q] = 1'b1;
    work_pending = 1'b1;
    wait_for("quadrant on", 2 * UpBound, SIG_ON, q, 1'b1);
    ticks(3);
    stuck[q] = 1'b1;
    quad_want[q] = 1'b0;
    work_pending = 1'b0;
    wait_for("power-down request", 8, SIG_REQ, q, 1'b0);
    fall_cycle = cycle;
    request_during_stall(q, fall_cycle, limit);
    withdraw_request();
    check_failed_held(q);

    // cleared while the switch still hangs: the next power-up waits for the old acknowledge
    clear_failure(q);
    quad_want[q] = 1'b1;
    work_pending = 1'b1;
    tick();
    fall_cycle = cycle;
    while (!quad_failed[q]) begin
      if (pwr_req[q]) $fatal(1, "cycle %0d: requested while the acknowledge is high", cycle);
      if (cycle - fall_cycle > limit_cycles(limit) + 2) begin
        $fatal(1, "cycle %0d: quadrant %0d wanted with the acknowledge high did not fail", cycle,
               q);
      end
      tick();
    end
    if (cycle - fall_cycle + 2 < limit_cycles(limit)) begin
      $fatal(1, "cycle %0d: quadrant %0d failed early on the old acknowledge", cycle, q);
    end
    failures_seen++;
    quad_want[q] = 1'b0;
    work_pending = 1'b0;

    stuck[q] = 1'b0;
    ticks(AckDelayMax + 2);
    clear_failure(q);
    check_normal(q);
  endtask

  // a limit lowered below the time already waited ends the wait within 16 cycles
  task automatic lowered_limit(int unsigned q);
    longint change_cycle;
    restart(1000);
    stuck[q] = 1'b1;
    quad_want[q] = 1'b1;
    work_pending = 1'b1;
    wait_for("power-up request", 4, SIG_REQ, q, 1'b1);
    ticks(503);
    ack_limit = 16'd10;
    change_cycle = cycle;
    while (!quad_failed[q]) begin
      if (cycle - change_cycle > 16) $fatal(1, "cycle %0d: lowered limit not applied", cycle);
      tick();
    end
    if (cycle == change_cycle) $fatal(1, "failed before the limit changed");
    failures_seen++;
    stuck[q] = 1'b0;
    quad_want[q] = 1'b0;
    work_pending = 1'b0;
    ticks(AckDelayMax + 2);
    clear_failure(q);
  endtask

  // a clear of a working quadrant changes nothing
  task automatic stray_clear(int unsigned q);
    restart(RandomLimit);
    quad_want[q] = 1'b1;
    work_pending = 1'b1;
    wait_for("quadrant on", 2 * UpBound, SIG_ON, q, 1'b1);
    fail_clear = '1;
    tick();
    fail_clear = '0;
    ticks(4);
    if (!quad_on[q] || quad_failed != '0)
      $fatal(1, "cycle %0d: stray clear disturbed a quadrant", cycle);
    check_normal(q);
  endtask

  // tiles dropped at a flush are the last ones that kept unwanted quadrants on
  logic [QUADS-1:0] flight_masks[4] = '{4'b1111, 4'b1111, 4'b0011, 4'b0001};

  task automatic dropped_tiles();
    restart(RandomLimit);
    quad_want = '1;
    work_pending = 1'b1;
    for (int q = 0; q < QUADS; q++) wait_for("quadrant on", 2 * UpBound, SIG_ON, q, 1'b1);
    foreach (flight_masks[n]) begin
      tile_take = flight_masks[n];
      tick();
    end
    tile_take = '0;
    quad_want = '0;
    ticks(50);
    if (quad_on != '1) $fatal(1, "cycle %0d: quadrants off with tiles in flight", cycle);

    // the oldest tile drains and the other three are dropped
    tile_drain = 4'b1111;
    tick();
    tile_drain = '0;
    ticks(20);
    if (quad_on != '1) $fatal(1, "cycle %0d: quadrants off with tiles in flight", cycle);
    qreq_n = 1'b0;
    wait_for("denial with tiles in flight", 8, SIG_DENY, 0, 1'b1);
    withdraw_request();
    drop_valid = 1'b1;
    tile_drop  = {FLUSH_CNT_W'(1), FLUSH_CNT_W'(1), FLUSH_CNT_W'(2), FLUSH_CNT_W'(3)};
    tick();
    drop_valid = 1'b0;
    tile_drop  = '0;
    tick();
    work_pending = 1'b0;
    for (int q = 0; q < QUADS; q++) begin
      wait_for("power-down after the drop", 2 * UpBound + 8, SIG_REQ, q, 1'b0);
    end
    for (int q = 0; q < QUADS; q++) wait_for("switch released", 2 * UpBound, SIG_ACK, q, 1'b0);
    ticks(2);
    qreq_n = 1'b0;
    wait_for("accept after the drop", 8, SIG_ACCEPT_N, 0, 1'b0);
    qreq_n = 1'b1;
    wait_for("exit after the drop", 8, SIG_ACCEPT_N, 0, 1'b1);
    ticks(2);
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

    // directed switch failures at the minimum, a middle and the maximum limit
    stuck_low(0, 0);
    stuck_low(1, 1);
    stuck_low(2, 37);
    stuck_low(3, LimitMax);
    stuck_high(3, 1);
    stuck_high(2, 0);
    stuck_high(1, 200);
    stuck_high(0, LimitMax);
    lowered_limit(2);
    stray_clear(1);
    dropped_tiles();
    if (failures_seen != 13) $fatal(1, "%0d switch failures seen, expected 13", failures_seen);

    if (accepts == 0 || denies == 0 || power_ups == 0 || power_downs == 0 || busy_cycles == 0
        || wakes == 0 || idle_expiries == 0 || late_accepts == 0 || tile_drops == 0
        || held_by_tiles == 0) begin
      $fatal(
          1,
          "stimulus too weak: %0d accepts, %0d late, %0d denies, %0d ups, %0d downs, %0d wakes, %0d expiries",
          accepts, late_accepts, denies, power_ups, power_downs, wakes, idle_expiries);
    end
    $display("cycles %0d", cycle);
    $display(
        "PASS tb_mar_pwr: %0d accepts (%0d after a power-down), %0d denies, %0d power-ups, %0d power-downs, %0d wakes from idle, %0d idle time-outs",
        accepts, late_accepts, denies, power_ups, power_downs, wakes, idle_expiries);
    $display("PASS tb_mar_pwr tiles: %0d taken, %0d dropped, %0d quadrant cycles on only for tiles",
             tile_takes, tile_drops, held_by_tiles);
    $display("PASS tb_mar_pwr switch failures: %0d, limits 0, 1, 37, 200 and %0d", failures_seen,
             LimitMax);
    $finish;
  end

endmodule
