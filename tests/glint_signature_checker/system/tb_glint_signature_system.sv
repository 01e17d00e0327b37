// tb_glint_signature_system: system bench of the signature checker: a real
// glint_solver and its code store behind the checker, the shared channel
// BFMs on the solver's channels, the instruction-set model predicting every
// retire and flit, and the bench's own CRC-32 for the expected signature.
// One test per +TEST=<name>.
// The specification's fault injection forces one bit of the CRC register
// variable; IEEE 1800 allows a bit select in force and release only on a
// net, so slang's check of that rule is off in this file (Verilator forces
// the variable's bit as the specification means). The formatter drops a
// pragma's text, so it is kept out of formatting.
// verilog_format: off
`pragma diagnostic ignore="-Wbad-procedural-force"
// verilog_format: on

module tb_glint_signature_system
  import glint_bench_pkg::*;
  import glint_tb_pkg::*;
  import glint_signature_bench_pkg::*;
#(
    parameter int unsigned STORE_BYTES = 256,
    parameter int unsigned IN_CREDITS  = 4,
    parameter int unsigned OUT_CREDITS = 4,
    parameter int unsigned WDOG_CYCLES = 4096
);
  localparam int unsigned RELEASE_CYCLE = RELEASE_OVERHEAD + STORE_BYTES;
  localparam int unsigned RESET_CYCLES = 3;
  // The solver's cycle 1, its first fetch (the solver's specification,
  // section "Reset release and first fetch").
  localparam int unsigned FIRST_FETCH_CYCLE = RELEASE_CYCLE + 1;
  // A failed check is watched longer than the solver's watchdog, which would
  // trip a solver that ran without output.
  localparam int unsigned FAIL_WATCH_CYCLES = WDOG_CYCLES + 1000;
  // Two pushes per route scan: one aspect per route.
  localparam int unsigned FLITS_PER_SCAN = 2;
  localparam int unsigned FEED_LOW_WATER = 3;
  localparam int unsigned SCAN_CYCLE_LIMIT = 400;
  // The route scan occupies the first bytes of the store.
  localparam int unsigned PROGRAM_BYTES = 48;

  // ---------------------------------------------------------------------------
  // Clock, reset, checker, solver, store and BFMs
  // ---------------------------------------------------------------------------

  logic        clk = 1'b0;
  // The checker's flops reset asynchronously on rst_n and the concurrent
  // checks disable on it on the clock, so the net is used both ways; so is
  // the solver's reset from the checker.
  /* verilator lint_off SYNCASYNCNET */
  logic        rst_n;
  // The solver's reset as the solver, its BFMs and the checks receive it: a
  // copy of solver_rst_no in the same time step, so that the checker's
  // release flop itself is not flopped both ways.
  logic        solver_rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic        solver_rst_from_checker;
  logic [31:0] expected_signature;
  logic [14:0] solver_address;
  logic        solver_psen_n;
  logic [ 7:0] solver_code;
  logic [14:0] store_address;
  logic        store_psen_n;
  logic [ 7:0] store_code;
  logic        done;
  logic        pass;
  logic        fail_safe;
  logic [ 1:0] cause;
  logic [31:0] signature;
  logic        in_valid;
  logic [ 7:0] in_data;
  logic        in_credit;
  logic        out_valid;
  logic [ 7:0] out_data;
  logic        out_credit;
  logic        solver_fail_safe;

  initial begin
    forever #(CLK_HALF) clk = ~clk;
  end

  // rst_n wakes the copy too, so that it follows a release flop that starts
  // low and never changes.
  always @(solver_rst_from_checker or rst_n) solver_rst_n <= solver_rst_from_checker;

  glint_code_store u_store (
      .clk_i    (clk),
      .address_i(store_address),
      .psen_n_i (store_psen_n),
      .code_o   (store_code)
  );

  glint_signature_checker #(
      .STORE_BYTES(STORE_BYTES)
  ) u_checker (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .expected_signature_i(expected_signature),
      .solver_address_i    (solver_address),
      .solver_psen_n_i     (solver_psen_n),
      .solver_code_o       (solver_code),
      .solver_rst_no       (solver_rst_from_checker),
      .store_address_o     (store_address),
      .store_psen_n_o      (store_psen_n),
      .store_code_i        (store_code),
      .done_o              (done),
      .pass_o              (pass),
      .fail_safe_o         (fail_safe),
      .cause_o             (cause),
      .signature_o         (signature)
  );

  glint_solver #(
      .IN_CREDITS (IN_CREDITS),
      .OUT_CREDITS(OUT_CREDITS),
      .WDOG_CYCLES(WDOG_CYCLES)
  ) u_solver (
      .clk_i       (clk),
      .rst_ni      (solver_rst_n),
      .address_o   (solver_address),
      .psen_n_o    (solver_psen_n),
      .code_i      (solver_code),
      .in_valid_i  (in_valid),
      .in_data_i   (in_data),
      .in_credit_o (in_credit),
      .out_valid_o (out_valid),
      .out_data_o  (out_data),
      .out_credit_i(out_credit),
      .fail_safe_o (solver_fail_safe)
  );

  // The channel partners restart with the solver, as in an integration where
  // the checker owns the solver's reset.
  glint_sender_bfm #(
      .IN_CREDITS(IN_CREDITS)
  ) u_sender (
      .clk_i      (clk),
      .rst_ni     (solver_rst_n),
      .in_valid_o (in_valid),
      .in_data_o  (in_data),
      .in_credit_i(in_credit)
  );

  glint_receiver_bfm #(
      .OUT_CREDITS(OUT_CREDITS)
  ) u_receiver (
      .clk_i       (clk),
      .rst_ni      (solver_rst_n),
      .out_valid_i (out_valid),
      .out_data_i  (out_data),
      .out_credit_o(out_credit)
  );

  glint_bench_checker checks;

  // ---------------------------------------------------------------------------
  // Cycle count and the solver against the instruction-set model
  // ---------------------------------------------------------------------------

  // The checker's cycle since the latest release of rst_ni.
  int unsigned cycle_now;
  int unsigned release_clocks;
  int unsigned first_fetch_cycle;
  int unsigned first_fetch_address;
  // Fetches the solver made with its reset low, or through the checker
  // before a pass: both must stay 0.
  int unsigned early_fetches;
  // Set by the test process after the first reset's clock edges: before
  // them the solver's flops may hold their random start, as its reset may
  // start low and never fall.
  bit reset_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle_now <= 0;
    else cycle_now <= cycle_now + 1;
  end

  // Rising edges from the rise of rst_ni to the rise of the solver's reset.
  initial begin
    int unsigned edges;
    release_clocks = NEVER;
    forever begin
      @(posedge rst_n);
      edges = 0;
      release_clocks = NEVER;
      while (rst_n === 1'b1 && release_clocks == NEVER) begin
        @(posedge clk or negedge rst_n);
        if (rst_n !== 1'b1) break;
        edges++;
        #1;
        if (solver_rst_n === 1'b1) release_clocks = edges;
      end
    end
  end

  // The model steps on each retire strobe of the solver (its specification,
  // "Observation points"), is given every input flit on the channel, and a
  // push retired in cycle c must show on out_valid_o in c+1 with its byte.
  // Full speed: the retire strobes keep the solver's own timing, so the
  // cycles from one retire to the next are the instruction's bytes plus the
  // stall cycles between (from the solver's cycle 1 for the first).
  glint_ref_model isa_model;
  image_t program_image;
  bit push_expected;
  bit [7:0] push_data;
  int unsigned flits_seen;
  int unsigned retires_checked;
  int unsigned stalls_seen;
  int unsigned last_retire_cycle;
  int unsigned stalls_since_retire;
  bit solver_running;

  // Bench process: the model restarts with the solver at once.
  /* verilator lint_off BLKSEQ */
  always @(negedge solver_rst_n) begin
    if (isa_model != null) begin
      isa_model.reset();
      isa_model.load_image(program_image);
    end
    push_expected  = 1'b0;
    solver_running = 1'b0;
  end
  /* verilator lint_on BLKSEQ */

  initial begin
    glint_retire_t info;
    glint_step_e   result;
    push_expected = 1'b0;
    push_data = 8'h00;
    flits_seen = 0;
    retires_checked = 0;
    stalls_seen = 0;
    early_fetches = 0;
    solver_running = 1'b0;
    first_fetch_cycle = NEVER;
    first_fetch_address = 0;
    forever begin
      @(negedge clk);
      if (checks == null || isa_model == null) continue;
      checks.start_cycle(cycle_now);
      if (reset_seen && solver_psen_n === 1'b0 && (solver_rst_n !== 1'b1 || pass !== 1'b1)) begin
        early_fetches++;
      end
      if (rst_n !== 1'b1 || solver_rst_n !== 1'b1) continue;
      if (!solver_running) begin
        // the solver's cycle 0: nothing retires before its cycle 2
        solver_running = 1'b1;
        last_retire_cycle = cycle_now + 1;
        stalls_since_retire = 0;
        first_fetch_cycle = NEVER;
      end
      if (first_fetch_cycle == NEVER && store_psen_n === 1'b0) begin
        first_fetch_cycle   = cycle_now;
        first_fetch_address = 32'(store_address);
      end
      checks.check_count++;
      if (out_valid !== push_expected) begin
        checks.report_error($sformatf(
                            "out_valid_o is %b, the model %s",
                            out_valid,
                            push_expected ? $sformatf(
                                "pushed %02h the cycle before", push_data
                            ) : "pushed nothing the cycle before"
                            ));
      end else if (push_expected && out_data !== push_data) begin
        checks.report_mismatch("output flit", $sformatf("%02h", out_data), $sformatf(
                               "%02h", push_data));
      end
      if (out_valid === 1'b1) flits_seen++;
      push_expected = 1'b0;
      if (solver_fail_safe === 1'b1) continue;
      if (u_solver.stall === 1'b1 && u_solver.retire !== 1'b1) begin
        stalls_since_retire++;
        stalls_seen++;
      end
      if (u_solver.retire === 1'b1) begin
        result = isa_model.step(info);
        if (result != STEP_RETIRED) begin
          checks.report_error(
              $sformatf(
              "solver retired at %02h, the model could not: %s", u_solver.retire_pc, result.name()
              ));
        end else begin
          checks.check_count++;
          if (u_solver.retire_pc !== info.pc) begin
            checks.report_mismatch("retire_pc", $sformatf("%02h", u_solver.retire_pc), $sformatf(
                                   "%02h", info.pc));
          end
          checks.check_count++;
          if (cycle_now - last_retire_cycle != info.num_bytes + stalls_since_retire) begin
            checks.report_error($sformatf(
                                "retire at %02h in cycle %0d, %0d cycles after the one before: expected %0d bytes + %0d stall cycles",
                                info.pc,
                                cycle_now,
                                cycle_now - last_retire_cycle,
                                info.num_bytes,
                                stalls_since_retire
                                ));
          end
          retires_checked++;
          last_retire_cycle   = cycle_now;
          stalls_since_retire = 0;
          if (info.pushed) begin
            push_expected = 1'b1;
            push_data = info.push_data;
          end
        end
      end
      if (in_valid === 1'b1) isa_model.give_input(in_data);
    end
  end

  // ---------------------------------------------------------------------------
  // Isolation and release checks on the ports
  // ---------------------------------------------------------------------------

  a_release_only_with_pass :
  assert property (@(posedge clk) solver_rst_n |-> pass)
  else checks.report_error("the solver's reset released without pass_o");

  a_no_release_after_fail :
  assert property (@(posedge clk) fail_safe |-> !solver_rst_n)
  else checks.report_error("the solver's reset released with fail_safe_o");

  // From the first clock edge in reset on: before it the solver's flops may
  // hold their random start, as its reset may start low and never fall.

  a_no_fetch_before_pass :
  assert property (@(posedge clk) reset_seen && !pass |-> solver_psen_n)
  else checks.report_error("the solver fetched before the pass");

  a_store_only_check_reads :
  assert property (@(posedge clk) disable iff (!rst_n) (!pass && !store_psen_n) |->
      (cycle_now >= FIRST_READ_CYCLE && cycle_now < FIRST_READ_CYCLE + STORE_BYTES &&
       store_address == 15'(cycle_now - FIRST_READ_CYCLE)))
  else
    checks.report_error($sformatf(
                        "store read at %04h in cycle %0d before a pass", store_address, cycle_now));

  a_store_is_solver_bus_after_pass :
  assert property (@(posedge clk) disable iff (!rst_n) pass |->
      (store_address == solver_address && store_psen_n == solver_psen_n && solver_code == store_code
      ))
  else checks.report_error("after the pass the solver and the store do not share the code bus");

  a_release_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      solver_rst_n
  ) |-> cycle_now == RELEASE_CYCLE)
  else
    checks.report_error(
        $sformatf(
        "the solver's reset rose in cycle %0d, the specification's is %0d", cycle_now, RELEASE_CYCLE
        ));

  a_quiet_while_held :
  assert property (@(posedge clk) reset_seen && !solver_rst_n |->
      (!in_credit && !out_valid && !solver_fail_safe && solver_psen_n))
  else checks.report_error("the solver moved while its reset was low");

  // ---------------------------------------------------------------------------
  // Cover points of the test plan
  // ---------------------------------------------------------------------------

  int unsigned resets_in_check;
  int unsigned resets_in_scan;

  cp_scs_first_fetch :
  cover property (@(posedge clk) disable iff (!rst_n)
      pass && store_psen_n ##1 pass && !store_psen_n && store_address == 15'd0);

  cp_scs_flit_after_pass :
  cover property (@(posedge clk) disable iff (!rst_n) pass && out_valid);

  cp_scs_stall_then_retire :
  cover property (@(posedge clk) disable iff (!rst_n || !solver_rst_n)
      u_solver.stall && !u_solver.retire ##1 u_solver.retire);

  cp_scs_mismatch_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      fail_safe && cause == CAUSE_MISMATCH && !solver_rst_n && cycle_now == FAIL_WATCH_CYCLES);

  cp_scs_kat_fail_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      fail_safe && cause == CAUSE_KAT && !solver_rst_n && cycle_now == FAIL_WATCH_CYCLES);

  cp_scs_reset_in_check :
  cover property (@(posedge clk) $changed(resets_in_check));

  cp_scs_reset_in_scan :
  cover property (@(posedge clk) $changed(resets_in_scan));

  // ---------------------------------------------------------------------------
  // Bench state and tasks
  // ---------------------------------------------------------------------------

  bit feed_on;

  // Track, point and request bytes: 00h and FFh often, so that every route
  // equation and both JZ outcomes occur.
  function automatic bit [7:0] next_input();
    case ($urandom_range(
        3, 0
    ))
      0: return 8'h00;
      1: return 8'hFF;
      default: return 8'($urandom);
    endcase
  endfunction

  initial begin
    forever begin
      @(posedge clk);
      #(DRIVE_DELAY + 1);
      if (feed_on && solver_rst_n === 1'b1 && u_sender.queued() < FEED_LOW_WATER) begin
        u_sender.send(next_input());
      end
    end
  end

  task automatic tick(int unsigned cycles = 1);
    repeat (cycles) begin
      @(posedge clk);
      #(DRIVE_DELAY);
    end
  endtask

  // rst_ni falls at a random point of the current cycle, never on an edge
  // or at the mid-cycle sample; the solver's reset falls with it.
  task automatic begin_reset();
    int unsigned offset;
    if (rst_n !== 1'b1) return;
    offset = $urandom_range(CLOCK_PERIOD - DRIVE_DELAY - 1, 1);
    if (offset + DRIVE_DELAY == CLK_HALF) offset++;
    #(offset);
    if (!done) resets_in_check++;
    if (solver_rst_n === 1'b1 && (in_valid === 1'b1 || in_credit === 1'b1 || out_valid === 1'b1 ||
                                  out_credit === 1'b1)) begin
      resets_in_scan++;
    end
    rst_n = 1'b0;
    checks.reset_n = 1'b0;
    #1;
    checks.check_bit("solver_rst_no at once when rst_ni fell", solver_rst_n, 1'b0);
    checks.check_bit("store_psen_n_o at once when rst_ni fell", store_psen_n, 1'b1);
  endtask

  // Loads the store and the expected value and releases rst_ni just after
  // an edge; with stuck set, one CRC register bit is stuck from the release.
  task automatic boot(image_t store_image, bit [31:0] expected, int unsigned hold = RESET_CYCLES,
                      bit stuck = 1'b0, int unsigned bit_index = 0);
    begin_reset();
    release_stuck();
    program_image = store_image;
    isa_model.reset();
    isa_model.load_image(program_image);
    u_store.load(store_image);
    expected_signature = expected;
    feed_on = 1'b1;
    tick(hold);
    if (stuck) stick(bit_index);
    rst_n = 1'b1;
    checks.reset_n = 1'b1;
  endtask

  // The specification's fault injection: one bit of the CRC register forced
  // to 1 (a constant bit select for each bit).
  int unsigned stuck_bit;
  bit stuck_active;
  event stick_now;
  event unstick_now;

  for (genvar bit_index = 0; bit_index < 32; bit_index++) begin : g_stuck
    initial begin
      forever begin
        @(stick_now);
        if (stuck_bit == bit_index) force u_checker.u_crc32.crc_q[bit_index] = 1'b1;
      end
    end
    initial begin
      forever begin
        @(unstick_now);
        if (stuck_bit == bit_index) release u_checker.u_crc32.crc_q[bit_index];
      end
    end
  end

  task automatic stick(int unsigned bit_index);
    stuck_bit = bit_index;
    stuck_active = 1'b1;
    ->stick_now;
    #0;
  endtask

  task automatic release_stuck();
    if (!stuck_active) return;
    ->unstick_now;
    stuck_active = 1'b0;
    #0;
  endtask

  // The route scan with the rest of the store as the bench wants it: the
  // emitter's fill above the program, or garbage above STORE_BYTES.
  function automatic image_t scan_store(bit garbage);
    image_t result;
    result = route_scan_image();
    if (garbage) begin
      for (int unsigned addr = PROGRAM_BYTES; addr < IMAGE_BYTES; addr++) begin
        if (addr >= STORE_BYTES) result[addr] = 8'($urandom);
      end
    end
    return result;
  endfunction

  // Gaps and withheld credits long enough that pops and pushes stall, so
  // that the full-speed check counts stall cycles as well.
  task automatic default_traffic();
    u_sender.set_gaps(0, 12);
    u_receiver.set_delays(1, 30);
    u_receiver.withhold_random(30, 60);
  endtask

  // A pass: done_o and pass_o and the solver's reset from cycle 11 + N, the
  // release RELEASE_CYCLE clocks after rst_ni rose, then the solver's first
  // fetch at address 0 in its cycle 1.
  task automatic expect_pass(string what, bit [31:0] crc);
    while (done !== 1'b1 && cycle_now < RELEASE_CYCLE + 4) tick();
    checks.check_count++;
    if (done !== 1'b1 || pass !== 1'b1 || fail_safe !== 1'b0 || cycle_now != RELEASE_CYCLE) begin
      checks.report_error($sformatf(
                          "%s: done_o %b pass_o %b fail_safe_o %b in cycle %0d, expected a pass in cycle %0d",
                          what,
                          done,
                          pass,
                          fail_safe,
                          cycle_now,
                          RELEASE_CYCLE
                          ));
    end
    checks.check_bit({what, ": solver_rst_no"}, solver_rst_n, 1'b1);
    checks.check_count++;
    if (signature !== crc) begin
      checks.report_mismatch({what, ": signature_o"}, $sformatf("%08h", signature), $sformatf(
                             "%08h", crc));
    end
    checks.check_count++;
    if (release_clocks != RELEASE_CYCLE) begin
      checks.report_error($sformatf(
                          "%s: the solver's reset released after %0d clocks, expected %0d",
                          what,
                          release_clocks,
                          RELEASE_CYCLE
                          ));
    end
    tick(3);
    checks.check_count++;
    if (first_fetch_cycle != FIRST_FETCH_CYCLE || first_fetch_address != 0) begin
      checks.report_error($sformatf(
                          "%s: first solver fetch at %04h in cycle %0d, expected 0000 in %0d",
                          what,
                          first_fetch_address,
                          first_fetch_cycle,
                          FIRST_FETCH_CYCLE
                          ));
    end
  endtask

  // Runs the route scan for the given number of flits; no trip allowed.
  task automatic run_scans(string what, int unsigned flits);
    int unsigned target;
    int unsigned waited;
    target = flits_seen + flits;
    waited = 0;
    while (flits_seen < target && waited < flits * SCAN_CYCLE_LIMIT) begin
      tick();
      waited++;
      if (solver_fail_safe === 1'b1) begin
        checks.report_error({what, ": the solver tripped during the route scan"});
        return;
      end
    end
    if (flits_seen < target) begin
      checks.report_error($sformatf(
                          "%s: %0d flits in %0d cycles, %0d asked",
                          what,
                          flits - (target - flits_seen),
                          waited,
                          flits
                          ));
    end
  endtask

  // A failed check: fail_safe_o with its cause from its cycle, and for longer
  // than the solver's watchdog the solver never leaves reset, never fetches,
  // the store is never read and no flit moves.
  task automatic expect_held(string what, bit [1:0] expected_cause, int unsigned fail_cycle);
    int unsigned store_reads;
    int unsigned channel_moves;
    while (done !== 1'b1 && cycle_now < RELEASE_CYCLE + 4) tick();
    checks.check_count++;
    if (fail_safe !== 1'b1 || cause !== expected_cause || cycle_now != fail_cycle) begin
      checks.report_error($sformatf(
                          "%s: fail_safe_o %b cause_o %0d in cycle %0d, expected cause %0d in cycle %0d",
                          what,
                          fail_safe,
                          cause,
                          cycle_now,
                          expected_cause,
                          fail_cycle
                          ));
    end
    store_reads   = 0;
    channel_moves = 0;
    while (cycle_now < FAIL_WATCH_CYCLES + 1) begin
      tick();
      if (store_psen_n !== 1'b1) store_reads++;
      if (in_valid !== 1'b0 || in_credit !== 1'b0 || out_valid !== 1'b0 || out_credit !== 1'b0) begin
        channel_moves++;
      end
      if (solver_rst_n !== 1'b0 || fail_safe !== 1'b1) begin
        checks.report_error($sformatf(
                            "%s: in cycle %0d solver_rst_no %b fail_safe_o %b",
                            what,
                            cycle_now,
                            solver_rst_n,
                            fail_safe
                            ));
        break;
      end
    end
    checks.check_count++;
    if (store_reads != 0 || channel_moves != 0) begin
      checks.report_error($sformatf(
                          "%s: %0d store reads and %0d cycles of channel traffic after the fail",
                          what,
                          store_reads,
                          channel_moves
                          ));
    end
    $display("%s: fail_safe_o in cycle %0d with cause %0d; solver held in reset to cycle %0d",
             what, fail_cycle, cause, cycle_now);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic t_sys_route_scan();
    localparam int unsigned NUM_SCANS = 300;
    image_t store_image;
    bit [31:0] crc;
    checks.max_cycles = RELEASE_CYCLE + NUM_SCANS * FLITS_PER_SCAN * SCAN_CYCLE_LIMIT;
    store_image = scan_store(STORE_BYTES < IMAGE_BYTES);
    crc = crc_of_image(store_image, STORE_BYTES);
    if (STORE_BYTES == IMAGE_BYTES) begin
      checks.check_count++;
      if (crc != ROUTE_SCAN_CRC_256) checks.report_error("the bench's CRC of the route scan");
    end
    default_traffic();
    boot(store_image, crc);
    expect_pass("sys_route_scan", crc);
    run_scans("sys_route_scan", NUM_SCANS * FLITS_PER_SCAN);
    if (stalls_seen == 0) checks.report_error("no stall cycle in the route scan");
    if (STORE_BYTES == IMAGE_BYTES && release_clocks > RELEASE_TARGET_256) begin
      checks.report_error(
          $sformatf(
          "release after %0d clocks misses the target of %0d", release_clocks, RELEASE_TARGET_256));
    end
    $display(
        "sys_route_scan: released after %0d clocks, first fetch in cycle %0d; %0d flits as the model predicts, %0d retires at full speed, %0d stall cycles",
        release_clocks, first_fetch_cycle, flits_seen, retires_checked, stalls_seen);
  endtask

  // One bit of one byte flipped, mostly in the program, or the strap wrong:
  // the solver never leaves reset; after a reset with the clean store it runs.
  task automatic t_sys_corrupt_store();
    localparam int unsigned ROUNDS = 4;
    image_t clean_image;
    image_t bad_image;
    bit [31:0] crc;
    int unsigned addr;
    checks.max_cycles = (ROUNDS + 1) * (FAIL_WATCH_CYCLES + 100) + 40 * SCAN_CYCLE_LIMIT;
    clean_image = scan_store(STORE_BYTES < IMAGE_BYTES);
    crc = crc_of_image(clean_image, STORE_BYTES);
    default_traffic();
    for (int unsigned round = 0; round < ROUNDS; round++) begin
      bad_image = clean_image;
      if (round == ROUNDS - 1) begin
        boot(clean_image, crc ^ (32'h1 << $urandom_range(31, 0)));
        expect_held("sys_corrupt_store, wrong strap", CAUSE_MISMATCH, RELEASE_CYCLE);
      end else begin
        addr = (round % 2 == 0) ? $urandom_range(PROGRAM_BYTES - 1, 0) :
            $urandom_range(STORE_BYTES - 1, 0);
        bad_image[addr] ^= 8'h01 << $urandom_range(7, 0);
        boot(bad_image, crc);
        expect_held($sformatf("sys_corrupt_store, byte %02h", addr), CAUSE_MISMATCH, RELEASE_CYCLE);
      end
    end
    boot(clean_image, crc);
    expect_pass("sys_corrupt_store, clean store after the fails", crc);
    run_scans("sys_corrupt_store", 20);
  endtask

  task automatic t_sys_kat_fail();
    image_t store_image;
    bit [31:0] crc;
    checks.max_cycles = 2 * (FAIL_WATCH_CYCLES + 100) + 40 * SCAN_CYCLE_LIMIT;
    store_image = scan_store(1'b0);
    crc = crc_of_image(store_image, STORE_BYTES);
    default_traffic();
    // every bit but the specification's blind one fails the known answer at 1
    boot(store_image, crc, RESET_CYCLES, 1'b1, $urandom_range(31, 0));
    expect_held($sformatf("sys_kat_fail, bit %0d stuck at 1", stuck_bit), CAUSE_KAT,
                KAT_FAIL_CYCLE);
    boot(store_image, crc);
    expect_pass("sys_kat_fail, engine sound again", crc);
    run_scans("sys_kat_fail", 20);
  endtask

  // Resets in every phase of the check and in the scan with flits and
  // credits in flight; every release checks the store again.
  task automatic t_sys_reset_in_operation();
    localparam int unsigned ROUNDS = 12;
    image_t store_image;
    bit [31:0] crc;
    int unsigned waited;
    checks.max_cycles = ROUNDS * (RELEASE_CYCLE + 60 * SCAN_CYCLE_LIMIT);
    store_image = scan_store(STORE_BYTES < IMAGE_BYTES);
    crc = crc_of_image(store_image, STORE_BYTES);
    default_traffic();
    for (int unsigned round = 0; round < ROUNDS; round++) begin
      boot(store_image, crc, $urandom_range(4, 1));
      if (round % 3 == 0) begin
        // mid-check
        while (cycle_now < $urandom_range(RELEASE_CYCLE - 1, 0)) tick();
        continue;
      end
      expect_pass("sys_reset_in_operation", crc);
      run_scans("sys_reset_in_operation", $urandom_range(30, 2));
      // land the reset with a flit or a credit on a channel when it can
      waited = 0;
      while (!(in_valid === 1'b1 || in_credit === 1'b1 || out_valid === 1'b1 ||
               out_credit === 1'b1) && waited < 200) begin
        tick();
        waited++;
      end
    end
    boot(store_image, crc);
    expect_pass("sys_reset_in_operation, last", crc);
    run_scans("sys_reset_in_operation, last", 40);
    $display(
        "sys_reset_in_operation: %0d resets in the check, %0d in the scan with a flit or credit in flight",
        resets_in_check, resets_in_scan);
    if (resets_in_check == 0 || resets_in_scan == 0)
      checks.report_error("a reset kind never reached");
  endtask

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------

  initial begin
    string test_name;
    int unsigned seed;
    string problems[$];
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    void'($urandom(seed));
    checks = new("tb_glint_signature_system", MAX_ERRORS, DEFAULT_CYCLE_LIMIT);
    isa_model = new();
    program_image = route_scan_image();
    feed_on = 1'b0;
    reset_seen = 1'b0;
    stuck_active = 1'b0;
    stuck_bit = 0;
    resets_in_check = 0;
    resets_in_scan = 0;
    expected_signature = '0;
    u_sender.set_seed(seed);
    u_receiver.set_seed(seed);
    u_store.set_seed(seed);
    $display(
        "tb_glint_signature_system: TEST=%s SEED=%0d STORE_BYTES=%0d IN_CREDITS=%0d OUT_CREDITS=%0d WDOG_CYCLES=%0d",
        test_name, seed, STORE_BYTES, IN_CREDITS, OUT_CREDITS, WDOG_CYCLES);
    self_test(problems);
    foreach (problems[index]) checks.report_error({"bench CRC-32: ", problems[index]});
    rst_n = 1'b1;
    #(DRIVE_DELAY);
    rst_n = 1'b0;
    checks.reset_n = 1'b0;
    tick(RESET_CYCLES);
    reset_seen = 1'b1;
    case (test_name)
      "sys_route_scan": t_sys_route_scan();
      "sys_corrupt_store": t_sys_corrupt_store();
      "sys_kat_fail": t_sys_kat_fail();
      "sys_reset_in_operation": t_sys_reset_in_operation();
      default: checks.report_error($sformatf("unknown test '%s'", test_name));
    endcase
    tick(2);
    checks.check_count++;
    if (early_fetches != 0)
      checks.report_error($sformatf("%0d fetches before a pass", early_fetches));
    if (retires_checked == 0) checks.report_error("no retire checked against the model");
    if (u_store.errors() != 0) checks.report_error("the store flagged a read above its 256 bytes");
    $display("tb_glint_signature_system: %0d checks, %0d flits, %0d retires checked",
             checks.check_count, flits_seen, retires_checked);
    checks.finish_test();
  end

endmodule
