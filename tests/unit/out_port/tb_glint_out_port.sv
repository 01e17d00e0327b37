// Unit bench of glint_out_port: directed corners and random push / credit
// traffic. Every output is compared each cycle with a counter model of the
// credits in hand and a model of the output flops, written from the
// specification's output channel rules.
module tb_glint_out_port;
  import glint_pkg::*;
  import glint_bench_pkg::*;

  parameter int unsigned OUT_CREDITS = 4;

  localparam int unsigned CLK_HALF_PERIOD = 5;
  localparam int unsigned DRIVE_DELAY = 1;
  localparam int unsigned MAX_RESET_SKEW = 2;
  localparam int unsigned MAX_CYCLES = 100_000;
  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned RANDOM_CYCLES = 40_000;
  localparam int unsigned PHASE_CYCLES = 300;
  localparam int unsigned RESET_ODDS = 700;
  localparam int unsigned MAX_RESET_CYCLES = 3;
  localparam int unsigned VIOLATE_PERCENT_MAX = 5;
  localparam int unsigned HALT_PERCENT_MAX = 20;
  localparam int unsigned DIRECTED_CYCLES = 400;
  localparam int unsigned HOLD_CYCLES = 3;
  localparam int unsigned FIRST_RESET_CYCLES = 2;
  localparam int unsigned SHORT_RESET_CYCLES = 1;
  localparam int unsigned COIN_PERCENT = 50;
  localparam int unsigned DIRECTED_PUSH_PERCENT = 70;
  localparam int unsigned RESET_ROUNDS = 12;
  localparam int unsigned SATURATION_ROUNDS = 8;
  localparam int unsigned MAX_EXTRA_CREDITS = 3;

  logic  clk;
  // The unit's flops reset asynchronously on rst_ni and its assertions are
  // disabled by rst_ni on the clock, so the net is used both ways.
  /* verilator lint_off SYNCASYNCNET */
  logic  rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic  push;
  data_t push_data;
  logic  halt;
  logic  out_valid;
  data_t out_data;
  logic  out_credit;
  logic  credit_avail;
  logic  flit_sent;
  logic  overflow;

  glint_out_port #(
      .OUT_CREDITS(OUT_CREDITS)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .push_i        (push),
      .push_data_i   (push_data),
      .halt_i        (halt),
      .out_valid_o   (out_valid),
      .out_data_o    (out_data),
      .out_credit_i  (out_credit),
      .credit_avail_o(credit_avail),
      .flit_sent_o   (flit_sent),
      .overflow_o    (overflow)
  );

  // Model state: the credits in hand and the output flops.
  int unsigned model_credits;
  logic        model_valid;
  data_t       model_data;

  int unsigned cycle_index;  // cycles since the last reset release
  int unsigned seen_push;
  int unsigned seen_halted_push;
  int unsigned seen_overflow;
  int unsigned seen_overflow_with_push;
  int unsigned seen_exhausted;
  int unsigned seen_reset_valid;
  int unsigned seen_overflow_halted;

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF_PERIOD) clk = ~clk;
  end

  // Counts, error messages and the pass rule; built first thing in the
  // test's initial block.
  glint_bench_checker checks;

  // rst_n changes only here, together with the checker's copy, so that an
  // error message reported in any process says whether it came in reset.
  function automatic void drive_reset(logic level);
    rst_n = level;
    checks.reset_n = level;
  endfunction

  function automatic void model_reset();
    if (model_valid) seen_reset_valid++;
    model_credits = OUT_CREDITS;
    model_valid   = 1'b0;
    model_data    = '0;
  endfunction

  function automatic void check_outputs();
    checks.check_bit("out_valid_o", out_valid, model_valid);
    checks.check_bit("flit_sent_o", flit_sent, model_valid);
    checks.check_byte("out_data_o", out_data, model_data);
    checks.check_bit("credit_avail_o", credit_avail, model_credits != 0);
    checks.check_bit("overflow_o", overflow, out_credit && model_credits == OUT_CREDITS);
  endfunction

  // Credits in hand after the edge: a push that loads the flops uses one and
  // out_credit_i adds one. The count saturates at OUT_CREDITS, so a credit
  // that overflows with no push in its cycle is not counted, and one that
  // comes with a push leaves OUT_CREDITS in hand.
  function automatic int unsigned next_credits(logic spend);
    int unsigned after_cycle;
    after_cycle = model_credits - int'(spend) + int'(out_credit);
    return (after_cycle > OUT_CREDITS) ? OUT_CREDITS : after_cycle;
  endfunction

  function automatic void model_step();
    logic spend;
    spend = push && !halt;
    if (push && model_credits == 0) checks.report_error("bench drove push_i without a credit");
    if (spend) seen_push++;
    if (push && halt) seen_halted_push++;
    if (out_credit && model_credits == OUT_CREDITS) seen_overflow++;
    if (out_credit && model_credits == OUT_CREDITS && spend) seen_overflow_with_push++;
    if (out_credit && model_credits == OUT_CREDITS && halt) seen_overflow_halted++;
    model_credits = next_credits(spend);
    if (model_credits == 0) seen_exhausted++;
    model_valid = spend;
    if (spend) model_data = push_data;
  endfunction

  // Checks at mid-cycle, when inputs and combinational outputs are settled;
  // the model then takes the edge that ends the cycle.
  initial begin
    cycle_index = 0;
    forever begin
      @(negedge clk);
      checks.start_cycle(cycle_index);
      if (!rst_n) begin
        model_reset();
        check_outputs();
        cycle_index = 0;
      end else begin
        check_outputs();
        model_step();
        cycle_index++;
      end
    end
  end

  task automatic next_cycle();
    @(posedge clk);
    #(DRIVE_DELAY);
  endtask

  task automatic settle();
    @(negedge clk);
    #(DRIVE_DELAY);
  endtask

  task automatic idle_inputs();
    push       = 1'b0;
    push_data  = data_t'($urandom);
    halt       = 1'b0;
    out_credit = 1'b0;
  endtask

  // Called just after an edge. Asserts rst_ni inside the cycle and releases
  // it just after an edge. The receiver is reset with the port, so it
  // returns no credit meanwhile.
  task automatic apply_reset(int unsigned reset_cycles);
    idle_inputs();
    repeat ($urandom_range(MAX_RESET_SKEW, 0)) #(DRIVE_DELAY);
    drive_reset(1'b0);
    repeat (reset_cycles) begin
      push_data = data_t'($urandom);
      next_cycle();
    end
    drive_reset(1'b1);
  endtask

  // out_valid_o and out_data_o one cycle after each push, out_data_o held
  // between flits; the receiver returns each credit as soon as it sees the
  // flit.
  task automatic test_push_valid();
    int unsigned credits_in_hand;
    logic        pushed_last_cycle;
    data_t       last_data;
    apply_reset(FIRST_RESET_CYCLES);
    credits_in_hand   = OUT_CREDITS;
    pushed_last_cycle = 1'b0;
    last_data         = '0;
    for (int unsigned index = 0; index < DIRECTED_CYCLES; index++) begin
      push       = (credits_in_hand != 0) && chance(DIRECTED_PUSH_PERCENT);
      push_data  = data_t'($urandom);
      out_credit = pushed_last_cycle;
      settle();
      checks.check_bit("out_valid_o the cycle after a push", out_valid, pushed_last_cycle);
      checks.check_byte("out_data_o holds the last pushed flit", out_data, last_data);
      if (out_credit) credits_in_hand++;
      if (push) begin
        credits_in_hand--;
        last_data = push_data;
      end
      pushed_last_cycle = push;
      next_cycle();
    end
    idle_inputs();
    settle();
    checks.check_bit("out_valid_o after the last push", out_valid, pushed_last_cycle);
    next_cycle();
  endtask

  // halt_i blocks the output flops and spends no credit.
  task automatic test_halt();
    data_t first_data;
    apply_reset(FIRST_RESET_CYCLES);
    push      = 1'b1;
    halt      = 1'b1;
    push_data = data_t'($urandom);
    next_cycle();
    idle_inputs();
    out_credit = 1'b1;
    settle();
    checks.check_bit("out_valid_o after a halted push", out_valid, 1'b0);
    checks.check_byte("out_data_o after a halted push", out_data, '0);
    checks.check_bit("credit_avail_o after a halted push", credit_avail, 1'b1);
    checks.check_bit("overflow_o shows the halted push kept its credit", overflow, 1'b1);
    next_cycle();
    apply_reset(SHORT_RESET_CYCLES);
    first_data = data_t'($urandom);
    push       = 1'b1;
    push_data  = first_data;
    next_cycle();
    push_data = ~first_data;
    halt      = 1'b1;
    push      = (OUT_CREDITS > 1);
    settle();
    checks.check_bit("out_valid_o after a push", out_valid, 1'b1);
    checks.check_byte("out_data_o after a push", out_data, first_data);
    next_cycle();
    push       = 1'b0;
    out_credit = 1'b1;
    next_cycle();
    out_credit = 1'b0;
    for (int unsigned index = 0; index < OUT_CREDITS + HOLD_CYCLES; index++) begin
      push      = 1'b1;
      push_data = data_t'($urandom);
      settle();
      checks.check_bit("out_valid_o while halted", out_valid, 1'b0);
      checks.check_byte("out_data_o holds while halted", out_data, first_data);
      next_cycle();
    end
    idle_inputs();
    out_credit = 1'b1;
    settle();
    checks.check_bit("overflow_o after halted pushes", overflow, 1'b1);
    next_cycle();
    idle_inputs();
  endtask

  // Credit overflow exactly with OUT_CREDITS in hand, also when a push
  // spends a credit in the same cycle; none one below.
  task automatic test_credit_overflow();
    apply_reset(FIRST_RESET_CYCLES);
    out_credit = 1'b1;
    settle();
    checks.check_bit("overflow_o at OUT_CREDITS in hand", overflow, 1'b1);
    next_cycle();
    apply_reset(SHORT_RESET_CYCLES);
    push      = 1'b1;
    push_data = data_t'($urandom);
    settle();
    checks.check_bit("overflow_o without a credit pulse", overflow, 1'b0);
    next_cycle();
    idle_inputs();
    out_credit = 1'b1;
    settle();
    checks.check_bit("overflow_o one below OUT_CREDITS", overflow, 1'b0);
    next_cycle();
    settle();
    checks.check_bit("overflow_o after the credit came back", overflow, 1'b1);
    next_cycle();
    apply_reset(SHORT_RESET_CYCLES);
    push       = 1'b1;
    push_data  = data_t'($urandom);
    out_credit = 1'b1;
    settle();
    checks.check_bit("overflow_o at OUT_CREDITS in hand in a push cycle", overflow, 1'b1);
    next_cycle();
    idle_inputs();
    settle();
    checks.check_bit("out_valid_o after the overflow push", out_valid, 1'b1);
    next_cycle();
    apply_reset(SHORT_RESET_CYCLES);
    push      = 1'b1;
    push_data = data_t'($urandom);
    next_cycle();
    push       = 1'b1;
    out_credit = 1'b1;
    if (OUT_CREDITS == 1) push = 1'b0;
    settle();
    checks.check_bit("overflow_o one below OUT_CREDITS in a push cycle", overflow, 1'b0);
    next_cycle();
    idle_inputs();
    for (int unsigned index = 0; index < OUT_CREDITS; index++) begin
      out_credit = (model_credits < OUT_CREDITS);
      next_cycle();
    end
    out_credit = 1'b1;
    settle();
    checks.check_bit("overflow_o once refilled", overflow, 1'b1);
    next_cycle();
    idle_inputs();
    if (seen_overflow_with_push == 0)
      checks.report_error("no overflow in a push cycle was reached");
  endtask

  // Pushing every credit drops credit_avail_o in the next cycle; a credit in
  // cycle t raises it in t+1, not in t.
  task automatic test_credits_exhausted();
    apply_reset(FIRST_RESET_CYCLES);
    for (int unsigned index = 0; index < OUT_CREDITS; index++) begin
      push      = 1'b1;
      push_data = data_t'($urandom);
      settle();
      checks.check_bit("credit_avail_o while credits remain", credit_avail, 1'b1);
      next_cycle();
    end
    idle_inputs();
    repeat (HOLD_CYCLES) begin
      settle();
      checks.check_bit("credit_avail_o with no credit in hand", credit_avail, 1'b0);
      next_cycle();
    end
    out_credit = 1'b1;
    settle();
    checks.check_bit("credit_avail_o in the credit pulse cycle", credit_avail, 1'b0);
    next_cycle();
    out_credit = 1'b0;
    push       = 1'b1;
    push_data  = data_t'($urandom);
    settle();
    checks.check_bit("credit_avail_o the cycle after the credit", credit_avail, 1'b1);
    next_cycle();
    push = 1'b0;
    settle();
    checks.check_bit("out_valid_o after the push on the returned credit", out_valid, 1'b1);
    checks.check_bit("credit_avail_o after spending it", credit_avail, 1'b0);
    next_cycle();
    // A credit in the cycle of the push that spends the last one.
    out_credit = 1'b1;
    next_cycle();
    push       = 1'b1;
    out_credit = 1'b1;
    settle();
    checks.check_bit("credit_avail_o with one credit", credit_avail, 1'b1);
    next_cycle();
    idle_inputs();
    settle();
    checks.check_bit("credit_avail_o after a push and a credit in one cycle", credit_avail, 1'b1);
    next_cycle();
  endtask

  // After a credit overflow the count stays at OUT_CREDITS: further
  // overflowing credits are flagged again, exactly OUT_CREDITS pushes then
  // empty it and exactly OUT_CREDITS returns fill it. An overflowing credit
  // in the cycle of a push is added while the push uses one, which leaves
  // OUT_CREDITS in hand.
  task automatic test_credit_saturation();
    int unsigned extra_credits;
    apply_reset(FIRST_RESET_CYCLES);
    for (int unsigned round = 0; round < SATURATION_ROUNDS; round++) begin
      extra_credits = $urandom_range(MAX_EXTRA_CREDITS, 1);
      repeat (extra_credits) begin
        out_credit = 1'b1;
        settle();
        checks.check_bit("overflow_o on a credit beyond OUT_CREDITS", overflow, 1'b1);
        checks.check_bit("credit_avail_o while saturated", credit_avail, 1'b1);
        next_cycle();
      end
      idle_inputs();
      if (round[0]) begin
        push       = 1'b1;
        push_data  = data_t'($urandom);
        out_credit = 1'b1;
        settle();
        checks.check_bit("overflow_o on a credit beyond OUT_CREDITS with a push", overflow, 1'b1);
        next_cycle();
        idle_inputs();
        out_credit = 1'b1;
        settle();
        checks.check_bit("out_valid_o after the push with an overflowing credit", out_valid, 1'b1);
        checks.check_bit("overflow_o after a push with an overflowing credit", overflow, 1'b1);
        next_cycle();
        idle_inputs();
      end
      for (int unsigned index = 0; index < OUT_CREDITS; index++) begin
        push      = 1'b1;
        push_data = data_t'($urandom);
        settle();
        checks.check_bit("credit_avail_o while spending after an overflow", credit_avail, 1'b1);
        next_cycle();
      end
      idle_inputs();
      settle();
      checks.check_bit("credit_avail_o after OUT_CREDITS pushes after an overflow", credit_avail,
                       1'b0);
      next_cycle();
      for (int unsigned index = 0; index < OUT_CREDITS; index++) begin
        out_credit = 1'b1;
        settle();
        checks.check_bit("overflow_o while refilling after an overflow", overflow, 1'b0);
        next_cycle();
      end
      idle_inputs();
    end
    out_credit = 1'b1;
    settle();
    checks.check_bit("overflow_o once refilled after the rounds", overflow, 1'b1);
    next_cycle();
    idle_inputs();
  endtask

  // Reset with a flit on the output and credits spent.
  task automatic test_reset_mid();
    for (int unsigned round = 0; round < RESET_ROUNDS; round++) begin
      apply_reset($urandom_range(MAX_RESET_CYCLES, 1));
      for (int unsigned index = 0; index < OUT_CREDITS; index++) begin
        push      = 1'b1;
        push_data = data_t'($urandom) | data_t'(1);
        next_cycle();
      end
      idle_inputs();
      repeat ($urandom_range(MAX_RESET_SKEW, 0)) #(DRIVE_DELAY);
      drive_reset(1'b0);
      settle();
      checks.check_bit("out_valid_o in reset", out_valid, 1'b0);
      checks.check_byte("out_data_o in reset", out_data, '0);
      checks.check_bit("credit_avail_o in reset", credit_avail, 1'b1);
      next_cycle();
      drive_reset(1'b1);
      out_credit = 1'b1;
      settle();
      checks.check_bit("overflow_o right after reset", overflow, 1'b1);
      next_cycle();
      idle_inputs();
    end
    if (seen_reset_valid == 0)
      checks.report_error("no reset with a flit on the output was reached");
  endtask

  // Random traffic in phases of different push, credit, halt and violation
  // rates, with resets at random cycles.
  task automatic test_random();
    int unsigned push_percent;
    int unsigned return_percent;
    int unsigned halt_percent;
    int unsigned violate_percent;
    push_percent    = 50;
    return_percent  = 50;
    halt_percent    = 0;
    violate_percent = 0;
    apply_reset(FIRST_RESET_CYCLES);
    for (int unsigned index = 0; index < RANDOM_CYCLES; index++) begin
      if (index % PHASE_CYCLES == 0) begin
        push_percent    = $urandom_range(PERCENT_MAX, 0);
        return_percent  = $urandom_range(PERCENT_MAX, 0);
        halt_percent    = chance(COIN_PERCENT) ? $urandom_range(HALT_PERCENT_MAX, 0) : 0;
        violate_percent = chance(COIN_PERCENT) ? $urandom_range(VIOLATE_PERCENT_MAX, 0) : 0;
      end
      if ($urandom_range(RESET_ODDS - 1, 0) == 0) apply_reset($urandom_range(MAX_RESET_CYCLES, 1));
      push_data = data_t'($urandom);
      push = (model_credits != 0) && chance(push_percent);
      halt = chance(halt_percent);
      out_credit = (model_credits < OUT_CREDITS) ? chance(return_percent) : chance(violate_percent);
      next_cycle();
    end
    idle_inputs();
    next_cycle();
    if (seen_push == 0) checks.report_error("random traffic pushed nothing");
    if (seen_halted_push == 0) checks.report_error("random traffic had no halted push");
    if (seen_overflow == 0) checks.report_error("random traffic reached no credit overflow");
    if (seen_exhausted == 0) checks.report_error("random traffic never spent every credit");
    if (seen_reset_valid == 0) checks.report_error("random traffic had no reset with a flit out");
    if (seen_overflow_with_push == 0)
      checks.report_error("random traffic had no overflow in a push cycle");
    if (seen_overflow_halted == 0)
      checks.report_error("random traffic had no overflow while halted");
  endtask

  initial begin
    string       test_name;
    int unsigned seed;
    checks                  = new("tb_glint_out_port", MAX_ERRORS, MAX_CYCLES);
    seen_overflow_halted    = 0;
    seen_push               = 0;
    seen_halted_push        = 0;
    seen_overflow           = 0;
    seen_overflow_with_push = 0;
    seen_exhausted          = 0;
    seen_reset_valid        = 0;
    model_valid             = 1'b0;
    model_reset();
    drive_reset(1'b0);
    idle_inputs();
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    void'($urandom(seed));
    $display("tb_glint_out_port: TEST=%s SEED=%0d OUT_CREDITS=%0d", test_name, seed, OUT_CREDITS);
    next_cycle();
    case (test_name)
      "push_valid": test_push_valid();
      "halt": test_halt();
      "credit_overflow": test_credit_overflow();
      "credits_exhausted": test_credits_exhausted();
      "credit_saturation": test_credit_saturation();
      "reset_mid": test_reset_mid();
      "random": test_random();
      default: checks.report_error($sformatf("unknown test %s", test_name));
    endcase
    repeat (2) next_cycle();
    $display("tb_glint_out_port: %0d checks, %0d pushes, %0d halted pushes, %0d exhausted cycles",
             checks.check_count, seen_push, seen_halted_push, seen_exhausted);
    $display("tb_glint_out_port: %0d overflow cycles (%0d with a push, %0d halted)", seen_overflow,
             seen_overflow_with_push, seen_overflow_halted);
    checks.finish_test();
  end

endmodule
