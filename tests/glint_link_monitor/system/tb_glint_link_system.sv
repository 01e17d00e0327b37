// tb_glint_link_system: system bench of the credit-channel link monitor on a
// real glint_solver's output channel. The solver runs a scan program that
// sends a frame header with a sequence number and FRAME_FLITS - 1 command
// bytes per scan; the instruction-set model predicts every flit, the
// monitor's cycle model every register and alarm_o. One test per +TEST=.
module tb_glint_link_system
  import glint_tb_pkg::*;
  import glint_bench_pkg::*;
  import glint_link_model_pkg::*;
  import glint_link_bench_pkg::*;
#(
    parameter int unsigned IN_CREDITS            = 4,
    parameter int unsigned OUT_CREDITS           = 4,
    parameter int unsigned WDOG_CYCLES           = 4096,
    parameter int unsigned FRAME_FLITS           = 8,
    parameter int unsigned SEQ_BITS              = 4,
    parameter int unsigned FLIT_TIMEOUT_CYCLES   = 4096,
    parameter int unsigned CREDIT_TIMEOUT_CYCLES = 4096
);
  localparam int unsigned CTO = CREDIT_TIMEOUT_CYCLES;
  localparam bit [7:0] SEQ_MASK = 8'((32'h1 << SEQ_BITS) - 1);
  // The scan: a control byte (0, or 1 to skip a sequence number) and
  // FRAME_FLITS - 1 status bytes in; a header and FRAME_FLITS - 1 commands out.
  localparam bit [7:0] COMMAND_MASK = 8'h5A;
  localparam int unsigned FEED_LOW_WATER = 4;
  localparam int unsigned SENDER_GAP_MAX = 6;
  localparam int unsigned CYCLES_PER_SCAN = 40 + 12 * FRAME_FLITS;

  // ---------------------------------------------------------------------------
  // Clock, reset, solver, its partners and the monitor's harness
  // ---------------------------------------------------------------------------

  logic       clk;
  logic       rst_n;
  logic       in_valid;
  logic [7:0] in_data;
  logic       out_valid;
  logic [7:0] out_data;
  logic       out_credit;
  logic       fail_safe;
  logic       alarm;

  glint_solver_system #(
      .IN_CREDITS (IN_CREDITS),
      .OUT_CREDITS(OUT_CREDITS),
      .WDOG_CYCLES(WDOG_CYCLES)
  ) u_system (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .in_valid_o  (in_valid),
      .in_data_o   (in_data),
      // The monitor is on the output channel; the input channel's credits
      // pass between the solver and the sender inside.
      /* verilator lint_off PINCONNECTEMPTY */
      .in_credit_o (),
      /* verilator lint_on PINCONNECTEMPTY */
      .out_valid_o (out_valid),
      .out_data_o  (out_data),
      .out_credit_i(out_credit),
      .fail_safe_o (fail_safe)
  );

  glint_receiver_bfm #(
      .OUT_CREDITS(OUT_CREDITS)
  ) u_receiver (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .out_valid_i (out_valid),
      .out_data_i  (out_data),
      .out_credit_o(out_credit)
  );

  // The monitor taps the output channel: the solver's valid and data, the
  // receiver's credit; the sender's initial credits are OUT_CREDITS.
  glint_link_harness #(
      .CREDITS              (OUT_CREDITS),
      .FRAME_FLITS          (FRAME_FLITS),
      .SEQ_BITS             (SEQ_BITS),
      .FLIT_TIMEOUT_CYCLES  (FLIT_TIMEOUT_CYCLES),
      .CREDIT_TIMEOUT_CYCLES(CREDIT_TIMEOUT_CYCLES)
  ) u_harness (
      .clk_o      (clk),
      .rst_no     (rst_n),
      .ch_valid_i (out_valid),
      .ch_data_i  (out_data),
      .ch_credit_i(out_credit),
      .alarm_o    (alarm)
  );

  glint_bench_checker       checks;
  string                    test_name;
  int unsigned              seed;

  // ---------------------------------------------------------------------------
  // The solver's flits against the instruction-set model, and the channel as
  // the wires show it: flits, headers, the header bytes, credits.
  // ---------------------------------------------------------------------------

  glint_ref_model           isa_model;
  bit                       solver_reset_pending;
  bit                       push_expected;
  bit                 [7:0] push_data;
  int unsigned              flits_seen;  // since the latest reset release
  int unsigned              credits_seen;
  int unsigned              headers_seen;
  int unsigned              pushes_predicted;  // since time 0
  // header cycles and bytes since the latest reset release
  int unsigned              header_cycle_q                                [$];
  bit                 [7:0] header_byte_q                                 [$];
  // send cycles of flits whose credit has not come back, oldest first
  int unsigned              owed_q                                        [$];

  /* verilator lint_off BLKSEQ */
  always @(negedge rst_n) solver_reset_pending = 1'b1;
  /* verilator lint_on BLKSEQ */

  // Runs at the falling edge, before or after the harness's monitor in the
  // same step: it reads only the design's nets and the harness's cycle as
  // it was before that edge's comparison (cycle_before).
  int unsigned cycle_before;
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) cycle_before = u_harness.cycle;
  /* verilator lint_on BLKSEQ */

  initial begin
    glint_retire_t info;
    glint_step_e   result;
    isa_model = new();
    solver_reset_pending = 1'b0;
    push_expected = 1'b0;
    push_data = 8'h00;
    pushes_predicted = 0;
    flits_seen = 0;
    credits_seen = 0;
    headers_seen = 0;
    forever begin
      @(negedge clk);
      if (checks == null) continue;
      if (rst_n !== 1'b1 || solver_reset_pending) begin
        isa_model.reset();
        push_expected = 1'b0;
        solver_reset_pending = 1'b0;
        flits_seen = 0;
        credits_seen = 0;
        headers_seen = 0;
        header_cycle_q.delete();
        header_byte_q.delete();
        owed_q.delete();
        if (rst_n !== 1'b1) continue;
      end
      checks.check_count++;
      if (out_valid !== push_expected) begin
        checks.report_error($sformatf(
                            "out_valid_o is %b, the model %s",
                            out_valid,
                            push_expected ? "pushed in the cycle before" :
                                      "pushed nothing in the cycle before"
                            ));
      end else if (push_expected && out_data !== push_data) begin
        checks.report_mismatch("output flit", $sformatf("%02h", out_data), $sformatf(
                               "%02h", push_data));
      end
      if (out_credit === 1'b1 && owed_q.size() != 0) void'(owed_q.pop_front());
      if (out_credit === 1'b1) credits_seen++;
      if (out_valid === 1'b1) begin
        if (flits_seen % FRAME_FLITS == 0) begin
          header_cycle_q.push_back(cycle_before);
          header_byte_q.push_back(out_data);
          headers_seen++;
        end
        owed_q.push_back(cycle_before);
        flits_seen++;
      end
      push_expected = 1'b0;
      if (u_system.u_solver.retire === 1'b1) begin
        result = isa_model.step(info);
        if (result != STEP_RETIRED) begin
          checks.report_error($sformatf(
                              "solver retired at %02h, the model could not: %s",
                              u_system.u_solver.retire_pc,
                              result.name()
                              ));
        end else begin
          if (u_system.u_solver.retire_pc !== info.pc) begin
            checks.report_mismatch("retire_pc", $sformatf("%02h", u_system.u_solver.retire_pc),
                                   $sformatf("%02h", info.pc));
          end
          if (info.pushed) begin
            push_expected = 1'b1;
            push_data = info.push_data;
            pushes_predicted++;
          end
        end
      end
      if (in_valid === 1'b1) isa_model.give_input(in_data);
    end
  end

  // ---------------------------------------------------------------------------
  // Cover points of the system tests
  // ---------------------------------------------------------------------------

  cp_lms_overflow :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_harness.obs_strobes[LM_OVERFLOW] && !fail_safe);
  cp_lms_credit_timeout :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_harness.obs_strobes[LM_CREDIT_TIMEOUT] && !fail_safe);
  cp_lms_sequence :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_harness.obs_strobes[LM_SEQUENCE] && out_valid);

  // ---------------------------------------------------------------------------
  // Input feed and the scan program
  // ---------------------------------------------------------------------------

  bit          feed_on;
  bit          skip_asked;
  int unsigned feed_slot;
  int unsigned bytes_fed;

  function automatic bit [7:0] next_feed_byte();
    bit [7:0] value;
    value = 8'($urandom);
    if (feed_slot % FRAME_FLITS == 0) begin
      value = skip_asked ? 8'h01 : 8'h00;
      skip_asked = 1'b0;
    end
    feed_slot++;
    bytes_fed++;
    return value;
  endfunction

  /* verilator lint_off BLKSEQ */
  always @(negedge rst_n) feed_slot = 0;
  /* verilator lint_on BLKSEQ */

  initial begin
    forever begin
      @(posedge clk);
      #(DRIVE_DELAY + 1);
      if (feed_on && rst_n === 1'b1 && u_system.u_sender.queued() < FEED_LOW_WATER) begin
        u_system.u_sender.send(next_feed_byte());
      end
    end
  end

  // R5 holds the sequence number, R4 the command mask, R6 the control byte.
  function automatic glint_program scan_program(input bit [7:0] first_seq);
    glint_program prog;
    prog = new();
    prog.mov_a_imm(first_seq);
    prog.mov_rn_a(5);
    prog.mov_a_imm(COMMAND_MASK);
    prog.mov_rn_a(4);
    prog.label("scan");
    prog.mov_a_rn(5);
    prog.mov_rn_a(7);  // the frame header with its sequence number
    prog.mov_a_rn(7);  // the control byte: 1 skips a number
    prog.mov_rn_a(6);
    prog.mov_a_rn(5);
    prog.setb_c();
    prog.addc_a_rn(6);  // the next number: this one + control + 1
    prog.mov_rn_a(5);
    for (int unsigned command = 1; command < FRAME_FLITS; command++) begin
      prog.mov_a_rn(7);  // a status byte
      prog.xrl_a_rn(4);
      prog.mov_rn_a(7);  // a command byte
    end
    prog.sjmp("scan");
    prog.resolve();
    return prog;
  endfunction

  // A fresh start of the scan program with the feed on, everything reset.
  task automatic start_scan(input int unsigned hold = RESET_CYCLES);
    glint_program prog;
    if (rst_n === 1'b1) begin
      u_harness.enter_reset();
      #1;
    end
    prog = scan_program(8'($urandom));
    u_system.u_code_store.load(prog.image);
    isa_model.load(prog);
    u_system.u_sender.set_gaps(0, SENDER_GAP_MAX);
    u_receiver.set_delays(1, 6);
    u_receiver.withhold(1'b0);
    u_receiver.withhold_random(30, 8);
    skip_asked = 1'b0;
    feed_on = 1'b1;
    repeat (hold) @(posedge clk);
    #(DRIVE_DELAY);
    u_harness.leave_reset();
    u_harness.mark();
  endtask

  task automatic wait_headers(input int unsigned count, input int unsigned limit);
    int unsigned target;
    int unsigned waited;
    target = headers_seen + count;
    waited = 0;
    while (headers_seen < target && waited < limit) begin
      u_harness.tick();
      waited++;
    end
    if (headers_seen < target) begin
      checks.report_error(
          $sformatf(
          "%0d frames asked, %0d came in %0d cycles", count, count - (target - headers_seen), limit
          ));
    end
  endtask

  // The monitor's counters against the channel as the bench saw it.
  task automatic expect_counts(input string what);
    u_harness.expect_read(what, LM_REG_FLIT_COUNT,
                          32'(flits_seen > 32'hFFFF ? 32'hFFFF : flits_seen));
    u_harness.expect_read(what, LM_REG_FRAME_COUNT,
                          32'(headers_seen > 32'hFFFF ? 32'hFFFF : headers_seen));
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // Hundreds of scans under random credit delays and withholding: never a
  // flag; the counters count the channel.
  task automatic t_sys_clean();
    localparam int unsigned NUM_SCANS = 300;
    u_harness.set_cycle_limit(NUM_SCANS * CYCLES_PER_SCAN * 2 + 2000);
    start_scan();
    for (int unsigned scan = 0; scan < NUM_SCANS; scan += 20) begin
      wait_headers(20, 20 * CYCLES_PER_SCAN * 2);
      u_harness.read_all();
    end
    feed_on = 1'b0;
    u_harness.tick(CYCLES_PER_SCAN);
    u_harness.expect_no_causes("clean scans");
    u_harness.expect_number("alarm rises", u_harness.alarm_rise_q.size(), 0);
    u_harness.expect_read("clean scans", LM_REG_FLAGS, 32'h0);
    expect_counts("clean scans");
    u_harness.expect_read("clean scans", LM_REG_CREDIT_COUNT, credits_seen);
    u_harness.expect_read("clean scans", LM_REG_CAPTURE_INFO, 32'h0);
    u_harness.expect_bit("fail_safe_o", fail_safe, 1'b0);
    $display("sys_clean: %0d frames, %0d flits, %0d credits, %0d cycles withheld, no flag",
             headers_seen, flits_seen, credits_seen, u_receiver.withheld_cycles);
  endtask

  // A credit beyond OUT_CREDITS, once every credit is home: CREDIT_OVERFLOW
  // in the pulse's cycle (the solver trips on it too).
  task automatic t_sys_overflow();
    int unsigned waited;
    int unsigned quiet;
    int unsigned pulse;
    int unsigned flits_before;
    int unsigned expected[$];
    u_harness.set_cycle_limit(80 * CYCLES_PER_SCAN + 4000);
    start_scan();
    wait_headers($urandom_range(30, 5), 40 * CYCLES_PER_SCAN);
    // the program stalls on a pop; every credit comes home
    feed_on = 1'b0;
    waited  = 0;
    quiet   = 0;
    while (!(owed_q.size() == 0 && quiet > 40) && waited < 2000) begin
      u_harness.tick();
      waited++;
      quiet = (out_valid === 1'b1 || out_credit === 1'b1) ? 0 : quiet + 1;
    end
    if (owed_q.size() != 0 || u_system.u_sender.queued() != 0) begin
      checks.report_error("the program did not come to a stall with every credit home");
    end
    u_harness.mark();
    u_receiver.extra_credit();
    u_harness.tick(1);
    while (out_credit !== 1'b1) u_harness.tick();
    pulse = u_harness.now();
    flits_before = flits_seen;
    u_harness.tick(3);
    expected.push_back(pulse);
    u_harness.expect_causes("extra credit", LM_OVERFLOW, expected);
    u_harness.expect_bit("alarm_o", alarm, 1'b1);
    u_harness.expect_read("extra credit", LM_REG_FLAGS, 32'h02);
    u_harness.expect_read("extra credit", LM_REG_ERR_OVERFLOW, 32'h1);
    u_harness.expect_read("extra credit", LM_REG_CAPTURE_INFO, lm_capture_info(1'b1, 5'b00010, 8'h00
                          ));
    u_harness.expect_read("extra credit", LM_REG_CAPTURE_CYCLE, pulse);
    u_harness.expect_read("extra credit", LM_REG_CAPTURE_FLIT, 32'(flits_before));
    u_harness.expect_read("extra credit", LM_REG_CREDIT_MODEL, 32'(OUT_CREDITS));
    u_harness.expect_bit("the solver's fail_safe_o on the same credit", fail_safe, 1'b1);
    $display("sys_overflow: extra credit in cycle %0d flagged as CREDIT_OVERFLOW, read over APB",
             pulse);
  endtask

  // Credits withheld past the credit timeout: each outstanding flit times
  // out on its own deadline, the oldest first.
  task automatic t_sys_credit_timeout();
    int unsigned deadlines[$];
    int unsigned waited;
    u_harness.set_cycle_limit(80 * CYCLES_PER_SCAN + 2 * CTO + 4000);
    start_scan();
    wait_headers($urandom_range(30, 5), 40 * CYCLES_PER_SCAN);
    u_receiver.withhold(1'b1);
    // the solver spends its credits and stalls on the push
    // (a credit the receiver had already put on the wire still lands)
    waited = 0;
    while (owed_q.size() != OUT_CREDITS && waited < 4 * CYCLES_PER_SCAN) begin
      u_harness.tick();
      waited++;
    end
    u_harness.tick(4);
    while (owed_q.size() != OUT_CREDITS && waited < 4 * CYCLES_PER_SCAN) begin
      u_harness.tick();
      waited++;
    end
    if (owed_q.size() != OUT_CREDITS) begin
      checks.report_error($sformatf(
                          "%0d flits owed a credit, expected %0d", owed_q.size(), OUT_CREDITS));
    end
    foreach (owed_q[i]) deadlines.push_back(owed_q[i] + CTO);
    u_harness.mark();
    u_harness.wait_cycle(deadlines[deadlines.size()-1] + 3);
    u_harness.expect_causes("withheld", LM_CREDIT_TIMEOUT, deadlines);
    u_harness.expect_read("withheld", LM_REG_FLAGS, 32'h10);
    u_harness.expect_read("withheld", LM_REG_ERR_CREDIT_TIMEOUT, 32'(OUT_CREDITS));
    u_harness.expect_read("withheld", LM_REG_CAPTURE_CYCLE, deadlines[0]);
    u_harness.expect_read("withheld", LM_REG_CAPTURE_INFO, lm_capture_info(1'b1, 5'b10000, 8'h00));
    u_harness.expect_read("withheld", LM_REG_CREDIT_MODEL, 32'(OUT_CREDITS) << 8);
    $display("sys_credit_timeout: %0d flits owed, first deadline %0d, all flagged in their cycles",
             deadlines.size(), deadlines[0]);
  endtask

  // The program skips a sequence number once: one SEQUENCE error on the
  // header after the skip, none after it (the monitor resynchronizes).
  task automatic t_sys_sequence_skip();
    int unsigned skip_cycle;
    int unsigned expected[$];
    bit [7:0] skip_byte;
    u_harness.set_cycle_limit(120 * CYCLES_PER_SCAN + 4000);
    start_scan();
    wait_headers($urandom_range(20, 3), 40 * CYCLES_PER_SCAN);
    skip_asked = 1'b1;
    wait_headers(40, 60 * CYCLES_PER_SCAN);
    feed_on = 1'b0;
    u_harness.tick(CYCLES_PER_SCAN);
    // the header whose number is not the previous one's plus one
    skip_cycle = NEVER;
    skip_byte  = 8'h00;
    for (int unsigned index = 1; index < header_byte_q.size(); index++) begin
      if (((header_byte_q[index] - header_byte_q[index-1]) & SEQ_MASK) != 8'h01) begin
        if (skip_cycle == NEVER) begin
          skip_cycle = header_cycle_q[index];
          skip_byte  = header_byte_q[index];
        end
      end
    end
    if (skip_cycle == NEVER) begin
      checks.report_error("no header skipped a number");
      return;
    end
    expected.push_back(skip_cycle);
    u_harness.expect_causes("skip", LM_SEQUENCE, expected);
    u_harness.expect_read("skip", LM_REG_FLAGS, 32'h04);
    u_harness.expect_read("skip", LM_REG_ERR_SEQUENCE, 32'h1);
    u_harness.expect_read("skip", LM_REG_CAPTURE_INFO, lm_capture_info(1'b1, 5'b00100, skip_byte));
    u_harness.expect_read("skip", LM_REG_CAPTURE_CYCLE, skip_cycle);
    expect_counts("skip");
    $display("sys_sequence_skip: header %02h in cycle %0d flagged once, %0d frames in all",
             skip_byte, skip_cycle, headers_seen);
  endtask

  // Resets of solver, receiver, sender and monitor together in operation:
  // clean after each.
  task automatic t_sys_reset();
    localparam int unsigned NUM_RESETS = 6;
    u_harness.set_cycle_limit(NUM_RESETS * 30 * CYCLES_PER_SCAN + 4000);
    start_scan();
    for (int unsigned index = 0; index < NUM_RESETS; index++) begin
      wait_headers($urandom_range(12, 2), 20 * CYCLES_PER_SCAN);
      u_harness.tick($urandom_range(3 * FRAME_FLITS, 1));
      u_harness.expect_no_causes("before the reset");
      start_scan($urandom_range(3, 1));
    end
    wait_headers(10, 20 * CYCLES_PER_SCAN);
    feed_on = 1'b0;
    u_harness.tick(CYCLES_PER_SCAN);
    u_harness.expect_no_causes("after the resets");
    u_harness.read_all();
    expect_counts("after the resets");
  endtask

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------

  initial begin
    u_harness.start_bench("tb_glint_link_system", checks, seed, test_name);
    feed_on = 1'b0;
    skip_asked = 1'b0;
    feed_slot = 0;
    bytes_fed = 0;
    u_system.u_sender.set_seed(seed);
    u_receiver.set_seed(seed);
    u_system.u_code_store.set_seed(seed);
    $display(
        "tb_glint_link_system: TEST=%s SEED=%0d IN_CREDITS=%0d OUT_CREDITS=%0d WDOG_CYCLES=%0d FRAME_FLITS=%0d SEQ_BITS=%0d FLIT_TIMEOUT_CYCLES=%0d CREDIT_TIMEOUT_CYCLES=%0d",
        test_name, seed, IN_CREDITS, OUT_CREDITS, WDOG_CYCLES, FRAME_FLITS, SEQ_BITS,
        FLIT_TIMEOUT_CYCLES, CREDIT_TIMEOUT_CYCLES);
    #(DRIVE_DELAY);
    case (test_name)
      "sys_clean": t_sys_clean();
      "sys_overflow": t_sys_overflow();
      "sys_credit_timeout": t_sys_credit_timeout();
      "sys_sequence_skip": t_sys_sequence_skip();
      "sys_reset": t_sys_reset();
      default: checks.report_error($sformatf("unknown test '%s'", test_name));
    endcase
    u_harness.tick(2);
    if (pushes_predicted == 0) checks.report_error("no output flit predicted");
    if (u_system.u_code_store.errors() != 0)
      checks.report_error("the code store flagged a bad fetch");
    u_harness.finish_bench($sformatf(", %0d output flits predicted", pushes_predicted));
  end

endmodule
