// tb_glint_vital_system: system bench of the pulsed vital-output driver with
// a real glint_solver as its sender. The solver runs a scan program that
// turns input bytes into command bytes; the instruction-set model predicts
// every command flit, the driver's model every drive, master enable and
// credit; the field model reads the drives back. One test per +TEST=<name>.
module tb_glint_vital_system
  import glint_tb_pkg::*;
  import glint_bench_pkg::*;
  import glint_vital_model_pkg::*;
  import glint_vital_bench_pkg::*;
#(
    parameter int unsigned IN_CREDITS         = 4,
    parameter int unsigned OUT_CREDITS        = 4,
    parameter int unsigned WDOG_CYCLES        = 4096,
    parameter int unsigned NUM_OUTPUTS        = 8,
    parameter int unsigned HALF_PERIOD_CYCLES = 250,
    parameter int unsigned READBACK_CYCLES    = 8,
    parameter int unsigned REFRESH_CYCLES     = 8192
);
  import glint_pkg::TRIP_ILLEGAL_OPCODE;
  import glint_pkg::TRIP_WATCHDOG;

  localparam int unsigned PERIOD = 2 * HALF_PERIOD_CYCLES;
  // The driver's slot frame: SC clocks between slots, output n's at
  // (n + 1) x SC (its specification, "Slot frame").
  localparam int unsigned SLOT_CYCLES = HALF_PERIOD_CYCLES / (NUM_OUTPUTS + 1);
  // The driver's sender is the solver's output port.
  localparam int unsigned SENDER_CREDITS = OUT_CREDITS;
  // The scan program: the point byte that sends it to the illegal opcode,
  // and the constant the command is XORed with.
  localparam bit [7:0] TRIP_BYTE = 8'hC3;
  localparam bit [7:0] COMMAND_MASK = 8'h5A;
  localparam int unsigned BYTES_PER_SCAN = 3;
  localparam int unsigned POINT_SLOT = 1;
  localparam int unsigned FEED_LOW_WATER = 4;
  localparam int unsigned SENDER_GAP_MAX = 6;
  // After the trip every drive and the master enable stay low for at least
  // four periods.
  localparam int unsigned STOP_WATCH_CYCLES = 4 * PERIOD + 8;

  // ---------------------------------------------------------------------------
  // Clock, reset, solver, the driver's harness and their partners
  // ---------------------------------------------------------------------------

  logic                   clk;
  // From the harness: the reset of solver, sender, driver and field.
  logic                   rst_n;
  logic                   in_valid;
  logic [            7:0] in_data;
  logic                   in_credit;
  logic                   out_valid;
  logic [            7:0] out_data;
  logic                   out_credit;
  logic                   fail_safe;
  logic                   healthy;
  logic [NUM_OUTPUTS-1:0] drive;
  logic                   master_enable;
  logic                   stale;
  logic                   protocol_fault;
  logic                   health_lost;

  // healthy_i is the solver's fail_safe_o inverted, as the integrator wires it.
  assign healthy = !fail_safe;

  glint_solver_system #(
      .IN_CREDITS (IN_CREDITS),
      .OUT_CREDITS(OUT_CREDITS),
      .WDOG_CYCLES(WDOG_CYCLES)
  ) u_system (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .in_valid_o  (in_valid),
      .in_data_o   (in_data),
      .in_credit_o (in_credit),
      .out_valid_o (out_valid),
      .out_data_o  (out_data),
      .out_credit_i(out_credit),
      .fail_safe_o (fail_safe)
  );

  glint_vital_harness #(
      .NUM_OUTPUTS       (NUM_OUTPUTS),
      .HALF_PERIOD_CYCLES(HALF_PERIOD_CYCLES),
      .READBACK_CYCLES   (READBACK_CYCLES),
      .REFRESH_CYCLES    (REFRESH_CYCLES),
      .SENDER_CREDITS    (SENDER_CREDITS)
  ) u_harness (
      .clk_o                  (clk),
      .rst_no                 (rst_n),
      .cmd_valid_i            (out_valid),
      .cmd_data_i             (out_data),
      .healthy_i              (healthy),
      .cmd_credit_o           (out_credit),
      .drive_o                (drive),
      .master_enable_o        (master_enable),
      .stale_o                (stale),
      // The per-output and master enable fault flags: the monitor and the
      // harness's expect_no_flags check them, no system test reads them
      // itself.
      /* verilator lint_off PINCONNECTEMPTY */
      .open_fault_o           (),
      .stuck_on_fault_o       (),
      .master_open_fault_o    (),
      .master_stuck_on_fault_o(),
      /* verilator lint_on PINCONNECTEMPTY */
      .protocol_fault_o       (protocol_fault),
      .health_lost_o          (health_lost)
  );

  // Counts, error messages and the pass rule; handed out by the harness first
  // thing at time 0.
  glint_bench_checker checks;

  // ---------------------------------------------------------------------------
  // The solver's command flits against the instruction-set model
  // ---------------------------------------------------------------------------

  // The model steps on each retire strobe of the solver (its specification,
  // "Observation points") and is given every input flit the sender puts on
  // the channel; a push retired in cycle c must show on out_valid_o in c+1
  // with the model's byte, and no flit may show otherwise.
  //
  // The monitor moves its cycle count on at the falling edge on which this
  // process runs. The clocking block samples the count before that edge, so
  // a flit is stamped with the number of its own cycle in any process order.
  // The clocking block's variable is set by the block's own sampling, which
  // the linter does not count as a driver.
  /* verilator lint_off UNDRIVEN */
  clocking monitor_cb @(negedge clk);
    input cycle = u_harness.u_monitor.cycle;
  endclocking
  /* verilator lint_on UNDRIVEN */

  glint_ref_model       isa_model;
  bit                   solver_reset_pending;
  bit                   push_expected;
  bit             [7:0] push_data;
  int unsigned          flits_seen;  // since time 0
  int unsigned          pushes_predicted;  // since time 0
  int unsigned          last_out_cycle;  // since the latest reset release

  // Bench process: read by the prediction process at once.
  /* verilator lint_off BLKSEQ */
  always @(negedge rst_n) solver_reset_pending = 1'b1;
  /* verilator lint_on BLKSEQ */

  initial begin
    glint_retire_t info;
    glint_step_e   result;
    isa_model = new();
    solver_reset_pending = 1'b0;
    push_expected = 1'b0;
    push_data = 8'h00;
    flits_seen = 0;
    pushes_predicted = 0;
    last_out_cycle = NEVER;
    forever begin
      @(monitor_cb);
      if (checks == null) continue;
      if (rst_n !== 1'b1 || solver_reset_pending) begin
        isa_model.reset();
        push_expected = 1'b0;
        last_out_cycle = NEVER;
        solver_reset_pending = 1'b0;
        if (rst_n !== 1'b1) continue;
      end
      checks.check_count++;
      if (out_valid !== push_expected) begin
        checks.report_error($sformatf(
                            "out_valid_o is %b, the model %s",
                            out_valid,
                            push_expected ? $sformatf(
                                "pushed %02h in the cycle before", push_data
                            ) : "pushed nothing in the cycle before"
                            ));
      end else if (push_expected && out_data !== push_data) begin
        checks.report_mismatch("command flit", $sformatf("%02h", out_data), $sformatf(
                               "%02h", push_data));
      end
      if (out_valid === 1'b1) begin
        flits_seen++;
        last_out_cycle = monitor_cb.cycle;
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
  // Handshake and stop checks from the bench side
  // ---------------------------------------------------------------------------

  // The harness counts the credits the solver holds, from the channel, and
  // checks the credit pulses and the stop after healthy_i falls.
  a_flit_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> u_harness.port_credits_q != 0)
  else checks.report_error("the solver sent a command flit without a credit");

  a_no_flit_in_fail_safe :
  assert property (@(posedge clk) disable iff (!rst_n) !(out_valid && fail_safe))
  else checks.report_error("a command flit while fail_safe_o");

  a_no_protocol_fault :
  assert property (@(posedge clk) disable iff (!rst_n) !protocol_fault)
  else checks.report_error("protocol_fault_o from a solver that honors its credits");

  // ---------------------------------------------------------------------------
  // Cover points of the test plan
  // ---------------------------------------------------------------------------

  // rst_ni fell while a drive ran and a flit or a credit was in flight;
  // counted by the reset task just before it drives rst_ni low.
  int unsigned resets_in_scan;

  cp_sys_command_change :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_harness.obs_flit_taken && out_data[NUM_OUTPUTS-1:0] != u_harness.obs_cmd);

  cp_sys_trip_illegal :
  cover property (@(posedge clk) disable iff (!rst_n)
      (!fail_safe && !u_harness.obs_stop_all) ##1
      (fail_safe && u_system.u_solver.trip_cause == TRIP_ILLEGAL_OPCODE));

  cp_sys_trip_watchdog :
  cover property (@(posedge clk) disable iff (!rst_n)
      (!fail_safe && !u_harness.obs_stop_all) ##1
      (fail_safe && u_system.u_solver.trip_cause == TRIP_WATCHDOG));

  cp_sys_stale :
  cover property (@(posedge clk) disable iff (!rst_n)
      !u_harness.obs_expired ##1 (u_harness.obs_expired && !fail_safe));

  cp_sys_reset_in_scan :
  cover property (@(posedge clk) $changed(resets_in_scan));

  // ---------------------------------------------------------------------------
  // Bench state, helpers
  // ---------------------------------------------------------------------------

  string       test_name;
  int unsigned seed;

  // The input feed: track, point and request bytes in turn, random, with the
  // trip byte kept out of the point slot unless a trip is asked for.
  bit          feed_on;
  bit          trip_asked;
  int unsigned feed_slot;
  int unsigned bytes_fed;

  function automatic bit [7:0] next_feed_byte();
    bit [7:0] value;
    value = 8'($urandom);
    if (feed_slot % BYTES_PER_SCAN == POINT_SLOT) begin
      if (trip_asked) begin
        value = TRIP_BYTE;
        trip_asked = 1'b0;
        feed_on = 1'b0;
      end else if (value == TRIP_BYTE) begin
        value = ~TRIP_BYTE;
      end
    end
    feed_slot++;
    bytes_fed++;
    return value;
  endfunction

  // A reset flushes the sender's queue and restarts the program at its
  // first pop: the feed starts again with a track byte.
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

  // Called just after a clock edge: rst_ni falls inside this cycle, never on
  // an edge, for solver, driver, sender and field together.
  task automatic begin_reset();
    if (rst_n !== 1'b1) return;
    u_harness.wait_reset_point();
    if (u_harness.obs_run != '0 && (out_valid === 1'b1 || out_credit === 1'b1 ||
                                    in_valid === 1'b1 || in_credit === 1'b1)) begin
      resets_in_scan++;
    end
    u_harness.enter_reset();
    #1;
    u_harness.expect_all_stopped("at once when rst_ni fell");
  endtask

  task automatic end_reset(input int unsigned hold);
    repeat (hold) @(posedge clk);
    #(DRIVE_DELAY);
    u_harness.leave_reset();
  endtask

  // A fresh start of the scan program with the feed on.
  task automatic start_scan(input int unsigned hold = RESET_CYCLES);
    glint_program prog;
    begin_reset();
    prog = new();
    emit_trip_scan(prog, TRIP_BYTE, COMMAND_MASK);
    u_system.u_code_store.load(prog.image);
    isa_model.load(prog);
    u_harness.field_defaults();
    u_system.u_sender.set_gaps(0, SENDER_GAP_MAX);
    trip_asked = 1'b0;
    feed_on = 1'b1;
    end_reset(hold);
  endtask

  // Waits for the given number of command flits since the call.
  task automatic wait_flits(input int unsigned count, input int unsigned limit);
    int unsigned target;
    int unsigned waited;
    target = flits_seen + count;
    waited = 0;
    while (flits_seen < target && waited < limit) begin
      u_harness.tick();
      waited++;
    end
    if (flits_seen < target) begin
      checks.report_error($sformatf(
                          "%0d command flits asked, %0d came in %0d cycles",
                          count,
                          count - (target - flits_seen),
                          limit
                          ));
    end
  endtask

  // From the first cycle h with healthy_i low: every drive and the master
  // enable low from h+1 and until the end of the watch, health_lost_o set,
  // and no flit.
  task automatic expect_stop_after_trip(input string what, input int unsigned limit);
    int unsigned waited;
    int unsigned health_cycle;
    int unsigned flits_before;
    waited = 0;
    while (fail_safe !== 1'b1 && waited < limit) begin
      u_harness.tick();
      waited++;
    end
    if (fail_safe !== 1'b1) begin
      checks.report_error($sformatf("%s: no trip within %0d cycles", what, limit));
      return;
    end
    health_cycle = u_harness.now();
    flits_before = flits_seen;
    u_harness.expect_bit($sformatf("%s: health_lost_o in h", what), health_lost, 1'b0);
    for (int unsigned cycle = 1; cycle <= STOP_WATCH_CYCLES; cycle++) begin
      u_harness.tick();
      checks.check_count++;
      if (!u_harness.all_stopped() || health_lost !== 1'b1 || fail_safe !== 1'b1) begin
        checks.report_error($sformatf(
                            "%s: in h+%0d drive_o %b, master_enable_o %b, health_lost_o %b, fail_safe_o %b",
                            what,
                            cycle,
                            drive,
                            master_enable,
                            health_lost,
                            fail_safe
                            ));
      end
    end
    u_harness.expect_number($sformatf("%s: flits after the trip", what),
                            32'(flits_seen - flits_before), 32'(0));
    $display(
        "%s: healthy_i low in cycle %0d, every drive and the master enable low from %0d for %0d cycles",
        what, health_cycle, health_cycle + 1, STOP_WATCH_CYCLES);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // Hundreds of scans: every flit, drive and credit as predicted; no fault.
  task automatic t_sys_scan();
    localparam int unsigned NUM_SCANS = 300;
    localparam int unsigned CYCLES_PER_SCAN = 80;
    int unsigned energized[NUM_OUTPUTS];
    int unsigned deenergized[NUM_OUTPUTS];
    logic [NUM_OUTPUTS-1:0] previous_cmd;
    int unsigned scans;
    u_harness.set_cycle_limit(NUM_SCANS * CYCLES_PER_SCAN + 1000);
    start_scan();
    foreach (energized[n]) begin
      energized[n]   = 0;
      deenergized[n] = 0;
    end
    previous_cmd = '0;
    scans = 0;
    while (scans < NUM_SCANS && u_harness.now() < NUM_SCANS * CYCLES_PER_SCAN) begin
      u_harness.tick();
      if (out_valid === 1'b1) scans++;
      for (int unsigned n = 0; n < NUM_OUTPUTS; n++) begin
        if (u_harness.obs_cmd[n] === 1'b1 && !previous_cmd[n]) energized[n]++;
        if (u_harness.obs_cmd[n] === 1'b0 && previous_cmd[n]) deenergized[n]++;
      end
      previous_cmd = u_harness.obs_cmd;
      if (fail_safe === 1'b1) begin
        checks.report_error("the solver tripped during the scan");
        break;
      end
    end
    u_harness.tick(READBACK_CYCLES + 4);
    u_harness.expect_no_flags("after the scans");
    u_harness.expect_number("scans", 32'(scans), 32'(NUM_SCANS));
    for (int unsigned n = 0; n < NUM_OUTPUTS; n++) begin
      if (energized[n] == 0 || deenergized[n] == 0) begin
        checks.report_error(
            $sformatf(
            "output %0d energized %0d and de-energized %0d times", n, energized[n], deenergized[n]
            ));
      end
    end
    $display(
        "sys_scan: %0d scans, %0d input bytes, %0d command flits predicted and seen, %0d drive edges",
        scans, bytes_fed, pushes_predicted, u_harness.u_monitor.edges_total);
  endtask

  task automatic t_sys_trip_illegal();
    glint_retire_t info;
    int unsigned   scans;
    u_harness.set_cycle_limit(100 * 80 + STOP_WATCH_CYCLES + 2000);
    start_scan();
    scans = $urandom_range(80, 20);
    wait_flits(scans, scans * 80);
    trip_asked = 1'b1;
    expect_stop_after_trip("sys_trip_illegal", 400);
    if (u_system.u_solver.trip_cause !== TRIP_ILLEGAL_OPCODE) begin
      checks.report_error(
          $sformatf(
          "trip cause %s, expected the illegal opcode", u_system.u_solver.trip_cause.name()));
    end
    if (isa_model.step(info) != STEP_ILLEGAL || info.opcode != TB_ILLEGAL_FILL) begin
      checks.report_error($sformatf(
                          "the model is at %02h (opcode %02h) after the trip, not at the illegal opcode",
                          info.pc,
                          info.opcode
                          ));
    end
    u_harness.expect_bit("protocol_fault_o after the trip", protocol_fault, 1'b0);
    $display("sys_trip_illegal: tripped after %0d scans", scans);
  endtask

  task automatic t_sys_trip_watchdog();
    glint_retire_t info;
    int unsigned   scans;
    int unsigned   waited;
    u_harness.set_cycle_limit(100 * 80 + WDOG_CYCLES + STOP_WATCH_CYCLES + 2000);
    start_scan();
    scans = $urandom_range(60, 10);
    wait_flits(scans, scans * 80);
    // the sender withholds input: the scan stalls on a pop and sends nothing
    feed_on = 1'b0;
    waited  = 0;
    while (fail_safe !== 1'b1 && waited < WDOG_CYCLES + 400) begin
      u_harness.tick();
      waited++;
      if (fail_safe !== 1'b1 && (!healthy || u_harness.obs_stop_all === 1'b1)) begin
        checks.report_error("the master enable stopped before the trip");
        break;
      end
    end
    // the watchdog trips in f + WDOG_CYCLES + 1 after the last flit in f;
    // fail_safe_o rises one cycle later
    u_harness.expect_number("fail_safe_o rise after the last command flit",
                            32'(u_harness.now() - last_out_cycle), 32'(WDOG_CYCLES + 2));
    if (REFRESH_CYCLES < WDOG_CYCLES) begin
      // the command has expired by then: only the master enable still runs
      u_harness.expect_bit("stale_o at the watchdog trip", stale, 1'b1);
      u_harness.expect_number("drive_o at the watchdog trip", 32'(drive), 32'(0));
    end
    expect_stop_after_trip("sys_trip_watchdog", 4);
    if (u_system.u_solver.trip_cause !== TRIP_WATCHDOG) begin
      checks.report_error(
          $sformatf("trip cause %s, expected the watchdog", u_system.u_solver.trip_cause.name()));
    end
    if (isa_model.step(info) != STEP_WAIT_INPUT) begin
      checks.report_error($sformatf(
                          "the model is at %02h (opcode %02h) after the watchdog trip, not stalled on a pop",
                          info.pc,
                          info.opcode
                          ));
    end
    $display("sys_trip_watchdog: tripped %0d cycles after the last flit, after %0d scans",
             WDOG_CYCLES + 1, scans);
  endtask

  task automatic t_sys_stale();
    int unsigned last_flit;
    int unsigned flit_cycle;
    int unsigned master_edges;
    int unsigned first_rise;
    int unsigned last_rise;
    logic master_level;
    logic [NUM_OUTPUTS-1:0] command;
    u_harness.set_cycle_limit(100 * 80 + 2 * REFRESH_CYCLES + 4 * PERIOD + 4000);
    if (REFRESH_CYCLES + 2 * PERIOD + 200 >= WDOG_CYCLES) begin
      checks.report_error("sys_stale needs REFRESH_CYCLES well below WDOG_CYCLES");
      return;
    end
    start_scan();
    wait_flits($urandom_range(40, 10), 40 * 80);
    feed_on = 1'b0;
    // the last flit the solver can still send with the bytes it has
    while (u_harness.now() - u_harness.u_monitor.last_flit_cycle < 100) u_harness.tick();
    last_flit = u_harness.u_monitor.last_flit_cycle;
    u_harness.wait_cycle(last_flit + REFRESH_CYCLES);
    u_harness.expect_bit("expired in the last permitted cycle", u_harness.obs_expired, 1'b0);
    u_harness.tick();
    u_harness.expect_bit("expired in f + R + 1", u_harness.obs_expired, 1'b1);
    u_harness.tick();
    u_harness.expect_bit("stale_o in f + R + 2", stale, 1'b1);
    u_harness.expect_number("drive_o in f + R + 2", 32'(drive), 32'(0));
    master_edges = 0;
    last_rise = 0;
    master_level = master_enable;
    repeat (PERIOD + 2) begin
      u_harness.tick();
      u_harness.expect_number("drive_o after the expiry", 32'(drive), 32'(0));
      if (master_enable !== master_level) master_edges++;
      master_level = master_enable;
    end
    if (master_edges == 0) checks.report_error("the master enable stopped on the expiry");
    // the next push that commands an output energizes it again, each output
    // on its next slot (a command of no output shows nothing)
    feed_on = 1'b1;
    flit_cycle = NEVER;
    while (flit_cycle == NEVER &&
           u_harness.now() < last_flit + REFRESH_CYCLES + 4 * PERIOD + 2000) begin
      u_harness.tick();
      if (out_valid === 1'b1 && out_data[NUM_OUTPUTS-1:0] != '0) begin
        flit_cycle = u_harness.now();
        command = out_data[NUM_OUTPUTS-1:0];
      end
    end
    u_harness.expect_bit("a command flit after the pause", flit_cycle != NEVER, 1'b1);
    // the start rule: the first rise in k + 2 + ((P_n - k - 1) mod HP)
    for (int unsigned n = 0; n < NUM_OUTPUTS; n++) begin
      if (command[n]) begin
        first_rise = flit_cycle + 2 + ((n + 1) * SLOT_CYCLES + HALF_PERIOD_CYCLES -
                                       (flit_cycle + 1) % HALF_PERIOD_CYCLES) % HALF_PERIOD_CYCLES;
        if (first_rise > last_rise) last_rise = first_rise;
      end
    end
    while (u_harness.now() < last_rise && u_harness.obs_cmd == command) begin
      u_harness.tick();
      for (int unsigned n = 0; n < NUM_OUTPUTS; n++) begin
        first_rise = flit_cycle + 2 + ((n + 1) * SLOT_CYCLES + HALF_PERIOD_CYCLES -
                                       (flit_cycle + 1) % HALF_PERIOD_CYCLES) % HALF_PERIOD_CYCLES;
        if (command[n]) begin
          u_harness.expect_bit($sformatf("drive_o[%0d] after the next flit, against its slot", n),
                               drive[n], u_harness.now() >= first_rise);
        end
      end
    end
    u_harness.expect_bit("stale_o stays high", stale, 1'b1);
    u_harness.expect_bit("fail_safe_o", fail_safe, 1'b0);
    $display(
        "sys_stale: last flit in %0d, expiry in %0d, drives off from %0d, next flit in %0d, its outputs on their slots by %0d",
        last_flit, last_flit + REFRESH_CYCLES + 1, last_flit + REFRESH_CYCLES + 2, flit_cycle,
        last_rise);
  endtask

  task automatic t_sys_reset_in_operation();
    localparam int unsigned NUM_RESETS = 8;
    int unsigned in_flight_before;
    u_harness.set_cycle_limit(NUM_RESETS * 2000 + 4000);
    in_flight_before = resets_in_scan;
    start_scan();
    for (int unsigned reset_index = 0; reset_index < NUM_RESETS; reset_index++) begin
      int unsigned waited;
      wait_flits($urandom_range(12, 3), 2000);
      // land the reset with a flit or a credit on the channel when it can
      waited = 0;
      while (!(out_valid === 1'b1 || out_credit === 1'b1) && waited < 200) begin
        u_harness.tick();
        waited++;
      end
      u_harness.expect_no_flags("before the reset");
      start_scan($urandom_range(4, 1));
      u_harness.expect_number("sender_credits in cycle 0", 32'(u_harness.obs_sender_credits),
                              32'(SENDER_CREDITS));
      u_harness.expect_bit("cmd_credit_o in cycle 0", out_credit, 1'b0);
      u_harness.expect_bit("fail_safe_o in cycle 0", fail_safe, 1'b0);
    end
    wait_flits(10, 2000);
    u_harness.expect_no_flags("at the end");
    if (resets_in_scan == in_flight_before) begin
      checks.report_error("no reset landed with a drive running and a flit or credit in flight");
    end
    $display(
        "sys_reset_in_operation: %0d resets, %0d with a drive running and a flit or credit in flight",
        NUM_RESETS, resets_in_scan - in_flight_before);
  endtask

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------

  initial begin
    u_harness.start_bench("tb_glint_vital_system", checks, seed, test_name);
    feed_on = 1'b0;
    trip_asked = 1'b0;
    feed_slot = 0;
    bytes_fed = 0;
    resets_in_scan = 0;
    u_system.u_sender.set_seed(seed);
    u_system.u_code_store.set_seed(seed);
    $display(
        "tb_glint_vital_system: TEST=%s SEED=%0d IN_CREDITS=%0d OUT_CREDITS=%0d WDOG_CYCLES=%0d NUM_OUTPUTS=%0d HALF_PERIOD_CYCLES=%0d READBACK_CYCLES=%0d REFRESH_CYCLES=%0d",
        test_name, seed, IN_CREDITS, OUT_CREDITS, WDOG_CYCLES, NUM_OUTPUTS, HALF_PERIOD_CYCLES,
        READBACK_CYCLES, REFRESH_CYCLES);
    u_harness.first_reset();
    case (test_name)
      "sys_scan": t_sys_scan();
      "sys_trip_illegal": t_sys_trip_illegal();
      "sys_trip_watchdog": t_sys_trip_watchdog();
      "sys_stale": t_sys_stale();
      "sys_reset_in_operation": t_sys_reset_in_operation();
      default: checks.report_error($sformatf("unknown test '%s'", test_name));
    endcase
    u_harness.tick(2);
    if (flits_seen == 0) checks.report_error("no command flit seen");
    if (u_system.u_code_store.errors() != 0)
      checks.report_error("the code store flagged a bad fetch");
    u_harness.finish_bench($sformatf(", %0d command flits", flits_seen));
  end

endmodule
