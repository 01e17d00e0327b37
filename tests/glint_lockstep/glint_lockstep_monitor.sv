// glint_lockstep_monitor: watches a glint_lockstep instance in either bench.
// Feeds the cycle model with the ports every cycle and compares every output
// and the specification's observation nets; checks the release rule and the
// port handshakes from the bench side; measures the targets; declares the
// cover points of the test plan.
module glint_lockstep_monitor
  import glint_bench_pkg::*;
  import glint_lockstep_model_pkg::*;
#(
    parameter int unsigned DELAY_CYCLES = 2
) (
    input logic           clk_i,
    input logic           rst_ni,
    // system side
    input logic           in_valid_i,
    input lsm_data_t      in_data_i,
    input logic           in_credit_i,
    input logic           out_valid_i,
    input lsm_data_t      out_data_i,
    input logic           out_credit_i,
    input logic           fail_safe_i,
    input lsm_cause_t     cause_i,
    input logic           selftest_req_i,
    input logic           selftest_done_i,
    input logic           selftest_pass_i,
    input lsm_bit_t       selftest_bit_i,
    // primary port group
    input logic           primary_rst_ni,
    input logic           primary_in_valid_i,
    input lsm_data_t      primary_in_data_i,
    input logic           primary_out_credit_i,
    // the primary's outputs and code byte as the comparator sees them
    input lsm_obs_t       primary_bundle_i,
    // shadow port group
    input logic           shadow_rst_ni,
    input logic           shadow_in_valid_i,
    input lsm_data_t      shadow_in_data_i,
    input logic           shadow_out_credit_i,
    input lsm_obs_t       shadow_bundle_i,
    // observation nets
    input lsm_obs_t       primary_obs_i,
    input lsm_obs_t       shadow_obs_i,
    input lsm_obs_t       primary_delayed_i,
    input lsm_group_vec_t inject_a_i,
    input lsm_group_vec_t inject_b_i,
    input lsm_obs_t       inject_mask_a_i,
    input lsm_obs_t       inject_mask_b_i,
    input lsm_group_vec_t flag_a_i,
    input lsm_group_vec_t flag_b_i,
    input logic           trip_i,
    input logic           check_i,
    input logic           fetch_timeout_i,
    input lsm_bit_t       step_bit_i,
    input lsm_group_vec_t mismatch_i,
    input lsm_group_vec_t selftest_fail_i,
    // the sequencer: running, lane B, bundle bit, wait count
    input logic           running_i,
    input logic           lane_b_i,
    input lsm_bit_t       bit_i,
    input lsm_wait_t      wait_i
);

  localparam int unsigned RELEASE_LATENCY = DELAY_CYCLES + 1;
  localparam int unsigned POWER_ON_PASS_CYCLE = LSM_SELFTEST_LENGTH;

  // Set by the bench before the first clock edge.
  glint_bench_checker checks;
  glint_lockstep_model model;
  // The lane faults the bench's forces hold, kept up to date by the harness's
  // force tasks: XOR outputs at 0 by bundle bit, fetch qualifiers at 0, flag
  // nets at 0 by group.
  lsm_obs_t blind_a = '0;
  lsm_obs_t blind_b = '0;
  logic no_fetch_a = 1'b0;
  logic no_fetch_b = 1'b0;
  lsm_group_vec_t quiet_a = '0;
  lsm_group_vec_t quiet_b = '0;
  // Checks start with the first reset: before it the flops are random.
  bit armed = 1'b0;
  // The model has evaluated the running cycle: its inputs are this cycle's.
  bit evaluated_now = 1'b0;

  // Measured since the last reset, from the DUT alone.
  bit trip_seen;
  int unsigned trip_cycle;
  bit fail_safe_seen;
  int unsigned fail_safe_cycle;
  lsm_cause_t cause_seen;
  bit mismatch_seen[LSM_NUM_GROUPS];
  int unsigned mismatch_cycle[LSM_NUM_GROUPS];
  int unsigned pass_rise_count;
  int unsigned pass_rise_cycle;
  // The model's count of cycles the self-test ran, at the last rise of pass.
  int unsigned pass_length;
  int unsigned pass_length_max;
  int unsigned segment_releases;

  // Measured since time 0.
  int unsigned release_count = 0;
  int unsigned latency_min = '1;
  int unsigned latency_max = 0;
  int unsigned release_run = 0;
  int unsigned release_run_max = 0;
  int unsigned cycles_checked = 0;

  // Counted at the fall of rst_ni from the model's state of the cycle, which
  // the checks hold equal to the DUT's; the DUT's own flops are already
  // clearing then.
  int unsigned resets_in_step;
  int unsigned resets_in_step_seen;
  int unsigned resets_in_fail_safe;
  int unsigned resets_in_fail_safe_seen;
  int unsigned resets_flit_in_delay;
  int unsigned resets_flit_in_delay_seen;

  typedef struct {
    int unsigned cycle;
    lsm_data_t   data;
  } sent_flit_t;
  // Primary flits on primary_out_valid not yet released, oldest first.
  sent_flit_t primary_flits_q   [$];

  // The primary's outputs that the release rule, the credit gate and the
  // cover points read.
  logic       primary_in_credit;
  logic       primary_out_valid;
  lsm_data_t  primary_out_data;
  logic       primary_fail_safe;
  assign primary_in_credit = primary_bundle_i[LSM_IN_CREDIT_BIT];
  assign primary_out_valid = primary_bundle_i[LSM_OUT_VALID_BIT];
  assign primary_out_data  = primary_bundle_i[LSM_OUT_DATA_LSB+:LSM_DATA_W];
  assign primary_fail_safe = primary_bundle_i[LSM_FAIL_SAFE_BIT];

  // Cycle number since the reset release, from the ports alone, for the
  // cover points; the model keeps its own.
  int unsigned cover_cycle_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cover_cycle_q <= 0;
    else cover_cycle_q <= cover_cycle_q + 1;
  end

  function automatic void check_value(string name, logic [63:0] actual, logic [63:0] expected);
    checks.check_count++;
    if (actual !== expected) begin
      checks.report_mismatch(name, $sformatf("%h", actual), $sformatf("%h", expected));
    end
  endfunction

  function automatic void check_cause(string name, lsm_cause_t actual, lsm_cause_t expected);
    checks.check_count++;
    if (actual !== expected) begin
      checks.report_mismatch(name, lsm_cause_name(actual), lsm_cause_name(expected));
    end
  endfunction


  function automatic void segment_reset();
    trip_seen = 1'b0;
    trip_cycle = 0;
    fail_safe_seen = 1'b0;
    fail_safe_cycle = 0;
    cause_seen = LSM_CAUSE_NONE;
    foreach (mismatch_seen[group]) begin
      mismatch_seen[group]  = 1'b0;
      mismatch_cycle[group] = 0;
    end
    pass_rise_count = 0;
    pass_rise_cycle = 0;
    pass_length = 0;
    segment_releases = 0;
    release_run = 0;
    primary_flits_q.delete();
  endfunction

  function automatic lsm_inputs_t sample_inputs();
    lsm_inputs_t now;
    now.rst_n = rst_ni;
    now.in_valid = in_valid_i;
    now.in_data = in_data_i;
    now.out_credit = out_credit_i;
    now.selftest_req = selftest_req_i;
    now.primary_obs = primary_bundle_i;
    now.shadow_obs = shadow_bundle_i;
    now.blind_a = blind_a;
    now.blind_b = blind_b;
    now.no_fetch_a = no_fetch_a;
    now.no_fetch_b = no_fetch_b;
    now.quiet_a = quiet_a;
    now.quiet_b = quiet_b;
    return now;
  endfunction

  function automatic void compare_outputs();
    lsm_outputs_t expected;
    expected = model.outputs;
    check_value("primary_rst_no", 64'(primary_rst_ni), 64'(expected.primary_rst_n));
    check_value("primary_in_valid_o", 64'(primary_in_valid_i), 64'(expected.primary_in_valid));
    check_value("primary_in_data_o", 64'(primary_in_data_i), 64'(expected.primary_in_data));
    check_value("primary_out_credit_o", 64'(primary_out_credit_i),
                64'(expected.primary_out_credit));
    check_value("shadow_rst_no", 64'(shadow_rst_ni), 64'(expected.shadow_rst_n));
    check_value("shadow_in_valid_o", 64'(shadow_in_valid_i), 64'(expected.shadow_in_valid));
    check_value("shadow_in_data_o", 64'(shadow_in_data_i), 64'(expected.shadow_in_data));
    check_value("shadow_out_credit_o", 64'(shadow_out_credit_i), 64'(expected.shadow_out_credit));
    check_value("in_credit_o", 64'(in_credit_i), 64'(expected.in_credit));
    check_value("out_valid_o", 64'(out_valid_i), 64'(expected.out_valid));
    check_value("out_data_o", 64'(out_data_i), 64'(expected.out_data));
    check_value("fail_safe_o", 64'(fail_safe_i), 64'(expected.fail_safe));
    check_cause("cause_o", cause_i, expected.cause);
    check_value("selftest_done_o", 64'(selftest_done_i), 64'(expected.selftest_done));
    check_value("selftest_pass_o", 64'(selftest_pass_i), 64'(expected.selftest_pass));
    check_value("selftest_bit_o", 64'(selftest_bit_i), 64'(expected.selftest_bit));
  endfunction

  function automatic void compare_nets();
    lsm_nets_t expected;
    expected = model.nets;
    // the model's cause of the cycle and its request flag are not nets
    checks.check_count++;
    if (expected.trip && expected.trip_cause == LSM_CAUSE_NONE ||
        expected.request_taken && expected.trip) begin
      checks.report_error("cycle model: a trip without a cause, or a request taken in a trip");
    end
    check_value("primary_obs", 64'(primary_obs_i), 64'(model.inputs.primary_obs));
    check_value("shadow_obs", 64'(shadow_obs_i), 64'(model.inputs.shadow_obs));
    check_value("primary_delayed", 64'(primary_delayed_i), 64'(expected.primary_delayed));
    check_value("inject_a", 64'(inject_a_i), 64'(expected.inject_a));
    check_value("inject_b", 64'(inject_b_i), 64'(expected.inject_b));
    check_value("inject_mask_a", 64'(inject_mask_a_i), 64'(expected.inject_mask_a));
    check_value("inject_mask_b", 64'(inject_mask_b_i), 64'(expected.inject_mask_b));
    check_value("flag_a", 64'(flag_a_i), 64'(expected.flag_a));
    check_value("flag_b", 64'(flag_b_i), 64'(expected.flag_b));
    check_value("u_control.mismatch", 64'(mismatch_i), 64'(expected.mismatch));
    check_value("u_control.selftest_fail", 64'(selftest_fail_i), 64'(expected.selftest_fail));
    check_value("selftest_check", 64'(check_i), 64'(expected.check));
    check_value("fetch_timeout", 64'(fetch_timeout_i), 64'(expected.fetch_timeout));
    check_value("step_bit", 64'(step_bit_i), 64'(expected.step_bit));
    check_value("trip", 64'(trip_i), 64'(expected.trip));
    check_value("u_selftest.state_q is RUN", 64'(running_i), 64'(expected.running));
    check_value("u_selftest.lane_q is B", 64'(lane_b_i), 64'(expected.lane));
    check_value("u_selftest.bit_q", 64'(bit_i), 64'(expected.bit_index));
    check_value("u_selftest.wait_q", 64'(wait_i), 64'(expected.wait_count));
  endfunction

  // The release rule from the ports alone: each primary flit leaves exactly
  // D + 1 clocks after it was sent, with its data and in order, unless the
  // comparator is failed safe by then.
  function automatic void track_release(int unsigned cycle);
    sent_flit_t  oldest;
    int unsigned latency;
    if (fail_safe_i === 1'b1) begin
      primary_flits_q.delete();
    end else if (out_valid_i === 1'b1) begin
      if (primary_flits_q.size() == 0) begin
        checks.report_error($sformatf("flit %h released with no primary flit sent", out_data_i));
      end else begin
        oldest  = primary_flits_q.pop_front();
        latency = cycle - oldest.cycle;
        if (latency < latency_min) latency_min = latency;
        if (latency > latency_max) latency_max = latency;
        checks.check_count++;
        if (latency != RELEASE_LATENCY || out_data_i !== oldest.data) begin
          checks.report_error($sformatf(
                              "flit %h released %0d clocks after the primary sent %h, expected %0d",
                              out_data_i,
                              latency,
                              oldest.data,
                              RELEASE_LATENCY
                              ));
        end
      end
    end
    if (fail_safe_i !== 1'b1 && primary_flits_q.size() != 0 &&
        primary_flits_q[0].cycle + RELEASE_LATENCY < cycle) begin
      checks.report_error($sformatf(
                          "primary flit %h of cycle %0d never released",
                          primary_flits_q[0].data,
                          primary_flits_q[0].cycle
                          ));
      void'(primary_flits_q.pop_front());
    end
    if (out_valid_i === 1'b1) begin
      release_count++;
      segment_releases++;
      release_run++;
      if (release_run > release_run_max) release_run_max = release_run;
    end else begin
      release_run = 0;
    end
    if (primary_out_valid === 1'b1) begin
      primary_flits_q.push_back('{cycle: cycle, data: primary_out_data});
    end
  endfunction

  function automatic void measure(int unsigned cycle);
    if (trip_i === 1'b1 && fail_safe_i === 1'b0 && !trip_seen) begin
      trip_seen  = 1'b1;
      trip_cycle = cycle;
    end
    if (fail_safe_i === 1'b1 && !fail_safe_seen) begin
      fail_safe_seen = 1'b1;
      fail_safe_cycle = cycle;
      cause_seen = cause_i;
    end
    foreach (mismatch_seen[group]) begin
      if (mismatch_i[group] === 1'b1 && !mismatch_seen[group]) begin
        mismatch_seen[group]  = 1'b1;
        mismatch_cycle[group] = cycle;
      end
    end
  endfunction

  logic pass_prev_q;

  // Mid-cycle: inputs and combinational outputs have settled since the edge.
  task automatic check_cycle();
    if (rst_ni !== 1'b1) begin
      armed = 1'b1;
      model.reset();
      segment_reset();
    end
    if (!armed) return;
    if (checks == null) $fatal(1, "glint_lockstep_monitor: the bench set no checker");
    model.evaluate(sample_inputs());
    checks.start_cycle(model.cycle);
    cycles_checked++;
    compare_outputs();
    if (rst_ni === 1'b1) begin
      compare_nets();
      measure(model.cycle);
      track_release(model.cycle);
      if (selftest_pass_i === 1'b1 && pass_prev_q !== 1'b1) begin
        pass_rise_count++;
        pass_rise_cycle = model.cycle;
        pass_length = model.selftest_cycles;
        if (pass_length > pass_length_max) pass_length_max = pass_length;
      end
    end
    pass_prev_q = selftest_pass_i;
  endtask

  initial begin
    resets_in_step = 0;
    resets_in_step_seen = 0;
    resets_in_fail_safe = 0;
    resets_in_fail_safe_seen = 0;
    resets_flit_in_delay = 0;
    resets_flit_in_delay_seen = 0;
    pass_length_max = 0;
    model = new(DELAY_CYCLES);
    segment_reset();
    forever begin
      @(negedge clk_i);
      check_cycle();
      evaluated_now = 1'b1;
      @(posedge clk_i);
      evaluated_now = 1'b0;
      // A reset may start and end between two mid-cycle samples.
      if (rst_ni !== 1'b1) begin
        armed = 1'b1;
        model.reset();
        segment_reset();
      end else if (armed) begin
        model.clock_edge();
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Handshakes and invariants from the bench side, on the ports
  // ---------------------------------------------------------------------------

  a_no_release_in_fail_safe :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(out_valid_i && fail_safe_i))
  else checks.report_error("out_valid_o while fail_safe_o");

  a_no_credit_in_fail_safe :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(in_credit_i && fail_safe_i))
  else checks.report_error("in_credit_o while fail_safe_o");

  a_fail_safe_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fail_safe_i |=> fail_safe_i)
  else checks.report_error("fail_safe_o fell without reset");

  a_cause_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fail_safe_i |=> $stable(cause_i))
  else checks.report_error("cause_o changed in fail-safe");

  a_cause_iff_fail_safe :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (cause_i == LSM_CAUSE_NONE) == !fail_safe_i)
  else checks.report_error("cause_o and fail_safe_o disagree");

  // The credit gate passes the primary's credit while healthy.
  a_credit_gate :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_credit_i == (primary_in_credit && !fail_safe_i))
  else checks.report_error("in_credit_o is not the primary's credit gated by fail_safe_o");

  // Self-test handshake: done falls only to acknowledge a request seen in
  // the cycle before, and pass implies done and health.
  a_done_falls_on_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      selftest_done_i ##1 !selftest_done_i |-> $past(
      selftest_req_i
  ))
  else checks.report_error("selftest_done_o fell without a request");

  a_pass_needs_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) selftest_pass_i |-> selftest_done_i)
  else checks.report_error("selftest_pass_o without selftest_done_o");

  a_pass_healthy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      selftest_pass_i |-> !fail_safe_i && selftest_bit_i == LSM_BIT_NONE)
  else checks.report_error("selftest_pass_o while fail_safe_o or with a failing bit");

  // The failing bit names a bundle bit exactly while the cause is a
  // self-test's, and holds in fail-safe.
  a_bit_iff_selftest_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (selftest_bit_i != LSM_BIT_NONE) == lsm_is_selftest_cause(
      cause_i
  ) && (selftest_bit_i == LSM_BIT_NONE || selftest_bit_i < LSM_BIT_W'(LSM_OBS_W)))
  else checks.report_error("selftest_bit_o disagrees with cause_o or is out of range");

  a_bit_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fail_safe_i |=> $stable(selftest_bit_i))
  else checks.report_error("selftest_bit_o changed in fail-safe");

  // Release handshake: a flit leaves only one cycle after a matched
  // comparison of a valid delayed primary flit, with that flit's data.
  a_release_follows_compare :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 out_valid_i |-> $past(
      primary_delayed_i[LSM_OUT_VALID_BIT] && !trip_i && !fail_safe_i
  ) && out_data_i == $past(
      primary_delayed_i[LSM_OUT_DATA_LSB+:LSM_DATA_W]
  ))
  else checks.report_error("a flit left without a matched comparison in the cycle before");

  a_primary_reset_wire :
  assert property (@(posedge clk_i) primary_rst_ni === rst_ni)
  else checks.report_error("primary_rst_no is not rst_ni");

  a_shadow_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !shadow_rst_ni)
  else checks.report_error("shadow_rst_no high while rst_ni is low");

  // From the first reset on; before it the flops hold random values.
  a_reset_outputs :
  assert property (@(posedge clk_i) !rst_ni && armed |-> !out_valid_i && out_data_i == '0 &&
      !fail_safe_i && cause_i == LSM_CAUSE_NONE && !selftest_done_i && !selftest_pass_i &&
      selftest_bit_i == LSM_BIT_NONE &&
      (DELAY_CYCLES == 0 || (!shadow_in_valid_i && shadow_in_data_i == '0 && !shadow_out_credit_i)))
  else checks.report_error("outputs not at their reset values in reset");

  // ---------------------------------------------------------------------------
  // Cover points of the test plan
  // ---------------------------------------------------------------------------

  logic trip_cycle_now;
  logic taken_now;
  logic in_step;
  logic injected_difference;
  logic code_bytes_differ;
  logic code_step;
  logic last_step;
  int unsigned sources_now;
  logic request_taken_q;

  assign trip_cycle_now = trip_i && !fail_safe_i;
  assign taken_now = selftest_req_i && selftest_done_i && !fail_safe_i && !trip_i;
  assign in_step = running_i;
  assign sources_now = $countones(
      {primary_fail_safe, mismatch_i, selftest_fail_i, fetch_timeout_i}
  );
  assign code_bytes_differ = primary_delayed_i[LSM_CODE_LSB+:LSM_DATA_W]
      != shadow_obs_i[LSM_CODE_LSB+:LSM_DATA_W];
  assign code_step = running_i && bit_i >= LSM_BIT_W'(LSM_CODE_LSB);
  assign last_step = running_i && lane_b_i && bit_i == LSM_BIT_W'(LSM_OBS_W - 1);
  // a real difference on the bit the lane under test flips
  assign injected_difference = running_i && bit_i < LSM_BIT_W'(LSM_OBS_W) &&
      primary_delayed_i[bit_i] != shadow_obs_i[bit_i];

  // A checked step of a group's bit in which the lane under test flags.
  function automatic logic step_flags(int unsigned group, int unsigned lane);
    logic [LSM_NUM_GROUPS-1:0] inject;
    logic [LSM_NUM_GROUPS-1:0] flag;
    inject = (lane == LSM_LANE_A) ? inject_a_i : inject_b_i;
    flag   = (lane == LSM_LANE_A) ? flag_a_i : flag_b_i;
    return running_i && check_i && |(inject & flag & (lsm_group_vec_t'(1) << group));
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) request_taken_q <= 1'b0;
    else if (taken_now) request_taken_q <= 1'b1;
  end

  always @(negedge rst_ni) begin
    if (armed && model.inputs.rst_n) begin
      if (model.running()) resets_in_step <= resets_in_step + 1;
      if (model.fail_safe()) resets_in_fail_safe <= resets_in_fail_safe + 1;
      if (model.primary_flit_pending(evaluated_now)) begin
        resets_flit_in_delay <= resets_flit_in_delay + 1;
      end
    end
  end

  always @(posedge clk_i) begin
    resets_in_step_seen <= resets_in_step;
    resets_in_fail_safe_seen <= resets_in_fail_safe;
    resets_flit_in_delay_seen <= resets_flit_in_delay;
  end

  cp_lockstep_release_back_to_back :
  cover property (@(posedge clk_i) disable iff (!rst_ni) out_valid_i ##1 out_valid_i);

  cp_lockstep_release_in_selftest :
  cover property (@(posedge clk_i) disable iff (!rst_ni) out_valid_i && in_step);

  cp_lockstep_flit_in_shadow_reset :
  cover property (@(posedge clk_i) in_valid_i && rst_ni && !shadow_rst_ni);

  cp_lockstep_trip_primary_fail_safe :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      trip_cycle_now ##1 cause_i == LSM_CAUSE_PRI_FS);

  cp_lockstep_trip_mismatch_fail_safe :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      trip_cycle_now ##1 cause_i == LSM_CAUSE_MM_FS);

  cp_lockstep_trip_mismatch_code_bus :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      trip_cycle_now ##1 cause_i == LSM_CAUSE_MM_CB);

  cp_lockstep_trip_mismatch_in_credit :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      trip_cycle_now ##1 cause_i == LSM_CAUSE_MM_IC);

  cp_lockstep_trip_mismatch_out_channel :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      trip_cycle_now ##1 cause_i == LSM_CAUSE_MM_OC);

  cp_lockstep_trip_selftest_fail_safe_a :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      trip_cycle_now ##1 cause_i == LSM_CAUSE_ST_FS_A);

  cp_lockstep_trip_selftest_fail_safe_b :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      trip_cycle_now ##1 cause_i == LSM_CAUSE_ST_FS_B);

  cp_lockstep_trip_selftest_code_bus_a :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      trip_cycle_now ##1 cause_i == LSM_CAUSE_ST_CB_A);

  cp_lockstep_trip_selftest_code_bus_b :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      trip_cycle_now ##1 cause_i == LSM_CAUSE_ST_CB_B);

  cp_lockstep_trip_selftest_in_credit_a :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      trip_cycle_now ##1 cause_i == LSM_CAUSE_ST_IC_A);

  cp_lockstep_trip_selftest_in_credit_b :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      trip_cycle_now ##1 cause_i == LSM_CAUSE_ST_IC_B);

  cp_lockstep_trip_selftest_out_channel_a :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      trip_cycle_now ##1 cause_i == LSM_CAUSE_ST_OC_A);

  cp_lockstep_trip_selftest_out_channel_b :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      trip_cycle_now ##1 cause_i == LSM_CAUSE_ST_OC_B);

  // A code-byte step of a lane that did not flag in a checked cycle: its
  // fetch qualifier or one of its code-byte XORs is blind.
  cp_lockstep_trip_selftest_qualifier_a :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      trip_cycle_now && code_step && !lane_b_i && check_i ##1 cause_i == LSM_CAUSE_ST_CB_A);

  cp_lockstep_trip_selftest_qualifier_b :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      trip_cycle_now && code_step && lane_b_i && check_i ##1 cause_i == LSM_CAUSE_ST_CB_B);

  // The fetch bound of a code-byte step runs out.
  cp_lockstep_trip_selftest_no_fetch_a :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      trip_cycle_now ##1 cause_i == LSM_CAUSE_ST_NF_A);

  cp_lockstep_trip_selftest_no_fetch_b :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      trip_cycle_now ##1 cause_i == LSM_CAUSE_ST_NF_B);

  // Each group's steps in each lane flag as they must.
  cp_lockstep_selftest_flags_fail_safe_a :
  cover property (@(posedge clk_i) disable iff (!rst_ni) step_flags(
      LSM_GROUP_FAIL_SAFE, LSM_LANE_A
  ));

  cp_lockstep_selftest_flags_fail_safe_b :
  cover property (@(posedge clk_i) disable iff (!rst_ni) step_flags(
      LSM_GROUP_FAIL_SAFE, LSM_LANE_B
  ));

  cp_lockstep_selftest_flags_code_bus_a :
  cover property (@(posedge clk_i) disable iff (!rst_ni) step_flags(
      LSM_GROUP_CODE_BUS, LSM_LANE_A
  ));

  cp_lockstep_selftest_flags_code_bus_b :
  cover property (@(posedge clk_i) disable iff (!rst_ni) step_flags(
      LSM_GROUP_CODE_BUS, LSM_LANE_B
  ));

  cp_lockstep_selftest_flags_in_credit_a :
  cover property (@(posedge clk_i) disable iff (!rst_ni) step_flags(
      LSM_GROUP_IN_CREDIT, LSM_LANE_A
  ));

  cp_lockstep_selftest_flags_in_credit_b :
  cover property (@(posedge clk_i) disable iff (!rst_ni) step_flags(
      LSM_GROUP_IN_CREDIT, LSM_LANE_B
  ));

  cp_lockstep_selftest_flags_out_channel_a :
  cover property (@(posedge clk_i) disable iff (!rst_ni) step_flags(
      LSM_GROUP_OUT_CHANNEL, LSM_LANE_A
  ));

  cp_lockstep_selftest_flags_out_channel_b :
  cover property (@(posedge clk_i) disable iff (!rst_ni) step_flags(
      LSM_GROUP_OUT_CHANNEL, LSM_LANE_B
  ));

  // The qualifier step: a code-byte step checked, both fetching, in each lane.
  cp_lockstep_selftest_qualifier_checked_a :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      code_step && !lane_b_i && check_i && flag_a_i[LSM_GROUP_CODE_BUS]);

  cp_lockstep_selftest_qualifier_checked_b :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      code_step && lane_b_i && check_i && flag_b_i[LSM_GROUP_CODE_BUS]);

  // Fetch waits: a code-byte step waits, is checked after a wait, and is
  // checked in the last cycle of its bound.
  cp_lockstep_selftest_fetch_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) code_step && !check_i);

  cp_lockstep_selftest_checked_after_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) code_step && check_i && wait_i != 0);

  cp_lockstep_selftest_checked_at_bound :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      code_step && check_i && wait_i == LSM_WAIT_W'(LSM_FETCH_WAIT - 1));

  cp_lockstep_trip_blocks_flit :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      trip_cycle_now && primary_delayed_i[LSM_OUT_VALID_BIT]);

  cp_lockstep_trip_with_in_credit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) trip_cycle_now && in_credit_i);

  cp_lockstep_trip_sources_same_cycle :
  cover property (@(posedge clk_i) disable iff (!rst_ni) trip_cycle_now && sources_now >= 2);

  cp_lockstep_trip_in_selftest :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      trip_cycle_now && in_step && (primary_fail_safe || mismatch_i != '0));

  cp_lockstep_code_byte_masked :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      code_bytes_differ && (primary_delayed_i[LSM_PSEN_N_BIT] || shadow_obs_i[LSM_PSEN_N_BIT])
      && !trip_i);

  cp_lockstep_mismatch_on_injected_bit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) injected_difference);

  cp_lockstep_selftest_pass_at_reset :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      !selftest_pass_i ##1 selftest_pass_i && cover_cycle_q == POWER_ON_PASS_CYCLE);

  cp_lockstep_selftest_pass_on_request :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      !selftest_pass_i ##1 selftest_pass_i && request_taken_q);

  cp_lockstep_selftest_request_ignored :
  cover property (@(posedge clk_i) disable iff (!rst_ni) selftest_req_i && in_step);

  cp_lockstep_selftest_back_to_back :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      last_step && check_i && !trip_i && !fail_safe_i ##1 taken_now);

  cp_lockstep_selftest_request_in_fail_safe :
  cover property (@(posedge clk_i) disable iff (!rst_ni) selftest_req_i && fail_safe_i);

  cp_lockstep_reset_in_selftest :
  cover property (@(posedge clk_i) resets_in_step != resets_in_step_seen);

  cp_lockstep_reset_in_fail_safe :
  cover property (@(posedge clk_i) resets_in_fail_safe != resets_in_fail_safe_seen);

  cp_lockstep_reset_flit_in_delay :
  cover property (@(posedge clk_i) resets_flit_in_delay != resets_flit_in_delay_seen);

endmodule
