// glint_lockstep_harness: glint_lockstep with its clock and reset, its monitor
// and the specification's observation nets, and the checks and helpers that
// both of its benches use. A bench drives the system inputs, the request and
// the two bundles the comparator sees, and reaches the rest through it.
module glint_lockstep_harness
  import glint_bench_pkg::*;
  import glint_lockstep_model_pkg::*;
#(
    parameter int unsigned DELAY_CYCLES = 2
) (
    // Low from before time 0: no process that waits on the clock sees an edge
    // at time 0, whatever order the processes start in.
    output logic       clk_o = 1'b0,
    // The comparator's and the bench's reset, driven by drive_reset. The
    // flops reset asynchronously on it and the concurrent checks are disabled
    // by it on the clock, so the net is used both ways.
    output logic       rst_no,
    input  logic       in_valid_i,
    input  lsm_data_t  in_data_i,
    output logic       in_credit_o,
    output logic       out_valid_o,
    output lsm_data_t  out_data_o,
    input  logic       out_credit_i,
    output logic       fail_safe_o,
    output lsm_cause_t cause_o,
    input  logic       selftest_req_i,
    output logic       selftest_done_o,
    output logic       selftest_pass_o,
    output lsm_bit_t   selftest_bit_o,
    output logic       primary_rst_no,
    output logic       primary_in_valid_o,
    output lsm_data_t  primary_in_data_o,
    output logic       primary_out_credit_o,
    // The primary's outputs and code byte as the comparator sees them.
    input  lsm_obs_t   primary_bundle_i,
    output logic       shadow_rst_no,
    output logic       shadow_in_valid_o,
    output lsm_data_t  shadow_in_data_o,
    output logic       shadow_out_credit_o,
    input  lsm_obs_t   shadow_bundle_i
);

  localparam int unsigned CLK_HALF = 5;
  // The benches drive this long after a rising edge.
  localparam int unsigned DRIVE_DELAY = 1;
  localparam int unsigned MAX_ERRORS = 20;
  // Default cycle watchdog; each test sets its own limit first.
  localparam int unsigned DEFAULT_CYCLE_LIMIT = 2000;
  // The specification's mismatch-to-fail_safe_o target, and the clocks the
  // design takes.
  localparam int unsigned MISMATCH_TARGET = 2;
  localparam int unsigned MISMATCH_DESIGN_POINT = 1;

  // ---------------------------------------------------------------------------
  // Clock, comparator and monitor
  // ---------------------------------------------------------------------------

  initial begin
    forever #(CLK_HALF) clk_o = ~clk_o;
  end

  glint_lockstep #(
      .DELAY_CYCLES(DELAY_CYCLES)
  ) u_dut (
      .clk_i               (clk_o),
      .rst_ni              (rst_no),
      .in_valid_i          (in_valid_i),
      .in_data_i           (in_data_i),
      .in_credit_o         (in_credit_o),
      .out_valid_o         (out_valid_o),
      .out_data_o          (out_data_o),
      .out_credit_i        (out_credit_i),
      .fail_safe_o         (fail_safe_o),
      .cause_o             (cause_o),
      .selftest_req_i      (selftest_req_i),
      .selftest_done_o     (selftest_done_o),
      .selftest_pass_o     (selftest_pass_o),
      .selftest_bit_o      (selftest_bit_o),
      .primary_rst_no      (primary_rst_no),
      .primary_in_valid_o  (primary_in_valid_o),
      .primary_in_data_o   (primary_in_data_o),
      .primary_out_credit_o(primary_out_credit_o),
      .primary_in_credit_i (primary_bundle_i[LSM_IN_CREDIT_BIT]),
      .primary_out_valid_i (primary_bundle_i[LSM_OUT_VALID_BIT]),
      .primary_out_data_i  (primary_bundle_i[LSM_OUT_DATA_LSB+:LSM_DATA_W]),
      .primary_fail_safe_i (primary_bundle_i[LSM_FAIL_SAFE_BIT]),
      .primary_address_i   (primary_bundle_i[LSM_ADDRESS_LSB+:LSM_ADDRESS_W]),
      .primary_psen_n_i    (primary_bundle_i[LSM_PSEN_N_BIT]),
      .primary_code_i      (primary_bundle_i[LSM_CODE_LSB+:LSM_DATA_W]),
      .shadow_rst_no       (shadow_rst_no),
      .shadow_in_valid_o   (shadow_in_valid_o),
      .shadow_in_data_o    (shadow_in_data_o),
      .shadow_out_credit_o (shadow_out_credit_o),
      .shadow_in_credit_i  (shadow_bundle_i[LSM_IN_CREDIT_BIT]),
      .shadow_out_valid_i  (shadow_bundle_i[LSM_OUT_VALID_BIT]),
      .shadow_out_data_i   (shadow_bundle_i[LSM_OUT_DATA_LSB+:LSM_DATA_W]),
      .shadow_fail_safe_i  (shadow_bundle_i[LSM_FAIL_SAFE_BIT]),
      .shadow_address_i    (shadow_bundle_i[LSM_ADDRESS_LSB+:LSM_ADDRESS_W]),
      .shadow_psen_n_i     (shadow_bundle_i[LSM_PSEN_N_BIT]),
      .shadow_code_i       (shadow_bundle_i[LSM_CODE_LSB+:LSM_DATA_W])
  );

  // The comparator's observation nets (its specification, "Observation
  // points").
  lsm_obs_t       obs_primary_obs;
  lsm_obs_t       obs_shadow_obs;
  lsm_obs_t       obs_primary_delayed;
  lsm_group_vec_t obs_inject_a;
  lsm_group_vec_t obs_inject_b;
  lsm_obs_t       obs_inject_mask_a;
  lsm_obs_t       obs_inject_mask_b;
  lsm_group_vec_t obs_flag_a;
  lsm_group_vec_t obs_flag_b;
  logic           obs_trip;
  logic           obs_check;
  logic           obs_fetch_timeout;
  lsm_bit_t       obs_step_bit;
  lsm_group_vec_t obs_mismatch;
  lsm_group_vec_t obs_selftest_fail;
  // The sequencer's flops; the state and the lane by their enum names, whose
  // values the specification leaves to the package.
  logic           obs_running;
  logic           obs_lane_b;
  lsm_bit_t       obs_bit_q;
  lsm_wait_t      obs_wait_q;

  assign obs_primary_obs     = u_dut.primary_obs;
  assign obs_shadow_obs      = u_dut.shadow_obs;
  assign obs_primary_delayed = u_dut.primary_delayed;
  assign obs_inject_a        = u_dut.inject_a;
  assign obs_inject_b        = u_dut.inject_b;
  assign obs_inject_mask_a   = u_dut.inject_mask_a;
  assign obs_inject_mask_b   = u_dut.inject_mask_b;
  assign obs_flag_a          = u_dut.flag_a;
  assign obs_flag_b          = u_dut.flag_b;
  assign obs_trip            = u_dut.trip;
  assign obs_check           = u_dut.selftest_check;
  assign obs_fetch_timeout   = u_dut.fetch_timeout;
  assign obs_step_bit        = lsm_bit_t'(u_dut.step_bit);
  assign obs_mismatch        = u_dut.u_control.mismatch;
  assign obs_selftest_fail   = u_dut.u_control.selftest_fail;
  assign obs_running         = u_dut.u_selftest.state_q == glint_lockstep_pkg::LS_SELFTEST_RUN;
  assign obs_lane_b          = u_dut.u_selftest.lane_q == glint_lockstep_pkg::LS_LANE_B;
  assign obs_bit_q           = lsm_bit_t'(u_dut.u_selftest.bit_q);
  assign obs_wait_q          = lsm_wait_t'(u_dut.u_selftest.wait_q);

  glint_lockstep_monitor #(
      .DELAY_CYCLES(DELAY_CYCLES)
  ) u_monitor (
      .clk_i               (clk_o),
      .rst_ni              (rst_no),
      .in_valid_i          (in_valid_i),
      .in_data_i           (in_data_i),
      .in_credit_i         (in_credit_o),
      .out_valid_i         (out_valid_o),
      .out_data_i          (out_data_o),
      .out_credit_i        (out_credit_i),
      .fail_safe_i         (fail_safe_o),
      .cause_i             (cause_o),
      .selftest_req_i      (selftest_req_i),
      .selftest_done_i     (selftest_done_o),
      .selftest_pass_i     (selftest_pass_o),
      .selftest_bit_i      (selftest_bit_o),
      .primary_rst_ni      (primary_rst_no),
      .primary_in_valid_i  (primary_in_valid_o),
      .primary_in_data_i   (primary_in_data_o),
      .primary_out_credit_i(primary_out_credit_o),
      .primary_bundle_i    (primary_bundle_i),
      .shadow_rst_ni       (shadow_rst_no),
      .shadow_in_valid_i   (shadow_in_valid_o),
      .shadow_in_data_i    (shadow_in_data_o),
      .shadow_out_credit_i (shadow_out_credit_o),
      .shadow_bundle_i     (shadow_bundle_i),
      .primary_obs_i       (obs_primary_obs),
      .shadow_obs_i        (obs_shadow_obs),
      .primary_delayed_i   (obs_primary_delayed),
      .inject_a_i          (obs_inject_a),
      .inject_b_i          (obs_inject_b),
      .inject_mask_a_i     (obs_inject_mask_a),
      .inject_mask_b_i     (obs_inject_mask_b),
      .flag_a_i            (obs_flag_a),
      .flag_b_i            (obs_flag_b),
      .trip_i              (obs_trip),
      .check_i             (obs_check),
      .fetch_timeout_i     (obs_fetch_timeout),
      .step_bit_i          (obs_step_bit),
      .mismatch_i          (obs_mismatch),
      .selftest_fail_i     (obs_selftest_fail),
      .running_i           (obs_running),
      .lane_b_i            (obs_lane_b),
      .bit_i               (obs_bit_q),
      .wait_i              (obs_wait_q)
  );

  // The bench's checker, handed to the monitor by start_bench at time 0.
  glint_bench_checker checks;
  bit                 cycle_limit_set;

  // ---------------------------------------------------------------------------
  // Start, end, reset and timing
  // ---------------------------------------------------------------------------

  // Called first thing at time 0 by the bench's test process: builds the
  // checker, reads +SEED and +TEST and seeds the calling process on the seed.
  task automatic start_bench(input string bench_name, input string default_test,
                             output glint_bench_checker bench_checks, output int unsigned seed,
                             output string test_name);
    checks = new(bench_name, MAX_ERRORS, DEFAULT_CYCLE_LIMIT);
    u_monitor.checks = checks;
    bench_checks = checks;
    cycle_limit_set = 1'b0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = default_test;
    void'($urandom(seed));
  endtask

  // The end of every test, after the bench's own final checks: the test set
  // its own cycle limit and compared cycles with the model; then the pass rule.
  function automatic void finish_bench(input int unsigned release_latency);
    if (!cycle_limit_set) checks.report_error("the test set no cycle limit of its own");
    if (u_monitor.cycles_checked == 0) checks.report_error("no cycle compared with the model");
    $display(
        "%s: %0d checks over %0d cycles; %0d flits released, latency %0d..%0d clocks (target %0d), longest back-to-back run %0d",
        checks.bench_name, checks.check_count, u_monitor.cycles_checked, u_monitor.release_count,
        u_monitor.release_count != 0 ? u_monitor.latency_min : 0, u_monitor.latency_max,
        release_latency, u_monitor.release_run_max);
    checks.finish_test();
  endfunction

  function automatic void set_cycle_limit(input int unsigned cycles);
    checks.max_cycles = checks.total_cycles + cycles;
    cycle_limit_set   = 1'b1;
  endfunction

  // The reset level, kept in the checker as well, so that an error message
  // says when it came in reset.
  function automatic void drive_reset(input logic level);
    rst_no = level;
    if (checks != null) checks.reset_n = level;
  endfunction

  // The drive point: just after the next rising edge.
  task automatic wait_drive_point();
    @(posedge clk_o);
    #(DRIVE_DELAY);
  endtask

  // Called at mid-cycle or at the drive point: waits to a random point of
  // that half cycle where rst_ni may fall, never on an edge or at the
  // monitor's sample. mid_margin keeps clear of a bench process that drives
  // that long after mid-cycle.
  task automatic wait_reset_point(input bit at_mid_cycle, input int unsigned mid_margin);
    int unsigned offset;
    if (at_mid_cycle) offset = $urandom_range(CLK_HALF - mid_margin - 1, 1) + mid_margin;
    else offset = $urandom_range(CLK_HALF - DRIVE_DELAY - 1, 1);
    // never #0: the offset is at least 1
    /* verilator lint_off ZERODLY */
    #(offset);
    /* verilator lint_on ZERODLY */
  endtask

  // ---------------------------------------------------------------------------
  // Lane faults (the specification's "Lane faults"): bench forces on a lane's
  // compare XOR outputs, its fetch qualifier or its flag net
  // ---------------------------------------------------------------------------

  // One bit per bundle bit and lane: a set bit holds that XOR output of the
  // lane at 0. The language forces no bit select of a variable, so a lane
  // with a blind bit has its whole diff vector forced to its own function,
  // primary_i xor shadow_copy, with the blind bits at 0; the others follow
  // their XORs as before.
  lsm_obs_t blind_a = '0;
  lsm_obs_t blind_b = '0;

  always @(blind_a[LSM_FAIL_SAFE_BIT+:1]) begin
    if (blind_a[LSM_FAIL_SAFE_BIT+:1] != '0) begin
      force u_dut.u_compare.u_lane_fail_safe_a.diff = (u_dut.u_compare.u_lane_fail_safe_a.primary_i ^ u_dut.u_compare.u_lane_fail_safe_a.shadow_copy) & ~blind_a[LSM_FAIL_SAFE_BIT+:1];
    end else begin
      release u_dut.u_compare.u_lane_fail_safe_a.diff;
    end
  end

  always @(blind_b[LSM_FAIL_SAFE_BIT+:1]) begin
    if (blind_b[LSM_FAIL_SAFE_BIT+:1] != '0) begin
      force u_dut.u_compare.u_lane_fail_safe_b.diff = (u_dut.u_compare.u_lane_fail_safe_b.primary_i ^ u_dut.u_compare.u_lane_fail_safe_b.shadow_copy) & ~blind_b[LSM_FAIL_SAFE_BIT+:1];
    end else begin
      release u_dut.u_compare.u_lane_fail_safe_b.diff;
    end
  end

  always @(blind_a[LSM_OUT_VALID_BIT+:9]) begin
    if (blind_a[LSM_OUT_VALID_BIT+:9] != '0) begin
      force u_dut.u_compare.u_lane_out_channel_a.diff = (u_dut.u_compare.u_lane_out_channel_a.primary_i ^ u_dut.u_compare.u_lane_out_channel_a.shadow_copy) & ~blind_a[LSM_OUT_VALID_BIT+:9];
    end else begin
      release u_dut.u_compare.u_lane_out_channel_a.diff;
    end
  end

  always @(blind_b[LSM_OUT_VALID_BIT+:9]) begin
    if (blind_b[LSM_OUT_VALID_BIT+:9] != '0) begin
      force u_dut.u_compare.u_lane_out_channel_b.diff = (u_dut.u_compare.u_lane_out_channel_b.primary_i ^ u_dut.u_compare.u_lane_out_channel_b.shadow_copy) & ~blind_b[LSM_OUT_VALID_BIT+:9];
    end else begin
      release u_dut.u_compare.u_lane_out_channel_b.diff;
    end
  end

  always @(blind_a[LSM_IN_CREDIT_BIT+:1]) begin
    if (blind_a[LSM_IN_CREDIT_BIT+:1] != '0) begin
      force u_dut.u_compare.u_lane_in_credit_a.diff = (u_dut.u_compare.u_lane_in_credit_a.primary_i ^ u_dut.u_compare.u_lane_in_credit_a.shadow_copy) & ~blind_a[LSM_IN_CREDIT_BIT+:1];
    end else begin
      release u_dut.u_compare.u_lane_in_credit_a.diff;
    end
  end

  always @(blind_b[LSM_IN_CREDIT_BIT+:1]) begin
    if (blind_b[LSM_IN_CREDIT_BIT+:1] != '0) begin
      force u_dut.u_compare.u_lane_in_credit_b.diff = (u_dut.u_compare.u_lane_in_credit_b.primary_i ^ u_dut.u_compare.u_lane_in_credit_b.shadow_copy) & ~blind_b[LSM_IN_CREDIT_BIT+:1];
    end else begin
      release u_dut.u_compare.u_lane_in_credit_b.diff;
    end
  end

  always @(blind_a[LSM_ADDRESS_LSB+:24]) begin
    if (blind_a[LSM_ADDRESS_LSB+:24] != '0) begin
      force u_dut.u_compare.u_lane_code_bus_a.diff = (u_dut.u_compare.u_lane_code_bus_a.primary_i ^ u_dut.u_compare.u_lane_code_bus_a.shadow_copy) & ~blind_a[LSM_ADDRESS_LSB+:24];
    end else begin
      release u_dut.u_compare.u_lane_code_bus_a.diff;
    end
  end

  always @(blind_b[LSM_ADDRESS_LSB+:24]) begin
    if (blind_b[LSM_ADDRESS_LSB+:24] != '0) begin
      force u_dut.u_compare.u_lane_code_bus_b.diff = (u_dut.u_compare.u_lane_code_bus_b.primary_i ^ u_dut.u_compare.u_lane_code_bus_b.shadow_copy) & ~blind_b[LSM_ADDRESS_LSB+:24];
    end else begin
      release u_dut.u_compare.u_lane_code_bus_b.diff;
    end
  end

  // A lane blind on one bundle bit: its XOR output held at 0.
  task automatic force_bit(input int unsigned lane, input int unsigned obs_bit);
    if (lane == LSM_LANE_A) blind_a |= bit_mask(obs_bit);
    else blind_b |= bit_mask(obs_bit);
    u_monitor.blind_a = blind_a;
    u_monitor.blind_b = blind_b;
    // the force process runs before the caller's next check
    #0;
  endtask

  task automatic release_bit(input int unsigned lane, input int unsigned obs_bit);
    if (lane == LSM_LANE_A) blind_a &= ~bit_mask(obs_bit);
    else blind_b &= ~bit_mask(obs_bit);
    u_monitor.blind_a = blind_a;
    u_monitor.blind_b = blind_b;
    #0;
  endtask

  // A code-bus lane's fetch qualifier held at "no fetch".
  task automatic force_fetch(input int unsigned lane);
    if (lane == LSM_LANE_A) force u_dut.u_compare.u_lane_code_bus_a.g_code_bus.fetch = 1'b0;
    else force u_dut.u_compare.u_lane_code_bus_b.g_code_bus.fetch = 1'b0;
    if (lane == LSM_LANE_A) u_monitor.no_fetch_a = 1'b1;
    else u_monitor.no_fetch_b = 1'b1;
  endtask

  task automatic release_fetch(input int unsigned lane);
    if (lane == LSM_LANE_A) release u_dut.u_compare.u_lane_code_bus_a.g_code_bus.fetch;
    else release u_dut.u_compare.u_lane_code_bus_b.g_code_bus.fetch;
    if (lane == LSM_LANE_A) u_monitor.no_fetch_a = 1'b0;
    else u_monitor.no_fetch_b = 1'b0;
  endtask

  // A whole lane blind: its flag net held at 0.
  task automatic force_lane(input int unsigned group, input int unsigned lane);
    case (LSM_NUM_LANES * group + lane)
      0: force u_dut.u_compare.flag_fail_safe_a = 1'b0;
      1: force u_dut.u_compare.flag_fail_safe_b = 1'b0;
      2: force u_dut.u_compare.flag_code_bus_a = 1'b0;
      3: force u_dut.u_compare.flag_code_bus_b = 1'b0;
      4: force u_dut.u_compare.flag_in_credit_a = 1'b0;
      5: force u_dut.u_compare.flag_in_credit_b = 1'b0;
      6: force u_dut.u_compare.flag_out_channel_a = 1'b0;
      default: force u_dut.u_compare.flag_out_channel_b = 1'b0;
    endcase
    if (lane == LSM_LANE_A) u_monitor.quiet_a[group] = 1'b1;
    else u_monitor.quiet_b[group] = 1'b1;
  endtask

  task automatic release_lane(input int unsigned group, input int unsigned lane);
    case (LSM_NUM_LANES * group + lane)
      0: release u_dut.u_compare.flag_fail_safe_a;
      1: release u_dut.u_compare.flag_fail_safe_b;
      2: release u_dut.u_compare.flag_code_bus_a;
      3: release u_dut.u_compare.flag_code_bus_b;
      4: release u_dut.u_compare.flag_in_credit_a;
      5: release u_dut.u_compare.flag_in_credit_b;
      6: release u_dut.u_compare.flag_out_channel_a;
      default: release u_dut.u_compare.flag_out_channel_b;
    endcase
    if (lane == LSM_LANE_A) u_monitor.quiet_a[group] = 1'b0;
    else u_monitor.quiet_b[group] = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Expectations from the specification
  // ---------------------------------------------------------------------------

  function automatic void expect_value(input string name, input logic [63:0] actual,
                                       input logic [63:0] expected);
    u_monitor.check_value(name, actual, expected);
  endfunction

  function automatic void expect_cause(input string name, input lsm_cause_t actual,
                                       input lsm_cause_t expected);
    u_monitor.check_cause(name, actual, expected);
  endfunction

  function automatic lsm_obs_t bit_mask(input int unsigned obs_bit);
    return lsm_obs_t'(1) << obs_bit;
  endfunction

  function automatic string side_name(input bit primary_side);
    return primary_side ? "primary" : "shadow";
  endfunction

  // Table "Latency per group": a bit flipped in cycle c on one side.
  function automatic void latency_table(input bit primary_side, input int unsigned obs_bit,
                                        input int unsigned flip_cycle, output int unsigned trip_at,
                                        output lsm_cause_t trip_cause);
    if (primary_side && obs_bit == LSM_FAIL_SAFE_BIT) begin
      // the primary's own fail-safe is seen undelayed
      trip_at = flip_cycle;
      trip_cause = LSM_CAUSE_PRI_FS;
    end else begin
      trip_at = flip_cycle + (primary_side ? DELAY_CYCLES : 0);
      trip_cause = lsm_mismatch_cause(lsm_group_of_bit(obs_bit));
    end
  endfunction

  // The trip cycle (the trip net with fail_safe_o low), fail_safe_o from the
  // next cycle and the cause, as the monitor measured them; the bench has run
  // past the trip.
  function automatic void check_trip(input string what, input int unsigned trip_at,
                                     input lsm_cause_t trip_cause);
    checks.check_count++;
    if (!u_monitor.trip_seen || u_monitor.trip_cycle != trip_at) begin
      checks.report_error($sformatf(
                          "%s: trip in cycle %0d (seen %0d), expected %0d",
                          what,
                          u_monitor.trip_cycle,
                          u_monitor.trip_seen,
                          trip_at
                          ));
    end
    checks.check_count++;
    if (!u_monitor.fail_safe_seen || u_monitor.fail_safe_cycle != trip_at + 1) begin
      checks.report_error($sformatf(
                          "%s: fail_safe_o from cycle %0d (seen %0d), expected %0d",
                          what,
                          u_monitor.fail_safe_cycle,
                          u_monitor.fail_safe_seen,
                          trip_at + 1
                          ));
    end
    expect_cause({what, ": cause_o"}, u_monitor.cause_seen, trip_cause);
  endfunction

  // Worst mismatch-to-fail_safe_o clocks seen per group, and from a solver's
  // own fail-safe, over the test.
  int unsigned group_latency_max[LSM_NUM_GROUPS] = '{default: 0};
  int unsigned group_latency_count[LSM_NUM_GROUPS] = '{default: 0};
  int unsigned solver_latency_max = 0;
  int unsigned solver_latency_count = 0;

  // Mismatch to fail_safe_o for a group that tripped, from the DUT's nets.
  function automatic void measure_group_latency(input string what, input int unsigned group);
    int unsigned latency;
    checks.check_count++;
    if (!u_monitor.mismatch_seen[group] || !u_monitor.fail_safe_seen) begin
      checks.report_error($sformatf(
                          "%s: no mismatch of the %s group seen", what, lsm_group_name(group)));
      return;
    end
    latency = u_monitor.fail_safe_cycle - u_monitor.mismatch_cycle[group];
    if (latency > group_latency_max[group]) group_latency_max[group] = latency;
    group_latency_count[group]++;
    if (latency > MISMATCH_TARGET || latency != MISMATCH_DESIGN_POINT) begin
      checks.report_error($sformatf(
                          "%s: mismatch to fail_safe_o %0d clocks, target %0d, design point %0d",
                          what,
                          latency,
                          MISMATCH_TARGET,
                          MISMATCH_DESIGN_POINT
                          ));
    end
  endfunction

  // A solver's fail_safe_o, seen by the comparator in solver_fail_safe_at, to
  // the pair's.
  function automatic void measure_solver_latency(input string what,
                                                 input int unsigned solver_fail_safe_at);
    int unsigned latency;
    latency = u_monitor.fail_safe_cycle - solver_fail_safe_at;
    checks.check_count++;
    if (!u_monitor.fail_safe_seen || latency > MISMATCH_TARGET ||
        latency != MISMATCH_DESIGN_POINT) begin
      checks.report_error($sformatf(
                          "%s: solver fail-safe in cycle %0d to fail_safe_o %0d clocks, target %0d",
                          what,
                          solver_fail_safe_at,
                          latency,
                          MISMATCH_TARGET
                          ));
    end
    if (latency > solver_latency_max) solver_latency_max = latency;
    solver_latency_count++;
  endfunction

  // The latency of a one-bit difference's trip: from the primary's own
  // fail-safe, or from its group's mismatch.
  function automatic void measure_trip_latency(input string what, input lsm_cause_t trip_cause,
                                               input int unsigned obs_bit,
                                               input int unsigned flip_cycle);
    if (trip_cause == LSM_CAUSE_PRI_FS) measure_solver_latency(what, flip_cycle);
    else measure_group_latency(what, lsm_group_of_bit(obs_bit));
  endfunction

  function automatic void print_group_latencies(input string test);
    for (int unsigned group = 0; group < LSM_NUM_GROUPS; group++) begin
      if (group_latency_count[group] != 0) begin
        $display(
            "%s: %s group: mismatch to fail_safe_o at most %0d clocks over %0d trips (target %0d)",
            test, lsm_group_name(group), group_latency_max[group], group_latency_count[group],
            MISMATCH_TARGET);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Self-test cases
  // ---------------------------------------------------------------------------

  // Table "Length": on a running pair the steps take one cycle each; the
  // power-on self-test's done and pass rise in the cycle after its last step.
  localparam int unsigned SELFTEST_LENGTH = LSM_SELFTEST_LENGTH;
  // The longest passing self-test, which only the unit bench makes.
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned SELFTEST_LENGTH_MAX = LSM_SELFTEST_LENGTH_MAX;
  /* verilator lint_on UNUSEDPARAM */

  // The bit a real difference lands on in the step of step_bit: variant 0
  // the injected bit itself, 1 another bit of its group, 2 a bit of another
  // group. Returns 0 where the variant has no such bit.
  function automatic bit step_case_bit(input int unsigned step_bit, input int unsigned variant,
                                       output int unsigned obs_bit);
    int unsigned group;
    group   = lsm_group_of_bit(step_bit);
    obs_bit = step_bit;
    if (variant == 1) begin
      // a one-bit group has no other bit
      if (lsm_group_width(group) == 1) return 1'b0;
      do
      obs_bit = lsm_group_low_bit(group) + $urandom_range(lsm_group_width(group) - 1, 0);
      while (obs_bit == step_bit);
    end else if (variant == 2) begin
      do obs_bit = $urandom_range(LSM_OBS_W - 1, 0); while (lsm_group_of_bit(obs_bit) == group);
    end
    return 1'b1;
  endfunction

  function automatic string step_case_name(input int unsigned lane, input int unsigned step_bit,
                                           input bit primary_side, input int unsigned obs_bit);
    return $sformatf(
        "step %s, %s %s",
        lsm_step_name(
            1'b1, lane, step_bit
        ),
        side_name(
            primary_side
        ),
        lsm_bit_name(
            obs_bit
        )
    );
  endfunction

  // The cycle a difference must be made in to meet the step of step_cycle: a
  // primary one waits D cycles; the primary's own fail-safe is seen at once.
  function automatic int unsigned step_flip_cycle(
      input bit primary_side, input int unsigned obs_bit, input int unsigned step_cycle);
    return (primary_side && obs_bit != LSM_FAIL_SAFE_BIT) ? step_cycle - DELAY_CYCLES : step_cycle;
  endfunction

  // The sequencer idle after a trip: no injection, done high, pass low.
  function automatic void expect_selftest_idle(input string what);
    expect_value({what, ": sequencer running"}, 64'(obs_running), 64'(1'b0));
    expect_value({what, ": inject_mask_a"}, 64'(obs_inject_mask_a), 64'(0));
    expect_value({what, ": inject_mask_b"}, 64'(obs_inject_mask_b), 64'(0));
    expect_value({what, ": inject_a"}, 64'(obs_inject_a), 64'(0));
    expect_value({what, ": inject_b"}, 64'(obs_inject_b), 64'(0));
    expect_value({what, ": selftest_done_o"}, 64'(selftest_done_o), 64'(1'b1));
    expect_value({what, ": selftest_pass_o"}, 64'(selftest_pass_o), 64'(1'b0));
  endfunction

  // A self-test failure: cause, failing bit and the idle sequencer.
  function automatic void expect_selftest_failure(input string what, input lsm_cause_t cause,
                                                  input int unsigned obs_bit);
    expect_cause({what, ": cause_o"}, cause_o, cause);
    expect_value({what, ": selftest_bit_o"}, 64'(selftest_bit_o), 64'(obs_bit));
    expect_selftest_idle(what);
  endfunction

endmodule
