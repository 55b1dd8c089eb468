module tb_mar_cell;
  import mar_pkg::*;

  parameter int unsigned SEED = 1;
  parameter int unsigned CYCLES = 200000;

  logic                     clk;
  logic                     rst_n;
  mar_mode_e                mode;
  mar_operand_t             a_in;
  logic                     a_in_valid;
  logic                     a_in_first;
  logic                     a_in_last;
  logic                     a_in_acc;
  mar_operand_t             b_in;
  mar_operand_t             a_out;
  logic                     a_out_valid;
  logic                     a_out_first;
  logic                     a_out_last;
  logic                     a_out_acc;
  mar_operand_t             b_out;
  logic                     drain_shift;
  logic                     drain_acc;
  logic         [ACC_W-1:0] drain_in;
  logic         [ACC_W-1:0] drain_out;

  mar_cell #(
      .CFG(MAR_CFG_FULL)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .mode       (mode),
      .a_in       (a_in),
      .a_in_valid (a_in_valid),
      .a_in_first (a_in_first),
      .a_in_last  (a_in_last),
      .a_in_acc   (a_in_acc),
      .b_in       (b_in),
      .a_out      (a_out),
      .a_out_valid(a_out_valid),
      .a_out_first(a_out_first),
      .a_out_last (a_out_last),
      .a_out_acc  (a_out_acc),
      .b_out      (b_out),
      .drain_shift(drain_shift),
      .drain_acc  (drain_acc),
      .drain_in   (drain_in),
      .drain_out  (drain_out)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // reference model state after the last clock edge
  typedef struct {
    bit valid;
    bit first;
    bit zero;
    bit acc;
    int product;
  } stage_t;

  mar_operand_t        model_a;
  bit                  model_a_known;
  mar_operand_t        model_b;
  bit                  model_b_known;
  bit                  model_valid;
  bit                  model_first;
  bit                  model_last;
  bit                  model_acc;
  stage_t              stage_m;
  stage_t              stage_a;
  int                  model_sum      [2];
  bit                  model_sum_known[2];

  // stimulus state
  int unsigned         tile_len;
  int unsigned         tile_step;
  bit                  tile_acc;
  int unsigned         zero_pct;
  int unsigned         bubble_pct;
  int unsigned         idle_cycles;
  int unsigned         pause;
  int unsigned         pair_writes;
  longint              cycle;
  int unsigned         writes;
  int unsigned         zero_firsts;
  int unsigned         shifts;
  int unsigned         held_mul;

  // hold checks
  logic         [ 7:0] mul_a_prev;
  logic         [ 7:0] mul_b_prev;
  logic         [15:0] product_prev;
  logic         [31:0] acc_prev       [2];
  bit                  mul_hold;
  bit                  product_hold;
  bit                  acc_hold       [2];

  function automatic int nibble(int value);
    return (value & 8) != 0 ? (value & 7) - 8 : (value & 7);
  endfunction

  function automatic int mac(int a, int b, mar_mode_e m);
    if (m == MODE_I4I4) return nibble(a) * nibble(b) + nibble(a >> 4) * nibble(b >> 4);
    return (a >= 128 ? a - 256 : a) * (b >= 128 ? b - 256 : b);
  endfunction

  function automatic int pick(int unsigned pct);
    if ($urandom_range(99) < pct) return 0;
    return int'($urandom_range(255));
  endfunction

  task automatic check_outputs();
    if (a_out.zero !== model_a.zero || a_out_valid !== model_valid) begin
      $fatal(1, "cycle %0d: a flags %b/%b, expected %b/%b", cycle, a_out.zero, a_out_valid,
             model_a.zero, model_valid);
    end
    if (model_valid && (a_out_first !== model_first || a_out_last !== model_last
        || a_out_acc !== model_acc)) begin
      $fatal(1, "cycle %0d: a tags wrong", cycle);
    end
    if (model_a_known && a_out.data !== model_a.data) begin
      $fatal(1, "cycle %0d: a data %h, expected %h", cycle, a_out.data, model_a.data);
    end
    if (b_out.zero !== model_b.zero) $fatal(1, "cycle %0d: b zero flag wrong", cycle);
    if (model_b_known && b_out.data !== model_b.data) begin
      $fatal(1, "cycle %0d: b data %h, expected %h", cycle, b_out.data, model_b.data);
    end
    if (model_sum_known[drain_acc] && drain_out !== 32'(model_sum[drain_acc])) begin
      $fatal(1, "cycle %0d: accumulator %0d is %0d, expected %0d", cycle, drain_acc,
             $signed(drain_out), model_sum[drain_acc]);
    end
    if (mul_hold && (u_dut.mul_a_q !== mul_a_prev || u_dut.mul_b_q !== mul_b_prev)) begin
      $fatal(1, "cycle %0d: multiplier inputs moved on a zero product", cycle);
    end
    if (product_hold && u_dut.product_q !== product_prev) begin
      $fatal(1, "cycle %0d: product register moved on a zero product", cycle);
    end
    for (int x = 0; x < 2; x++) begin
      if (acc_hold[x] && u_dut.acc_q[x] !== acc_prev[x]) begin
        $fatal(1, "cycle %0d: accumulator %0d moved without a write", cycle, x);
      end
    end
  endtask

  task automatic drive();
    int a_value;
    int b_value;
    bit issue;
    bit collide;
    bit pipe_empty;

    pipe_empty = !stage_m.valid && !stage_a.valid;
    if (tile_step == tile_len && pipe_empty && idle_cycles > 2 && $urandom_range(9) == 0) begin
      mode = $urandom_range(3) == 0 ? MODE_I4I4 : MODE_I8I8;
      zero_pct = $urandom_range(2) * 40;
      bubble_pct = $urandom_range(1) * 30;
    end

    // pause between some tiles so the mode and the zero density can change
    if (pause == 0 && tile_step == tile_len && $urandom_range(7) == 0) pause = 4;
    issue = (pause == 0) && ($urandom_range(99) >= bubble_pct);
    if (pause != 0) pause--;
    if (issue && tile_step == tile_len) begin
      tile_len  = $urandom_range(1, $urandom_range(1) ? 3 : 40);
      tile_step = 0;
      tile_acc  = !tile_acc;
    end
    a_value = pick(zero_pct);
    b_value = pick(zero_pct);

    // a zero first k must still clear the accumulator
    if (issue && tile_step == 0 && $urandom_range(3) == 0) a_value = 0;
    a_in.zero = (a_value == 0);
    a_in.data = a_in.zero ? OPD_W'($urandom) : OPD_W'(a_value);
    b_in.zero = (b_value == 0);
    b_in.data = b_in.zero ? OPD_W'($urandom) : OPD_W'(b_value);
    a_in_valid = issue;
    a_in_acc = issue ? tile_acc : 1'($urandom);
    a_in_first = issue ? (tile_step == 0) : 1'($urandom);
    a_in_last = issue ? (tile_step == tile_len - 1) : 1'($urandom);

    // shift the accumulator that stage A does not write this cycle
    drain_acc = 1'($urandom);
    collide = stage_a.valid && (stage_a.first || !stage_a.zero) && stage_a.acc == drain_acc;
    drain_shift = !collide && ($urandom_range(3) == 0);
    drain_in = $urandom;
  endtask

  task automatic drive_idle();
    a_in = '{zero: 1'b1, data: '0};
    b_in = '{zero: 1'b1, data: '0};
    a_in_valid = 1'b0;
    a_in_first = 1'b0;
    a_in_last = 1'b0;
    a_in_acc = 1'b0;
    drain_shift = 1'b0;
  endtask

  task automatic update_model();
    stage_t incoming;

    // stage A
    if (stage_a.valid && (stage_a.first || !stage_a.zero)) begin
      if (stage_a.first) model_sum[stage_a.acc] = stage_a.zero ? 0 : stage_a.product;
      else model_sum[stage_a.acc] += stage_a.product;
      model_sum_known[stage_a.acc] = model_sum_known[stage_a.acc] || stage_a.first;
      writes++;
      if (mode == MODE_I4I4) pair_writes++;
      if (stage_a.first && stage_a.zero) zero_firsts++;
    end
    if (drain_shift) begin
      model_sum[drain_acc] = int'(drain_in);
      model_sum_known[drain_acc] = 1'b1;
      shifts++;
    end

    // hold expectations for the next edge
    mul_a_prev = u_dut.mul_a_q;
    mul_b_prev = u_dut.mul_b_q;
    product_prev = u_dut.product_q;
    acc_prev[0] = u_dut.acc_q[0];
    acc_prev[1] = u_dut.acc_q[1];
    mul_hold = !(a_in_valid && !a_in.zero && !b_in.zero);
    product_hold = !(stage_m.valid && !stage_m.zero);
    for (int x = 0; x < 2; x++) begin
      acc_hold[x] = !(drain_shift && drain_acc == 1'(x))
          && !(stage_a.valid && (stage_a.first || !stage_a.zero) && stage_a.acc == 1'(x));
    end
    if (mul_hold && a_in_valid) held_mul++;

    // pipeline
    stage_a = stage_m;
    incoming.valid = a_in_valid;
    incoming.first = a_in_first;
    incoming.zero = a_in.zero || b_in.zero;
    incoming.acc = a_in_acc;
    incoming.product = incoming.zero ? 0 : mac(int'(a_in.data[7:0]), int'(b_in.data[7:0]), mode);
    stage_m = incoming;

    // forwarded operands
    model_a.zero = a_in.zero;
    if (!a_in.zero) begin
      model_a.data  = a_in.data;
      model_a_known = 1'b1;
    end
    model_b.zero = b_in.zero;
    if (!b_in.zero) begin
      model_b.data  = b_in.data;
      model_b_known = 1'b1;
    end
    model_valid = a_in_valid;
    model_first = a_in_first;
    model_last  = a_in_last;
    model_acc   = a_in_acc;

    if (a_in_valid) begin
      tile_step++;
      idle_cycles = 0;
    end else begin
      idle_cycles++;
    end
  endtask

  task automatic reset_model();
    model_a.zero = 1'b1;
    model_b.zero = 1'b1;
    model_valid = 1'b0;
    model_first = 1'b0;
    model_last = 1'b0;
    model_acc = 1'b0;
    stage_m = '{default: 0};
    stage_a = '{default: 0};
    mul_hold = 1'b0;
    product_hold = 1'b0;
    acc_hold = '{1'b0, 1'b0};
    tile_len = 0;
    tile_step = 0;
    pause = 0;
  endtask

  initial begin
    int unsigned seed_value;
    seed_value = SEED;
    void'($urandom(seed_value));
    mode = MODE_I8I8;
    drive_idle();
    drain_acc = 1'b0;
    drain_in = '0;
    zero_pct = 0;
    bubble_pct = 0;
    model_sum_known = '{1'b0, 1'b0};
    model_a_known = 1'b0;
    model_b_known = 1'b0;
    tile_acc = 1'b1;
    reset_model();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    update_model();

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      check_outputs();

      // a reset in mid-traffic clears the pipeline but not the data registers
      if (cycle == CYCLES / 2) begin
        rst_n = 1'b0;
        reset_model();
        drive_idle();
        update_model();
        @(negedge clk);
        check_outputs();
        rst_n = 1'b1;
      end
      drive();
      update_model();
    end

    if (writes == 0 || pair_writes == 0 || zero_firsts == 0 || shifts == 0 || held_mul == 0) begin
      $fatal(1, "stimulus too weak: %0d writes, %0d int4, %0d zero first k, %0d shifts, %0d holds",
             writes, pair_writes, zero_firsts, shifts, held_mul);
    end
    $display("cycles %0d", cycle);
    $display(
        "PASS tb_mar_cell: %0d accumulator writes (%0d int4), %0d zero first k, %0d shifts, %0d held multiplier loads",
        writes, pair_writes, zero_firsts, shifts, held_mul);
    $finish;
  end

endmodule
