// tb_glint_lockstep_system: glint_lockstep between two real glint_solver
// instances with two store copies of one program, the shared BFMs on its
// system ports. The instruction-set model predicts the released stream, the
// cycle model every output; the bench corrupts one signal between a solver
// and the comparator in a chosen cycle.
module tb_glint_lockstep_system
  import glint_bench_pkg::*;
  import glint_tb_pkg::*;
  import glint_lockstep_model_pkg::*;
#(
    parameter int unsigned DELAY_CYCLES = 2,
    parameter int unsigned IN_CREDITS   = 4,
    parameter int unsigned OUT_CREDITS  = 4,
    parameter int unsigned WDOG_CYCLES  = 4096
);

  localparam int unsigned FIRST_RESET_AT = 1;
  localparam int unsigned RELEASE_LATENCY = DELAY_CYCLES + 1;
  // The power-on self-test's 70 steps run in cycles 0 to 69; done and pass
  // rise in 70 (the specification's table "Length").
  localparam int unsigned POWER_ON_DONE_CYCLE = LSM_SELFTEST_LENGTH;
  localparam int unsigned STEP_COUNT = LSM_SELFTEST_STEPS;
  localparam bit [7:0] ILLEGAL_OPCODE = 8'hA5;
  // The model runs this many pushes ahead of the released stream at most,
  // so that a program that never pops does not run it away.
  localparam int unsigned MODEL_LOOKAHEAD = 64;
  localparam int unsigned MODEL_STEP_LIMIT = 100000;
  // Two pushes per route scan: one aspect per route.
  localparam int unsigned FLITS_PER_SCAN = 2;
  localparam int unsigned CLEAN_SCANS = 300;
  localparam int unsigned DRAIN_LIMIT = 3000;
  localparam int unsigned CONDITION_LIMIT = 2000;
  localparam int unsigned AFTER_TRIP_CYCLES = 8;
  // Longer than any stretch of the route scan between two pops.
  localparam int unsigned INPUT_IDLE_CYCLES = 100;

  // ---------------------------------------------------------------------------
  // The pair, the stores, the BFMs and the comparator in its harness
  // ---------------------------------------------------------------------------

  logic clk;
  // The design's flops reset asynchronously on rst_n and the concurrent
  // checks disable on it on the clock, so the net is used both ways.
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic in_valid;
  logic [7:0] in_data;
  logic in_credit;
  logic out_valid;
  logic [7:0] out_data;
  logic out_credit;
  logic fail_safe;
  // The trip checks and the monitor read the cause inside the harness.
  /* verilator lint_off UNUSEDSIGNAL */
  lsm_cause_t cause;
  /* verilator lint_on UNUSEDSIGNAL */
  logic selftest_req;
  logic selftest_done;
  logic selftest_pass;
  // The failing bit is checked by the monitor against the model.
  /* verilator lint_off UNUSEDSIGNAL */
  lsm_bit_t selftest_bit;
  /* verilator lint_on UNUSEDSIGNAL */

  // Each solver's port group: its reset and inputs from the comparator, its
  // outputs, its code bus.
  logic primary_rst_n;
  logic primary_in_valid;
  logic [7:0] primary_in_data;
  logic primary_out_credit;
  logic primary_in_credit;
  logic primary_out_valid;
  logic [7:0] primary_out_data;
  logic primary_fail_safe;
  logic [14:0] primary_address;
  logic primary_psen_n;
  logic [7:0] primary_code;
  logic shadow_rst_n;
  // The shadow's reset as the shadow solver receives it, a copy of
  // shadow_rst_no in the same time step. Like rst_n it is a bench net that
  // the solver's flops use asynchronously and its assertions on the clock.
  /* verilator lint_off SYNCASYNCNET */
  logic shadow_solver_rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic shadow_in_valid;
  logic [7:0] shadow_in_data;
  logic shadow_out_credit;
  logic shadow_in_credit;
  logic shadow_out_valid;
  logic [7:0] shadow_out_data;
  logic shadow_fail_safe;
  logic [14:0] shadow_address;
  logic shadow_psen_n;
  logic [7:0] shadow_code;

  // Corruption: an XOR mask per side on what the comparator sees, zero but
  // in the chosen cycle. The solvers keep their true code_i.
  lsm_obs_t primary_mask;
  lsm_obs_t shadow_mask;
  lsm_obs_t primary_seen;
  lsm_obs_t shadow_seen;

  assign primary_seen = lsm_bundle(
      primary_code,
      primary_psen_n,
      primary_address,
      primary_in_credit,
      primary_out_data,
      primary_out_valid,
      primary_fail_safe
  ) ^ primary_mask;
  assign shadow_seen = lsm_bundle(
      shadow_code,
      shadow_psen_n,
      shadow_address,
      shadow_in_credit,
      shadow_out_data,
      shadow_out_valid,
      shadow_fail_safe
  ) ^ shadow_mask;

  // rst_n wakes the copy too, so that it follows a shadow_rst_no that starts
  // low and never changes.
  always @(shadow_rst_n or rst_n) shadow_solver_rst_n <= shadow_rst_n;

  glint_code_store u_primary_store (
      .clk_i    (clk),
      .address_i(primary_address),
      .psen_n_i (primary_psen_n),
      .code_o   (primary_code)
  );

  glint_code_store u_shadow_store (
      .clk_i    (clk),
      .address_i(shadow_address),
      .psen_n_i (shadow_psen_n),
      .code_o   (shadow_code)
  );

  glint_solver #(
      .IN_CREDITS (IN_CREDITS),
      .OUT_CREDITS(OUT_CREDITS),
      .WDOG_CYCLES(WDOG_CYCLES)
  ) u_primary (
      .clk_i       (clk),
      .rst_ni      (primary_rst_n),
      .address_o   (primary_address),
      .psen_n_o    (primary_psen_n),
      .code_i      (primary_code),
      .in_valid_i  (primary_in_valid),
      .in_data_i   (primary_in_data),
      .in_credit_o (primary_in_credit),
      .out_valid_o (primary_out_valid),
      .out_data_o  (primary_out_data),
      .out_credit_i(primary_out_credit),
      .fail_safe_o (primary_fail_safe)
  );

  glint_solver #(
      .IN_CREDITS (IN_CREDITS),
      .OUT_CREDITS(OUT_CREDITS),
      .WDOG_CYCLES(WDOG_CYCLES)
  ) u_shadow (
      .clk_i       (clk),
      .rst_ni      (shadow_solver_rst_n),
      .address_o   (shadow_address),
      .psen_n_o    (shadow_psen_n),
      .code_i      (shadow_code),
      .in_valid_i  (shadow_in_valid),
      .in_data_i   (shadow_in_data),
      .in_credit_o (shadow_in_credit),
      .out_valid_o (shadow_out_valid),
      .out_data_o  (shadow_out_data),
      .out_credit_i(shadow_out_credit),
      .fail_safe_o (shadow_fail_safe)
  );

  glint_sender_bfm #(
      .IN_CREDITS(IN_CREDITS)
  ) u_sender (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_o (in_valid),
      .in_data_o  (in_data),
      .in_credit_i(in_credit)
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

  glint_lockstep_harness #(
      .DELAY_CYCLES(DELAY_CYCLES)
  ) u_harness (
      .clk_o               (clk),
      .rst_no              (rst_n),
      .in_valid_i          (in_valid),
      .in_data_i           (in_data),
      .in_credit_o         (in_credit),
      .out_valid_o         (out_valid),
      .out_data_o          (out_data),
      .out_credit_i        (out_credit),
      .fail_safe_o         (fail_safe),
      .cause_o             (cause),
      .selftest_req_i      (selftest_req),
      .selftest_done_o     (selftest_done),
      .selftest_pass_o     (selftest_pass),
      .selftest_bit_o      (selftest_bit),
      .primary_rst_no      (primary_rst_n),
      .primary_in_valid_o  (primary_in_valid),
      .primary_in_data_o   (primary_in_data),
      .primary_out_credit_o(primary_out_credit),
      .primary_bundle_i    (primary_seen),
      .shadow_rst_no       (shadow_rst_n),
      .shadow_in_valid_o   (shadow_in_valid),
      .shadow_in_data_o    (shadow_in_data),
      .shadow_out_credit_o (shadow_out_credit),
      .shadow_bundle_i     (shadow_seen)
  );

  // The harness's checker, from start_bench on.
  glint_bench_checker checks;

  // ---------------------------------------------------------------------------
  // Flit prediction: the instruction-set model, fed with the sender's flits,
  // predicts the released stream in order.
  // ---------------------------------------------------------------------------

  glint_ref_model ref_model;
  bit [7:0] expected_q[$];
  // Every flit released since time 0, to compare with what the receiver took.
  bit [7:0] released_log[$];
  int unsigned model_pushes;
  bit model_halted;

  function automatic void advance_model();
    glint_retire_t info;
    glint_step_e   status;
    int unsigned   steps;
    steps = 0;
    while (!model_halted && expected_q.size() < MODEL_LOOKAHEAD) begin
      status = ref_model.step(info);
      if (status != STEP_RETIRED) break;
      if (info.pushed) begin
        expected_q.push_back(info.push_data);
        model_pushes++;
      end
      steps++;
      if (steps > MODEL_STEP_LIMIT) begin
        checks.report_error("reference model runs without a push or a pop");
        model_halted = 1'b1;
      end
    end
  endfunction

  // Mid-cycle, as the pair sees them: an input flit reaches the primary and
  // the model; a released flit must be the model's next push. The receiver
  // takes it at the edge, unless a reset comes first.
  initial begin
    bit release_pending;
    bit [7:0] release_data;
    forever begin
      @(negedge clk);
      release_pending = 1'b0;
      release_data = out_data;
      if (rst_n === 1'b1 && ref_model != null) begin
        if (in_valid === 1'b1) begin
          ref_model.give_input(in_data);
          advance_model();
        end
        if (out_valid === 1'b1) begin
          release_pending = 1'b1;
          checks.check_count++;
          if (expected_q.size() == 0) begin
            checks.report_error($sformatf("flit %h released, the model pushed nothing", out_data));
          end else begin
            if (out_data !== expected_q[0]) begin
              checks.report_mismatch("released flit", $sformatf("%h", out_data), $sformatf(
                                     "%h", expected_q[0]));
            end
            void'(expected_q.pop_front());
            advance_model();
          end
        end
      end
      @(posedge clk);
      if (release_pending && rst_n === 1'b1) released_log.push_back(release_data);
    end
  end

  // ---------------------------------------------------------------------------
  // Bench processes: input feed and cycle count
  // ---------------------------------------------------------------------------

  bit feed_enable;
  int unsigned feed_low_water;
  bit in_reset;
  int unsigned cycle_now;
  bit request_level;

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
      @(negedge clk);
      #(u_harness.DRIVE_DELAY);
      if (feed_enable && rst_n === 1'b1 && u_sender.queued() < feed_low_water) begin
        u_sender.send(next_input());
      end
    end
  end

  // One clock: masks and the request last one cycle unless held.
  task automatic tick(int unsigned cycles = 1);
    repeat (cycles) begin
      u_harness.wait_drive_point();
      if (!in_reset) cycle_now++;
      primary_mask = '0;
      shadow_mask  = '0;
      selftest_req = request_level;
    end
  endtask

  task automatic run_until(int unsigned cycle);
    while (in_reset || cycle_now < cycle) tick();
  endtask

  function automatic void corrupt_now(bit primary_side, lsm_obs_t mask);
    if (primary_side) primary_mask = mask;
    else shadow_mask = mask;
  endfunction

  // rst_ni falls in the second half of the running cycle or in the first
  // half of the next one, never on an edge or at a mid-cycle sample.
  task automatic begin_reset();
    bit at_mid_cycle;
    at_mid_cycle = chance(50);
    if (at_mid_cycle) @(negedge clk);
    else tick();
    // clear of the input feed, which sends DRIVE_DELAY after mid-cycle
    u_harness.wait_reset_point(at_mid_cycle, u_harness.DRIVE_DELAY);
    u_harness.drive_reset(1'b0);
    in_reset = 1'b1;
  endtask

  // Released just after an edge, as the integrator's reset synchronizer does.
  task automatic end_reset();
    u_harness.wait_drive_point();
    u_harness.drive_reset(1'b1);
    in_reset = 1'b0;
    cycle_now = 0;
    primary_mask = '0;
    shadow_mask = '0;
    selftest_req = request_level;
  endtask

  // ---------------------------------------------------------------------------
  // Programs
  // ---------------------------------------------------------------------------

  // Opcode addresses the scan reaches on every pass, each after an
  // instruction that does not touch R7 and so never stalls.
  int unsigned eligible_q[$];

  // The route-locking scan of the solver's test plan (emit_route_scan), with
  // its steady opcode addresses in eligible_q.
  function automatic glint_program route_scan();
    glint_program prog;
    prog = new();
    eligible_q = emit_route_scan(prog);
    return prog;
  endfunction

  // OUT_CREDITS back-to-back pushes of each popped byte.
  function automatic glint_program burst_program();
    glint_program prog;
    prog = new();
    prog.label("loop");
    prog.mov_a_rn(7);
    repeat (OUT_CREDITS) prog.mov_rn_a(7);
    prog.sjmp("loop");
    prog.resolve();
    return prog;
  endfunction

  // Pushes forever and never pops: the input buffer fills.
  function automatic glint_program push_loop_program();
    glint_program prog;
    prog = new();
    prog.mov_a_imm(8'h33);
    prog.label("loop");
    prog.mov_rn_a(7);
    prog.sjmp("loop");
    prog.resolve();
    return prog;
  endfunction

  // Pops and pushes: idle on the pop with every output credit in hand.
  function automatic glint_program echo_program();
    glint_program prog;
    prog = new();
    prog.label("loop");
    prog.mov_a_rn(7);
    prog.mov_rn_a(7);
    prog.sjmp("loop");
    prog.resolve();
    return prog;
  endfunction

  // ---------------------------------------------------------------------------
  // Segments
  // ---------------------------------------------------------------------------

  // A lane fault a bench force holds (the specification's "Lane faults"),
  // if any: one XOR output, a fetch qualifier or a flag net.
  typedef enum int {
    FAULT_BIT,
    FAULT_FETCH,
    FAULT_FLAG
  } fault_kind_e;

  bit fault_on;
  fault_kind_e fault_kind;
  int unsigned fault_lane;
  int unsigned fault_index;

  task automatic apply_fault(fault_kind_e kind, int unsigned lane, int unsigned index);
    case (kind)
      FAULT_BIT: u_harness.force_bit(lane, index);
      FAULT_FETCH: u_harness.force_fetch(lane);
      default: u_harness.force_lane(index, lane);
    endcase
    fault_on = 1'b1;
    fault_kind = kind;
    fault_lane = lane;
    fault_index = index;
  endtask

  task automatic remove_fault();
    if (!fault_on) return;
    case (fault_kind)
      FAULT_BIT: u_harness.release_bit(fault_lane, fault_index);
      FAULT_FETCH: u_harness.release_fetch(fault_lane);
      default: u_harness.release_lane(fault_index, fault_lane);
    endcase
    fault_on = 1'b0;
  endtask

  task automatic default_traffic();
    u_sender.set_gaps(0, 3);
    u_receiver.set_delays(1, 6);
    u_receiver.withhold(1'b0);
    u_receiver.withhold_random(0, 1);
    feed_low_water = 3;
    feed_enable = 1'b1;
    request_level = 1'b0;
  endtask

  // Resets the pair, the BFMs and the models, loads the two store copies and
  // releases the reset: the segment's cycle 0 follows.
  task automatic start_segment(glint_program prog, bit [7:0] primary_image[256],
                               bit [7:0] shadow_image[256], bit keep_force = 1'b0);
    if (!in_reset) begin_reset();
    if (!keep_force) remove_fault();
    u_primary_store.load(primary_image);
    u_shadow_store.load(shadow_image);
    ref_model.reset();
    ref_model.load(prog);
    expected_q.delete();
    model_halted = 1'b0;
    default_traffic();
    tick($urandom_range(3, 1));
    end_reset();
    advance_model();
  endtask

  task automatic start_program(glint_program prog);
    start_segment(prog, prog.image, prog.image);
  endtask

  // The power-on self-test of a clean pair passes: selftest_pass_o rises in
  // cycle 8 and no trip came before.
  task automatic expect_power_on_pass(string what);
    run_until(POWER_ON_DONE_CYCLE + 1);
    checks.check_count++;
    if (u_harness.u_monitor.pass_rise_count == 0 || u_harness.u_monitor.pass_rise_cycle != POWER_ON_DONE_CYCLE ||
        u_harness.u_monitor.trip_seen) begin
      checks.report_error($sformatf(
                          "%s: power-on self-test: pass rose in cycle %0d (%0d times), trip %0d",
                          what,
                          u_harness.u_monitor.pass_rise_cycle,
                          u_harness.u_monitor.pass_rise_count,
                          u_harness.u_monitor.trip_seen
                          ));
    end
  endtask

  // Runs until cond() names the cycle, at most CONDITION_LIMIT cycles.
  typedef enum int {
    WAIT_PRIMARY_FETCH,
    WAIT_SHADOW_FETCH,
    WAIT_PRIMARY_FLIT,
    WAIT_SHADOW_FLIT,
    WAIT_PRIMARY_CREDIT,
    WAIT_ANY
  } wait_kind_e;

  function automatic bit condition_met(wait_kind_e kind);
    case (kind)
      WAIT_PRIMARY_FETCH: return primary_psen_n === 1'b0;
      WAIT_SHADOW_FETCH: return shadow_psen_n === 1'b0;
      WAIT_PRIMARY_FLIT: return primary_out_valid === 1'b1;
      WAIT_SHADOW_FLIT: return shadow_out_valid === 1'b1;
      WAIT_PRIMARY_CREDIT: return primary_in_credit === 1'b1;
      default: return 1'b1;
    endcase
  endfunction

  task automatic wait_condition(wait_kind_e kind, string what);
    int unsigned waited;
    waited = 0;
    while (!condition_met(
        kind
    )) begin
      tick();
      waited++;
      if (waited > CONDITION_LIMIT) begin
        checks.report_error($sformatf("%s: condition %s never met", what, kind.name()));
        return;
      end
    end
  endtask

  // What a corruption of a bit must wait for: a code-byte bit a cycle in
  // which that side fetches, a data bit that side's flit; the primary's
  // credit is flipped from 1 to 0 only, so that the sender never sees a
  // credit the primary did not return.
  function automatic wait_kind_e corruption_condition(bit primary_side, int unsigned obs_bit);
    if (obs_bit >= LSM_CODE_LSB) return primary_side ? WAIT_PRIMARY_FETCH : WAIT_SHADOW_FETCH;
    if (obs_bit >= LSM_OUT_DATA_LSB && obs_bit < LSM_IN_CREDIT_BIT) begin
      return primary_side ? WAIT_PRIMARY_FLIT : WAIT_SHADOW_FLIT;
    end
    if (obs_bit == LSM_IN_CREDIT_BIT && primary_side) return WAIT_PRIMARY_CREDIT;
    return WAIT_ANY;
  endfunction

  // The trip cycle, fail_safe_o from the next and the cause; then nothing
  // leaves. Returns after the isolation check.
  task automatic expect_trip(string what, int unsigned trip_at, lsm_cause_t trip_cause);
    int unsigned released_at_trip;
    run_until(trip_at + 1);
    released_at_trip = u_harness.u_monitor.segment_releases;
    tick(AFTER_TRIP_CYCLES);
    u_harness.check_trip(what, trip_at, trip_cause);
    checks.check_count++;
    if (u_harness.u_monitor.segment_releases != released_at_trip) begin
      checks.report_error($sformatf(
                          "%s: %0d flits left after the trip cycle",
                          what,
                          u_harness.u_monitor.segment_releases - released_at_trip
                          ));
    end
  endtask

  function automatic void print_latencies(string test);
    u_harness.print_group_latencies(test);
    if (u_harness.solver_latency_count != 0) begin
      $display(
          "%s: solver fail_safe_o to the pair's at most %0d clocks over %0d trips (target %0d)",
          test, u_harness.solver_latency_max, u_harness.solver_latency_count,
          u_harness.MISMATCH_TARGET);
    end
  endfunction

  // Lets every predicted flit out: the feed stops, the program idles on a
  // pop, and the receiver returns every credit.
  task automatic drain(string what);
    int unsigned waited;
    feed_enable = 1'b0;
    u_receiver.withhold(1'b0);
    u_receiver.withhold_random(0, 1);
    waited = 0;
    // flits the sender still holds keep the program, and the model, going
    while ((expected_q.size() != 0 || u_sender.queued() != 0 || in_valid === 1'b1) &&
           waited < DRAIN_LIMIT) begin
      tick();
      waited++;
    end
    tick(RELEASE_LATENCY + 2);
    checks.check_count++;
    if (expected_q.size() != 0) begin
      checks.report_error($sformatf(
                          "%s: %0d predicted flits never released", what, expected_q.size()));
    end
  endtask

  // The sender has sent everything and the program has popped it all: no
  // flit and no credit for longer than a scan takes between two pops.
  task automatic wait_input_idle(string what);
    int unsigned quiet;
    int unsigned waited;
    quiet  = 0;
    waited = 0;
    while (quiet < INPUT_IDLE_CYCLES) begin
      tick();
      waited++;
      if (u_sender.queued() == 0 && in_valid !== 1'b1 && primary_in_credit !== 1'b1) quiet++;
      else quiet = 0;
      if (waited > CONDITION_LIMIT) begin
        checks.report_error($sformatf("%s: the input channel never went idle", what));
        return;
      end
    end
  endtask

  // The first cycle from now in which the primary's code bus reads addr.
  task automatic wait_fetch_of(bit [7:0] addr, output int unsigned fetch_cycle);
    int unsigned waited;
    waited = 0;
    while (!(primary_psen_n === 1'b0 && primary_address == {7'b0, addr})) begin
      tick();
      waited++;
      if (waited > CONDITION_LIMIT) begin
        checks.report_error($sformatf("the primary never fetched %02h", addr));
        break;
      end
    end
    fetch_cycle = cycle_now;
  endtask

  // First cycle, from cycle from_cycle on, in which a solver's fail_safe_o is
  // high; run until limit.
  int unsigned primary_fail_safe_cycle;
  int unsigned shadow_fail_safe_cycle;
  bit primary_fail_safe_seen;
  bit shadow_fail_safe_seen;

  initial begin
    forever begin
      @(negedge clk);
      if (rst_n !== 1'b1) begin
        primary_fail_safe_seen = 1'b0;
        shadow_fail_safe_seen  = 1'b0;
      end else begin
        if (primary_fail_safe === 1'b1 && !primary_fail_safe_seen) begin
          primary_fail_safe_seen  = 1'b1;
          primary_fail_safe_cycle = cycle_now;
        end
        if (shadow_fail_safe === 1'b1 && !shadow_fail_safe_seen) begin
          shadow_fail_safe_seen  = 1'b1;
          shadow_fail_safe_cycle = cycle_now;
        end
      end
    end
  end

  function automatic void expect_solver_fail_safe(string what, bit primary_side,
                                                  int unsigned expected_cycle);
    bit seen;
    int unsigned at;
    seen = primary_side ? primary_fail_safe_seen : shadow_fail_safe_seen;
    at   = primary_side ? primary_fail_safe_cycle : shadow_fail_safe_cycle;
    checks.check_count++;
    if (!seen || at != expected_cycle) begin
      checks.report_error($sformatf(
                          "%s: %s solver's fail_safe_o from cycle %0d (seen %0d), expected %0d",
                          what,
                          u_harness.side_name(
                              primary_side
                          ),
                          at,
                          seen,
                          expected_cycle
                          ));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_clean_route_scan();
    glint_program prog;
    int unsigned  flits_goal;
    int unsigned  phase;
    u_harness.set_cycle_limit(200000);
    prog = route_scan();
    start_program(prog);
    expect_power_on_pass("clean_route_scan");
    flits_goal = FLITS_PER_SCAN * CLEAN_SCANS;
    phase = 0;
    while (u_harness.u_monitor.segment_releases < flits_goal) begin
      // phases of short and long sender gaps, and of credits held back
      if (u_harness.u_monitor.segment_releases / 100 != phase) begin
        phase = u_harness.u_monitor.segment_releases / 100;
        if (phase % 2 == 1) u_sender.set_gaps(4, 20);
        else u_sender.set_gaps(0, 3);
        if (phase % 3 == 1) u_receiver.withhold_random(40, 30);
        else u_receiver.withhold_random(0, 1);
        u_receiver.set_delays(1, (phase % 2 == 0) ? 3 : 12);
      end
      tick();
      if (fail_safe === 1'b1) begin
        checks.report_error("the clean pair tripped");
        break;
      end
    end
    drain("clean_route_scan");
    $display("clean_route_scan: %0d scans, %0d flits in, %0d flits released, %0d predicted",
             u_harness.u_monitor.segment_releases / FLITS_PER_SCAN, u_sender.sent_count,
             u_harness.u_monitor.segment_releases, model_pushes);
    $display("clean_route_scan: %0d cycles of credits withheld by the receiver",
             u_receiver.withheld_cycles);
  endtask

  task automatic test_release_burst();
    glint_program prog;
    int unsigned  bursts;
    int unsigned  consecutive_max;
    u_harness.set_cycle_limit(20000);
    prog = burst_program();
    start_program(prog);
    feed_enable = 1'b0;
    u_receiver.set_delays(1, 3);
    expect_power_on_pass("release_burst");
    consecutive_max = 0;
    for (bursts = 0; bursts < 8; bursts++) begin
      int unsigned first_primary;
      int unsigned primary_run;
      int unsigned release_run;
      int unsigned first_release;
      // every credit back in hand, the program idle on its pop
      tick(RELEASE_LATENCY + 12);
      u_sender.send(8'($urandom));
      wait_condition(WAIT_PRIMARY_FLIT, "burst");
      first_primary = cycle_now;
      first_release = 0;
      primary_run   = 0;
      release_run   = 0;
      // the pushes leave the primary one per clock and the pair D + 1 later
      while (cycle_now <= first_primary + RELEASE_LATENCY + OUT_CREDITS) begin
        if (primary_out_valid === 1'b1 && cycle_now == first_primary + primary_run) begin
          primary_run++;
        end
        if (out_valid === 1'b1) begin
          if (release_run == 0) first_release = cycle_now;
          if (cycle_now == first_release + release_run) release_run++;
        end
        tick();
      end
      checks.check_count++;
      if (primary_run != OUT_CREDITS || release_run != OUT_CREDITS ||
          first_release != first_primary + RELEASE_LATENCY) begin
        checks.report_error($sformatf(
                            "burst %0d: primary sent %0d in a row from cycle %0d, the pair released %0d in a row from %0d, expected %0d from %0d",
                            bursts,
                            primary_run,
                            first_primary,
                            release_run,
                            first_release,
                            OUT_CREDITS,
                            first_primary + RELEASE_LATENCY
                            ));
      end
      if (release_run > consecutive_max) consecutive_max = release_run;
    end
    drain("release_burst");
    $display(
        "release_burst: %0d bursts of %0d, released one per clock in runs of %0d, %0d clocks after the primary",
        bursts, OUT_CREDITS, consecutive_max, RELEASE_LATENCY);
  endtask

  task automatic test_corrupt_each_bit();
    glint_program prog;
    u_harness.set_cycle_limit(120000);
    prog = route_scan();
    // every bit on both sides, twice, at different points of the scan
    for (int unsigned round = 0; round < 2 * 2; round++) begin
      bit primary_side;
      primary_side = round % 2 == 0;
      for (int unsigned obs_bit = 0; obs_bit < LSM_OBS_W; obs_bit++) begin
        int unsigned trip_at;
        int unsigned flip_cycle;
        lsm_cause_t trip_cause;
        string what;
        what = $sformatf("%s %s", u_harness.side_name(primary_side), lsm_bit_name(obs_bit));
        start_program(prog);
        if (obs_bit >= LSM_CODE_LSB) begin
          // a store byte differing while that side does not fetch is masked:
          // the primary's cycle 0, the shadow's own cycle 0
          run_until(primary_side ? 0 : DELAY_CYCLES);
          corrupt_now(primary_side, u_harness.bit_mask(obs_bit));
        end
        run_until($urandom_range(150, 20));
        checks.check_count++;
        if (u_harness.u_monitor.trip_seen) begin
          checks.report_error($sformatf("%s: tripped before the corruption", what));
        end
        wait_condition(corruption_condition(primary_side, obs_bit), what);
        corrupt_now(primary_side, u_harness.bit_mask(obs_bit));
        flip_cycle = cycle_now;
        u_harness.latency_table(primary_side, obs_bit, flip_cycle, trip_at, trip_cause);
        expect_trip(what, trip_at, trip_cause);
        u_harness.measure_trip_latency(what, trip_cause, obs_bit, flip_cycle);
      end
    end
    print_latencies("corrupt_each_bit");
  endtask

  // One store copy altered: worked example "One store copy altered".
  task automatic test_store_copy_trip(bit primary_copy);
    glint_program prog;
    bit [7:0] altered[256];
    string test;
    u_harness.set_cycle_limit(20000);
    test = primary_copy ? "primary_only_trip" : "shadow_only_trip";
    prog = route_scan();
    for (int unsigned round = 0; round < 4; round++) begin
      bit [7:0] addr;
      int unsigned fetch_cycle;
      int unsigned trip_at;
      lsm_cause_t trip_cause;
      addr = 8'(eligible_q[$urandom_range(eligible_q.size()-1, 0)]);
      altered = prog.image;
      altered[addr] = ILLEGAL_OPCODE;
      if (primary_copy) start_segment(prog, altered, prog.image);
      else start_segment(prog, prog.image, altered);
      wait_fetch_of(addr, fetch_cycle);
      if (primary_copy) begin
        // the primary decodes it in f + 1 and fails safe in f + 2; the code
        // bytes differ in the comparison of f + D
        case (DELAY_CYCLES)
          0: begin
            trip_at = fetch_cycle;
            trip_cause = LSM_CAUSE_MM_CB;
          end
          1: begin
            trip_at = fetch_cycle + 1;
            trip_cause = LSM_CAUSE_MM_CB;
          end
          default: begin
            trip_at = fetch_cycle + 2;
            trip_cause = LSM_CAUSE_PRI_FS;
          end
        endcase
      end else begin
        trip_at = fetch_cycle + DELAY_CYCLES;
        trip_cause = LSM_CAUSE_MM_CB;
      end
      expect_trip($sformatf("%s at %02h, fetched in cycle %0d", test, addr, fetch_cycle), trip_at,
                  trip_cause);
      expect_solver_fail_safe(test, primary_copy,
                              fetch_cycle + 2 + (primary_copy ? 0 : DELAY_CYCLES));
      if (primary_copy && DELAY_CYCLES >= 2)
        u_harness.measure_solver_latency(test, fetch_cycle + 2);
      $display(
          "%s: A5h at %02h fetched in cycle %0d: trip in cycle %0d with %s, fail_safe_o from %0d",
          test, addr, fetch_cycle, u_harness.u_monitor.trip_cycle, lsm_cause_name(
          u_harness.u_monitor.cause_seen), u_harness.u_monitor.fail_safe_cycle);
    end
    print_latencies(test);
  endtask

  task automatic test_common_input_fault();
    glint_program prog;
    int unsigned  fault_cycle;
    u_harness.set_cycle_limit(20000);
    for (int unsigned round = 0; round < 2; round++) begin
      // A flit without a credit: the buffer is full and nothing is popped.
      prog = push_loop_program();
      start_program(prog);
      feed_enable = 1'b0;
      expect_power_on_pass("common_input_fault");
      repeat (IN_CREDITS) u_sender.send(8'($urandom));
      tick($urandom_range(40, 20) + IN_CREDITS);
      u_sender.violate_next();
      u_sender.send(8'hEE);
      do tick(); while (in_valid !== 1'b1);
      fault_cycle = cycle_now;
      checks.check_count++;
      if (!u_sender.violation_done()) checks.report_error("the violating flit had a credit");
      // both solvers trip on it, the shadow D cycles later
      expect_trip("input flit without a credit", fault_cycle + 1, LSM_CAUSE_PRI_FS);
      run_until(fault_cycle + DELAY_CYCLES + 2);
      expect_solver_fail_safe("input overflow", 1'b1, fault_cycle + 1);
      expect_solver_fail_safe("input overflow", 1'b0, fault_cycle + DELAY_CYCLES + 1);
      u_harness.measure_solver_latency("input overflow", fault_cycle + 1);

      // An excess credit: the program idles on its pop, every credit in hand.
      prog = echo_program();
      start_program(prog);
      feed_enable = 1'b0;
      expect_power_on_pass("common_input_fault");
      tick($urandom_range(40, 10));
      u_receiver.extra_credit();
      do tick(); while (out_credit !== 1'b1);
      fault_cycle = cycle_now;
      tick();
      checks.check_count++;
      if (!u_receiver.extra_was_excess()) checks.report_error("the extra credit was owed");
      expect_trip("excess credit", fault_cycle + 1, LSM_CAUSE_PRI_FS);
      run_until(fault_cycle + DELAY_CYCLES + 2);
      expect_solver_fail_safe("credit overflow", 1'b1, fault_cycle + 1);
      expect_solver_fail_safe("credit overflow", 1'b0, fault_cycle + DELAY_CYCLES + 1);
      u_harness.measure_solver_latency("credit overflow", fault_cycle + 1);
    end
    print_latencies("common_input_fault");
  endtask

  task automatic test_selftest_on_request();
    glint_program prog;
    int unsigned idle_from;
    int unsigned taken;
    int unsigned ignored;
    bit passed;
    u_harness.set_cycle_limit(40000);
    prog = route_scan();
    start_program(prog);
    u_receiver.set_delays(1, 10);
    u_receiver.withhold_random(20, 20);
    expect_power_on_pass("selftest_on_request");
    // the bench's own account of the sequencer: idle from idle_from on
    idle_from = POWER_ON_DONE_CYCLE;
    passed = 1'b1;
    taken = 0;
    ignored = 0;
    for (int unsigned index = 0; index < 3000; index++) begin
      tick();
      checks.check_count++;
      if (selftest_done !== (cycle_now >= idle_from) ||
          selftest_pass !== (passed && cycle_now >= idle_from)) begin
        checks.report_error($sformatf(
                            "selftest_done_o %b, selftest_pass_o %b, expected idle from cycle %0d",
                            selftest_done,
                            selftest_pass,
                            idle_from
                            ));
      end
      if (chance(3) || (cycle_now == idle_from && chance(30))) begin
        selftest_req = 1'b1;
        if (cycle_now >= idle_from) begin
          idle_from = cycle_now + 1 + STEP_COUNT;
          taken++;
        end else begin
          ignored++;
        end
      end
      if (fail_safe === 1'b1) begin
        checks.report_error("a self-test on the clean pair tripped");
        break;
      end
    end
    run_until(idle_from + 1);
    drain("selftest_on_request");
    checks.check_count++;
    if (u_harness.u_monitor.pass_rise_count != taken + 1) begin
      checks.report_error($sformatf(
                          "selftest_pass_o rose %0d times for %0d taken requests and the power-on test",
                          u_harness.u_monitor.pass_rise_count,
                          taken
                          ));
    end
    $display(
        "selftest_on_request: %0d requests taken and passed, %0d ignored during a self-test, %0d flits released",
        taken, ignored, u_harness.u_monitor.segment_releases);
  endtask

  // A lane fault from reset, then again mid-scan before a request: the
  // self-test trips in the step of the fault, with its cause and bit.

  task automatic expect_fault_found(string what, glint_program prog, fault_kind_e kind,
                                    int unsigned lane, int unsigned index, int unsigned step,
                                    lsm_cause_t trip_cause, int unsigned failing_bit);
    int unsigned taken_at;
    // from reset: the power-on self-test trips in the step's cycle
    begin_reset();
    remove_fault();
    apply_fault(kind, lane, index);
    start_segment(prog, prog.image, prog.image, 1'b1);
    expect_trip({what, " from reset"}, step, trip_cause);
    u_harness.expect_selftest_failure({what, " from reset"}, trip_cause, failing_bit);
    remove_fault();
    // mid-scan, then a request
    start_program(prog);
    expect_power_on_pass(what);
    run_until($urandom_range(200, POWER_ON_DONE_CYCLE + 20));
    apply_fault(kind, lane, index);
    tick($urandom_range(30, 1));
    selftest_req = 1'b1;
    taken_at = cycle_now;
    expect_trip({what, " mid-scan"}, taken_at + 1 + step, trip_cause);
    u_harness.expect_selftest_failure({what, " mid-scan"}, trip_cause, failing_bit);
    remove_fault();
  endtask

  task automatic test_selftest_stuck_lane();
    glint_program prog;
    u_harness.set_cycle_limit(40000);
    prog = route_scan();
    for (int unsigned group = 0; group < LSM_NUM_GROUPS; group++) begin
      for (int unsigned lane = 0; lane < LSM_NUM_LANES; lane++) begin
        expect_fault_found($sformatf("%s lane %s blind", lsm_group_name(group), lsm_lane_name(lane)
                           ), prog, FAULT_FLAG, lane, group, lsm_step_index(
                           lane, lsm_group_low_bit(group)), lsm_selftest_cause(group, lane),
                           lsm_group_low_bit(group));
      end
    end
  endtask

  // One compared bit of each group in each lane blind (its XOR output held
  // at 0), and each lane's fetch qualifier: found in its step, between two
  // real solvers running the route scan.
  task automatic test_selftest_stuck_bit();
    glint_program prog;
    u_harness.set_cycle_limit(60000);
    prog = route_scan();
    for (int unsigned lane = 0; lane < LSM_NUM_LANES; lane++) begin
      for (int unsigned group = 0; group < LSM_NUM_GROUPS; group++) begin
        int unsigned obs_bit;
        obs_bit = lsm_group_low_bit(group) + $urandom_range(lsm_group_width(group) - 1, 0);
        expect_fault_found($sformatf(
                           "lane %s blind on %s", lsm_lane_name(lane), lsm_bit_name(obs_bit)), prog,
                           FAULT_BIT, lane, obs_bit, lsm_step_index(lane, obs_bit),
                           lsm_selftest_cause(group, lane), obs_bit);
      end
      expect_fault_found($sformatf("lane %s fetch qualifier stuck", lsm_lane_name(lane)), prog,
                         FAULT_FETCH, lane, 0, lsm_step_index(lane, LSM_CODE_LSB),
                         lsm_selftest_cause(LSM_GROUP_CODE_BUS, lane), LSM_CODE_LSB);
    end
  endtask

  task automatic test_selftest_real_mismatch();
    glint_program prog;
    int unsigned  sender_errors_before;
    u_harness.set_cycle_limit(60000);
    prog = route_scan();
    // every step, each variant on one side drawn at random
    for (int unsigned step_index = 0; step_index < STEP_COUNT; step_index++) begin
      for (int unsigned variant = 0; variant < 3; variant++) begin
        for (int side = $urandom_range(1, 0); side >= 0; side -= 2) begin
          int unsigned obs_bit;
          int unsigned taken_at;
          int unsigned step_cycle;
          int unsigned flip_cycle;
          int unsigned trip_at;
          lsm_cause_t trip_cause;
          bit phantom_credit;
          string what;
          if (!u_harness.step_case_bit(lsm_step_bit(step_index), variant, obs_bit)) continue;
          what = u_harness.step_case_name(lsm_step_lane(step_index), lsm_step_bit(step_index),
                                          side[0], obs_bit);
          start_program(prog);
          expect_power_on_pass(what);
          // A primary credit flipped from 0 to 1 reaches the sender too
          // (in_credit_o is undelayed): the bench lets the program idle on
          // a pop first, so that the sender holds all its credits and the
          // one too many is only counted.
          phantom_credit = side[0] && obs_bit == LSM_IN_CREDIT_BIT;
          sender_errors_before = u_sender.errors();
          if (phantom_credit) begin
            feed_enable = 1'b0;
            wait_input_idle(what);
            u_sender.report_errors(1'b0);
          end
          taken_at   = cycle_now + $urandom_range(30, DELAY_CYCLES + 5);
          step_cycle = taken_at + 1 + step_index;
          flip_cycle = u_harness.step_flip_cycle(side[0], obs_bit, step_cycle);
          while (cycle_now < taken_at || cycle_now < flip_cycle) begin
            if (cycle_now == taken_at) selftest_req = 1'b1;
            if (cycle_now == flip_cycle) corrupt_now(side[0], u_harness.bit_mask(obs_bit));
            tick();
          end
          if (cycle_now == taken_at) selftest_req = 1'b1;
          if (cycle_now == flip_cycle) corrupt_now(side[0], u_harness.bit_mask(obs_bit));
          u_harness.latency_table(side[0], obs_bit, flip_cycle, trip_at, trip_cause);
          expect_trip(what, trip_at, trip_cause);
          checks.check_count++;
          if (selftest_done !== 1'b1 || selftest_pass !== 1'b0) begin
            checks.report_error({what, ": done and pass after the trip"});
          end
          if (phantom_credit) begin
            checks.check_count++;
            if (u_sender.errors() != sender_errors_before + 1) begin
              checks.report_error($sformatf(
                                  "%s: the sender counted %0d credits too many, expected 1",
                                  what,
                                  u_sender.errors() - sender_errors_before
                                  ));
            end
            u_sender.report_errors(1'b1);
          end
        end
      end
    end
  endtask

  // Requests while the pair is failed safe, after each kind of trip: none is
  // taken; done stays high and pass low, no lane takes an injection, and
  // nothing the comparator shows changes until reset.
  task automatic test_selftest_in_fail_safe();
    glint_program prog;
    int unsigned  requests;
    u_harness.set_cycle_limit(60000);
    prog = route_scan();
    requests = 0;
    for (int unsigned round = 0; round < 6; round++) begin
      int unsigned kind;
      int unsigned obs_bit;
      lsm_cause_t cause_held;
      logic [7:0] data_held;
      kind = round % 3;
      if (kind == 2) begin
        // the power-on self-test fails on a blind lane
        begin_reset();
        remove_fault();
        apply_fault(FAULT_FLAG, $urandom_range(LSM_NUM_LANES - 1, 0), $urandom_range(
                    LSM_NUM_GROUPS - 1, 0));
        start_segment(prog, prog.image, prog.image, 1'b1);
        run_until(u_harness.SELFTEST_LENGTH + 2);
      end else begin
        start_program(prog);
        expect_power_on_pass("selftest_in_fail_safe");
        run_until($urandom_range(300, u_harness.SELFTEST_LENGTH + 20));
        if (kind == 0) begin
          // a shadow mismatch, in a bit compared in every cycle
          obs_bit = $urandom_range(LSM_PSEN_N_BIT, 0);
          corrupt_now(1'b0, u_harness.bit_mask(obs_bit));
        end else begin
          // the primary's own fail-safe
          corrupt_now(1'b1, u_harness.bit_mask(LSM_FAIL_SAFE_BIT));
        end
        tick(2);
      end
      remove_fault();
      checks.check_count++;
      if (fail_safe !== 1'b1) begin
        checks.report_error($sformatf("selftest_in_fail_safe: trip kind %0d did not trip", kind));
        continue;
      end
      cause_held = cause;
      data_held  = out_data;
      // pulses at random, then a level held longer than a self-test
      for (int unsigned index = 0; index < 3 * u_harness.SELFTEST_LENGTH; index++) begin
        if (index >= u_harness.SELFTEST_LENGTH) request_level = 1'b1;
        else if (chance(20)) selftest_req = 1'b1;
        if (selftest_req === 1'b1) requests++;
        #(1);
        checks.check_count++;
        if (fail_safe !== 1'b1 || cause !== cause_held || selftest_done !== 1'b1 ||
            selftest_pass !== 1'b0 || out_valid !== 1'b0 || in_credit !== 1'b0 ||
            out_data !== data_held || u_harness.obs_inject_a !== '0 ||
            u_harness.obs_inject_b !== '0) begin
          checks.report_error($sformatf(
                              "selftest_in_fail_safe: kind %0d, cycle %0d: a request in fail-safe changed fail_safe_o %b cause_o %s done %b pass %b out_valid_o %b in_credit_o %b injection %h/%h",
                              kind,
                              cycle_now,
                              fail_safe,
                              lsm_cause_name(
                                  cause
                              ),
                              selftest_done,
                              selftest_pass,
                              out_valid,
                              in_credit,
                              u_harness.obs_inject_a,
                              u_harness.obs_inject_b
                              ));
        end
        u_harness.expect_selftest_idle("request in fail-safe");
        tick();
      end
      request_level = 1'b0;
    end
    $display("selftest_in_fail_safe: %0d requests in fail-safe over 6 trips, none taken", requests);
  endtask

  task automatic test_reset_in_operation();
    glint_program prog;
    int unsigned  kinds_seen[4];
    u_harness.set_cycle_limit(60000);
    prog = route_scan();
    foreach (kinds_seen[kind]) kinds_seen[kind] = 0;
    for (int unsigned round = 0; round < 24; round++) begin
      int unsigned kind;
      int unsigned obs_bit;
      kind = round % 4;
      start_program(prog);
      if (kind == 3) begin
        // mid power-on self-test
        run_until($urandom_range(STEP_COUNT - 1, 0));
        kinds_seen[kind]++;
        continue;
      end
      expect_power_on_pass("reset_in_operation");
      run_until($urandom_range(200, 20));
      case (kind)
        0: begin
          // a primary flit sent and not yet released
          wait_condition(WAIT_PRIMARY_FLIT, "reset with a flit in the delay line");
          tick($urandom_range(DELAY_CYCLES, 0));
          kinds_seen[kind]++;
        end
        1: begin
          // mid requested self-test
          selftest_req = 1'b1;
          tick($urandom_range(STEP_COUNT, 1));
          kinds_seen[kind]++;
        end
        default: begin
          // in fail-safe after a corruption; not of the primary's credit,
          // which reaches the sender too
          obs_bit = $urandom_range(LSM_PSEN_N_BIT, 0);
          corrupt_now(obs_bit != LSM_IN_CREDIT_BIT && chance(50), u_harness.bit_mask(obs_bit));
          tick(DELAY_CYCLES + $urandom_range(20, 2));
          if (fail_safe === 1'b1) kinds_seen[kind]++;
        end
      endcase
    end
    start_program(prog);
    expect_power_on_pass("reset_in_operation");
    run_until(300);
    drain("reset_in_operation");
    $display(
        "reset_in_operation: resets with a flit in flight %0d, mid-self-test %0d, in fail-safe %0d, in the power-on self-test %0d",
        kinds_seen[0], kinds_seen[1], kinds_seen[2], kinds_seen[3]);
    foreach (kinds_seen[kind]) begin
      if (kinds_seen[kind] == 0) begin
        checks.report_error($sformatf("reset kind %0d never reached", kind));
      end
    end
  endtask

  // Every flit the receiver took is one the comparator released, in order.
  function automatic void check_receiver();
    checks.check_count++;
    if (u_receiver.received_q.size() != released_log.size()) begin
      checks.report_error($sformatf(
                          "receiver took %0d flits, %0d were released",
                          u_receiver.received_q.size(),
                          released_log.size()
                          ));
      return;
    end
    foreach (released_log[index]) begin
      if (u_receiver.received_q[index] != released_log[index]) begin
        checks.report_error($sformatf(
                            "receiver flit %0d is %h, released %h",
                            index,
                            u_receiver.received_q[index],
                            released_log[index]
                            ));
        return;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------

  initial begin
    string test_name;
    int unsigned seed;
    u_harness.start_bench("tb_glint_lockstep_system", "clean_route_scan", checks, seed, test_name);
    ref_model = new();
    in_reset = 1'b1;
    cycle_now = 0;
    primary_mask = '0;
    shadow_mask = '0;
    selftest_req = 1'b0;
    request_level = 1'b0;
    feed_enable = 1'b0;
    feed_low_water = 3;
    model_pushes = 0;
    model_halted = 1'b0;
    fault_on = 1'b0;
    fault_kind = FAULT_FLAG;
    fault_lane = 0;
    fault_index = 0;
    u_sender.set_seed(seed);
    u_receiver.set_seed(seed);
    u_primary_store.set_seed(2 * seed);
    u_shadow_store.set_seed(2 * seed + 1);
    $display(
        "tb_glint_lockstep_system: TEST=%s SEED=%0d DELAY_CYCLES=%0d IN_CREDITS=%0d OUT_CREDITS=%0d WDOG_CYCLES=%0d",
        test_name, seed, DELAY_CYCLES, IN_CREDITS, OUT_CREDITS, WDOG_CYCLES);
    // rst_ni starts high and falls before the first edge, so that the first
    // reset is a real asserting edge whatever the flops' random start.
    u_harness.drive_reset(1'b1);
    #(FIRST_RESET_AT);
    u_harness.drive_reset(1'b0);
    case (test_name)
      "clean_route_scan": test_clean_route_scan();
      "release_burst": test_release_burst();
      "corrupt_each_bit": test_corrupt_each_bit();
      "primary_only_trip": test_store_copy_trip(1'b1);
      "shadow_only_trip": test_store_copy_trip(1'b0);
      "common_input_fault": test_common_input_fault();
      "selftest_on_request": test_selftest_on_request();
      "selftest_stuck_lane": test_selftest_stuck_lane();
      "selftest_stuck_bit": test_selftest_stuck_bit();
      "selftest_real_mismatch": test_selftest_real_mismatch();
      "selftest_in_fail_safe": test_selftest_in_fail_safe();
      "reset_in_operation": test_reset_in_operation();
      default: checks.report_error($sformatf("unknown test %s", test_name));
    endcase
    tick(2);
    check_receiver();
    checks.check_count++;
    if (u_primary_store.errors() != 0 || u_shadow_store.errors() != 0) begin
      checks.report_error("a code store flagged a fetch outside the store");
    end
    u_harness.finish_bench(RELEASE_LATENCY);
  end

endmodule
