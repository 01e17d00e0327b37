// Unit bench of glint_supervisor: each trip cause alone and together, the
// first trip winning, the sticky fail-safe state and the watchdog trip cycle.
// Every output is compared each cycle with a cycle model of trip collection
// and of the watchdog count, written from the specification.
module tb_glint_supervisor;
  import glint_pkg::*;
  import glint_bench_pkg::*;

  parameter int unsigned WDOG_CYCLES = 4096;

  localparam int unsigned CLK_HALF_PERIOD = 5;
  localparam int unsigned DRIVE_DELAY = 1;
  localparam int unsigned MAX_RESET_SKEW = 2;
  localparam int unsigned MAX_CYCLES = 200_000 + 200 * WDOG_CYCLES;
  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned RANDOM_CYCLES = 40_000 + 60 * WDOG_CYCLES;
  localparam int unsigned PHASE_CYCLES = 2 * WDOG_CYCLES;
  // Resets and causes are rare against WDOG_CYCLES, so that most long gaps
  // run to the watchdog limit.
  localparam int unsigned RESET_ODDS = 1000 + 8 * WDOG_CYCLES;
  localparam int unsigned MAX_RESET_CYCLES = 3;
  localparam int unsigned CAUSE_ODDS_MIN = 64;
  localparam int unsigned CAUSE_ODDS_MAX = 64 + 2 * WDOG_CYCLES;
  localparam int unsigned SHORT_GAP_MAX = 8;
  localparam int unsigned NEAR_LIMIT_SPAN = 2;
  localparam int unsigned MAX_FAIL_SAFE_HOLD = WDOG_CYCLES + 8;
  localparam int unsigned MAX_LATE_CAUSE_DELAY = 5;
  localparam int unsigned CAUSE_COUNT = 4;
  localparam int unsigned MASK_COUNT = 1 << CAUSE_COUNT;
  localparam int unsigned CHAIN_FLITS = 4;
  localparam int unsigned FIRST_RESET_CYCLES = 2;
  localparam int unsigned SHORT_RESET_CYCLES = 1;
  localparam int unsigned COIN_PERCENT = 50;
  localparam int unsigned SHORT_GAP_PERCENT = 35;
  localparam int unsigned ANY_GAP_PERCENT = 15;

  // One bit per cause in the masks of the directed tests.
  localparam int unsigned BIT_ILLEGAL = 0;
  localparam int unsigned BIT_IN_OVERFLOW = 1;
  localparam int unsigned BIT_OUT_OVERFLOW = 2;
  localparam int unsigned BIT_WATCHDOG = 3;

  logic        clk;
  // The unit's flops reset asynchronously on rst_ni and its assertions are
  // disabled by rst_ni on the clock, so the net is used both ways.
  /* verilator lint_off SYNCASYNCNET */
  logic        rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic        illegal_opcode;
  logic        in_overflow;
  logic        out_overflow;
  logic        flit_sent;
  logic        halt;
  logic        fail_safe;
  trip_cause_e trip_cause;

  glint_supervisor #(
      .WDOG_CYCLES(WDOG_CYCLES)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .illegal_opcode_i(illegal_opcode),
      .in_overflow_i   (in_overflow),
      .out_overflow_i  (out_overflow),
      .flit_sent_i     (flit_sent),
      .halt_o          (halt),
      .fail_safe_o     (fail_safe),
      .trip_cause_o    (trip_cause)
  );

  // Model state: the sticky flop, the recorded cause and the count of
  // consecutive cycles without a flit (0 in cycle 0 and after each flit).
  logic        model_fail_safe;
  trip_cause_e model_cause;
  int unsigned model_quiet_cycles;

  int unsigned cycle_index;  // cycles since the last reset release
  int unsigned seen_last_permitted;
  int unsigned seen_simultaneous;

  // First cycle since the reset release in which halt_o and fail_safe_o were
  // seen high, read from the outputs alone for the measured watchdog figures.
  logic        halt_seen;
  logic        fail_safe_seen;
  int unsigned halt_rise_cycle;
  int unsigned fail_safe_rise_cycle;

  // Recorded trips, indexed by cause bit.
  typedef int unsigned cause_tally_t[CAUSE_COUNT];
  cause_tally_t seen_cause;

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

  function automatic string cause_text(trip_cause_e cause);
    return $sformatf("%0d (%s)", cause, cause.name());
  endfunction

  function automatic void check_cause(string name, trip_cause_e actual, trip_cause_e expected);
    checks.check_count++;
    if (actual !== expected) checks.report_mismatch(name, cause_text(actual), cause_text(expected));
  endfunction

  // Same-cycle priority: the order of the specification's cause table.
  function automatic trip_cause_e first_cause(logic illegal, logic input_overflow,
                                              logic credit_overflow, logic watchdog);
    if (illegal) return TRIP_ILLEGAL_OPCODE;
    if (input_overflow) return TRIP_IN_OVERFLOW;
    if (credit_overflow) return TRIP_OUT_CREDIT_OVERFLOW;
    if (watchdog) return TRIP_WATCHDOG;
    return TRIP_NONE;
  endfunction

  function automatic trip_cause_e cause_of_bit(int unsigned cause_bit);
    case (cause_bit)
      BIT_ILLEGAL: return TRIP_ILLEGAL_OPCODE;
      BIT_IN_OVERFLOW: return TRIP_IN_OVERFLOW;
      BIT_OUT_OVERFLOW: return TRIP_OUT_CREDIT_OVERFLOW;
      default: return TRIP_WATCHDOG;
    endcase
  endfunction

  function automatic logic model_watchdog_trip();
    return rst_n && !model_fail_safe && (model_quiet_cycles == WDOG_CYCLES);
  endfunction

  function automatic void model_reset();
    model_fail_safe    = 1'b0;
    model_cause        = TRIP_NONE;
    model_quiet_cycles = 0;
  endfunction

  function automatic void check_outputs();
    logic input_trip;
    input_trip = rst_n && (illegal_opcode || in_overflow || out_overflow);
    checks.check_bit("halt_o", halt, model_fail_safe || input_trip || model_watchdog_trip());
    checks.check_bit("fail_safe_o", fail_safe, model_fail_safe);
    check_cause("trip_cause_o", trip_cause, model_cause);
  endfunction

  function automatic void model_step();
    trip_cause_e cause;
    int unsigned cause_total;
    cause = first_cause(illegal_opcode, in_overflow, out_overflow, model_watchdog_trip());
    cause_total = int'(illegal_opcode) + int'(in_overflow) + int'(out_overflow) +
        int'(model_watchdog_trip());
    if (!model_fail_safe && cause_total > 1) seen_simultaneous++;
    if (!model_fail_safe && flit_sent && model_quiet_cycles == WDOG_CYCLES - 1) begin
      seen_last_permitted++;
    end
    if (!model_fail_safe) begin
      model_quiet_cycles = flit_sent ? 0 : model_quiet_cycles + 1;
    end
    if (!model_fail_safe && cause != TRIP_NONE) begin
      model_fail_safe = 1'b1;
      model_cause = cause;
      seen_cause[int'(cause)-1]++;
    end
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
        cycle_index    = 0;
        halt_seen      = 1'b0;
        fail_safe_seen = 1'b0;
      end else begin
        check_outputs();
        if (halt === 1'b1 && !halt_seen) begin
          halt_seen       = 1'b1;
          halt_rise_cycle = cycle_index;
        end
        if (fail_safe === 1'b1 && !fail_safe_seen) begin
          fail_safe_seen       = 1'b1;
          fail_safe_rise_cycle = cycle_index;
        end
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
    illegal_opcode = 1'b0;
    in_overflow    = 1'b0;
    out_overflow   = 1'b0;
    flit_sent      = 1'b0;
  endtask

  task automatic drive_mask(int unsigned mask);
    illegal_opcode = mask[BIT_ILLEGAL];
    in_overflow    = mask[BIT_IN_OVERFLOW];
    out_overflow   = mask[BIT_OUT_OVERFLOW];
  endtask

  // Called just after an edge. Asserts rst_ni inside the cycle and releases
  // it just after an edge, as the integrator's reset synchronizer would.
  task automatic apply_reset(int unsigned reset_cycles);
    idle_inputs();
    repeat ($urandom_range(MAX_RESET_SKEW, 0)) #(DRIVE_DELAY);
    drive_reset(1'b0);
    settle();
    checks.check_bit("fail_safe_o in reset", fail_safe, 1'b0);
    checks.check_bit("halt_o in reset", halt, 1'b0);
    check_cause("trip_cause_o in reset", trip_cause, TRIP_NONE);
    repeat (reset_cycles) next_cycle();
    drive_reset(1'b1);
  endtask

  // Runs without trips or flits until the drive phase of target_cycle,
  // checking that nothing trips on the way.
  task automatic run_quiet_until(int unsigned target_cycle);
    idle_inputs();
    while (cycle_index < target_cycle) begin
      settle();
      checks.check_bit("halt_o before the expected trip", halt, 1'b0);
      checks.check_bit("fail_safe_o before the expected trip", fail_safe, 1'b0);
      next_cycle();
    end
  endtask

  // Sends one flit in the current cycle.
  task automatic send_flit();
    flit_sent = 1'b1;
    settle();
    checks.check_bit("halt_o in a flit cycle", halt, 1'b0);
    next_cycle();
    flit_sent = 1'b0;
  endtask

  // In the current cycle the trip inputs of mask are driven (the watchdog bit
  // only names what the cycle is expected to trip on): halt_o now, then
  // fail_safe_o and the recorded cause from the next cycle.
  task automatic expect_trip(int unsigned mask, trip_cause_e expected);
    drive_mask(mask);
    settle();
    checks.check_bit("halt_o in the trip cycle", halt, 1'b1);
    checks.check_bit("fail_safe_o in the trip cycle", fail_safe, 1'b0);
    check_cause("trip_cause_o in the trip cycle", trip_cause, TRIP_NONE);
    next_cycle();
    idle_inputs();
    settle();
    checks.check_bit("halt_o after the trip", halt, 1'b1);
    checks.check_bit("fail_safe_o after the trip", fail_safe, 1'b1);
    check_cause("trip_cause_o after the trip", trip_cause, expected);
    next_cycle();
  endtask

  // The watchdog trip cycle measured on halt_o and fail_safe_o against the
  // cycle of the specification's watchdog rules, computed by the caller.
  function automatic void check_wdog_trip(string what, int unsigned expected_cycle);
    $display(
        "tb_glint_supervisor: %s: trip cycle %0d, fail_safe_o from cycle %0d (expected %0d, %0d)",
        what, halt_rise_cycle, fail_safe_rise_cycle, expected_cycle, expected_cycle + 1);
    checks.check_count++;
    if (!halt_seen || halt_rise_cycle != expected_cycle) begin
      checks.report_error(
          $sformatf(
          "%s: halt_o rose in cycle %0d, expected %0d", what, halt_rise_cycle, expected_cycle));
    end
    checks.check_count++;
    if (!fail_safe_seen || fail_safe_rise_cycle != expected_cycle + 1) begin
      checks.report_error($sformatf(
                          "%s: fail_safe_o rose in cycle %0d, expected %0d",
                          what,
                          fail_safe_rise_cycle,
                          expected_cycle + 1
                          ));
    end
  endfunction

  // Holds random inputs and checks that the fail-safe state does not move.
  task automatic hold_fail_safe(int unsigned hold_cycles, trip_cause_e expected);
    for (int unsigned index = 0; index < hold_cycles; index++) begin
      drive_mask($urandom_range(MASK_COUNT - 1, 0));
      flit_sent = 1'($urandom);
      settle();
      checks.check_bit("halt_o in fail-safe", halt, 1'b1);
      checks.check_bit("fail_safe_o in fail-safe", fail_safe, 1'b1);
      check_cause("trip_cause_o in fail-safe", trip_cause, expected);
      next_cycle();
    end
    idle_inputs();
  endtask

  // Trips on the one cause of cause_bit: an input cause in a random cycle
  // before the watchdog could trip, the watchdog in cycle WDOG_CYCLES.
  task automatic trip_alone(int unsigned cause_bit);
    if (cause_bit == BIT_WATCHDOG) begin
      run_quiet_until(WDOG_CYCLES);
      expect_trip(0, TRIP_WATCHDOG);
    end else begin
      run_quiet_until($urandom_range(WDOG_CYCLES - 1, 0));
      expect_trip(1 << cause_bit, cause_of_bit(cause_bit));
    end
  endtask

  task automatic test_cause_each();
    for (int unsigned cause_bit = 0; cause_bit < CAUSE_COUNT; cause_bit++) begin
      apply_reset($urandom_range(MAX_RESET_CYCLES, 1));
      trip_alone(cause_bit);
      hold_fail_safe(2 * WDOG_CYCLES, cause_of_bit(cause_bit));
    end
    apply_reset(SHORT_RESET_CYCLES);
  endtask

  // Every combination of causes in one cycle; the watchdog joins by putting
  // the input causes in cycle WDOG_CYCLES.
  task automatic test_priority();
    trip_cause_e expected;
    for (int unsigned mask = 1; mask < MASK_COUNT; mask++) begin
      apply_reset($urandom_range(MAX_RESET_CYCLES, 1));
      if (mask[BIT_WATCHDOG]) begin
        run_quiet_until(WDOG_CYCLES);
      end else begin
        run_quiet_until($urandom_range(WDOG_CYCLES - 1, 0));
      end
      expected = first_cause(mask[BIT_ILLEGAL], mask[BIT_IN_OVERFLOW], mask[BIT_OUT_OVERFLOW],
                             mask[BIT_WATCHDOG]);
      expect_trip(mask, expected);
    end
    apply_reset(SHORT_RESET_CYCLES);
    if (seen_simultaneous == 0) checks.report_error("no same-cycle causes were reached");
  endtask

  // A later cause, of any priority, changes nothing visible.
  task automatic test_first_wins();
    for (int unsigned first_bit = 0; first_bit < CAUSE_COUNT; first_bit++) begin
      for (int unsigned later_bit = 0; later_bit < CAUSE_COUNT; later_bit++) begin
        if (later_bit == first_bit) continue;
        apply_reset($urandom_range(MAX_RESET_CYCLES, 1));
        trip_alone(first_bit);
        hold_fail_safe($urandom_range(MAX_LATE_CAUSE_DELAY, 0), cause_of_bit(first_bit));
        if (later_bit == BIT_WATCHDOG) begin
          idle_inputs();
          for (int unsigned index = 0; index < WDOG_CYCLES + 2; index++) begin
            settle();
            check_cause("trip_cause_o with no flit after the trip", trip_cause, cause_of_bit(
                        first_bit));
            checks.check_bit("halt_o with no flit after the trip", halt, 1'b1);
            next_cycle();
          end
        end else begin
          drive_mask(1 << later_bit);
          settle();
          check_cause("trip_cause_o during a later cause", trip_cause, cause_of_bit(first_bit));
          next_cycle();
          idle_inputs();
          settle();
          check_cause("trip_cause_o after a later cause", trip_cause, cause_of_bit(first_bit));
          checks.check_bit("fail_safe_o after a later cause", fail_safe, 1'b1);
          next_cycle();
        end
      end
    end
    apply_reset(SHORT_RESET_CYCLES);
  endtask

  // fail_safe_o and halt_o stay high until reset, then a new trip records
  // its own cause.
  task automatic test_sticky();
    int unsigned first_bit;
    int unsigned second_bit;
    first_bit  = $urandom_range(CAUSE_COUNT - 1, 0);
    second_bit = (first_bit + 1 + $urandom_range(CAUSE_COUNT - 2, 0)) % CAUSE_COUNT;
    apply_reset(FIRST_RESET_CYCLES);
    trip_alone(first_bit);
    hold_fail_safe(3 * WDOG_CYCLES, cause_of_bit(first_bit));
    apply_reset(SHORT_RESET_CYCLES);
    settle();
    checks.check_bit("fail_safe_o after reset", fail_safe, 1'b0);
    check_cause("trip_cause_o after reset", trip_cause, TRIP_NONE);
    next_cycle();
    trip_alone(second_bit);
    hold_fail_safe(WDOG_CYCLES, cause_of_bit(second_bit));
    apply_reset(SHORT_RESET_CYCLES);
  endtask

  // With no flit the trip cycle is WDOG_CYCLES, also when a reset restarts
  // the count part way.
  task automatic test_wdog_reset();
    apply_reset(FIRST_RESET_CYCLES);
    run_quiet_until(WDOG_CYCLES);
    expect_trip(0, TRIP_WATCHDOG);
    check_wdog_trip("no flit after reset", WDOG_CYCLES);
    apply_reset(SHORT_RESET_CYCLES);
    run_quiet_until($urandom_range(WDOG_CYCLES - 1, WDOG_CYCLES / 2));
    apply_reset(SHORT_RESET_CYCLES);
    run_quiet_until(WDOG_CYCLES);
    expect_trip(0, TRIP_WATCHDOG);
    check_wdog_trip("no flit after a reset part way", WDOG_CYCLES);
    apply_reset(SHORT_RESET_CYCLES);
  endtask

  // After a flit in cycle f the trip cycle is f + WDOG_CYCLES + 1; a chain
  // of flits each in the last permitted cycle f + WDOG_CYCLES holds it off.
  task automatic test_wdog_flit();
    int unsigned flit_cycle;
    apply_reset(FIRST_RESET_CYCLES);
    flit_cycle = $urandom_range(WDOG_CYCLES - 1, 0);
    run_quiet_until(flit_cycle);
    send_flit();
    run_quiet_until(flit_cycle + WDOG_CYCLES + 1);
    expect_trip(0, TRIP_WATCHDOG);
    check_wdog_trip($sformatf("flit in cycle %0d", flit_cycle), flit_cycle + WDOG_CYCLES + 1);
    apply_reset(SHORT_RESET_CYCLES);
    flit_cycle = $urandom_range(WDOG_CYCLES - 1, 0);
    for (int unsigned index = 0; index < CHAIN_FLITS; index++) begin
      run_quiet_until(flit_cycle);
      send_flit();
      flit_cycle = flit_cycle + WDOG_CYCLES;
    end
    // flit_cycle is one WDOG_CYCLES past the last flit: the trip comes a cycle later.
    run_quiet_until(flit_cycle + 1);
    expect_trip(0, TRIP_WATCHDOG);
    check_wdog_trip($sformatf("chain of flits, last in cycle %0d", flit_cycle - WDOG_CYCLES),
                    flit_cycle + 1);
    apply_reset(SHORT_RESET_CYCLES);
  endtask

  // A flit in cycle WDOG_CYCLES - 1, the last permitted cycle, prevents the
  // trip; the next trip is then WDOG_CYCLES + 1 cycles after that flit.
  task automatic test_wdog_last_cycle();
    apply_reset(FIRST_RESET_CYCLES);
    run_quiet_until(WDOG_CYCLES - 1);
    send_flit();
    settle();
    checks.check_bit("halt_o in cycle WDOG_CYCLES after a flit in the last permitted cycle", halt,
                     1'b0);
    next_cycle();
    run_quiet_until(2 * WDOG_CYCLES);
    expect_trip(0, TRIP_WATCHDOG);
    check_wdog_trip("flit in the last permitted cycle", 2 * WDOG_CYCLES);
    apply_reset(SHORT_RESET_CYCLES);
    if (seen_last_permitted == 0)
      checks.report_error("no flit in the last permitted cycle was reached");
  endtask

  // A flit one cycle too late does not prevent the trip: it is the trip
  // cycle itself.
  task automatic test_wdog_late_flit();
    int unsigned flit_cycle;
    apply_reset(FIRST_RESET_CYCLES);
    run_quiet_until(WDOG_CYCLES);
    flit_sent = 1'b1;
    expect_trip(0, TRIP_WATCHDOG);
    check_wdog_trip("flit in the trip cycle after reset", WDOG_CYCLES);
    apply_reset(SHORT_RESET_CYCLES);
    flit_cycle = $urandom_range(WDOG_CYCLES - 1, 0);
    run_quiet_until(flit_cycle);
    send_flit();
    run_quiet_until(flit_cycle + WDOG_CYCLES + 1);
    flit_sent = 1'b1;
    expect_trip(0, TRIP_WATCHDOG);
    check_wdog_trip($sformatf("flit in the trip cycle after a flit in cycle %0d", flit_cycle),
                    flit_cycle + WDOG_CYCLES + 1);
    apply_reset(SHORT_RESET_CYCLES);
  endtask

  // rst_ni asserted inside a trip cycle, before the edge that would record
  // the trip: nothing is recorded and the watchdog counts again from the
  // release. Then rst_ni in the fail-safe state clears it likewise.
  task automatic test_reset_trip();
    for (int unsigned cause_bit = 0; cause_bit < CAUSE_COUNT; cause_bit++) begin
      apply_reset($urandom_range(MAX_RESET_CYCLES, 1));
      if (cause_bit == BIT_WATCHDOG) begin
        run_quiet_until(WDOG_CYCLES);
      end else begin
        run_quiet_until($urandom_range(WDOG_CYCLES - 1, 0));
        drive_mask(1 << cause_bit);
      end
      settle();
      checks.check_bit("halt_o in the trip cycle before the reset", halt, 1'b1);
      // Inside the trip cycle, after its mid-cycle check.
      apply_reset($urandom_range(MAX_RESET_CYCLES, 1));
      settle();
      checks.check_bit("fail_safe_o after a reset in the trip cycle", fail_safe, 1'b0);
      checks.check_bit("halt_o after a reset in the trip cycle", halt, 1'b0);
      check_cause("trip_cause_o after a reset in the trip cycle", trip_cause, TRIP_NONE);
      next_cycle();
      run_quiet_until(WDOG_CYCLES);
      expect_trip(0, TRIP_WATCHDOG);
      check_wdog_trip($sformatf("after a reset in a %s trip cycle", cause_of_bit(cause_bit).name()),
                      WDOG_CYCLES);
      apply_reset(SHORT_RESET_CYCLES);
      trip_alone(cause_bit);
      apply_reset(SHORT_RESET_CYCLES);
      settle();
      checks.check_bit("fail_safe_o after a reset in fail-safe", fail_safe, 1'b0);
      check_cause("trip_cause_o after a reset in fail-safe", trip_cause, TRIP_NONE);
      next_cycle();
    end
    apply_reset(SHORT_RESET_CYCLES);
  endtask

  // Quiet cycles before the next flit: short gaps, any gap below the limit,
  // and gaps at the limit (WDOG_CYCLES - 1 is the longest that does not trip).
  function automatic int unsigned pick_quiet_gap();
    int unsigned choice;
    choice = $urandom_range(PERCENT_MAX, 0);
    if (choice < SHORT_GAP_PERCENT) return $urandom_range(SHORT_GAP_MAX, 0);
    if (choice < SHORT_GAP_PERCENT + ANY_GAP_PERCENT) return $urandom_range(WDOG_CYCLES - 1, 0);
    return $urandom_range(WDOG_CYCLES, WDOG_CYCLES - 1 - NEAR_LIMIT_SPAN);
  endfunction

  // Random flit gaps and trip causes in phases, the fail-safe state held for
  // a random time, and resets at random cycles.
  task automatic test_random();
    int unsigned quiet_left;
    int unsigned cause_odds;
    int unsigned hold_left;
    cause_odds = 0;
    hold_left  = 0;
    apply_reset(FIRST_RESET_CYCLES);
    quiet_left = pick_quiet_gap();
    for (int unsigned index = 0; index < RANDOM_CYCLES; index++) begin
      if (index % PHASE_CYCLES == 0) begin
        cause_odds = chance(COIN_PERCENT) ? $urandom_range(CAUSE_ODDS_MAX, CAUSE_ODDS_MIN) : 0;
      end
      if (model_fail_safe && hold_left == 0) hold_left = $urandom_range(MAX_FAIL_SAFE_HOLD, 1);
      if ((model_fail_safe && hold_left == 1) || $urandom_range(RESET_ODDS - 1, 0) == 0) begin
        apply_reset($urandom_range(MAX_RESET_CYCLES, 1));
        hold_left  = 0;
        quiet_left = pick_quiet_gap();
      end
      if (hold_left != 0) hold_left--;
      if (cause_odds != 0 && $urandom_range(cause_odds - 1, 0) == 0) begin
        drive_mask($urandom_range(MASK_COUNT - 1, 1));
      end else begin
        drive_mask(0);
      end
      flit_sent = (quiet_left == 0);
      if (quiet_left == 0) quiet_left = pick_quiet_gap();
      else quiet_left--;
      next_cycle();
    end
    idle_inputs();
    next_cycle();
    for (int unsigned cause_bit = 0; cause_bit < CAUSE_COUNT; cause_bit++) begin
      if (seen_cause[cause_bit] == 0) begin
        checks.report_error($sformatf("random run never recorded %s", cause_of_bit(cause_bit).name()
                            ));
      end
    end
    if (seen_last_permitted == 0)
      checks.report_error("random run had no flit in the last permitted cycle");
  endtask

  initial begin
    string       test_name;
    int unsigned seed;
    checks              = new("tb_glint_supervisor", MAX_ERRORS, MAX_CYCLES);
    seen_last_permitted = 0;
    seen_simultaneous   = 0;
    halt_seen           = 1'b0;
    fail_safe_seen      = 1'b0;
    for (int unsigned cause_bit = 0; cause_bit < CAUSE_COUNT; cause_bit++) begin
      seen_cause[cause_bit] = 0;
    end
    model_reset();
    drive_reset(1'b0);
    idle_inputs();
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    void'($urandom(seed));
    $display("tb_glint_supervisor: TEST=%s SEED=%0d WDOG_CYCLES=%0d", test_name, seed, WDOG_CYCLES);
    next_cycle();
    case (test_name)
      "cause_each": test_cause_each();
      "priority": test_priority();
      "first_wins": test_first_wins();
      "sticky": test_sticky();
      "wdog_reset": test_wdog_reset();
      "wdog_flit": test_wdog_flit();
      "wdog_last_cycle": test_wdog_last_cycle();
      "wdog_late_flit": test_wdog_late_flit();
      "reset_trip": test_reset_trip();
      "random": test_random();
      default: checks.report_error($sformatf("unknown test %s", test_name));
    endcase
    repeat (2) next_cycle();
    $display("tb_glint_supervisor: %0d checks, trips %0d/%0d/%0d/%0d, %0d last-cycle flits",
             checks.check_count, seen_cause[0], seen_cause[1], seen_cause[2], seen_cause[3],
             seen_last_permitted);
    checks.finish_test();
  end

endmodule
