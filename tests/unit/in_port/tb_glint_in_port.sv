// Unit bench of glint_in_port: directed corners and random write / pop
// traffic. Every output is compared each cycle with a queue model of the
// buffer and a counter model of the sender's credits, both written from the
// specification's input channel rules.
module tb_glint_in_port;
  import glint_pkg::*;
  import glint_bench_pkg::*;

  parameter int unsigned IN_CREDITS = 4;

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
  localparam int unsigned DIRECTED_ROUNDS = 12;
  localparam int unsigned DIRECTED_CYCLES = 400;
  localparam int unsigned FIRST_RESET_CYCLES = 2;
  localparam int unsigned COIN_PERCENT = 50;
  localparam int unsigned DIRECTED_SEND_PERCENT = 60;
  localparam int unsigned DRAIN_GAP_PERCENT = 30;

  logic  clk;
  // The unit's flops reset asynchronously on rst_ni and its assertions are
  // disabled by rst_ni on the clock, so the net is used both ways.
  /* verilator lint_off SYNCASYNCNET */
  logic  rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic  in_valid;
  data_t in_data;
  logic  pop;
  logic  in_credit;
  logic  not_empty;
  data_t head_data;
  logic  overflow;

  glint_in_port #(
      .IN_CREDITS(IN_CREDITS)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_data_i  (in_data),
      .in_credit_o(in_credit),
      .pop_i      (pop),
      .not_empty_o(not_empty),
      .head_data_o(head_data),
      .overflow_o (overflow)
  );

  typedef data_t flit_queue_t[$];

  // Model state: buffer contents in order, credits the sender holds, and the
  // in_credit_o pulse owed for a pop of the previous cycle.
  flit_queue_t model_buffer;

  int unsigned model_sender_credits;
  logic        model_credit_pulse;

  // The channel as its partners see it, from the port's outputs only: the
  // sender's own credit count, fed by in_credit_o pulses, and the occupancy
  // from flits taken without overflow_o and from pops. The specification's
  // invariant is checked on these every cycle.
  int unsigned observed_sender_credits;
  int unsigned observed_occupancy;

  int unsigned cycle_index;  // cycles since the last reset release
  int unsigned seen_overflow;
  int unsigned seen_write_pop;
  int unsigned seen_full;
  int unsigned seen_credit_pulse;
  int unsigned seen_reset_buffered;
  int unsigned seen_credit_cycle_overflow;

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

  function automatic int unsigned model_occupancy();
    return int'(model_buffer.size());
  endfunction

  function automatic void model_reset();
    if (model_occupancy() != 0) seen_reset_buffered++;
    model_buffer.delete();
    model_sender_credits    = IN_CREDITS;
    model_credit_pulse      = 1'b0;
    observed_sender_credits = IN_CREDITS;
    observed_occupancy      = 0;
  endfunction

  function automatic void check_invariant();
    checks.check_count++;
    if (observed_occupancy + observed_sender_credits + int'(in_credit) != IN_CREDITS) begin
      checks.report_error($sformatf(
                          "occupancy %0d + sender credits %0d + in_credit_o %b differs from IN_CREDITS",
                          observed_occupancy,
                          observed_sender_credits,
                          in_credit
                          ));
    end
    checks.check_bit("not_empty_o against the observed occupancy", not_empty,
                     observed_occupancy != 0);
  endfunction

  // The sender spends a credit per flit it sends while holding one; the
  // port keeps a flit it did not flag as an overflow.
  function automatic void observed_step();
    if (in_valid && !overflow) observed_occupancy++;
    if (pop && observed_occupancy != 0) observed_occupancy--;
    if (in_valid && observed_sender_credits != 0) observed_sender_credits--;
    if (in_credit) observed_sender_credits++;
  endfunction

  function automatic void check_outputs();
    logic expect_overflow;
    expect_overflow = rst_n && in_valid && (model_sender_credits == 0);
    checks.check_bit("in_credit_o", in_credit, model_credit_pulse);
    checks.check_bit("not_empty_o", not_empty, model_occupancy() != 0);
    if (model_occupancy() != 0) checks.check_byte("head_data_o", head_data, model_buffer[0]);
    checks.check_bit("overflow_o", overflow, expect_overflow);
    if (model_occupancy() + model_sender_credits + int'(model_credit_pulse) != IN_CREDITS) begin
      checks.report_error(
          "model: occupancy + sender credits + credit pulse differs from IN_CREDITS");
    end
  endfunction

  // End of a cycle out of reset: the flit is stored only if the sender held a
  // credit, a pop frees the head, the pulse follows the pop by one cycle and
  // becomes a sender credit at the end of the pulse cycle.
  function automatic void model_step();
    logic write;
    write = in_valid && (model_sender_credits != 0);
    if (pop && model_occupancy() == 0) checks.report_error("bench drove pop_i on an empty buffer");
    if (in_valid && !write) seen_overflow++;
    if (in_valid && !write && model_credit_pulse) seen_credit_cycle_overflow++;
    if (write && pop) seen_write_pop++;
    if (model_credit_pulse) seen_credit_pulse++;
    if (pop && model_occupancy() != 0) void'(model_buffer.pop_front());
    if (write) begin
      model_buffer.push_back(in_data);
      model_sender_credits--;
    end
    if (model_credit_pulse) model_sender_credits++;
    model_credit_pulse = pop;
    if (model_occupancy() == IN_CREDITS) seen_full++;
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
        check_invariant();
        observed_step();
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
    in_valid = 1'b0;
    in_data  = data_t'($urandom);
    pop      = 1'b0;
  endtask

  // Called just after an edge. Asserts rst_ni inside the cycle and releases
  // it just after an edge, as a reset synchronizer would; flits keep coming
  // during reset and must not be received.
  task automatic apply_reset(int unsigned reset_cycles);
    pop = 1'b0;
    repeat ($urandom_range(MAX_RESET_SKEW, 0)) #(DRIVE_DELAY);
    drive_reset(1'b0);
    repeat (reset_cycles) begin
      in_valid = 1'($urandom);
      in_data  = data_t'($urandom);
      next_cycle();
    end
    drive_reset(1'b1);
    idle_inputs();
  endtask

  task automatic send_flit(data_t value);
    in_valid = 1'b1;
    in_data  = value;
  endtask

  // Overflow exactly when the sender holds no credit, including the cycle
  // of the in_credit_o pulse; the overflowing flit is never stored.
  task automatic test_overflow();
    flit_queue_t sent;
    data_t value;
    apply_reset(FIRST_RESET_CYCLES);
    for (int unsigned index = 0; index < IN_CREDITS; index++) begin
      value = data_t'($urandom);
      send_flit(value);
      sent.push_back(value);
      settle();
      checks.check_bit("overflow_o while the sender holds credits", overflow, 1'b0);
      next_cycle();
    end
    send_flit(~sent[0]);
    settle();
    checks.check_bit("overflow_o with zero sender credits", overflow, 1'b1);
    checks.check_bit("not_empty_o with a full buffer", not_empty, 1'b1);
    next_cycle();
    idle_inputs();
    settle();
    checks.check_bit("overflow_o without a flit", overflow, 1'b0);
    next_cycle();
    pop = 1'b1;
    settle();
    checks.check_byte("head_data_o after the overflow", head_data, sent[0]);
    next_cycle();
    void'(sent.pop_front());
    // Pulse cycle: the freed credit may be spent only from the next cycle.
    pop   = 1'b0;
    value = data_t'($urandom);
    send_flit(value);
    settle();
    checks.check_bit("in_credit_o after the pop", in_credit, 1'b1);
    checks.check_bit("overflow_o in the credit pulse cycle", overflow, 1'b1);
    next_cycle();
    value = data_t'($urandom);
    send_flit(value);
    sent.push_back(value);
    settle();
    checks.check_bit("in_credit_o two cycles after the pop", in_credit, 1'b0);
    checks.check_bit("overflow_o with the returned credit", overflow, 1'b0);
    next_cycle();
    idle_inputs();
    while (sent.size() != 0) begin
      pop = 1'b1;
      settle();
      checks.check_bit("not_empty_o while draining", not_empty, 1'b1);
      checks.check_byte("head_data_o while draining", head_data, sent[0]);
      void'(sent.pop_front());
      next_cycle();
    end
    pop = 1'b0;
    settle();
    checks.check_bit("not_empty_o after the drain", not_empty, 1'b0);
    next_cycle();
  endtask

  // in_credit_o is high exactly in the cycle after each pop.
  task automatic test_credit_timing();
    logic popped_last_cycle;
    apply_reset(FIRST_RESET_CYCLES);
    popped_last_cycle = 1'b0;
    for (int unsigned index = 0; index < DIRECTED_CYCLES; index++) begin
      in_data  = data_t'($urandom);
      in_valid = (model_sender_credits != 0) && chance(DIRECTED_SEND_PERCENT);
      pop      = (model_occupancy() != 0) && chance(COIN_PERCENT);
      settle();
      checks.check_bit("in_credit_o one cycle after a pop", in_credit, popped_last_cycle);
      popped_last_cycle = pop;
      next_cycle();
    end
    idle_inputs();
  endtask

  // A write and a pop in one cycle: the head leaves, the new flit queues.
  // Inputs and the acceptance of the flit are decided from the model in the
  // drive phase, before the model takes the edge of this cycle; at
  // IN_CREDITS = 1 some flits overflow and must not queue.
  task automatic test_write_pop();
    flit_queue_t expected;
    data_t value;
    logic accepted;
    apply_reset(FIRST_RESET_CYCLES);
    value = data_t'($urandom);
    send_flit(value);
    expected.push_back(value);
    next_cycle();
    for (int unsigned index = 0; index < DIRECTED_CYCLES; index++) begin
      value = data_t'($urandom);
      in_data = value;
      in_valid = (model_sender_credits != 0) || (IN_CREDITS == 1 && chance(COIN_PERCENT));
      pop = (model_occupancy() != 0);
      accepted = in_valid && (model_sender_credits != 0);
      settle();
      if (pop) begin
        checks.check_byte("head_data_o in a write and pop cycle", head_data, expected[0]);
        void'(expected.pop_front());
      end
      if (accepted) expected.push_back(value);
      next_cycle();
    end
    idle_inputs();
    if (IN_CREDITS > 1 && seen_write_pop == 0)
      checks.report_error("no write and pop cycle was reached");
  endtask

  // Fill to IN_CREDITS and drain by different amounts, so that the indices
  // wrap at IN_CREDITS from every start position.
  task automatic test_full();
    flit_queue_t expected;
    data_t value;
    int unsigned drain_count;
    apply_reset(FIRST_RESET_CYCLES);
    for (int unsigned round = 0; round < DIRECTED_ROUNDS; round++) begin
      while (model_sender_credits != 0 || model_credit_pulse) begin
        value = data_t'($urandom);
        in_valid = (model_sender_credits != 0);
        in_data = value;
        if (in_valid) expected.push_back(value);
        next_cycle();
      end
      idle_inputs();
      settle();
      checks.check_bit("not_empty_o with a full buffer", not_empty, 1'b1);
      checks.check_byte("head_data_o with a full buffer", head_data, expected[0]);
      next_cycle();
      drain_count = $urandom_range(IN_CREDITS, 1);
      for (int unsigned index = 0; index < drain_count; index++) begin
        pop = 1'b1;
        settle();
        checks.check_byte("head_data_o while draining", head_data, expected[0]);
        void'(expected.pop_front());
        next_cycle();
        pop = 1'b0;
        if (chance(DRAIN_GAP_PERCENT)) next_cycle();
      end
      pop = 1'b0;
    end
    while (expected.size() != 0) begin
      pop = 1'b1;
      settle();
      checks.check_byte("head_data_o in the final drain", head_data, expected[0]);
      void'(expected.pop_front());
      next_cycle();
    end
    idle_inputs();
    settle();
    checks.check_bit("not_empty_o after the final drain", not_empty, 1'b0);
    next_cycle();
    if (seen_full < DIRECTED_ROUNDS) checks.report_error("buffer full was not reached every round");
  endtask

  // Reset with flits buffered and a credit pulse owed: buffer empty, pulse
  // gone, the sender's IN_CREDITS credits back, stale flits never shown.
  task automatic test_reset_buffered();
    flit_queue_t expected;
    data_t value;
    for (int unsigned round = 0; round < DIRECTED_ROUNDS; round++) begin
      apply_reset($urandom_range(MAX_RESET_CYCLES, 1));
      for (int unsigned index = 0; index < IN_CREDITS; index++) begin
        send_flit(data_t'($urandom));
        next_cycle();
      end
      in_valid = 1'b0;
      pop = round[0];
      next_cycle();
      pop = 1'b0;
      repeat ($urandom_range(MAX_RESET_SKEW, 0)) #(DRIVE_DELAY);
      drive_reset(1'b0);
      in_valid = 1'b1;
      settle();
      checks.check_bit("not_empty_o in reset", not_empty, 1'b0);
      checks.check_bit("in_credit_o in reset", in_credit, 1'b0);
      checks.check_bit("overflow_o in reset", overflow, 1'b0);
      next_cycle();
      drive_reset(1'b1);
      idle_inputs();
      settle();
      checks.check_bit("not_empty_o after reset", not_empty, 1'b0);
      checks.check_bit("in_credit_o after reset", in_credit, 1'b0);
      next_cycle();
      for (int unsigned index = 0; index < IN_CREDITS; index++) begin
        value = data_t'($urandom);
        send_flit(value);
        expected.push_back(value);
        settle();
        checks.check_bit("overflow_o within the reset credits", overflow, 1'b0);
        next_cycle();
      end
      send_flit(data_t'($urandom));
      settle();
      checks.check_bit("overflow_o beyond the reset credits", overflow, 1'b1);
      next_cycle();
      idle_inputs();
      while (expected.size() != 0) begin
        pop = 1'b1;
        settle();
        checks.check_byte("head_data_o of a flit sent after reset", head_data, expected[0]);
        void'(expected.pop_front());
        next_cycle();
      end
      pop = 1'b0;
    end
    if (seen_reset_buffered == 0) checks.report_error("no reset with flits buffered was reached");
  endtask

  // Random traffic in phases of different send, pop and violation rates,
  // with resets at random cycles.
  task automatic test_random();
    int unsigned send_percent;
    int unsigned pop_percent;
    int unsigned violate_percent;
    send_percent = 50;
    pop_percent = 50;
    violate_percent = 0;
    apply_reset(FIRST_RESET_CYCLES);
    for (int unsigned index = 0; index < RANDOM_CYCLES; index++) begin
      if (index % PHASE_CYCLES == 0) begin
        send_percent = $urandom_range(PERCENT_MAX, 0);
        pop_percent = $urandom_range(PERCENT_MAX, 0);
        violate_percent = chance(COIN_PERCENT) ? $urandom_range(VIOLATE_PERCENT_MAX, 0) : 0;
      end
      if ($urandom_range(RESET_ODDS - 1, 0) == 0) apply_reset($urandom_range(MAX_RESET_CYCLES, 1));
      in_data = data_t'($urandom);
      in_valid = (model_sender_credits != 0) ? chance(send_percent) : chance(violate_percent);
      pop = (model_occupancy() != 0) && chance(pop_percent);
      next_cycle();
    end
    idle_inputs();
    next_cycle();
    if (seen_overflow == 0) checks.report_error("random traffic reached no overflow");
    if (seen_full == 0) checks.report_error("random traffic never filled the buffer");
    if (seen_credit_pulse == 0) checks.report_error("random traffic returned no credit");
    if (IN_CREDITS > 1 && seen_write_pop == 0)
      checks.report_error("random traffic had no write and pop cycle");
    if (seen_reset_buffered == 0)
      checks.report_error("random traffic had no reset with flits buffered");
  endtask

  initial begin
    string       test_name;
    int unsigned seed;
    checks                     = new("tb_glint_in_port", MAX_ERRORS, MAX_CYCLES);
    seen_overflow              = 0;
    seen_write_pop             = 0;
    seen_full                  = 0;
    seen_credit_pulse          = 0;
    seen_reset_buffered        = 0;
    seen_credit_cycle_overflow = 0;
    model_reset();
    drive_reset(1'b0);
    idle_inputs();
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    void'($urandom(seed));
    $display("tb_glint_in_port: TEST=%s SEED=%0d IN_CREDITS=%0d", test_name, seed, IN_CREDITS);
    next_cycle();
    case (test_name)
      "overflow": test_overflow();
      "credit_timing": test_credit_timing();
      "write_pop": test_write_pop();
      "full": test_full();
      "reset_buffered": test_reset_buffered();
      "random": test_random();
      default: checks.report_error($sformatf("unknown test %s", test_name));
    endcase
    if (test_name == "overflow" && seen_credit_cycle_overflow == 0) begin
      checks.report_error("no overflow in a credit pulse cycle was reached");
    end
    repeat (2) next_cycle();
    $display("tb_glint_in_port: %0d checks, %0d overflow cycles (%0d in a credit pulse cycle)",
             checks.check_count, seen_overflow, seen_credit_cycle_overflow);
    $display("tb_glint_in_port: %0d credit pulses, %0d write and pop cycles, %0d full cycles",
             seen_credit_pulse, seen_write_pop, seen_full);
    checks.finish_test();
  end

endmodule
