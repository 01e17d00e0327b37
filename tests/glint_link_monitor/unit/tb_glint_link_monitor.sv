// tb_glint_link_monitor: unit bench of the credit-channel link monitor. The
// channel driver as sender and receiver of the watched channel, the monitor
// in the shared harness with the APB master and the cycle model compared in
// every cycle, and the test plan's unit tests, one per +TEST=.
module tb_glint_link_monitor
  import glint_bench_pkg::*;
  import glint_link_model_pkg::*;
  import glint_link_bench_pkg::*;
#(
    parameter int unsigned CREDITS               = 4,
    parameter int unsigned FRAME_FLITS           = 8,
    parameter int unsigned SEQ_BITS              = 4,
    parameter int unsigned FLIT_TIMEOUT_CYCLES   = 4096,
    parameter int unsigned CREDIT_TIMEOUT_CYCLES = 4096
);
  localparam int unsigned FTO = FLIT_TIMEOUT_CYCLES;
  localparam int unsigned CTO = CREDIT_TIMEOUT_CYCLES;
  localparam bit [7:0] SEQ_MASK = 8'((32'h1 << SEQ_BITS) - 1);
  localparam bit [31:0] CONFIG_VALUE = (32'(FRAME_FLITS) << 16) | (32'(SEQ_BITS) << 8) |
      32'(CREDITS);

  // ---------------------------------------------------------------------------
  // Clock, reset, channel driver and the monitor's harness
  // ---------------------------------------------------------------------------

  logic       clk;
  logic       rst_n;
  logic       ch_valid;
  logic [7:0] ch_data;
  logic       ch_credit;
  logic       alarm;
  // The channel resets with the monitor unless a test lets it run on
  // through a reset of the monitor alone (switched only out of reset).
  bit         channel_free;
  logic       channel_rst_n;

  assign channel_rst_n = channel_free ? 1'b1 : rst_n;

  glint_link_channel_driver #(
      .CREDITS              (CREDITS),
      .FRAME_FLITS          (FRAME_FLITS),
      .SEQ_BITS             (SEQ_BITS),
      .FLIT_TIMEOUT_CYCLES  (FLIT_TIMEOUT_CYCLES),
      .CREDIT_TIMEOUT_CYCLES(CREDIT_TIMEOUT_CYCLES)
  ) u_chan (
      .clk_i   (clk),
      .rst_ni  (channel_rst_n),
      .valid_o (ch_valid),
      .data_o  (ch_data),
      .credit_o(ch_credit)
  );

  glint_link_harness #(
      .CREDITS              (CREDITS),
      .FRAME_FLITS          (FRAME_FLITS),
      .SEQ_BITS             (SEQ_BITS),
      .FLIT_TIMEOUT_CYCLES  (FLIT_TIMEOUT_CYCLES),
      .CREDIT_TIMEOUT_CYCLES(CREDIT_TIMEOUT_CYCLES)
  ) u_harness (
      .clk_o      (clk),
      .rst_no     (rst_n),
      .ch_valid_i (ch_valid),
      .ch_data_i  (ch_data),
      .ch_credit_i(ch_credit),
      .alarm_o    (alarm)
  );

  glint_bench_checker checks;
  string              test_name;
  int unsigned        seed;

  // The monitor is passive: its ports on the channel are inputs only, so
  // the wires are the driver's in every cycle.
  a_channel_untouched :
  assert property (@(posedge clk) ch_valid === u_chan.valid_o && ch_credit === u_chan.credit_o &&
                   ch_data === u_chan.data_o)
  else checks.report_error("a channel wire differs from the driver's");

  // ---------------------------------------------------------------------------
  // Channel helpers. Each is called at the drive point and forces the wires
  // of the next cycle; the driver's own state follows the wires.
  // ---------------------------------------------------------------------------

  task automatic manual();
    u_chan.set_sender(1'b0, 0, 0);
    u_chan.set_receiver(1'b0, 1, 1, 0, 1);
    u_chan.set_guard(1'b1);
  endtask

  // The clean pair: random gaps, random credit delays and withholding, every
  // flit sent before its stretch reaches the flit timeout and every credit
  // back by its flit's deadline.
  task automatic auto_clean();
    u_chan.set_guard(1'b1);
    u_chan.set_sender(1'b1, 0, 3);
    u_chan.set_receiver(1'b1, 1, 4, 20, 4);
  endtask

  task automatic step_force(input bit valid, input bit credit);
    u_chan.force_next(valid, credit);
    u_harness.tick();
  endtask

  task automatic step_data(input bit credit, input bit [7:0] data);
    u_chan.force_next_data(1'b1, credit, data);
    u_harness.tick();
  endtask

  // a header byte with a wrong number in the low SEQ_BITS bits
  function automatic bit [7:0] wrong_header();
    bit [7:0] value;
    bit [7:0] offset;
    offset = 8'($urandom_range(int'(SEQ_MASK), 1));
    value  = 8'($urandom);
    return (value & ~SEQ_MASK) | ((u_chan.expected_seq() + offset) & SEQ_MASK);
  endfunction

  // Returns every outstanding credit, one per cycle, and ends in an idle
  // cycle. Credits held with no flit make an idle stretch: a flit beside a
  // credit ends it before it could reach the flit timeout (CREDITS >= 15).
  task automatic fill_credits();
    while (u_chan.held_next() < CREDITS) begin
      if (u_chan.held_next() > 0 && 32'(u_chan.idle_run_now()) + 3 >= FTO) begin
        step_force(1'b1, 1'b1);
      end else begin
        step_force(1'b0, 1'b1);
      end
    end
    step_force(1'b0, 1'b0);
  endtask

  // With every credit held: flit and credit pairs until the next flit is at
  // the frame position goal.
  task automatic advance_to(input int unsigned goal);
    while (u_chan.position_next() != goal % FRAME_FLITS) begin
      step_force(1'b1, 1'b0);
      step_force(1'b0, 1'b1);
    end
  endtask

  // Flits in consecutive cycles with credits held; returns the first's cycle.
  task automatic burst(input int unsigned count, output int unsigned first);
    first = u_harness.now() + 1;
    repeat (count) step_force(1'b1, 1'b0);
  endtask

  task automatic idle_until(input int unsigned last_idle_cycle);
    while (u_harness.now() < last_idle_cycle) step_force(1'b0, 1'b0);
  endtask

  // A fresh start: monitor and channel reset together, records cleared.
  task automatic restart();
    manual();
    u_harness.pulse_reset(2);
    u_harness.mark();
  endtask

  // The flit number of a flit in the next cycle: the flits before it.
  function automatic int unsigned flits_before_next();
    return 32'(u_harness.model.flit_number) + 32'(ch_valid === 1'b1);
  endfunction

  // A flit in the next cycle with the credit wire left to the receiver.
  task automatic send_step();
    u_chan.send_next();
    u_harness.tick();
  endtask

  function automatic int unsigned sat(input int unsigned count);
    return (count > 32'hFFFF) ? 32'hFFFF : count;
  endfunction

  // The capture registers against the test's expectation.
  task automatic expect_capture(input string what, input bit [4:0] kind_set,
                                input int unsigned cause_cycle, input bit [15:0] flit_number,
                                input bit [7:0] data);
    u_harness.expect_read(what, LM_REG_CAPTURE_INFO, lm_capture_info(1'b1, kind_set, data));
    u_harness.expect_read(what, LM_REG_CAPTURE_CYCLE, cause_cycle[31:0]);
    u_harness.expect_read(what, LM_REG_CAPTURE_FLIT, {16'h0, flit_number});
  endtask

  // The alarm rose in the cycle after the cause, and only then.
  function automatic void expect_alarm_rise(input string what, input int unsigned cause);
    int unsigned rises[$];
    checks.check_count++;
    rises = u_harness.alarm_rise_q;
    if (rises.size() == 0 || rises[0] != cause + 1) begin
      checks.report_error($sformatf(
                          "%s: alarm_o rose %s, expected in cycle %0d",
                          what,
                          rises.size() == 0 ? "never" : $sformatf(
                              "in cycle %0d", rises[0]
                          ),
                          cause + 1
                          ));
    end
  endfunction

  function automatic void expect_single(input string what, input int unsigned kind,
                                        input int unsigned cause_cycles[$]);
    int unsigned none[$];
    for (int unsigned other = 0; other < LM_NUM_CHECKS; other++) begin
      if (other == kind) u_harness.expect_causes(what, other, cause_cycles);
      else u_harness.expect_causes(what, other, none);
    end
  endfunction

  // flag latency measured: cause cycle to flag and alarm
  int unsigned flag_latency_max;
  int unsigned flag_latency_min;

  function automatic void note_latency(input int unsigned cause);
    int unsigned latency;
    if (u_harness.alarm_rise_q.size() == 0) return;
    latency = u_harness.alarm_rise_q[0] - cause;
    if (latency > flag_latency_max) flag_latency_max = latency;
    if (latency < flag_latency_min) flag_latency_min = latency;
  endfunction

  // ---------------------------------------------------------------------------
  // Error scenarios from reset, in manual mode; each returns its cause cycle
  // and leaves the clean pair running after it.
  // ---------------------------------------------------------------------------

  // A flit with no credit held (not a header unless every flit is one).
  task automatic scenario_no_credit(output int unsigned cause, output bit [7:0] data);
    manual();
    fill_credits();
    advance_to((FRAME_FLITS > 1) ? CREDITS + 1 : 0);
    repeat (CREDITS) step_force(1'b1, 1'b0);
    // the first flit past the burst
    u_chan.force_next(1'b1, 1'b0);
    u_harness.tick();
    cause = u_harness.now();
    data  = ch_data;
    auto_clean();
  endtask

  // A credit while every credit is held, with no flit.
  task automatic scenario_overflow(output int unsigned cause);
    manual();
    fill_credits();
    step_force(1'b1, 1'b0);
    step_force(1'b0, 1'b1);
    step_force(1'b0, 1'b1);
    cause = u_harness.now();
    auto_clean();
  endtask

  // A header with a wrong number after at least one header.
  task automatic scenario_sequence(output int unsigned cause, output bit [7:0] data);
    manual();
    fill_credits();
    step_force(1'b1, 1'b0);
    step_force(1'b0, 1'b1);
    advance_to(0);
    data = wrong_header();
    step_data(1'b0, data);
    cause = u_harness.now();
    auto_clean();
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // Every register at its reset value, each read first after a reset, so
  // that no timeout of the quiet channel has come yet.
  task automatic t_reset_values();
    logic [31:0] expected[LM_NUM_REGS];
    u_harness.set_cycle_limit(LM_NUM_REGS * 40 + 200);
    foreach (expected[word]) expected[word] = 32'h0;
    expected[LM_REG_ID/4] = LM_ID_VALUE;
    expected[LM_REG_CONFIG/4] = CONFIG_VALUE;
    expected[LM_REG_MASK/4] = 32'h1F;
    expected[LM_REG_CREDIT_MODEL/4] = 32'(CREDITS);
    for (int unsigned word = 0; word < LM_NUM_REGS; word++) begin
      restart();
      u_harness.expect_bit("alarm_o in cycle 0", alarm, 1'b0);
      if (8'(4 * word) == LM_REG_CYCLE) begin
        // the transfer's setup cycle is the next one
        expected[word] = 32'(u_harness.now() + 1);
      end
      u_harness.expect_read("after reset", 8'(4 * word), expected[word]);
    end
    u_harness.expect_no_causes("reset values");
  endtask

  // Long runs of a clean pair under random gaps, delays and withholding,
  // with background register reads: never a cause, never an alarm; the
  // counters count what the driver sent.
  bit reads_on;

  initial begin
    reads_on = 1'b0;
    forever begin
      @(posedge clk);
      #(DRIVE_DELAY + 1);
      if (reads_on && rst_n === 1'b1) begin
        u_harness.read_any(8'(4 * $urandom_range(LM_NUM_REGS - 1, 0)));
        repeat ($urandom_range(6, 0)) @(posedge clk);
      end
    end
  end

  // A counter read while the channel runs: the driver's total of the
  // cycles before the read's setup cycle (0 flits, 1 credits, 2 headers).
  task automatic expect_live_count(input string what, input bit [7:0] offset,
                                   input int unsigned which, input int unsigned base);
    logic [31:0] data;
    logic slverr;
    int unsigned total;
    fork
      u_harness.read_reg(offset, data, slverr);
      begin
        u_harness.tick();
        total = (which == 0) ? u_chan.flits_sent : (which == 1) ? u_chan.credits_sent :
            u_chan.headers_sent;
      end
    join
    u_harness.expect_bit("PSLVERR of a counter read", slverr, 1'b0);
    u_harness.expect_number($sformatf("%s: %s", what, lm_reg_name(offset)), data, sat(total - base
                            ));
  endtask

  task automatic t_clean_random();
    localparam int unsigned NUM_PHASES = 12;
    int unsigned phase_cycles;
    int unsigned flits_base;
    int unsigned credits_base;
    int unsigned headers_base;
    phase_cycles = 4000 + 3 * (FTO > CTO ? FTO : CTO);
    u_harness.set_cycle_limit(NUM_PHASES * phase_cycles + 2000);
    restart();
    flits_base = u_chan.flits_sent;
    credits_base = u_chan.credits_sent;
    headers_base = u_chan.headers_sent;
    reads_on = 1'b1;
    for (int unsigned phase = 0; phase < NUM_PHASES; phase++) begin
      case (phase % 4)
        // a flit as often as credits allow, credits back at once
        0: begin
          u_chan.set_sender(1'b1, 0, 0);
          u_chan.set_receiver(1'b1, 1, 1, 0, 1);
        end
        // short gaps and delays, bursts of withholding
        1: begin
          u_chan.set_sender(1'b1, 0, 5);
          u_chan.set_receiver(1'b1, 1, 6, 40, 12);
        end
        // gaps past the flit timeout and holds past the credit timeout:
        // the guard sends and returns at the last permitted cycle
        2: begin
          u_chan.set_sender(1'b1, FTO / 2, 2 * FTO);
          u_chan.set_receiver(1'b1, 1, 2 * CTO, 90, CTO);
        end
        default: begin
          u_chan.set_sender(1'b1, 0, FTO / 4);
          u_chan.set_receiver(1'b1, 1, CTO / 4, 50, CTO / 8 + 1);
        end
      endcase
      u_harness.tick(phase_cycles);
    end
    reads_on = 1'b0;
    // the clean pair runs on while the final reads check the counters
    // against the driver's totals of the cycles before each setup cycle
    u_harness.tick(12);
    auto_clean();
    expect_live_count("clean random", LM_REG_FLIT_COUNT, 0, flits_base);
    expect_live_count("clean random", LM_REG_CREDIT_COUNT, 1, credits_base);
    expect_live_count("clean random", LM_REG_FRAME_COUNT, 2, headers_base);
    u_harness.expect_no_causes("clean random");
    u_harness.expect_number("alarm rises", u_harness.alarm_rise_q.size(), 0);
    u_harness.expect_read("clean random", LM_REG_FLAGS, 32'h0);
    u_harness.expect_read("clean random", LM_REG_CAPTURE_INFO, 32'h0);
    for (int unsigned kind = 0; kind < LM_NUM_CHECKS; kind++) begin
      u_harness.expect_read("clean random", lm_error_reg(kind), 32'h0);
    end
    $display("clean_random: %0d flits, %0d credits, %0d headers in %0d cycles, no flag",
             u_chan.flits_sent - flits_base, u_chan.credits_sent - credits_base,
             u_chan.headers_sent - headers_base, NUM_PHASES * phase_cycles);
  endtask

  task automatic t_no_credit();
    int unsigned cause;
    int unsigned second;
    int unsigned expected[$];
    bit [7:0] data;
    bit [15:0] flits;
    u_harness.set_cycle_limit(2000 + 4 * FRAME_FLITS);
    restart();
    scenario_no_credit(cause, data);
    u_harness.tick(2);
    expected.push_back(cause);
    expect_single("no credit", LM_NO_CREDIT, expected);
    expect_alarm_rise("no credit", cause);
    note_latency(cause);
    u_harness.expect_read("no credit", LM_REG_FLAGS, 32'h01);
    u_harness.expect_read("no credit", LM_REG_ERR_NO_CREDIT, 32'h1);
    // the flits before it: the advance pairs and the burst
    flits = 16'(((FRAME_FLITS > 1) ? CREDITS + 1 : 0) % FRAME_FLITS + CREDITS);
    expect_capture("no credit", 5'b00001, cause, flits, data);
    // H = 0 and a credit in the same cycle: the flit still has no credit.
    // The credits of the first part come home first, one a cycle: the
    // clean pair's guard has kept the oldest outstanding flit's deadline
    // ahead, so each is in time and none of them times out in this part,
    // as they would with the receiver stopped and a short timeout.
    u_harness.mark();
    manual();
    fill_credits();
    while (u_chan.held_next() != 0) step_force(1'b1, 1'b0);
    step_force(1'b1, 1'b1);
    second = u_harness.now();
    auto_clean();
    u_harness.tick(2);
    expected.delete();
    expected.push_back(second);
    expect_single("no credit beside a credit", LM_NO_CREDIT, expected);
    u_harness.expect_read("no credit beside a credit", LM_REG_FLAGS, 32'h01);
    u_harness.expect_read("no credit beside a credit", LM_REG_ERR_NO_CREDIT, 32'h2);
    // the capture keeps the first
    expect_capture("capture keeps the first", 5'b00001, cause, flits, data);
  endtask

  task automatic t_overflow();
    int unsigned cause;
    int unsigned expected[$];
    u_harness.set_cycle_limit(2000);
    restart();
    scenario_overflow(cause);
    u_harness.tick(2);
    expected.push_back(cause);
    expect_single("overflow", LM_OVERFLOW, expected);
    expect_alarm_rise("overflow", cause);
    note_latency(cause);
    u_harness.expect_read("overflow", LM_REG_FLAGS, 32'h02);
    u_harness.expect_read("overflow", LM_REG_ERR_OVERFLOW, 32'h1);
    expect_capture("overflow", 5'b00010, cause, 16'h1, 8'h00);
    // beside a flit: the flit takes its credit, the pulse still overflows
    manual();
    fill_credits();
    u_harness.mark();
    step_force(1'b1, 1'b1);
    cause = u_harness.now();
    auto_clean();
    u_harness.tick(2);
    expected.delete();
    expected.push_back(cause);
    expect_single("overflow beside a flit", LM_OVERFLOW, expected);
    u_harness.expect_read("overflow", LM_REG_ERR_OVERFLOW, 32'h2);
  endtask

  task automatic t_sequence();
    int unsigned cause;
    int unsigned expected[$];
    int unsigned skips[$];
    bit [7:0] data;
    u_harness.set_cycle_limit(20000 + 400 * FRAME_FLITS);
    // the first header after reset sets the number, whatever it is
    restart();
    u_chan.skip_sequence(8'h5);
    auto_clean();
    u_harness.tick(3 * FRAME_FLITS + 20);
    u_harness.expect_no_causes("first header after reset");
    // a wrong number: one error, then the numbering goes on from it
    restart();
    scenario_sequence(cause, data);
    u_harness.tick(4 * FRAME_FLITS + 40);
    expected.push_back(cause);
    expect_single("sequence", LM_SEQUENCE, expected);
    expect_alarm_rise("sequence", cause);
    note_latency(cause);
    u_harness.expect_read("sequence", LM_REG_FLAGS, 32'h04);
    u_harness.expect_read("sequence", LM_REG_ERR_SEQUENCE, 32'h1);
    expect_capture("sequence", 5'b00100, cause, 16'(FRAME_FLITS), data);
    // skips under the clean pair: each counts once; a single corrupted
    // number and the next header back on the old numbering count twice
    u_harness.mark();
    for (int unsigned trial = 0; trial < 6; trial++) begin
      bit [7:0] offset;
      offset = 8'($urandom_range(int'(SEQ_MASK), 1));
      u_chan.skip_sequence(offset);
      while (!(ch_valid && u_chan.offset_on_wire)) u_harness.tick();
      skips.push_back(u_harness.now());
      if (trial % 2 == 1) begin
        // the next header returns to the numbering before the corruption
        u_harness.tick();
        u_chan.skip_sequence(8'((32'h100 - 32'(offset)) & 32'(SEQ_MASK)));
        while (!(ch_valid && u_chan.offset_on_wire)) u_harness.tick();
        skips.push_back(u_harness.now());
      end
      u_harness.tick(2 * FRAME_FLITS + 4);
    end
    expect_single("skips", LM_SEQUENCE, skips);
    u_harness.expect_read("skips", LM_REG_ERR_SEQUENCE, 32'(1 + skips.size()));
  endtask

  task automatic t_flit_timeout();
    int unsigned expected[$];
    int unsigned flit;
    int unsigned start;
    u_harness.set_cycle_limit(12 * FTO + 2000);
    // a sender that never starts: cause in FTO - 1, flag in FTO, and the
    // stretch counts no more however long it lasts
    restart();
    u_harness.tick(2 * FTO + 5);
    expected.push_back(FTO - 1);
    expect_single("never started", LM_FLIT_TIMEOUT, expected);
    expect_alarm_rise("never started", FTO - 1);
    note_latency(FTO - 1);
    u_harness.expect_read("never started", LM_REG_ERR_FLIT_TIMEOUT, 32'h1);
    // a flit ends the stretch; its credit comes back in the next cycle, so
    // the next stretch starts in f + 1 (f + 2 with one credit)
    u_chan.set_receiver(1'b1, 1, 1, 0, 1);
    u_harness.mark();
    send_step();
    flit  = u_harness.now();
    start = flit + ((CREDITS > 1) ? 1 : 2);
    u_harness.wait_cycle(start + FTO + 3);
    expected.delete();
    expected.push_back(start + FTO - 1);
    expect_single("exact cycle", LM_FLIT_TIMEOUT, expected);
    // one cycle short: a flit in the stretch's FTO-th idle cycle
    u_harness.mark();
    send_step();
    flit  = u_harness.now();
    start = flit + ((CREDITS > 1) ? 1 : 2);
    u_harness.wait_cycle(start + FTO - 2);
    send_step();
    u_harness.expect_number("flit one short", u_harness.now(), start + FTO - 1);
    flit  = u_harness.now();
    start = flit + ((CREDITS > 1) ? 1 : 2);
    u_harness.tick(5);
    expected.delete();
    expect_single("one cycle short", LM_FLIT_TIMEOUT, expected);
    // the check re-armed: the next stretch times out on its own
    u_harness.wait_cycle(start + FTO + 3);
    expected.push_back(start + FTO - 1);
    expect_single("re-armed", LM_FLIT_TIMEOUT, expected);
    auto_clean();
    u_harness.tick(4);
    u_harness.expect_read("flit timeout", LM_REG_ERR_FLIT_TIMEOUT, 32'h3);
    u_harness.expect_read("flit timeout", LM_REG_FLAGS, 32'h08);
    expect_capture("flit timeout", 5'b01000, FTO - 1, 16'h0, 8'h00);
  endtask

  task automatic t_credit_timeout();
    int unsigned expected[$];
    int unsigned first;
    u_harness.set_cycle_limit(10 * (CTO) + 3000);
    // every credit withheld: each flit times out on its own deadline, the
    // ones behind the oldest in their own cycles
    restart();
    burst(CREDITS, first);
    idle_until(first + CTO + CREDITS + 2);
    for (int unsigned index = 0; index < CREDITS; index++) expected.push_back(first + CTO + index);
    expect_single("withheld", LM_CREDIT_TIMEOUT, expected);
    expect_alarm_rise("withheld", first + CTO);
    note_latency(first + CTO);
    u_harness.expect_read("withheld", LM_REG_ERR_CREDIT_TIMEOUT, 32'(CREDITS));
    u_harness.expect_read("withheld", LM_REG_CREDIT_MODEL, 32'(CREDITS) << 8);
    expect_capture("withheld", 5'b10000, first + CTO, 16'(CREDITS), 8'h00);
    // each credit back in its flit's deadline cycle itself: in time
    manual();
    fill_credits();
    u_harness.mark();
    burst(CREDITS, first);
    idle_until(first + CTO - 1);
    repeat (CREDITS) step_force(1'b0, 1'b1);
    u_harness.expect_number("last credit", u_harness.now(), first + CTO + CREDITS - 1);
    auto_clean();
    u_harness.tick(4);
    expected.delete();
    expect_single("credits at the deadline", LM_CREDIT_TIMEOUT, expected);
    // one cycle late: the oldest times out, and the late credit is its own,
    // so every flit behind it times out too
    manual();
    fill_credits();
    u_harness.mark();
    burst(CREDITS, first);
    idle_until(first + CTO);
    repeat (CREDITS) step_force(1'b0, 1'b1);
    auto_clean();
    u_harness.tick(4);
    for (int unsigned index = 0; index < CREDITS; index++) expected.push_back(first + CTO + index);
    expect_single("a credit one cycle late", LM_CREDIT_TIMEOUT, expected);
    u_harness.expect_read("credit timeout", LM_REG_ERR_CREDIT_TIMEOUT, 32'(2 * CREDITS));
  endtask

  // Every pair of checks that can cause in one cycle, and the triple; each
  // from a fresh reset, so that it is the first error and its capture shows
  // the set and the lowest kind.
  task automatic check_pair(input string what, input bit [4:0] kind_set, input int unsigned cause,
                            input bit [7:0] data, input bit [15:0] flit_number,
                            input int unsigned timeouts);
    u_harness.tick(2);
    for (int unsigned kind = 0; kind < LM_NUM_CHECKS; kind++) begin
      checks.check_count++;
      if (kind_set[kind] && (u_harness.cause_q[kind].size() == 0 ||
                             u_harness.cause_q[kind][0] != cause)) begin
        checks.report_error($sformatf(
                            "%s: %s did not cause in cycle %0d", what, lm_kind_name(kind), cause));
      end
      if (!kind_set[kind] && u_harness.cause_q[kind].size() != 0) begin
        checks.report_error(
            $sformatf(
            "%s: %s caused in cycle %0d", what, lm_kind_name(kind), u_harness.cause_q[kind][0]));
      end
    end
    expect_alarm_rise(what, cause);
    u_harness.expect_read(what, LM_REG_FLAGS, 32'(kind_set));
    for (int unsigned kind = 0; kind < LM_NUM_CHECKS; kind++) begin
      if (kind_set[kind]) begin
        u_harness.expect_read(what, lm_error_reg(kind),
                              (kind == LM_CREDIT_TIMEOUT) ? 32'(timeouts) : 32'h1);
      end
    end
    expect_capture(what, kind_set, cause, flit_number, data);
    $display("error_pairs: %s in cycle %0d, capture kind %s", what, cause, lm_kind_name(
             lm_lowest(kind_set)));
  endtask

  task automatic t_error_pairs();
    int unsigned first;
    int unsigned cause;
    int unsigned flits;
    bit [7:0] data;
    u_harness.set_cycle_limit(8 * (CTO + FTO) + 8000);

    // NO_CREDIT and SEQUENCE on one header (a first flit and credit, so that
    // a header has been seen)
    restart();
    step_force(1'b1, 1'b0);
    step_force(1'b0, 1'b1);
    advance_to(FRAME_FLITS - CREDITS % FRAME_FLITS);
    flits = flits_before_next();
    burst(CREDITS, first);
    data = wrong_header();
    step_data(1'b0, data);
    cause = u_harness.now();
    auto_clean();
    check_pair("no credit and sequence", 5'b00101, cause, data, 16'(flits + CREDITS), 0);

    // NO_CREDIT and CREDIT_TIMEOUT: a flit with none held when the oldest
    // times out; the late credits then time the others out as well
    restart();
    burst(CREDITS, first);
    idle_until(first + CTO - 1);
    step_force(1'b1, 1'b0);
    cause = u_harness.now();
    data  = ch_data;
    if (FRAME_FLITS == 1 || CREDITS % FRAME_FLITS == 0) begin
      // the flit is a header with the right number: still no sequence error
      checks.check_count++;
    end
    auto_clean();
    u_harness.tick(CREDITS + 2);
    check_pair("no credit and credit timeout", 5'b10001, cause, data, 16'(CREDITS), CREDITS);

    // CREDIT_OVERFLOW and SEQUENCE: a header with a wrong number and a credit
    // while every credit is held
    restart();
    step_force(1'b1, 1'b0);
    step_force(1'b0, 1'b1);
    advance_to(0);
    flits = flits_before_next();
    data  = wrong_header();
    step_data(1'b1, data);
    cause = u_harness.now();
    auto_clean();
    check_pair("overflow and sequence", 5'b00110, cause, data, 16'(flits), 0);

    // CREDIT_OVERFLOW and FLIT_TIMEOUT: a credit in the FTO-th idle cycle
    // after reset
    restart();
    idle_until(FTO - 2);
    step_force(1'b0, 1'b1);
    cause = u_harness.now();
    auto_clean();
    check_pair("overflow and flit timeout", 5'b01010, cause, 8'h00, 16'h0, 0);

    // SEQUENCE and CREDIT_TIMEOUT: a wrong header in the oldest flit's
    // deadline cycle with a credit still held; flits every FTO - 1 cycles
    // break the idle stretch
    if (CREDITS >= 2 + (CTO - 1) / (FTO - 1)) begin
      int unsigned extra;
      extra = (CTO - 1) / (FTO - 1);
      restart();
      step_force(1'b1, 1'b0);
      step_force(1'b0, 1'b1);
      advance_to(FRAME_FLITS - (1 + extra) % FRAME_FLITS);
      burst(1, first);
      for (int unsigned index = 1; index <= extra; index++) begin
        idle_until(first + index * (FTO - 1) - 1);
        step_force(1'b1, 1'b0);
      end
      idle_until(first + CTO - 1);
      flits = flits_before_next();
      data  = wrong_header();
      step_data(1'b0, data);
      cause = u_harness.now();
      auto_clean();
      check_pair("sequence and credit timeout", 5'b10100, cause, data, 16'(flits), 1);
    end else begin
      $display("error_pairs: sequence and credit timeout cannot pair alone at CREDITS %0d",
               CREDITS);
    end

    // FLIT_TIMEOUT and CREDIT_TIMEOUT: the stretch after the last flit ends
    // in the oldest flit's deadline cycle
    if (FTO <= CTO && CTO < 2 * FTO && CREDITS >= ((FTO == CTO) ? 2 : 3)) begin
      restart();
      burst(1, first);
      if (CTO > FTO) begin
        idle_until(first + CTO - FTO - 1);
        step_force(1'b1, 1'b0);
      end
      idle_until(first + CTO + 1);
      cause = first + CTO;
      auto_clean();
      check_pair("both timeouts", 5'b11000, cause, 8'h00, 16'((CTO > FTO) ? 2 : 1), 1);
    end else begin
      $display("error_pairs: the two timeouts cannot pair at CREDITS %0d", CREDITS);
    end

    // NO_CREDIT, SEQUENCE and CREDIT_TIMEOUT on one header
    restart();
    step_force(1'b1, 1'b0);
    step_force(1'b0, 1'b1);
    advance_to(FRAME_FLITS - CREDITS % FRAME_FLITS);
    flits = flits_before_next();
    burst(CREDITS, first);
    idle_until(first + CTO - 1);
    data = wrong_header();
    step_data(1'b0, data);
    cause = u_harness.now();
    auto_clean();
    u_harness.tick(CREDITS + 2);
    check_pair("no credit, sequence and credit timeout", 5'b10101, cause, data,
               16'(flits + CREDITS), CREDITS);
  endtask

  // Counters at FFFFh stay there: flits every clock with no credit held and
  // every header on one number, then credits every clock with all held. The
  // frame counters saturate on frames of up to 8 flits (longer frames would
  // take 65,535 frames of them).
  localparam int unsigned SATURATE_FRAME_FLITS = 8;

  task automatic t_saturation();
    int unsigned flit_cycles;
    flit_cycles = 70000 * ((FRAME_FLITS <= SATURATE_FRAME_FLITS) ? FRAME_FLITS : 1);
    u_harness.set_cycle_limit(flit_cycles + 140000);
    restart();
    repeat (CREDITS) step_force(1'b1, 1'b0);
    for (int unsigned index = 0; index < flit_cycles; index++) step_data(1'b0, 8'h00);
    u_harness.expect_read("saturation", LM_REG_FLIT_COUNT, 32'hFFFF);
    u_harness.expect_read("saturation", LM_REG_ERR_NO_CREDIT, 32'hFFFF);
    if (FRAME_FLITS <= SATURATE_FRAME_FLITS) begin
      u_harness.expect_read("saturation", LM_REG_FRAME_COUNT, 32'hFFFF);
      u_harness.expect_read("saturation", LM_REG_ERR_SEQUENCE, 32'hFFFF);
    end
    // the credits come home, then one every clock overflows
    manual();
    fill_credits();
    for (int unsigned index = 0; index < 70000; index++) step_force(1'b0, 1'b1);
    u_harness.expect_read("saturation", LM_REG_CREDIT_COUNT, 32'hFFFF);
    u_harness.expect_read("saturation", LM_REG_ERR_OVERFLOW, 32'hFFFF);
    u_harness.expect_read("saturation", LM_REG_FLIT_COUNT, 32'hFFFF);
    auto_clean();
    u_harness.tick(20);
    u_harness.read_all();
    $display("saturation: %0d flits with no credit, 70000 overflowing credits", flit_cycles);
  endtask

  // The two timeout counters at FFFFh: bursts whose credits all time out,
  // then stretches that time out, 65,536 of each and more.
  task automatic t_saturate_timeouts();
    int unsigned first;
    int unsigned rounds;
    rounds = 65536 / CREDITS + 2;
    u_harness.set_cycle_limit(rounds * (CTO + 3 * CREDITS + 8) + 65540 * (FTO + 4) + 4000);
    restart();
    for (int unsigned round = 0; round < rounds; round++) begin
      burst(CREDITS, first);
      idle_until(first + CTO + CREDITS - 1);
      fill_credits();
    end
    u_harness.expect_read("timeouts saturated", LM_REG_ERR_CREDIT_TIMEOUT, 32'hFFFF);
    manual();
    fill_credits();
    while (u_harness.model.error_count[LM_FLIT_TIMEOUT] != 16'hFFFF ||
           u_harness.cause_q[LM_FLIT_TIMEOUT].size() < 65536) begin
      step_force(1'b1, 1'b0);
      step_force(1'b0, 1'b1);
      idle_until(u_harness.now() + FTO);
      u_harness.cause_q[LM_CREDIT_TIMEOUT].delete();
    end
    u_harness.expect_read("timeouts saturated", LM_REG_ERR_FLIT_TIMEOUT, 32'hFFFF);
    u_harness.expect_read("timeouts saturated", LM_REG_ERR_CREDIT_TIMEOUT, 32'hFFFF);
    auto_clean();
    u_harness.read_all();
    $display("saturate_timeouts: %0d rounds of credit timeouts, %0d flit timeouts", rounds,
             u_harness.cause_q[LM_FLIT_TIMEOUT].size());
  endtask

  // Every register read and written; RO writes, unmapped and misaligned
  // addresses answer PSLVERR and change nothing; unused bits ignored.
  task automatic t_apb_access();
    logic [31:0] data;
    logic slverr;
    bit [7:0] offset;
    int unsigned latency;
    u_harness.set_cycle_limit(6000);
    restart();
    auto_clean();
    u_harness.read_all();
    u_harness.expect_read("apb", LM_REG_ID, LM_ID_VALUE);
    u_harness.expect_read("apb", LM_REG_CONFIG, CONFIG_VALUE);
    u_harness.expect_read("apb", LM_REG_CLEAR, 32'h0);
    // the read latency: setup and access cycle
    latency = 32'(u_harness.u_apb.last_ready_edge - u_harness.u_apb.last_setup_edge);
    u_harness.expect_number("APB read latency in clocks", latency, 2);
    $display("apb_access: read latency %0d clocks (setup and access)", latency);
    // RO words refuse writes and keep their value
    for (int unsigned word = 0; word < LM_NUM_REGS; word++) begin
      offset = 8'(4 * word);
      if (glint_link_model::writable(offset)) continue;
      u_harness.expect_write("apb", offset, 32'hFFFF_FFFF, 1'b1);
    end
    u_harness.expect_read("apb after RO writes", LM_REG_ID, LM_ID_VALUE);
    u_harness.expect_read("apb after RO writes", LM_REG_CONFIG, CONFIG_VALUE);
    // unmapped words, read and written
    for (int unsigned word = LM_NUM_REGS; word < 64; word += 1 + $urandom_range(4, 0)) begin
      offset = 8'(4 * word);
      u_harness.read_reg(offset, data, slverr);
      u_harness.expect_bit($sformatf("PSLVERR of a read of %02h", offset), slverr, 1'b1);
      u_harness.expect_number($sformatf("PRDATA of a read of %02h", offset), data, 0);
      u_harness.expect_write("apb", offset, 32'hFFFF_FFFF, 1'b1);
    end
    u_harness.read_reg(8'hFC, data, slverr);
    u_harness.expect_bit("PSLVERR of a read of FCh", slverr, 1'b1);
    // misaligned, on each kind of register: nothing changes
    for (int unsigned low = 1; low < 4; low++) begin
      u_harness.read_reg(LM_REG_ID + 8'(low), data, slverr);
      u_harness.expect_bit("PSLVERR of a misaligned read", slverr, 1'b1);
      u_harness.expect_number("PRDATA of a misaligned read", data, 0);
      u_harness.expect_write("apb", LM_REG_MASK + 8'(low), 32'h0, 1'b1);
      u_harness.expect_write("apb", LM_REG_FLAGS + 8'(low), 32'h1F, 1'b1);
      u_harness.expect_write("apb", LM_REG_CLEAR + 8'(low), 32'h3, 1'b1);
    end
    u_harness.expect_read("after misaligned writes", LM_REG_MASK, 32'h1F);
    // MASK read and write, unused bits ignored
    for (int unsigned trial = 0; trial < 8; trial++) begin
      data = $urandom;
      u_harness.expect_write("apb", LM_REG_MASK, data, 1'b0);
      u_harness.expect_read("mask", LM_REG_MASK, {27'h0, data[4:0]});
    end
    u_harness.expect_write("apb", LM_REG_MASK, 32'hFFFF_FFE0, 1'b0);
    u_harness.expect_read("mask", LM_REG_MASK, 32'h0);
    u_harness.expect_write("apb", LM_REG_MASK, 32'h1F, 1'b0);
    // FLAGS and CLEAR writes of unused bits do nothing; CLEAR reads 0
    u_harness.expect_write("apb", LM_REG_FLAGS, 32'hFFFF_FFE0, 1'b0);
    u_harness.expect_write("apb", LM_REG_CLEAR, 32'hFFFF_FFFC, 1'b0);
    u_harness.expect_read("clear", LM_REG_CLEAR, 32'h0);
    // back-to-back transfers
    u_harness.u_apb.set_back_to_back(1'b1);
    for (int unsigned trial = 0; trial < 40; trial++) begin
      offset = 8'(4 * $urandom_range(LM_NUM_REGS + 2, 0));
      if (trial % 5 == 4) u_harness.write_any(LM_REG_MASK, $urandom);
      else u_harness.read_any(offset);
    end
    u_harness.u_apb.set_back_to_back(1'b0);
    u_harness.read_all();
  endtask

  // W1C of each flag alone, the alarm falling after the clear or the mask
  // write that removes its last enabled flag, and both clears.
  task automatic t_w1c_clear();
    int unsigned cause;
    int unsigned write_cycle;
    int unsigned count_before;
    logic [31:0] value;
    logic slverr;
    bit [7:0] data;
    int unsigned flits_base;
    bit [15:0] flits;
    u_harness.set_cycle_limit(8000 + 4 * FTO);
    restart();
    flits_base = u_chan.flits_sent;
    scenario_no_credit(cause, data);
    scenario_overflow(cause);
    scenario_sequence(cause, data);
    u_harness.tick(4);
    u_harness.expect_read("three flags", LM_REG_FLAGS, 32'h07);
    // each bit alone
    for (int unsigned kind = 0; kind < 3; kind++) begin
      u_harness.expect_write("w1c", LM_REG_FLAGS, 32'h1 << kind, 1'b0);
      u_harness.expect_read("w1c", LM_REG_FLAGS, 32'h07 & ~((32'h2 << kind) - 1));
    end
    checks.check_bit("alarm_o with no flag", alarm, 1'b0);
    // the alarm falls the cycle after the write's setup cycle
    u_harness.mark();
    scenario_overflow(cause);
    u_harness.tick(2);
    write_cycle = u_harness.now() + 1;
    u_harness.expect_write("w1c", LM_REG_FLAGS, 32'h02, 1'b0);
    u_harness.expect_number("alarm fall after W1C",
                            u_harness.alarm_fall_q.size() != 0 ? u_harness.alarm_fall_q[0] : 0,
                            write_cycle + 1);
    // masked: the flag sets, the alarm does not; unmasking raises it in the
    // cycle after the write, masking drops it likewise
    u_harness.expect_write("mask", LM_REG_MASK, 32'h1D, 1'b0);
    u_harness.mark();
    scenario_overflow(cause);
    u_harness.tick(3);
    u_harness.expect_number("alarm rises while masked", u_harness.alarm_rise_q.size(), 0);
    u_harness.expect_read("masked", LM_REG_FLAGS, 32'h02);
    write_cycle = u_harness.now() + 1;
    u_harness.expect_write("mask", LM_REG_MASK, 32'h1F, 1'b0);
    u_harness.expect_number("alarm rise after unmask",
                            u_harness.alarm_rise_q.size() != 0 ? u_harness.alarm_rise_q[0] : 0,
                            write_cycle + 1);
    write_cycle = u_harness.now() + 1;
    u_harness.expect_write("mask", LM_REG_MASK, 32'h00, 1'b0);
    u_harness.expect_number("alarm fall after mask",
                            u_harness.alarm_fall_q.size() != 0 ? u_harness.alarm_fall_q[0] : 0,
                            write_cycle + 1);
    u_harness.expect_write("mask", LM_REG_MASK, 32'h1F, 1'b0);
    // CLEAR bit 0: the counters restart from 0 (the clean pair counts on
    // after it, so each reads at most the cycles since the clear), never
    // CYCLE or the flags
    u_harness.tick(60);
    u_harness.read_reg(LM_REG_FLIT_COUNT, value, slverr);
    u_harness.expect_bit("PSLVERR of a counter read", slverr, 1'b0);
    count_before = value;
    write_cycle  = u_harness.now() + 1;
    u_harness.expect_write("clear", LM_REG_CLEAR, 32'h1, 1'b0);
    for (
        int unsigned word = 32'(LM_REG_FLIT_COUNT) / 4;
        word <= 32'(LM_REG_ERR_CREDIT_TIMEOUT) / 4;
        word++
    ) begin
      u_harness.read_reg(8'(4 * word), value, slverr);
      u_harness.expect_bit("PSLVERR of a counter read", slverr, 1'b0);
      checks.check_count++;
      if (value > u_harness.now() - write_cycle) begin
        checks.report_error($sformatf(
                            "%s is %0d %0d cycles after the counter clear",
                            lm_reg_name(
                                8'(4 * word)
                            ),
                            value,
                            u_harness.now() - write_cycle
                            ));
      end
    end
    checks.check_count++;
    if (count_before < 20)
      checks.report_error($sformatf("FLIT_COUNT %0d before the clear", count_before));
    u_harness.expect_read("CYCLE not cleared", LM_REG_CYCLE, u_harness.now() + 1);
    u_harness.expect_read("flags kept", LM_REG_FLAGS, 32'h02);
    // CLEAR bit 1: the capture reads 0 until the next error, which it takes
    // with the flit number that never stopped
    u_harness.expect_write("clear", LM_REG_CLEAR, 32'h2, 1'b0);
    u_harness.expect_read("capture cleared", LM_REG_CAPTURE_INFO, 32'h0);
    u_harness.expect_read("capture cleared", LM_REG_CAPTURE_CYCLE, 32'h0);
    u_harness.expect_read("capture cleared", LM_REG_CAPTURE_FLIT, 32'h0);
    u_harness.expect_read("flags kept", LM_REG_FLAGS, 32'h02);
    scenario_overflow(cause);
    flits = 16'(u_chan.flits_sent - flits_base);
    u_harness.tick(2);
    expect_capture("after the capture clear", 5'b00010, cause, flits, 8'h00);
    $display("w1c_clear: the last flag from a header %02h, every flag cleared alone", data);
  endtask

  // A clear and a new event in one cycle: the new event wins.
  task automatic t_clear_race();
    int unsigned cause;
    bit [7:0] data;
    u_harness.set_cycle_limit(6000 + 2 * FTO);
    restart();
    // W1C of FLAGS bit 1 in the cycle of an overflow: the flag stays set
    step_force(1'b1, 1'b0);
    step_force(1'b0, 1'b1);
    scenario_overflow(cause);
    manual();
    fill_credits();
    u_harness.tick(1);
    fork
      u_harness.write_any(LM_REG_FLAGS, 32'h02);
      u_chan.force_next(1'b0, 1'b1);
    join
    u_harness.expect_read("W1C racing its check", LM_REG_FLAGS, 32'h02);
    // W1C of bit 1 while bit 0 causes: bit 1 falls, bit 0 sets
    step_force(1'b1, 1'b0);
    repeat (CREDITS - 1) step_force(1'b1, 1'b0);
    fork
      u_harness.write_any(LM_REG_FLAGS, 32'h02);
      u_chan.force_next(1'b1, 1'b0);
    join
    u_harness.expect_read("W1C beside another check", LM_REG_FLAGS, 32'h01);
    // CLEAR counters beside a flit with a credit overflow: those counters 1
    manual();
    fill_credits();
    u_harness.tick(1);
    fork
      u_harness.write_any(LM_REG_CLEAR, 32'h1);
      u_chan.force_next(1'b1, 1'b1);
    join
    u_harness.expect_read("counter clear race", LM_REG_FLIT_COUNT, 32'h1);
    u_harness.expect_read("counter clear race", LM_REG_CREDIT_COUNT, 32'h1);
    u_harness.expect_read("counter clear race", LM_REG_ERR_OVERFLOW, 32'h1);
    u_harness.expect_read("counter clear race", LM_REG_ERR_NO_CREDIT, 32'h0);
    u_harness.expect_read("counter clear race", LM_REG_ERR_SEQUENCE, 32'h0);
    // CLEAR capture beside a new error: the capture holds the new one
    manual();
    fill_credits();
    u_harness.tick(1);
    cause = u_harness.now() + 1;
    fork
      u_harness.write_any(LM_REG_CLEAR, 32'h2);
      u_chan.force_next(1'b0, 1'b1);
    join
    expect_capture("capture clear race", 5'b00010, cause, 16'(u_harness.model.flit_number), 8'h00);
    // both clears and a W1C of every flag in one sequence racing a header
    // with a wrong number: all of it cleared but that header's error
    manual();
    fill_credits();
    advance_to(0);
    u_harness.tick(1);
    data  = wrong_header();
    cause = u_harness.now() + 1;
    fork
      begin
        u_harness.write_any(LM_REG_FLAGS, 32'h1F);
      end
      u_chan.force_next_data(1'b1, 1'b0, data);
    join
    u_harness.expect_read("W1C of all racing a header", LM_REG_FLAGS, 32'h04);
    auto_clean();
    u_harness.tick(2);
    u_harness.read_all();
  endtask

  // Resets in operation: monitor and channel together mid-frame with flits
  // outstanding and an APB transfer in flight, then clean; and the monitor
  // alone while the channel runs on, flagged as the model then sees it.
  task automatic t_reset_mid_frame();
    localparam int unsigned NUM_RESETS = 12;
    int unsigned lost_before;
    u_harness.set_cycle_limit(NUM_RESETS * (2000 + 2 * (FTO)) + 4000);
    restart();
    lost_before = u_harness.u_apb.lost_transfers;
    for (int unsigned index = 0; index < NUM_RESETS; index++) begin
      int unsigned waited;
      bit alone;
      alone = index % 3 == 2;
      auto_clean();
      reads_on = 1'b1;
      u_harness.tick($urandom_range(300, 20));
      waited = 0;
      while (!((u_chan.position != 0 || FRAME_FLITS == 1) && u_chan.outstanding() != 0 &&
               u_harness.u_apb.busy) && waited < 400) begin
        u_harness.tick();
        waited++;
      end
      channel_free = alone;
      u_harness.pulse_reset($urandom_range(3, 1));
      u_harness.mark();
      if (!alone) begin
        u_harness.tick(6 * FRAME_FLITS + 60);
        u_harness.expect_no_causes("after a reset of monitor and channel");
      end else begin
        u_harness.tick(6 * FRAME_FLITS + 60);
        channel_free = 1'b0;
        $display("reset_mid_frame: monitor reset alone: causes %0d/%0d/%0d/%0d/%0d after it",
                 u_harness.cause_q[0].size(), u_harness.cause_q[1].size(),
                 u_harness.cause_q[2].size(), u_harness.cause_q[3].size(),
                 u_harness.cause_q[4].size());
      end
    end
    reads_on = 1'b0;
    u_harness.tick(12);
    u_harness.read_all();
    if (u_harness.resets_mid_frame == 0) checks.report_error("no reset fell mid-frame");
    if (u_harness.u_apb.lost_transfers == lost_before) begin
      checks.report_error("no reset fell in an APB transfer");
    end
    $display("reset_mid_frame: %0d resets, %0d mid-frame with flits outstanding, %0d in a transfer",
             NUM_RESETS, u_harness.resets_mid_frame, u_harness.resets_mid_transfer);
  endtask

  // A flit every clock, none missed: with credits (CREDITS >= 2, credits
  // back in the next cycle) and with none held.
  task automatic t_flit_rate();
    localparam int unsigned WINDOW = 2000;
    int unsigned flits_base;
    int unsigned flits;
    int unsigned setup_cycle;
    u_harness.set_cycle_limit(3 * WINDOW + 2000);
    restart();
    u_chan.set_sender(1'b1, 0, 0);
    u_chan.set_receiver(1'b1, 1, 1, 0, 1);
    u_harness.tick(20);
    // the counters restart in the clear's setup cycle; the flits from it on
    fork
      u_harness.write_any(LM_REG_CLEAR, 32'h1);
      begin
        u_harness.tick();
        setup_cycle = u_harness.now();
        flits_base  = u_chan.flits_sent;
      end
    join
    u_harness.wait_cycle(setup_cycle + WINDOW);
    u_chan.set_sender(1'b0, 0, 0);
    u_harness.tick(3);
    flits = u_chan.flits_sent - flits_base;
    u_harness.expect_read("rate", LM_REG_FLIT_COUNT, 32'(sat(flits)));
    // the window runs from the setup cycle to setup + WINDOW, both included
    $display("flit_rate: %0d flits with credits in %0d cycles: %0.2f flits per clock", flits,
             WINDOW + 1, real'(flits) / real'(WINDOW + 1));
    // CREDITS >= 2 with each credit back in the next cycle: one every clock
    if (CREDITS >= 2) u_harness.expect_number("flits with credits", flits, WINDOW + 1);
    u_harness.expect_no_causes("rate with credits");
    // with no credit held: every one counted and flagged
    manual();
    fill_credits();
    repeat (CREDITS) step_force(1'b1, 1'b0);
    u_harness.expect_write("rate", LM_REG_CLEAR, 32'h1, 1'b0);
    u_harness.mark();
    for (int unsigned index = 0; index < WINDOW; index++) step_force(1'b1, 1'b0);
    auto_clean();
    u_harness.tick(2);
    u_harness.expect_number("no-credit flits counted", u_harness.cause_q[LM_NO_CREDIT].size(),
                            WINDOW);
    u_harness.expect_read("rate", LM_REG_ERR_NO_CREDIT, 32'(WINDOW));
    $display("flit_rate: %0d flits with no credit in %0d cycles, %0d flagged", WINDOW, WINDOW,
             u_harness.cause_q[LM_NO_CREDIT].size());
  endtask

  // Random wires, APB traffic and resets against the model.
  task automatic t_random();
    localparam int unsigned NUM_PHASES = 40;
    bit stimulus_done;
    u_harness.set_cycle_limit(NUM_PHASES * (3000 + 2 * (FTO + CTO)) + 4000);
    restart();
    stimulus_done = 1'b0;
    fork
      begin
        for (int unsigned phase = 0; phase < NUM_PHASES; phase++) begin
          int unsigned cycles;
          int unsigned kind;
          bit reset_now;
          cycles = $urandom_range(2000, 200) + ((phase % 4 == 0) ? 2 * (FTO + CTO) : 0);
          kind   = $urandom_range(3, 0);
          for (int unsigned index = 0; index < cycles; index++) begin
            case (kind)
              0: if (index == 0) auto_clean();
              1: u_chan.force_next(chance(40), chance(30));
              2: begin
                if (index == 0) auto_clean();
                if (chance(2)) u_chan.force_next(1'b1, chance(50));
                if (chance(2)) u_chan.credit_next();
                if (chance(1)) u_chan.skip_sequence(8'($urandom));
              end
              default: begin
                if (index == 0) begin
                  u_chan.set_guard(1'b0);
                  u_chan.set_sender(1'b1, 0, FTO);
                  u_chan.set_receiver(1'b1, 1, CTO, 50, CTO / 4 + 1);
                end
              end
            endcase
            // one draw a statement, as in the channel driver
            reset_now = chance(1);
            if (reset_now) reset_now = chance(10);
            if (reset_now) begin
              u_harness.pulse_reset($urandom_range(2, 1));
              u_chan.set_guard(1'b1);
            end else begin
              u_harness.tick();
            end
          end
        end
        u_chan.set_guard(1'b1);
        stimulus_done = 1'b1;
      end
      begin
        // the host: reads, W1C, mask writes, clears, bad addresses
        while (!stimulus_done) begin
          int unsigned pick;
          if (rst_n !== 1'b1) u_harness.tick();
          pick = $urandom_range(99, 0);
          if (pick < 55) u_harness.read_any(8'(4 * $urandom_range(LM_NUM_REGS - 1, 0)));
          else if (pick < 65) u_harness.write_any(LM_REG_FLAGS, $urandom);
          else if (pick < 72) u_harness.write_any(LM_REG_MASK, $urandom);
          else if (pick < 80) u_harness.write_any(LM_REG_CLEAR, $urandom);
          else if (pick < 85) u_harness.read_any(8'($urandom));
          else if (pick < 90) u_harness.write_any(8'($urandom), $urandom);
          else u_harness.tick($urandom_range(40, 1));
          u_harness.u_apb.set_back_to_back(chance(30));
        end
        u_harness.u_apb.set_back_to_back(1'b0);
        #(DRIVE_DELAY);
      end
    join
    u_harness.u_apb.set_back_to_back(1'b0);
    auto_clean();
    u_harness.tick(40);
    u_harness.read_all();
  endtask

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------

  initial begin
    channel_free = 1'b0;
    flag_latency_max = 0;
    flag_latency_min = NEVER;
    u_harness.start_bench("tb_glint_link_monitor", checks, seed, test_name);
    u_chan.set_seed(seed);
    $display(
        "tb_glint_link_monitor: TEST=%s SEED=%0d CREDITS=%0d FRAME_FLITS=%0d SEQ_BITS=%0d FLIT_TIMEOUT_CYCLES=%0d CREDIT_TIMEOUT_CYCLES=%0d",
        test_name, seed, CREDITS, FRAME_FLITS, SEQ_BITS, FLIT_TIMEOUT_CYCLES,
        CREDIT_TIMEOUT_CYCLES);
    manual();
    u_harness.first_reset();
    case (test_name)
      "reset_values": t_reset_values();
      "clean_random": t_clean_random();
      "no_credit": t_no_credit();
      "overflow": t_overflow();
      "sequence": t_sequence();
      "flit_timeout": t_flit_timeout();
      "credit_timeout": t_credit_timeout();
      "error_pairs": t_error_pairs();
      "saturation": t_saturation();
      "saturate_timeouts": t_saturate_timeouts();
      "apb_access": t_apb_access();
      "w1c_clear": t_w1c_clear();
      "clear_race": t_clear_race();
      "reset_mid_frame": t_reset_mid_frame();
      "flit_rate": t_flit_rate();
      "random": t_random();
      default: checks.report_error($sformatf("unknown test '%s'", test_name));
    endcase
    u_harness.tick(2);
    if (flag_latency_max != 0) begin
      $display("flag latency: %0d to %0d clocks from the cause cycle to the flag and alarm_o",
               flag_latency_min, flag_latency_max);
      u_harness.expect_number("flag latency", flag_latency_max, 1);
    end
    u_harness.finish_bench("");
  end

endmodule
