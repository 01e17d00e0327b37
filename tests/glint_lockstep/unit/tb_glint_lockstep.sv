// tb_glint_lockstep: unit bench of the glint_lockstep comparator. The bench
// plays both solvers (solver-like bundles, the shadow D cycles behind) and
// the system; differences are XOR masks on either side in a chosen cycle.
// The monitor compares every output with the cycle model in every cycle; each
// test adds expectations written from the specification's tables.
module tb_glint_lockstep
  import glint_bench_pkg::*;
  import glint_lockstep_model_pkg::*;
#(
    parameter int unsigned DELAY_CYCLES = 2
);

  // Explicit checks sample this long after the drive, before mid-cycle.
  localparam int unsigned SETTLE = 1;
  localparam int unsigned FIRST_RESET_AT = 1;
  localparam int unsigned RELEASE_LATENCY = DELAY_CYCLES + 1;
  // The power-on self-test runs its 70 steps in cycles 0 to 69 on a pair
  // that fetches; done and pass rise in 70 (table "Length").
  localparam int unsigned POWER_ON_DONE_CYCLE = LSM_SELFTEST_LENGTH;
  localparam int unsigned STEP_COUNT = LSM_SELFTEST_STEPS;
  localparam int unsigned STEPS_PER_LANE = LSM_STEPS_PER_LANE;
  localparam int unsigned FETCH_WAIT = LSM_FETCH_WAIT;
  // The cycle of a segment after which the power-on self-test has ended,
  // when both sides fetch from cycle D + 1 on.
  localparam int unsigned SETTLED_CYCLE = POWER_ON_DONE_CYCLE + 4;
  localparam int unsigned NUM_KINDS = 6;  // PRI_FS, four groups, self-test
  localparam int unsigned KIND_PRI_FS = 0;
  localparam int unsigned KIND_ST = 5;
  localparam int unsigned AFTER_TRIP_CYCLES = 5;
  // Back-to-back phases must release at least this many flits in a row.
  localparam int unsigned MIN_BURST = 16;

  // ---------------------------------------------------------------------------
  // The comparator in its harness
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;
  logic in_valid;
  lsm_data_t in_data;
  logic in_credit;
  logic out_valid;
  lsm_data_t out_data;
  logic out_credit;
  logic fail_safe;
  lsm_cause_t cause;
  logic selftest_req;
  logic selftest_done;
  logic selftest_pass;
  lsm_bit_t selftest_bit;
  logic primary_rst_n;
  logic primary_in_valid;
  lsm_data_t primary_in_data;
  logic primary_out_credit;
  logic shadow_rst_n;
  logic shadow_in_valid;
  lsm_data_t shadow_in_data;
  logic shadow_out_credit;
  // What the bench's two solvers drive, as bundles.
  lsm_obs_t primary_drive;
  lsm_obs_t shadow_drive;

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
      .primary_bundle_i    (primary_drive),
      .shadow_rst_no       (shadow_rst_n),
      .shadow_in_valid_o   (shadow_in_valid),
      .shadow_in_data_o    (shadow_in_data),
      .shadow_out_credit_o (shadow_out_credit),
      .shadow_bundle_i     (shadow_drive)
  );

  // The harness's checker, from start_bench on.
  glint_bench_checker checks;

  // ---------------------------------------------------------------------------
  // The bench's solvers and system
  // ---------------------------------------------------------------------------

  bit in_reset;
  // The cycle being driven, since the reset release (the model's numbering).
  int unsigned cycle_now;
  // The primary's bundle of each cycle as a healthy solver drove it, before
  // any difference: the shadow repeats it D cycles later.
  lsm_obs_t clean_history[int unsigned];
  lsm_obs_t clean_now;
  // A solver that has failed safe from this cycle on, or -1.
  int primary_fails_at;
  int shadow_fails_at;
  logic [7:0] gen_pc;
  lsm_data_t gen_out_data;
  // Stimulus rates, in percent.
  int unsigned flit_percent;
  int unsigned credit_percent;
  int unsigned psen_high_percent;
  // Compare cycles in which neither side fetches: the primary's psen_n is
  // high D cycles before, and the shadow repeats it.
  bit no_fetch_at[int unsigned];
  int unsigned jump_percent;
  int unsigned sys_valid_percent;
  int unsigned sys_credit_percent;
  int unsigned request_percent;
  bit request_level;
  // Everything the system side drove, per cycle since the release.
  logic [LSM_STREAM_W-1:0] stream_log[int unsigned];
  int unsigned flips_applied;

  function automatic void default_rates();
    flit_percent = 40;
    credit_percent = 25;
    // a running solver fetches in every cycle
    psen_high_percent = 0;
    jump_percent = 10;
    sys_valid_percent = 40;
    sys_credit_percent = 30;
    request_percent = 0;
    request_level = 1'b0;
  endfunction

  function automatic lsm_data_t random_byte();
    return lsm_data_t'($urandom);
  endfunction

  // The shadow is out of reset from cycle D on.
  function automatic bit shadow_running(int unsigned cycle);
    return int'(cycle) - int'(DELAY_CYCLES) >= 0;
  endfunction

  // A solver in reset and in its cycle 0; its store drives an undefined byte.
  function automatic lsm_obs_t reset_bundle();
    lsm_obs_t obs;
    obs = LSM_OBS_RESET;
    obs[LSM_CODE_LSB+:LSM_DATA_W] = random_byte();
    return obs;
  endfunction

  // One cycle of a running solver: psen_n mostly low, the fetch address
  // counting with the odd jump, credits and flits at the set rates, output
  // data held between flits, a random store byte while psen_n is high.
  function automatic lsm_obs_t solver_like();
    logic psen_n;
    logic out_valid_now;
    psen_n = chance(psen_high_percent) || no_fetch_at.exists(cycle_now + DELAY_CYCLES);
    if (!psen_n) gen_pc = chance(jump_percent) ? random_byte() : gen_pc + 8'd1;
    out_valid_now = chance(flit_percent);
    if (out_valid_now) gen_out_data = random_byte();
    return lsm_bundle(
        random_byte(),
        psen_n,
        {
          7'b0, gen_pc
        },
        chance(
            credit_percent
        ),
        gen_out_data,
        out_valid_now,
        1'b0
    );
  endfunction

  // A solver after its trip: fail-safe, psen_n high, no credit, no flit.
  function automatic lsm_obs_t failed_bundle(lsm_obs_t running);
    lsm_obs_t obs;
    obs = running;
    obs[LSM_FAIL_SAFE_BIT] = 1'b1;
    obs[LSM_PSEN_N_BIT] = 1'b1;
    obs[LSM_IN_CREDIT_BIT] = 1'b0;
    obs[LSM_OUT_VALID_BIT] = 1'b0;
    obs[LSM_CODE_LSB+:LSM_DATA_W] = random_byte();
    return obs;
  endfunction

  // The shadow repeats the primary D cycles later; its own store drives its
  // own undefined byte while it does not fetch.
  function automatic lsm_obs_t shadow_of(lsm_obs_t primary_then);
    lsm_obs_t obs;
    obs = primary_then;
    if (obs[LSM_PSEN_N_BIT]) obs[LSM_CODE_LSB+:LSM_DATA_W] = random_byte();
    return obs;
  endfunction

  function automatic void drive_cycle();
    lsm_obs_t primary_now;
    lsm_obs_t shadow_now;
    in_valid = chance(sys_valid_percent);
    in_data = random_byte();
    out_credit = chance(sys_credit_percent);
    selftest_req = request_level || chance(request_percent);
    if (in_reset) begin
      clean_now   = reset_bundle();
      primary_now = clean_now;
      shadow_now  = reset_bundle();
    end else begin
      clean_now = (cycle_now == 0) ? reset_bundle() : solver_like();
      clean_history[cycle_now] = clean_now;
      if (cycle_now >= DELAY_CYCLES + 2) clean_history.delete(cycle_now - DELAY_CYCLES - 2);
      primary_now = clean_now;
      if (primary_fails_at >= 0 && cycle_now >= primary_fails_at) begin
        primary_now = failed_bundle(clean_now);
      end
      shadow_now = shadow_running(cycle_now) ? shadow_of(clean_history[cycle_now-DELAY_CYCLES]) :
          reset_bundle();
      if (shadow_fails_at >= 0 && cycle_now >= shadow_fails_at) begin
        shadow_now = failed_bundle(shadow_now);
      end
      stream_log[cycle_now] = {in_valid, in_data, out_credit};
    end
    primary_drive = primary_now;
    shadow_drive  = shadow_now;
  endfunction

  // Neither side fetches in the compare cycles from .. from + count - 1; a
  // window must be set at least D cycles before it opens.
  function automatic void no_fetch_window(int unsigned from, int unsigned count);
    if (from < cycle_now + DELAY_CYCLES + 1) begin
      checks.report_error($sformatf("no-fetch window at %0d set too late", from));
    end
    for (int unsigned cycle = from; cycle < from + count; cycle++) no_fetch_at[cycle] = 1'b1;
  endfunction

  // Re-drives the system side of the current cycle.
  function automatic void log_stream();
    if (!in_reset) stream_log[cycle_now] = {in_valid, in_data, out_credit};
  endfunction

  // A new primary credit within the current cycle, as a healthy primary
  // would drive it: the shadow repeats it D cycles later.
  function automatic void set_primary_credit_now(logic credit);
    primary_drive[LSM_IN_CREDIT_BIT] = credit;
    if (!in_reset) begin
      clean_history[cycle_now][LSM_IN_CREDIT_BIT] = credit;
      if (DELAY_CYCLES == 0 && cycle_now != 0) shadow_drive[LSM_IN_CREDIT_BIT] = credit;
    end
  endfunction

  // A difference in the current cycle on one side: an XOR on what the
  // comparator sees. The other solver, and the shadow's later copy, keep the
  // clean values.
  function automatic void flip_now(bit primary_side, lsm_obs_t mask);
    if (primary_side) primary_drive ^= mask;
    else shadow_drive ^= mask;
    flips_applied++;
  endfunction

  task automatic settle();
    #(SETTLE);
  endtask

  task automatic next_cycle();
    u_harness.wait_drive_point();
    if (!in_reset) cycle_now++;
    drive_cycle();
  endtask

  task automatic run_cycles(int unsigned count);
    repeat (count) next_cycle();
  endtask

  // Runs until the given cycle of the segment is being driven.
  task automatic run_until(int unsigned cycle);
    while (in_reset || cycle_now < cycle) next_cycle();
  endtask

  // Asserts rst_ni now, asynchronously: the solvers' outputs take their
  // reset values at once.
  function automatic void assert_reset();
    u_harness.drive_reset(1'b0);
    in_reset = 1'b1;
    drive_cycle();
  endfunction

  // rst_ni falls at a random point, never on an edge or at the monitor's
  // mid-cycle sample: in the second half of the running cycle or in the
  // first half of the next one, after its drive.
  task automatic begin_reset();
    bit at_mid_cycle;
    at_mid_cycle = chance(50);
    if (at_mid_cycle) @(negedge clk);
    else next_cycle();
    u_harness.wait_reset_point(at_mid_cycle, 0);
    assert_reset();
  endtask

  // Releases rst_ni just after the next edge, as the integrator's reset
  // synchronizer does: that cycle is cycle 0.
  task automatic end_reset();
    u_harness.wait_drive_point();
    u_harness.drive_reset(1'b1);
    in_reset  = 1'b0;
    cycle_now = 0;
    clean_history.delete();
    stream_log.delete();
    no_fetch_at.delete();
    primary_fails_at = -1;
    shadow_fails_at = -1;
    gen_pc = '0;
    gen_out_data = '0;
    drive_cycle();
  endtask

  // rst_ni low at edges_low rising edges (1 or more), then released.
  task automatic apply_reset(int unsigned edges_low);
    if (!in_reset) begin_reset();
    repeat (edges_low - 1) next_cycle();
    end_reset();
  endtask

  task automatic new_segment();
    apply_reset($urandom_range(3, 1));
  endtask

  // ---------------------------------------------------------------------------
  // Expectations from the specification
  // ---------------------------------------------------------------------------

  // Runs past the expected trip and checks the trip cycle, fail_safe_o from
  // the next cycle and the cause.
  task automatic expect_trip(string what, int unsigned trip_at, lsm_cause_t trip_cause);
    run_until(trip_at + 2);
    u_harness.check_trip(what, trip_at, trip_cause);
  endtask

  // After a trip: no flit, no credit, fail_safe_o and the cause held.
  task automatic expect_isolated(string what, int unsigned cycles, lsm_cause_t trip_cause);
    lsm_data_t held;
    settle();
    held = out_data;
    repeat (cycles) begin
      settle();
      u_harness.expect_value({what, ": fail_safe_o"}, 64'(fail_safe), 64'(1'b1));
      u_harness.expect_cause({what, ": cause_o"}, cause, trip_cause);
      u_harness.expect_value({what, ": out_valid_o"}, 64'(out_valid), 64'(1'b0));
      u_harness.expect_value({what, ": in_credit_o"}, 64'(in_credit), 64'(1'b0));
      u_harness.expect_value({what, ": out_data_o held"}, 64'(out_data), 64'(held));
      u_harness.expect_value({what, ": selftest_done_o"}, 64'(selftest_done), 64'(1'b1));
      u_harness.expect_value({what, ": selftest_pass_o"}, 64'(selftest_pass), 64'(1'b0));
      next_cycle();
    end
  endtask

  // The bit a difference lands on must be one the comparison reads in that
  // cycle: a code-byte bit only while both sides fetch.
  function automatic bit compared_now(bit primary_side, int unsigned obs_bit);
    if (obs_bit < LSM_CODE_LSB) return 1'b1;
    // A primary bit meets the shadow's copy of the same cycle D later; a
    // shadow bit meets the primary's of D cycles before, which it repeats.
    return primary_side ? !primary_drive[LSM_PSEN_N_BIT] : !shadow_drive[LSM_PSEN_N_BIT];
  endfunction

  // Runs from cycle earliest until a cycle in which the bit is compared, and
  // flips it there; returns that cycle.
  task automatic flip_when_compared(bit primary_side, int unsigned obs_bit, int unsigned earliest,
                                    output int unsigned flip_cycle);
    run_until(earliest);
    while (!compared_now(primary_side, obs_bit)) next_cycle();
    flip_now(primary_side, u_harness.bit_mask(obs_bit));
    flip_cycle = cycle_now;
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // The reset column of the port tables, in reset and in cycle 0.
  function automatic void check_reset_outputs(string what, bit rst_low);
    u_harness.expect_value({what, ": in_credit_o"}, 64'(in_credit), 64'(1'b0));
    u_harness.expect_value({what, ": out_valid_o"}, 64'(out_valid), 64'(1'b0));
    u_harness.expect_value({what, ": out_data_o"}, 64'(out_data), 64'(8'h00));
    u_harness.expect_value({what, ": fail_safe_o"}, 64'(fail_safe), 64'(1'b0));
    u_harness.expect_cause({what, ": cause_o"}, cause, LSM_CAUSE_NONE);
    u_harness.expect_value({what, ": selftest_done_o"}, 64'(selftest_done), 64'(1'b0));
    u_harness.expect_value({what, ": selftest_pass_o"}, 64'(selftest_pass), 64'(1'b0));
    u_harness.expect_value({what, ": primary_rst_no"}, 64'(primary_rst_n), 64'(!rst_low));
    u_harness.expect_value({what, ": shadow_rst_no"}, 64'(shadow_rst_n),
                           64'(!rst_low && DELAY_CYCLES == 0));
    u_harness.expect_value({what, ": primary_in_valid_o"}, 64'(primary_in_valid), 64'(in_valid));
    u_harness.expect_value({what, ": primary_in_data_o"}, 64'(primary_in_data), 64'(in_data));
    u_harness.expect_value({what, ": primary_out_credit_o"}, 64'(primary_out_credit),
                           64'(out_credit));
    if (DELAY_CYCLES == 0) begin
      u_harness.expect_value({what, ": shadow_in_valid_o"}, 64'(shadow_in_valid), 64'(in_valid));
      u_harness.expect_value({what, ": shadow_in_data_o"}, 64'(shadow_in_data), 64'(in_data));
      u_harness.expect_value({what, ": shadow_out_credit_o"}, 64'(shadow_out_credit),
                             64'(out_credit));
    end else begin
      u_harness.expect_value({what, ": shadow_in_valid_o"}, 64'(shadow_in_valid), 64'(1'b0));
      u_harness.expect_value({what, ": shadow_in_data_o"}, 64'(shadow_in_data), 64'(8'h00));
      u_harness.expect_value({what, ": shadow_out_credit_o"}, 64'(shadow_out_credit), 64'(1'b0));
    end
  endfunction

  task automatic test_reset_values();
    u_harness.set_cycle_limit(3000);
    for (int unsigned round = 0; round < 6; round++) begin
      // Reset from a running comparator, every other time a tripped one: the
      // outputs clear at the fall of rst_ni, without a clock edge.
      if (round % 2 == 1) begin
        run_until(SETTLED_CYCLE);
        flip_now(1'b0, u_harness.bit_mask($urandom_range(LSM_PSEN_N_BIT, 0)));
      end
      run_cycles($urandom_range(20, 3));
      begin_reset();
      #(SETTLE);
      check_reset_outputs("at the fall of rst_ni", 1'b1);
      for (int unsigned edge_index = 0; edge_index < 3; edge_index++) begin
        next_cycle();
        settle();
        check_reset_outputs("in reset", 1'b1);
        // the feed-throughs are wires also in reset
        in_valid = !in_valid;
        in_data = ~in_data;
        out_credit = !out_credit;
        settle();
        check_reset_outputs("in reset, inputs changed", 1'b1);
      end
      end_reset();
      settle();
      check_reset_outputs("in cycle 0", 1'b0);
    end
    run_cycles($urandom_range(12, 2));
  endtask

  task automatic test_shadow_reset();
    u_harness.set_cycle_limit(4000);
    for (int unsigned edges_low = 1; edges_low <= DELAY_CYCLES + 2; edges_low++) begin
      for (int unsigned repeat_index = 0; repeat_index < 3; repeat_index++) begin
        int unsigned fall_cycle;
        apply_reset(edges_low);
        // high from the start of cycle D on
        fall_cycle = $urandom_range(DELAY_CYCLES + 3, 0);
        while (cycle_now < fall_cycle) begin
          settle();
          u_harness.expect_value($sformatf("shadow_rst_no in cycle %0d", cycle_now),
                                 64'(shadow_rst_n), 64'(shadow_running(cycle_now)));
          next_cycle();
        end
        settle();
        u_harness.expect_value($sformatf("shadow_rst_no in cycle %0d", cycle_now),
                               64'(shadow_rst_n), 64'(shadow_running(cycle_now)));
        // falls with rst_ni, without a clock
        begin_reset();
        #(SETTLE);
        u_harness.expect_value("shadow_rst_no at the fall of rst_ni", 64'(shadow_rst_n), 64'(1'b0));
        u_harness.expect_value("primary_rst_no at the fall of rst_ni", 64'(primary_rst_n),
                               64'(1'b0));
      end
    end
    apply_reset(1);
    run_cycles(DELAY_CYCLES + 2);
  endtask

  function automatic void check_feed_throughs(string what);
    u_harness.expect_value({what, ": primary_in_valid_o"}, 64'(primary_in_valid), 64'(in_valid));
    u_harness.expect_value({what, ": primary_in_data_o"}, 64'(primary_in_data), 64'(in_data));
    u_harness.expect_value({what, ": primary_out_credit_o"}, 64'(primary_out_credit),
                           64'(out_credit));
    u_harness.expect_value({what, ": primary_rst_no"}, 64'(primary_rst_n), 64'(rst_n));
    if (fail_safe === 1'b0) begin
      u_harness.expect_value({what, ": in_credit_o"}, 64'(in_credit),
                             64'(primary_drive[LSM_IN_CREDIT_BIT]));
    end
  endfunction

  task automatic test_pass_through();
    u_harness.set_cycle_limit(3000);
    for (int unsigned round = 0; round < 4; round++) begin
      new_segment();
      for (int unsigned index = 0; index < 200; index++) begin
        settle();
        check_feed_throughs("as driven");
        // a second value before mid-cycle: the feed-throughs follow at once
        in_valid = chance(50);
        in_data = random_byte();
        out_credit = chance(50);
        set_primary_credit_now(chance(50));
        log_stream();
        settle();
        check_feed_throughs("changed within the cycle");
        next_cycle();
      end
      // in fail-safe the credit gate holds in_credit_o low
      flip_now(1'b0, u_harness.bit_mask(LSM_FAIL_SAFE_BIT));
      run_cycles(2);
      credit_percent = 100;
      repeat (10) begin
        settle();
        u_harness.expect_value("in_credit_o in fail-safe", 64'(in_credit), 64'(1'b0));
        check_feed_throughs("in fail-safe");
        next_cycle();
      end
      credit_percent = 25;
    end
  endtask

  task automatic test_input_delay();
    u_harness.set_cycle_limit(4000);
    for (int unsigned round = 0; round < 8; round++) begin
      int unsigned edges_low;
      edges_low = $urandom_range(4, 1);
      // flits and credits in every reset cycle reach neither solver
      sys_valid_percent = 100;
      sys_credit_percent = 100;
      if (!in_reset) begin_reset();
      repeat (edges_low - 1) begin
        next_cycle();
        settle();
        u_harness.expect_value("primary_rst_no with a flit in reset", 64'(primary_rst_n),
                               64'(1'b0));
      end
      sys_valid_percent  = (round % 2 == 0) ? 50 : 90;
      sys_credit_percent = 30;
      end_reset();
      for (int unsigned index = 0; index < 120; index++) begin
        logic [LSM_STREAM_W-1:0] expected;
        settle();
        expected = shadow_running(cycle_now) ? stream_log[cycle_now-DELAY_CYCLES] : '0;
        u_harness.expect_value($sformatf("shadow stream in cycle %0d", cycle_now), 64'({
                               shadow_in_valid, shadow_in_data, shadow_out_credit}), 64'(expected));
        next_cycle();
      end
    end
  endtask

  task automatic test_release_latency();
    lsm_data_t last_released;
    bit released_any;
    u_harness.set_cycle_limit(6000);
    for (int unsigned round = 0; round < 3; round++) begin
      new_segment();
      released_any  = 1'b0;
      last_released = '0;
      for (int unsigned index = 0; index < 1200; index++) begin
        // back-to-back bursts, then sparse flits
        if (index % 100 == 0) flit_percent = (index % 200 == 0) ? 100 : $urandom_range(30, 5);
        settle();
        if (out_valid === 1'b1) begin
          released_any  = 1'b1;
          last_released = out_data;
        end else begin
          u_harness.expect_value("out_data_o between flits", 64'(out_data),
                                 64'(released_any ? last_released : 8'h00));
        end
        u_harness.expect_value("fail_safe_o on a clean pair", 64'(fail_safe), 64'(1'b0));
        next_cycle();
      end
    end
    checks.check_count++;
    if (u_harness.u_monitor.release_count == 0 || u_harness.u_monitor.latency_min != RELEASE_LATENCY ||
        u_harness.u_monitor.latency_max != RELEASE_LATENCY) begin
      checks.report_error($sformatf(
                          "release latency %0d..%0d over %0d flits, target %0d",
                          u_harness.u_monitor.latency_min,
                          u_harness.u_monitor.latency_max,
                          u_harness.u_monitor.release_count,
                          RELEASE_LATENCY
                          ));
    end
    checks.check_count++;
    if (u_harness.u_monitor.release_run_max < MIN_BURST) begin
      checks.report_error($sformatf(
                          "longest run of released flits %0d: bursts did not go one per clock",
                          u_harness.u_monitor.release_run_max
                          ));
    end
  endtask

  task automatic test_mismatch_each_bit();
    u_harness.set_cycle_limit(24000);
    flit_percent = 50;
    // every bit on both sides, twice, in different cycles
    for (int unsigned round = 0; round < 2 * 2; round++) begin
      bit primary_side;
      primary_side = round % 2 == 0;
      for (int unsigned obs_bit = 0; obs_bit < LSM_OBS_W; obs_bit++) begin
        int unsigned flip_cycle;
        int unsigned trip_at;
        lsm_cause_t trip_cause;
        string what;
        new_segment();
        what = $sformatf("%s %s", u_harness.side_name(primary_side), lsm_bit_name(obs_bit));
        flip_when_compared(primary_side, obs_bit, $urandom_range(DELAY_CYCLES + 30, DELAY_CYCLES + 1
                           ), flip_cycle);
        u_harness.latency_table(primary_side, obs_bit, flip_cycle, trip_at, trip_cause);
        expect_trip(what, trip_at, trip_cause);
        u_harness.measure_trip_latency(what, trip_cause, obs_bit, flip_cycle);
        // the flit compared in the trip cycle and every later one stay in
        expect_isolated(what, AFTER_TRIP_CYCLES, trip_cause);
      end
    end
    u_harness.print_group_latencies("mismatch_each_bit");
  endtask

  task automatic test_code_byte_masked();
    int unsigned masked_flips;
    lsm_data_t   code_mask;
    u_harness.set_cycle_limit(8000);
    masked_flips = 0;
    for (int unsigned round = 0; round < 4; round++) begin
      new_segment();
      // the power-on self-test first, on a pair that fetches
      psen_high_percent = 0;
      run_until(SETTLED_CYCLE);
      psen_high_percent = 50;
      for (int unsigned index = 0; index < 300; index++) begin
        next_cycle();
        // a store byte differs on a side that does not fetch: masked
        code_mask = random_byte() | 8'h01;
        if (shadow_drive[LSM_PSEN_N_BIT] && chance(40)) begin
          flip_now(1'b0, lsm_obs_t'(code_mask) << LSM_CODE_LSB);
          masked_flips++;
        end
        if (primary_drive[LSM_PSEN_N_BIT] && chance(40)) begin
          flip_now(1'b1, lsm_obs_t'(code_mask) << LSM_CODE_LSB);
          masked_flips++;
        end
      end
      run_cycles(DELAY_CYCLES + 1);
      checks.check_count++;
      if (u_harness.u_monitor.trip_seen || u_harness.u_monitor.fail_safe_seen) begin
        checks.report_error(
            $sformatf(
            "a masked code-byte difference tripped in cycle %0d", u_harness.u_monitor.trip_cycle));
      end
    end
    // A psen_n difference, with the code byte differing too, is a code-bus
    // mismatch on either side and in either direction.
    for (int side = 1; side >= 0; side--) begin
      for (int unsigned direction = 0; direction < 2; direction++) begin
        int unsigned trip_at;
        lsm_cause_t  trip_cause;
        new_segment();
        run_until($urandom_range(DELAY_CYCLES + 20, DELAY_CYCLES + 1));
        while ((side[0] ? primary_drive[LSM_PSEN_N_BIT] : shadow_drive[LSM_PSEN_N_BIT])
               != direction[0]) begin
          next_cycle();
        end
        flip_now(side[0], u_harness.bit_mask(LSM_PSEN_N_BIT) | (lsm_obs_t'(8'h80) << LSM_CODE_LSB));
        u_harness.latency_table(side[0], LSM_PSEN_N_BIT, cycle_now, trip_at, trip_cause);
        expect_trip($sformatf("%s psen_n from %0d", u_harness.side_name(side[0]), direction),
                    trip_at, trip_cause);
        u_harness.measure_group_latency("psen_n", LSM_GROUP_CODE_BUS);
      end
    end
    $display("code_byte_masked: %0d masked code-byte differences, no trip", masked_flips);
    u_harness.print_group_latencies("code_byte_masked");
  endtask

  task automatic test_fail_safe_sources();
    int unsigned trip_at;
    u_harness.set_cycle_limit(6000);
    for (int unsigned round = 0; round < 2; round++) begin
      // The primary fails safe as a solver does: PRI_FS in the cycle it rises.
      new_segment();
      run_until($urandom_range(DELAY_CYCLES + 30, 1));
      trip_at = cycle_now + 1;
      primary_fails_at = trip_at;
      expect_trip("primary fails safe", trip_at, LSM_CAUSE_PRI_FS);
      u_harness.measure_solver_latency("primary fails safe", trip_at);
      expect_isolated("primary fails safe", AFTER_TRIP_CYCLES, LSM_CAUSE_PRI_FS);

      // A one-cycle primary fail-safe, also at D = 0 where the fail-safe
      // group sees it in the same cycle.
      new_segment();
      run_until($urandom_range(DELAY_CYCLES + 30, 1));
      flip_now(1'b1, u_harness.bit_mask(LSM_FAIL_SAFE_BIT));
      trip_at = cycle_now;
      expect_trip("primary fail_safe pulse", trip_at, LSM_CAUSE_PRI_FS);
      u_harness.measure_solver_latency("primary fail_safe pulse", trip_at);

      // The shadow fails safe alone: its fail-safe, psen_n and credit change
      // together, and the fail-safe group names it.
      new_segment();
      run_until($urandom_range(DELAY_CYCLES + 30, DELAY_CYCLES + 1));
      trip_at = cycle_now + 1;
      shadow_fails_at = trip_at;
      expect_trip("shadow fails safe", trip_at, LSM_CAUSE_MM_FS);
      u_harness.measure_group_latency("shadow fails safe", LSM_GROUP_FAIL_SAFE);
      u_harness.measure_solver_latency("shadow fails safe", trip_at);

      // Only the shadow's fail_safe bit.
      new_segment();
      run_until($urandom_range(DELAY_CYCLES + 30, 1));
      flip_now(1'b0, u_harness.bit_mask(LSM_FAIL_SAFE_BIT));
      trip_at = cycle_now;
      expect_trip("shadow fail_safe bit", trip_at, LSM_CAUSE_MM_FS);

      // Both in one cycle: the primary's own source wins.
      new_segment();
      run_until($urandom_range(DELAY_CYCLES + 30, 1));
      flip_now(1'b1, u_harness.bit_mask(LSM_FAIL_SAFE_BIT));
      flip_now(1'b0, u_harness.bit_mask(LSM_FAIL_SAFE_BIT));
      trip_at = cycle_now;
      expect_trip("both fail_safe bits", trip_at, LSM_CAUSE_PRI_FS);

      // A common-cause fault: both solvers fail safe, the shadow D later.
      new_segment();
      run_until($urandom_range(DELAY_CYCLES + 30, 1));
      trip_at = cycle_now + 1;
      primary_fails_at = trip_at;
      shadow_fails_at = trip_at + DELAY_CYCLES;
      expect_trip("both solvers fail safe", trip_at, LSM_CAUSE_PRI_FS);
      expect_isolated("both solvers fail safe", DELAY_CYCLES + 3, LSM_CAUSE_PRI_FS);
    end
    $display(
        "fail_safe_sources: solver fail-safe to fail_safe_o at most %0d clocks over %0d trips (target %0d)",
        u_harness.solver_latency_max, u_harness.solver_latency_count, u_harness.MISMATCH_TARGET);
  endtask

  // One source of each kind in one chosen cycle; kind index: 0 PRI_FS, 1 to 4
  // the groups, 5 a lane under test that does not flag.
  task automatic test_cause_priority();
    u_harness.set_cycle_limit(12000);
    for (int unsigned combination = 1; combination < (1 << NUM_KINDS); combination++) begin
      int unsigned trip_at;
      int unsigned lane_index;
      int unsigned st_group;
      int unsigned st_lane;
      lsm_cause_t  expected;
      new_segment();
      // the self-test source needs a step: the power-on self-test's step of
      // the chosen group's first bit in the chosen lane
      st_group = $urandom_range(LSM_NUM_GROUPS - 1, 0);
      st_lane = $urandom_range(LSM_NUM_LANES - 1, 0);
      lane_index = lsm_step_index(st_lane, lsm_group_low_bit(st_group));
      trip_at = combination[KIND_ST] ? lane_index : $urandom_range(DELAY_CYCLES + 20, 0);
      run_until(trip_at);
      expected = LSM_CAUSE_NONE;
      if (combination[KIND_ST]) begin
        u_harness.force_lane(st_group, st_lane);
        expected = lsm_selftest_cause(st_group, st_lane);
      end
      for (int kind = NUM_KINDS - 2; kind >= 0; kind--) begin
        if (combination[kind]) begin
          if (kind == KIND_PRI_FS) begin
            flip_now(1'b1, u_harness.bit_mask(LSM_FAIL_SAFE_BIT));
            expected = LSM_CAUSE_PRI_FS;
          end else begin
            int unsigned group;
            int unsigned obs_bit;
            group = kind - 1;
            // a shadow difference shows in its own cycle
            case (group)
              LSM_GROUP_FAIL_SAFE: obs_bit = LSM_FAIL_SAFE_BIT;
              LSM_GROUP_CODE_BUS: obs_bit = $urandom_range(LSM_PSEN_N_BIT, LSM_ADDRESS_LSB);
              LSM_GROUP_IN_CREDIT: obs_bit = LSM_IN_CREDIT_BIT;
              default: obs_bit = $urandom_range(LSM_IN_CREDIT_BIT - 1, LSM_OUT_VALID_BIT);
            endcase
            flip_now(1'b0, u_harness.bit_mask(obs_bit));
            // at D = 0 the primary's fail_safe meets the shadow's flipped one
            if (!(group == LSM_GROUP_FAIL_SAFE && DELAY_CYCLES == 0 && combination[KIND_PRI_FS]))
              expected = lsm_mismatch_cause(group);
          end
        end
      end
      if (combination[KIND_PRI_FS]) expected = LSM_CAUSE_PRI_FS;
      next_cycle();
      if (combination[KIND_ST]) u_harness.release_lane(st_group, st_lane);
      expect_trip($sformatf("sources %b", combination[NUM_KINDS-1:0]), trip_at, expected);
    end
  endtask

  task automatic test_first_trip_wins();
    u_harness.set_cycle_limit(8000);
    for (int unsigned round = 0; round < 12; round++) begin
      int unsigned flip_cycle;
      int unsigned trip_at;
      int unsigned obs_bit;
      bit primary_side;
      lsm_cause_t trip_cause;
      lsm_data_t held;
      new_segment();
      primary_side = chance(50);
      obs_bit = $urandom_range(LSM_OBS_W - 1, 0);
      flip_when_compared(primary_side, obs_bit, $urandom_range(DELAY_CYCLES + 25, SETTLED_CYCLE),
                         flip_cycle);
      u_harness.latency_table(primary_side, obs_bit, flip_cycle, trip_at, trip_cause);
      expect_trip("first trip", trip_at, trip_cause);
      settle();
      held = out_data;
      // every later source, of any priority, changes nothing visible
      flit_percent = 70;
      credit_percent = 70;
      request_percent = 30;
      for (int unsigned index = 0; index < 40; index++) begin
        if (chance(30)) flip_now(1'b1, u_harness.bit_mask($urandom_range(LSM_OBS_W - 1, 0)));
        if (chance(30)) flip_now(1'b0, u_harness.bit_mask($urandom_range(LSM_OBS_W - 1, 0)));
        if (chance(10)) flip_now(1'b1, u_harness.bit_mask(LSM_FAIL_SAFE_BIT));
        settle();
        u_harness.expect_value("fail_safe_o after the trip", 64'(fail_safe), 64'(1'b1));
        u_harness.expect_cause("cause_o after the trip", cause, trip_cause);
        u_harness.expect_value("out_valid_o after the trip", 64'(out_valid), 64'(1'b0));
        u_harness.expect_value("in_credit_o after the trip", 64'(in_credit), 64'(1'b0));
        u_harness.expect_value("out_data_o after the trip", 64'(out_data), 64'(held));
        next_cycle();
      end
      default_rates();
    end
    // a new trip after reset records its own cause
    new_segment();
    run_until(SETTLED_CYCLE);
    flip_now(1'b0, u_harness.bit_mask(LSM_IN_CREDIT_BIT));
    expect_trip("trip after reset", cycle_now, LSM_CAUSE_MM_IC);
  endtask

  // The step the sequencer holds in a cycle, as the observation nets show it.
  function automatic void check_step(string what, int unsigned cycle, int step,
                                     int unsigned wait_count);
    int unsigned lane;
    int unsigned obs_bit;
    lsm_obs_t mask;
    lsm_group_vec_t group_vec;
    lane = (step < 0) ? LSM_LANE_A : lsm_step_lane(step);
    obs_bit = (step < 0) ? 0 : lsm_step_bit(step);
    mask = (step < 0) ? '0 : u_harness.bit_mask(obs_bit);
    group_vec = (step < 0) ? '0 : lsm_group_vec_t'(1) << lsm_group_of_bit(obs_bit);
    u_harness.expect_value($sformatf("%s: running in cycle %0d", what, cycle),
                           64'(u_harness.obs_running), 64'(step >= 0));
    u_harness.expect_value($sformatf("%s: lane B in cycle %0d", what, cycle),
                           64'(u_harness.obs_lane_b), 64'(lane == LSM_LANE_B));
    u_harness.expect_value($sformatf("%s: bit_q in cycle %0d", what, cycle),
                           64'(u_harness.obs_bit_q), 64'(obs_bit));
    u_harness.expect_value($sformatf("%s: wait_q in cycle %0d", what, cycle),
                           64'(u_harness.obs_wait_q), 64'(wait_count));
    u_harness.expect_value($sformatf("%s: step_bit in cycle %0d", what, cycle),
                           64'(u_harness.obs_step_bit), 64'(obs_bit));
    u_harness.expect_value($sformatf("%s: inject_mask_a in cycle %0d", what, cycle),
                           64'(u_harness.obs_inject_mask_a), 64'(lane == LSM_LANE_A ? mask : '0));
    u_harness.expect_value($sformatf("%s: inject_mask_b in cycle %0d", what, cycle),
                           64'(u_harness.obs_inject_mask_b), 64'(lane == LSM_LANE_B ? mask : '0));
    u_harness.expect_value($sformatf("%s: inject_a in cycle %0d", what, cycle),
                           64'(u_harness.obs_inject_a), 64'(lane == LSM_LANE_A ? group_vec : '0));
    u_harness.expect_value($sformatf("%s: inject_b in cycle %0d", what, cycle),
                           64'(u_harness.obs_inject_b), 64'(lane == LSM_LANE_B ? group_vec : '0));
    u_harness.expect_value($sformatf("%s: selftest_bit_o in cycle %0d", what, cycle),
                           64'(selftest_bit), 64'(LSM_BIT_NONE));
  endfunction

  // The power-on steps of the specification's diagram, cycle by cycle, on a
  // pair that fetches from cycle D + 1: step s in cycle s, done and pass from
  // cycle 70.
  task automatic check_power_on_steps(string what);
    for (int unsigned cycle = 0; cycle <= POWER_ON_DONE_CYCLE; cycle++) begin
      run_until(cycle);
      settle();
      check_step(what, cycle, (cycle == POWER_ON_DONE_CYCLE) ? -1 : int'(cycle), 0);
      u_harness.expect_value($sformatf("%s: selftest_done_o in cycle %0d", what, cycle),
                             64'(selftest_done), 64'(cycle == POWER_ON_DONE_CYCLE));
      u_harness.expect_value($sformatf("%s: selftest_pass_o in cycle %0d", what, cycle),
                             64'(selftest_pass), 64'(cycle == POWER_ON_DONE_CYCLE));
      u_harness.expect_value($sformatf("%s: fail_safe_o in cycle %0d", what, cycle), 64'(fail_safe),
                             64'(1'b0));
    end
  endtask

  task automatic test_selftest_reset();
    int unsigned released_in_steps;
    u_harness.set_cycle_limit(8000);
    released_in_steps = 0;
    flit_percent = 70;
    for (int unsigned round = 0; round < 10; round++) begin
      new_segment();
      // requests during the power-on self-test change nothing
      request_percent = (round % 2 == 1) ? 50 : 0;
      for (int unsigned cycle = 0; cycle <= POWER_ON_DONE_CYCLE; cycle++) begin
        run_until(cycle);
        settle();
        if (cycle != 0 && out_valid === 1'b1) released_in_steps++;
      end
      request_percent = 0;
      apply_reset(1);
      check_power_on_steps($sformatf("power-on self-test %0d", round));
      run_cycles(DELAY_CYCLES + 4);
    end
    checks.check_count++;
    if (u_harness.u_monitor.pass_rise_count != 1 ||
        u_harness.u_monitor.pass_rise_cycle != POWER_ON_DONE_CYCLE ||
        u_harness.u_monitor.pass_length != u_harness.SELFTEST_LENGTH) begin
      checks.report_error($sformatf(
                          "selftest_pass_o rose %0d times, last in cycle %0d after %0d clocks",
                          u_harness.u_monitor.pass_rise_count,
                          u_harness.u_monitor.pass_rise_cycle,
                          u_harness.u_monitor.pass_length
                          ));
    end
    $display(
        "selftest_reset: power-on self-test %0d clocks, done and pass in cycle %0d (target %0d); %0d flits released during power-on steps",
        u_harness.u_monitor.pass_length, u_harness.u_monitor.pass_rise_cycle,
        u_harness.SELFTEST_LENGTH, released_in_steps);
    if (released_in_steps == 0)
      checks.report_error("no flit released during the power-on self-test");
  endtask

  // A request taken in cycle r on a pair that fetches: steps in r + 1 ..
  // r + 70, done and pass high again from r + 71. A request in ignored_at,
  // one of the steps, changes nothing.
  task automatic expect_requested_run(string what, int unsigned taken_at, int unsigned ignored_at);
    for (int unsigned cycle = taken_at + 1; cycle <= taken_at + 1 + STEP_COUNT; cycle++) begin
      int step;
      step = (cycle == taken_at + 1 + STEP_COUNT) ? -1 : int'(cycle - taken_at - 1);
      run_until(cycle);
      if (cycle == ignored_at) selftest_req = 1'b1;
      settle();
      check_step(what, cycle, step, 0);
      u_harness.expect_value($sformatf("%s: selftest_done_o in cycle %0d", what, cycle),
                             64'(selftest_done), 64'(step < 0));
      u_harness.expect_value($sformatf("%s: selftest_pass_o in cycle %0d", what, cycle),
                             64'(selftest_pass), 64'(step < 0));
    end
  endtask

  task automatic expect_idle_failed(string what);
    settle();
    u_harness.expect_selftest_idle(what);
  endtask

  task automatic test_selftest_request();
    int unsigned taken_at;
    u_harness.set_cycle_limit(12000);
    flit_percent = 60;
    for (int unsigned round = 0; round < 4; round++) begin
      new_segment();
      // a pulse while idle is taken; one during the steps is ignored
      run_until($urandom_range(SETTLED_CYCLE + 20, SETTLED_CYCLE));
      selftest_req = 1'b1;
      taken_at = cycle_now;
      expect_requested_run("pulse request", taken_at, taken_at + 1 + $urandom_range(
                           STEP_COUNT - 1, 0));
      // a held request runs self-tests back to back, one idle cycle apart
      run_cycles($urandom_range(10, 1));
      request_level = 1'b1;
      selftest_req = 1'b1;
      taken_at = cycle_now;
      for (int unsigned run_index = 0; run_index < 3; run_index++) begin
        expect_requested_run("held request", taken_at, taken_at + 1);
        taken_at = taken_at + 1 + STEP_COUNT;
      end
      request_level = 1'b0;
      run_cycles(STEP_COUNT + 2);
      // a request in a trip cycle is not taken; psen_n is always compared
      flip_now(1'b0, u_harness.bit_mask(LSM_PSEN_N_BIT) | u_harness.bit_mask(
               $urandom_range(LSM_PSEN_N_BIT - 1, 0)));
      selftest_req = 1'b1;
      next_cycle();
      expect_idle_failed("request in the trip cycle");
      // nor in fail-safe
      request_level = 1'b1;
      repeat (4) begin
        next_cycle();
        expect_idle_failed("request in fail-safe");
      end
      request_level = 1'b0;
    end
    checks.check_count++;
    if (u_harness.u_monitor.pass_length_max != u_harness.SELFTEST_LENGTH) begin
      checks.report_error($sformatf(
                          "a requested self-test took %0d clocks, the specification's %0d",
                          u_harness.u_monitor.pass_length_max,
                          u_harness.SELFTEST_LENGTH
                          ));
    end
    $display("selftest_request: requested self-tests of %0d clocks (target %0d)",
             u_harness.u_monitor.pass_length_max, u_harness.SELFTEST_LENGTH);
  endtask

  // A lane fault from reset and again before a request with the traffic
  // running: the self-test trips in the step of step_cycle_offset (its cycle
  // in the power-on test, its offset after the request), with the cause and
  // the failing bit.
  typedef enum int {
    FAULT_BIT,
    FAULT_FETCH,
    FAULT_FLAG
  } fault_kind_e;

  task automatic apply_fault(fault_kind_e kind, int unsigned lane, int unsigned index);
    case (kind)
      FAULT_BIT: u_harness.force_bit(lane, index);
      FAULT_FETCH: u_harness.force_fetch(lane);
      default: u_harness.force_lane(index, lane);
    endcase
  endtask

  task automatic remove_fault(fault_kind_e kind, int unsigned lane, int unsigned index);
    case (kind)
      FAULT_BIT: u_harness.release_bit(lane, index);
      FAULT_FETCH: u_harness.release_fetch(lane);
      default: u_harness.release_lane(index, lane);
    endcase
  endtask

  task automatic expect_fault_found(string what, fault_kind_e kind, int unsigned lane,
                                    int unsigned index, int unsigned step, lsm_cause_t trip_cause,
                                    int unsigned failing_bit);
    int unsigned taken_at;
    // latent from reset: the power-on self-test trips in the step's cycle
    begin_reset();
    apply_fault(kind, lane, index);
    run_cycles($urandom_range(2, 0));
    end_reset();
    expect_trip({what, ", from reset"}, step, trip_cause);
    settle();
    u_harness.expect_selftest_failure({what, ", from reset"}, trip_cause, failing_bit);
    remove_fault(kind, lane, index);
    // latent after a passed power-on self-test: the requested one trips
    new_segment();
    run_until(SETTLED_CYCLE);
    apply_fault(kind, lane, index);
    run_cycles($urandom_range(20, 1));
    selftest_req = 1'b1;
    taken_at = cycle_now;
    expect_trip({what, ", requested"}, taken_at + 1 + step, trip_cause);
    settle();
    u_harness.expect_selftest_failure({what, ", requested"}, trip_cause, failing_bit);
    remove_fault(kind, lane, index);
  endtask

  // Every compared bit of every lane blind in turn (its XOR output held at
  // 0): the self-test names group, lane and bit.
  task automatic test_selftest_stuck_bit();
    u_harness.set_cycle_limit(60000);
    flit_percent = 60;
    for (int unsigned step = 0; step < STEP_COUNT; step++) begin
      int unsigned lane;
      int unsigned obs_bit;
      lane = lsm_step_lane(step);
      obs_bit = lsm_step_bit(step);
      expect_fault_found($sformatf("lane %s blind on %s", lsm_lane_name(lane), lsm_bit_name(obs_bit)
                         ), FAULT_BIT, lane, obs_bit, step, lsm_selftest_cause(
                         lsm_group_of_bit(obs_bit), lane), obs_bit);
    end
    $display("selftest_stuck_bit: %0d blind bits found, each in its step with its cause and bit",
             STEP_COUNT);
  endtask

  // Each code-bus lane's fetch qualifier held at "no fetch": the lane's
  // first code-byte step trips in its first fetch cycle.
  task automatic test_selftest_stuck_qualifier();
    u_harness.set_cycle_limit(12000);
    for (int unsigned round = 0; round < 2; round++) begin
      for (int unsigned lane = 0; lane < LSM_NUM_LANES; lane++) begin
        expect_fault_found($sformatf("lane %s fetch qualifier stuck", lsm_lane_name(lane)),
                           FAULT_FETCH, lane, 0, lsm_step_index(lane, LSM_CODE_LSB),
                           lsm_selftest_cause(LSM_GROUP_CODE_BUS, lane), LSM_CODE_LSB);
      end
    end
  endtask

  // Each of the eight flag nets held at 0: the lane's first step in the
  // group trips.
  task automatic test_selftest_stuck_lane();
    u_harness.set_cycle_limit(12000);
    for (int unsigned group = 0; group < LSM_NUM_GROUPS; group++) begin
      for (int unsigned lane = 0; lane < LSM_NUM_LANES; lane++) begin
        expect_fault_found($sformatf("%s lane %s blind", lsm_group_name(group), lsm_lane_name(lane)
                           ), FAULT_FLAG, lane, group, lsm_step_index(lane, lsm_group_low_bit(group)
                           ), lsm_selftest_cause(group, lane), lsm_group_low_bit(group));
      end
    end
  endtask

  // Fetch waits in the code-byte steps of a requested self-test: a step
  // without a fetch on either side waits, up to the bound; a step checked in
  // its last allowed cycle passes, one cycle more trips ST_NF_<lane>.
  task automatic test_selftest_fetch_wait();
    int unsigned taken_at;
    int unsigned step;
    int unsigned start;
    int unsigned waits;
    u_harness.set_cycle_limit(40000);
    flit_percent = 50;
    for (int unsigned round = 0; round < 8; round++) begin
      int unsigned lane;
      lane = round % LSM_NUM_LANES;
      // one code-byte step waits 1 to 15 cycles: passes, later by the wait
      new_segment();
      run_until(SETTLED_CYCLE);
      step = lsm_step_index(lane, LSM_CODE_LSB + $urandom_range(LSM_DATA_W - 1, 0));
      waits = (round < 2) ? FETCH_WAIT - 1 : $urandom_range(FETCH_WAIT - 1, 1);
      selftest_req = 1'b1;
      taken_at = cycle_now;
      start = taken_at + 1 + step;
      no_fetch_window(start, waits);
      for (int unsigned cycle = start; cycle <= start + waits; cycle++) begin
        run_until(cycle);
        settle();
        check_step("fetch wait", cycle, int'(step), cycle - start);
        u_harness.expect_value("selftest_check in the wait", 64'(u_harness.obs_check),
                               64'(cycle == start + waits));
      end
      run_until(taken_at + 1 + STEP_COUNT + waits + 1);
      checks.check_count++;
      if (u_harness.u_monitor.trip_seen || selftest_pass !== 1'b1 ||
          u_harness.u_monitor.pass_rise_cycle != taken_at + 1 + STEP_COUNT + waits ||
          u_harness.u_monitor.pass_length != STEP_COUNT + waits) begin
        checks.report_error($sformatf(
                            "step %0d waited %0d cycles: pass in cycle %0d after %0d clocks, expected %0d after %0d",
                            step,
                            waits,
                            u_harness.u_monitor.pass_rise_cycle,
                            u_harness.u_monitor.pass_length,
                            taken_at + 1 + STEP_COUNT + waits,
                            STEP_COUNT + waits
                            ));
      end
      // the bound runs out: the 16th cycle without a fetch trips
      new_segment();
      run_until(SETTLED_CYCLE);
      step = lsm_step_index(lane, LSM_CODE_LSB + $urandom_range(LSM_DATA_W - 1, 0));
      selftest_req = 1'b1;
      taken_at = cycle_now;
      start = taken_at + 1 + step;
      no_fetch_window(start, FETCH_WAIT + $urandom_range(4, 0));
      run_until(start + FETCH_WAIT - 1);
      settle();
      u_harness.expect_value("fetch_timeout in the 16th cycle", 64'(u_harness.obs_fetch_timeout),
                             64'(1'b1));
      expect_trip($sformatf("lane %s step %0d without a fetch", lsm_lane_name(lane), step),
                  start + FETCH_WAIT - 1, lsm_no_fetch_cause(lane));
      settle();
      u_harness.expect_selftest_failure("fetch bound", lsm_no_fetch_cause(lane), lsm_step_bit(step
                                        ));
    end
    // every code-byte step checked in the last cycle of its bound: the
    // longest passing self-test
    new_segment();
    run_until(SETTLED_CYCLE);
    selftest_req = 1'b1;
    taken_at = cycle_now;
    start = taken_at + 1;
    for (int unsigned index = 0; index < STEP_COUNT; index++) begin
      if (lsm_is_code_bit(lsm_step_bit(index))) begin
        no_fetch_window(start, FETCH_WAIT - 1);
        start += FETCH_WAIT;
      end else begin
        start++;
      end
    end
    run_until(start + 1);
    checks.check_count++;
    if (u_harness.u_monitor.trip_seen || u_harness.u_monitor.pass_rise_cycle != start ||
        u_harness.u_monitor.pass_length != u_harness.SELFTEST_LENGTH_MAX) begin
      checks.report_error($sformatf(
                          "longest self-test: pass in cycle %0d after %0d clocks, expected %0d after %0d",
                          u_harness.u_monitor.pass_rise_cycle,
                          u_harness.u_monitor.pass_length,
                          start,
                          u_harness.SELFTEST_LENGTH_MAX
                          ));
    end
    $display("selftest_fetch_wait: longest passing self-test %0d clocks (specification %0d)",
             u_harness.u_monitor.pass_length, u_harness.SELFTEST_LENGTH_MAX);
  endtask

  // A real difference in every step (on the step's bit, on another bit of
  // its group and in another group, either side) trips in its own cycle with
  // the mismatch's cause, as without the self-test.
  task automatic test_selftest_real_mismatch();
    u_harness.set_cycle_limit(120000);
    for (int unsigned step = 0; step < STEP_COUNT; step++) begin
      for (int unsigned variant = 0; variant < 3; variant++) begin
        for (int side = 1; side >= 0; side--) begin
          int unsigned obs_bit;
          int unsigned taken_at;
          int unsigned step_cycle;
          int unsigned flip_cycle;
          int unsigned trip_at;
          lsm_cause_t trip_cause;
          string what;
          if (!u_harness.step_case_bit(lsm_step_bit(step), variant, obs_bit)) continue;
          what =
              u_harness.step_case_name(lsm_step_lane(step), lsm_step_bit(step), side[0], obs_bit);
          new_segment();
          taken_at =
              $urandom_range(SETTLED_CYCLE + DELAY_CYCLES + 10, SETTLED_CYCLE + DELAY_CYCLES);
          step_cycle = taken_at + 1 + step;
          flip_cycle = u_harness.step_flip_cycle(side[0], obs_bit, step_cycle);
          while (cycle_now < taken_at || cycle_now < flip_cycle) begin
            if (cycle_now == taken_at) selftest_req = 1'b1;
            if (cycle_now == flip_cycle) flip_now(side[0], u_harness.bit_mask(obs_bit));
            next_cycle();
          end
          if (cycle_now == taken_at) selftest_req = 1'b1;
          if (cycle_now == flip_cycle) flip_now(side[0], u_harness.bit_mask(obs_bit));
          u_harness.latency_table(side[0], obs_bit, flip_cycle, trip_at, trip_cause);
          expect_trip(what, trip_at, trip_cause);
          expect_idle_failed(what);
          u_harness.expect_value({what, ": selftest_bit_o"}, 64'(selftest_bit), 64'(LSM_BIT_NONE));
        end
      end
    end
  endtask

  task automatic test_selftest_abort();
    u_harness.set_cycle_limit(12000);
    for (int unsigned kind = 0; kind < NUM_KINDS; kind++) begin
      for (int unsigned requested = 0; requested < 2; requested++) begin
        int unsigned step_index;
        int unsigned taken_at;
        int unsigned step_cycle;
        int unsigned lane;
        int unsigned obs_bit;
        new_segment();
        step_index = $urandom_range(STEP_COUNT - 1, 0);
        lane = lsm_step_lane(step_index);
        obs_bit = lsm_step_bit(step_index);
        if (requested != 0) begin
          run_until($urandom_range(SETTLED_CYCLE + 10, SETTLED_CYCLE));
          selftest_req = 1'b1;
          taken_at = cycle_now;
          step_cycle = taken_at + 1 + step_index;
        end else begin
          step_cycle = step_index;
        end
        run_until(step_cycle);
        case (kind)
          KIND_PRI_FS: flip_now(1'b1, u_harness.bit_mask(LSM_FAIL_SAFE_BIT));
          KIND_ST: u_harness.force_bit(lane, obs_bit);
          default: flip_now(1'b0, u_harness.bit_mask(lsm_group_low_bit(kind - 1)));
        endcase
        next_cycle();
        if (kind == KIND_ST) u_harness.release_bit(lane, obs_bit);
        for (int unsigned index = 0; index < 2 * STEPS_PER_LANE; index++) begin
          expect_idle_failed($sformatf(
                             "kind %0d in step %0d, cycle %0d", kind, step_index, cycle_now));
          checks.check_count++;
          if (!u_harness.u_monitor.trip_seen || u_harness.u_monitor.trip_cycle != step_cycle) begin
            checks.report_error($sformatf(
                                "kind %0d: trip in cycle %0d, expected %0d",
                                kind,
                                u_harness.u_monitor.trip_cycle,
                                step_cycle
                                ));
          end
          next_cycle();
        end
      end
    end
  endtask

  task automatic test_reset_in_operation();
    int unsigned kinds_seen[4];
    u_harness.set_cycle_limit(12000);
    foreach (kinds_seen[kind]) kinds_seen[kind] = 0;
    for (int unsigned round = 0; round < 24; round++) begin
      int unsigned kind;
      kind = round % 4;
      flit_percent = 80;
      psen_high_percent = 0;
      new_segment();
      check_power_on_steps($sformatf("after reset %0d", round));
      case (kind)
        0: begin
          // mid-flit, with flits in the delay line
          run_cycles($urandom_range(30, 1));
          while (primary_drive[LSM_OUT_VALID_BIT] !== 1'b1) next_cycle();
          kinds_seen[kind]++;
        end
        1: begin
          // mid-self-test, requested
          selftest_req = 1'b1;
          run_cycles($urandom_range(STEP_COUNT, 1));
          if (u_harness.u_monitor.model.running()) kinds_seen[kind]++;
        end
        2: begin
          // in fail-safe after a difference
          flip_now(chance(50), u_harness.bit_mask($urandom_range(LSM_CODE_LSB - 1, 0)));
          run_cycles(DELAY_CYCLES + $urandom_range(5, 2));
          if (fail_safe === 1'b1) kinds_seen[kind]++;
        end
        default: begin
          // in the middle of the power-on self-test
          apply_reset(1);
          run_until($urandom_range(STEP_COUNT - 1, 0));
          if (u_harness.u_monitor.model.running()) kinds_seen[kind]++;
        end
      endcase
      apply_reset($urandom_range(4, 1));
      check_power_on_steps($sformatf("after reset %0d", round));
    end
    $display(
        "reset_in_operation: resets with flits in flight %0d, mid-self-test %0d, in fail-safe %0d, in power-on steps %0d",
        kinds_seen[0], kinds_seen[1], kinds_seen[2], kinds_seen[3]);
    foreach (kinds_seen[kind]) begin
      if (kinds_seen[kind] == 0)
        checks.report_error($sformatf("reset kind %0d never reached", kind));
    end
  endtask

  task automatic test_random();
    int unsigned trips_by_cause[16];
    int unsigned resets;
    int unsigned forced_steps;
    u_harness.set_cycle_limit(60000);
    foreach (trips_by_cause[index]) trips_by_cause[index] = 0;
    resets = 0;
    forced_steps = 0;
    new_segment();
    for (int unsigned phase = 0; phase < 32; phase++) begin
      int unsigned flip_rate;
      int unsigned reset_rate;
      int unsigned force_rate;
      flit_percent = $urandom_range(100, 0);
      credit_percent = $urandom_range(60, 0);
      psen_high_percent = $urandom_range(40, 0);
      jump_percent = $urandom_range(50, 0);
      sys_valid_percent = $urandom_range(100, 0);
      sys_credit_percent = $urandom_range(100, 0);
      request_percent = (phase % 3 == 0) ? 0 : $urandom_range(30, 1);
      // differences and resets in tenths of a percent per cycle
      flip_rate = (phase % 4 == 0) ? 0 : $urandom_range(20, 1);
      reset_rate = $urandom_range(15, 2);
      force_rate = (phase % 2 == 0) ? 0 : 30;
      for (int unsigned index = 0; index < 1500; index++) begin
        bit forced;
        int unsigned forced_bit;
        int unsigned forced_lane;
        next_cycle();
        forced = 1'b0;
        forced_bit = 0;
        forced_lane = 0;
        if ($urandom_range(999, 0) < flip_rate) begin
          flip_now(chance(50), u_harness.bit_mask($urandom_range(LSM_OBS_W - 1, 0)));
        end
        if ($urandom_range(999, 0) < flip_rate / 4)
          flip_now(1'b1, u_harness.bit_mask(LSM_FAIL_SAFE_BIT));
        // a blind lane only in its own step, where the twin keeps comparing:
        // the step's XOR, or every other time the lane's flag net
        if (u_harness.u_monitor.model.running() && $urandom_range(999, 0) < force_rate) begin
          forced = 1'b1;
          forced_lane = u_harness.u_monitor.model.step_lane();
          forced_bit = u_harness.u_monitor.model.step_bit();
          if (forced_steps % 2 == 0) u_harness.force_bit(forced_lane, forced_bit);
          else u_harness.force_lane(lsm_group_of_bit(forced_bit), forced_lane);
          forced_steps++;
        end
        if (forced) begin
          next_cycle();
          if (forced_steps % 2 == 1) u_harness.release_bit(forced_lane, forced_bit);
          else u_harness.release_lane(lsm_group_of_bit(forced_bit), forced_lane);
        end
        if (fail_safe === 1'b1 && $urandom_range(999, 0) < 5 * reset_rate) begin
          trips_by_cause[cause]++;
          apply_reset($urandom_range(3, 1));
          resets++;
        end else if ($urandom_range(999, 0) < reset_rate) begin
          apply_reset($urandom_range(3, 1));
          resets++;
        end
      end
    end
    $display("random: %0d resets, %0d blind steps, %0d differences, %0d flits released", resets,
             forced_steps, flips_applied, u_harness.u_monitor.release_count);
    for (int unsigned index = 1; index <= 15; index++) begin
      if (trips_by_cause[index] != 0) begin
        $display("random: %0d trips with cause %s", trips_by_cause[index], lsm_cause_name(
                 lsm_cause_t'(index)));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------

  initial begin
    string test_name;
    int unsigned seed;
    u_harness.start_bench("tb_glint_lockstep", "random", checks, seed, test_name);
    default_rates();
    in_reset = 1'b1;
    cycle_now = 0;
    primary_fails_at = -1;
    shadow_fails_at = -1;
    gen_pc = '0;
    gen_out_data = '0;
    flips_applied = 0;
    $display("tb_glint_lockstep: TEST=%s SEED=%0d DELAY_CYCLES=%0d", test_name, seed, DELAY_CYCLES);
    // rst_ni starts high and falls before the first edge, so that the first
    // reset is a real asserting edge whatever the flops' random start.
    u_harness.drive_reset(1'b1);
    drive_cycle();
    #(FIRST_RESET_AT);
    assert_reset();
    repeat ($urandom_range(2, 0)) next_cycle();
    end_reset();
    case (test_name)
      "reset_values": test_reset_values();
      "shadow_reset": test_shadow_reset();
      "pass_through": test_pass_through();
      "input_delay": test_input_delay();
      "release_latency": test_release_latency();
      "mismatch_each_bit": test_mismatch_each_bit();
      "code_byte_masked": test_code_byte_masked();
      "fail_safe_sources": test_fail_safe_sources();
      "cause_priority": test_cause_priority();
      "first_trip_wins": test_first_trip_wins();
      "selftest_reset": test_selftest_reset();
      "selftest_request": test_selftest_request();
      "selftest_stuck_lane": test_selftest_stuck_lane();
      "selftest_stuck_bit": test_selftest_stuck_bit();
      "selftest_stuck_qualifier": test_selftest_stuck_qualifier();
      "selftest_fetch_wait": test_selftest_fetch_wait();
      "selftest_real_mismatch": test_selftest_real_mismatch();
      "selftest_abort": test_selftest_abort();
      "reset_in_operation": test_reset_in_operation();
      "random": test_random();
      default: checks.report_error($sformatf("unknown test %s", test_name));
    endcase
    run_cycles(2);
    u_harness.finish_bench(RELEASE_LATENCY);
  end

endmodule
