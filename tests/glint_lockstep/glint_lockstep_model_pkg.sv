// glint_lockstep_model_pkg: cycle model of the comparator, written from
// "glint_lockstep: two-channel lockstep comparator" (sections "Cycle model",
// "Compare groups", "Trips and fail-safe", "Self-test"), with the bundle
// layout, causes and steps of its tables. It shares nothing with
// glint_lockstep_pkg, so an encoding that strays from the document shows.
package glint_lockstep_model_pkg;

  localparam int unsigned LSM_OBS_W = 35;
  localparam int unsigned LSM_DATA_W = 8;
  localparam int unsigned LSM_ADDRESS_W = 15;
  localparam int unsigned LSM_STREAM_W = 10;
  localparam int unsigned LSM_CAUSE_W = 4;
  localparam int unsigned LSM_STATE_W = 4;
  localparam int unsigned LSM_NUM_GROUPS = 4;
  localparam int unsigned LSM_NUM_LANES = 2;
  localparam int unsigned LSM_DELAY_MAX = 8;

  typedef logic [LSM_OBS_W-1:0] lsm_obs_t;
  typedef logic [LSM_NUM_GROUPS-1:0] lsm_group_vec_t;
  typedef logic [LSM_CAUSE_W-1:0] lsm_cause_t;
  typedef logic [LSM_STATE_W-1:0] lsm_state_t;
  typedef logic [LSM_DATA_W-1:0] lsm_data_t;

  // Bundle bits, from the table of the primary's bundle.
  localparam int unsigned LSM_FAIL_SAFE_BIT = 0;
  localparam int unsigned LSM_OUT_VALID_BIT = 1;
  localparam int unsigned LSM_OUT_DATA_LSB = 2;
  localparam int unsigned LSM_IN_CREDIT_BIT = 10;
  localparam int unsigned LSM_ADDRESS_LSB = 11;
  localparam int unsigned LSM_PSEN_N_BIT = 26;
  localparam int unsigned LSM_CODE_LSB = 27;

  // Group index: the bit of a group vector that belongs to the group.
  localparam int unsigned LSM_GROUP_FAIL_SAFE = 0;
  localparam int unsigned LSM_GROUP_CODE_BUS = 1;
  localparam int unsigned LSM_GROUP_IN_CREDIT = 2;
  localparam int unsigned LSM_GROUP_OUT_CHANNEL = 3;

  localparam int unsigned LSM_LANE_A = 0;
  localparam int unsigned LSM_LANE_B = 1;

  // Values of the cause register (table "Cause register").
  localparam lsm_cause_t LSM_CAUSE_NONE = 4'd0;
  localparam lsm_cause_t LSM_CAUSE_PRI_FS = 4'd1;
  localparam lsm_cause_t LSM_CAUSE_MM_FS = 4'd2;
  localparam lsm_cause_t LSM_CAUSE_MM_CB = 4'd3;
  localparam lsm_cause_t LSM_CAUSE_MM_IC = 4'd4;
  localparam lsm_cause_t LSM_CAUSE_MM_OC = 4'd5;
  localparam lsm_cause_t LSM_CAUSE_ST_FS_A = 4'd6;
  localparam lsm_cause_t LSM_CAUSE_ST_FS_B = 4'd7;
  localparam lsm_cause_t LSM_CAUSE_ST_CB_A = 4'd8;
  localparam lsm_cause_t LSM_CAUSE_ST_CB_B = 4'd9;
  localparam lsm_cause_t LSM_CAUSE_ST_IC_A = 4'd10;
  localparam lsm_cause_t LSM_CAUSE_ST_IC_B = 4'd11;
  localparam lsm_cause_t LSM_CAUSE_ST_OC_A = 4'd12;
  localparam lsm_cause_t LSM_CAUSE_ST_OC_B = 4'd13;

  // Sequencer states (table "Steps"): idle, then one step per lane, group by
  // group, lane A first.
  localparam lsm_state_t LSM_STATE_IDLE = 4'd0;
  localparam lsm_state_t LSM_STATE_FS_A = 4'd1;
  localparam lsm_state_t LSM_STATE_FS_B = 4'd2;
  localparam lsm_state_t LSM_STATE_CB_A = 4'd3;
  localparam lsm_state_t LSM_STATE_CB_B = 4'd4;
  localparam lsm_state_t LSM_STATE_IC_A = 4'd5;
  localparam lsm_state_t LSM_STATE_IC_B = 4'd6;
  localparam lsm_state_t LSM_STATE_OC_A = 4'd7;
  localparam lsm_state_t LSM_STATE_OC_B = 4'd8;
  localparam int unsigned LSM_SELFTEST_STEPS = 8;

  // Solver outputs in reset and in its cycle 0: psen_n high, all else zero.
  // The code byte is not defined then; zero is the delay line's value.
  localparam lsm_obs_t LSM_OBS_RESET = lsm_obs_t'(1) << LSM_PSEN_N_BIT;

  localparam lsm_obs_t LSM_CODE_BITS = lsm_obs_t'(8'hFF) << LSM_CODE_LSB;
  localparam lsm_obs_t LSM_ADDRESS_BITS = lsm_obs_t'(15'h7FFF) << LSM_ADDRESS_LSB;
  localparam lsm_obs_t LSM_OUT_DATA_BITS = lsm_obs_t'(8'hFF) << LSM_OUT_DATA_LSB;

  // The bits a group compares in every cycle; the code bus compares its code
  // byte only while both sides fetch.
  function automatic lsm_obs_t lsm_group_bits(int unsigned group);
    case (group)
      LSM_GROUP_FAIL_SAFE: return lsm_obs_t'(1) << LSM_FAIL_SAFE_BIT;
      LSM_GROUP_CODE_BUS: return LSM_ADDRESS_BITS | (lsm_obs_t'(1) << LSM_PSEN_N_BIT);
      LSM_GROUP_IN_CREDIT: return lsm_obs_t'(1) << LSM_IN_CREDIT_BIT;
      default: return LSM_OUT_DATA_BITS | (lsm_obs_t'(1) << LSM_OUT_VALID_BIT);
    endcase
  endfunction

  // The group of a bundle bit.
  function automatic int unsigned lsm_group_of_bit(int unsigned obs_bit);
    if (obs_bit == LSM_FAIL_SAFE_BIT) return LSM_GROUP_FAIL_SAFE;
    if (obs_bit < LSM_IN_CREDIT_BIT) return LSM_GROUP_OUT_CHANNEL;
    if (obs_bit == LSM_IN_CREDIT_BIT) return LSM_GROUP_IN_CREDIT;
    return LSM_GROUP_CODE_BUS;
  endfunction

  // The group's bit 0, which a lane under test flips.
  function automatic int unsigned lsm_injected_bit(int unsigned group);
    case (group)
      LSM_GROUP_FAIL_SAFE: return LSM_FAIL_SAFE_BIT;
      LSM_GROUP_CODE_BUS: return LSM_ADDRESS_LSB;
      LSM_GROUP_IN_CREDIT: return LSM_IN_CREDIT_BIT;
      default: return LSM_OUT_VALID_BIT;
    endcase
  endfunction

  function automatic lsm_cause_t lsm_mismatch_cause(int unsigned group);
    case (group)
      LSM_GROUP_FAIL_SAFE: return LSM_CAUSE_MM_FS;
      LSM_GROUP_CODE_BUS: return LSM_CAUSE_MM_CB;
      LSM_GROUP_IN_CREDIT: return LSM_CAUSE_MM_IC;
      default: return LSM_CAUSE_MM_OC;
    endcase
  endfunction

  function automatic lsm_cause_t lsm_selftest_cause(int unsigned group, int unsigned lane);
    case (group)
      LSM_GROUP_FAIL_SAFE: return (lane == LSM_LANE_A) ? LSM_CAUSE_ST_FS_A : LSM_CAUSE_ST_FS_B;
      LSM_GROUP_CODE_BUS: return (lane == LSM_LANE_A) ? LSM_CAUSE_ST_CB_A : LSM_CAUSE_ST_CB_B;
      LSM_GROUP_IN_CREDIT: return (lane == LSM_LANE_A) ? LSM_CAUSE_ST_IC_A : LSM_CAUSE_ST_IC_B;
      default: return (lane == LSM_LANE_A) ? LSM_CAUSE_ST_OC_A : LSM_CAUSE_ST_OC_B;
    endcase
  endfunction

  // The step that tests a lane, and the lane a step tests.
  function automatic lsm_state_t lsm_step_of(int unsigned group, int unsigned lane);
    case (group)
      LSM_GROUP_FAIL_SAFE: return (lane == LSM_LANE_A) ? LSM_STATE_FS_A : LSM_STATE_FS_B;
      LSM_GROUP_CODE_BUS: return (lane == LSM_LANE_A) ? LSM_STATE_CB_A : LSM_STATE_CB_B;
      LSM_GROUP_IN_CREDIT: return (lane == LSM_LANE_A) ? LSM_STATE_IC_A : LSM_STATE_IC_B;
      default: return (lane == LSM_LANE_A) ? LSM_STATE_OC_A : LSM_STATE_OC_B;
    endcase
  endfunction

  function automatic bit lsm_is_step(lsm_state_t state);
    return state >= LSM_STATE_FS_A && state <= LSM_STATE_OC_B;
  endfunction

  function automatic int unsigned lsm_step_group(lsm_state_t state);
    case (state)
      LSM_STATE_FS_A, LSM_STATE_FS_B: return LSM_GROUP_FAIL_SAFE;
      LSM_STATE_CB_A, LSM_STATE_CB_B: return LSM_GROUP_CODE_BUS;
      LSM_STATE_IC_A, LSM_STATE_IC_B: return LSM_GROUP_IN_CREDIT;
      default: return LSM_GROUP_OUT_CHANNEL;
    endcase
  endfunction

  function automatic int unsigned lsm_step_lane(lsm_state_t state);
    case (state)
      LSM_STATE_FS_A, LSM_STATE_CB_A, LSM_STATE_IC_A, LSM_STATE_OC_A: return LSM_LANE_A;
      default: return LSM_LANE_B;
    endcase
  endfunction

  // Steps run in the table's order, one per cycle; the last returns to idle.
  function automatic lsm_state_t lsm_next_step(lsm_state_t state);
    case (state)
      LSM_STATE_FS_A: return LSM_STATE_FS_B;
      LSM_STATE_FS_B: return LSM_STATE_CB_A;
      LSM_STATE_CB_A: return LSM_STATE_CB_B;
      LSM_STATE_CB_B: return LSM_STATE_IC_A;
      LSM_STATE_IC_A: return LSM_STATE_IC_B;
      LSM_STATE_IC_B: return LSM_STATE_OC_A;
      LSM_STATE_OC_A: return LSM_STATE_OC_B;
      default: return LSM_STATE_IDLE;
    endcase
  endfunction

  // Groups whose lane takes the injection in a state: one bit at most.
  function automatic lsm_group_vec_t lsm_inject_of(lsm_state_t state, int unsigned lane);
    lsm_group_vec_t inject;
    inject = '0;
    if (lsm_is_step(state) && lsm_step_lane(state) == lane) inject[lsm_step_group(state)] = 1'b1;
    return inject;
  endfunction

  function automatic string lsm_cause_name(lsm_cause_t cause);
    case (cause)
      LSM_CAUSE_NONE: return "NONE";
      LSM_CAUSE_PRI_FS: return "PRI_FS";
      LSM_CAUSE_MM_FS: return "MM_FS";
      LSM_CAUSE_MM_CB: return "MM_CB";
      LSM_CAUSE_MM_IC: return "MM_IC";
      LSM_CAUSE_MM_OC: return "MM_OC";
      LSM_CAUSE_ST_FS_A: return "ST_FS_A";
      LSM_CAUSE_ST_FS_B: return "ST_FS_B";
      LSM_CAUSE_ST_CB_A: return "ST_CB_A";
      LSM_CAUSE_ST_CB_B: return "ST_CB_B";
      LSM_CAUSE_ST_IC_A: return "ST_IC_A";
      LSM_CAUSE_ST_IC_B: return "ST_IC_B";
      LSM_CAUSE_ST_OC_A: return "ST_OC_A";
      LSM_CAUSE_ST_OC_B: return "ST_OC_B";
      default: return $sformatf("undefined %0d", cause);
    endcase
  endfunction

  function automatic string lsm_state_name(lsm_state_t state);
    case (state)
      LSM_STATE_IDLE: return "IDLE";
      LSM_STATE_FS_A: return "FS_A";
      LSM_STATE_FS_B: return "FS_B";
      LSM_STATE_CB_A: return "CB_A";
      LSM_STATE_CB_B: return "CB_B";
      LSM_STATE_IC_A: return "IC_A";
      LSM_STATE_IC_B: return "IC_B";
      LSM_STATE_OC_A: return "OC_A";
      LSM_STATE_OC_B: return "OC_B";
      default: return $sformatf("undefined %0d", state);
    endcase
  endfunction

  function automatic string lsm_group_name(int unsigned group);
    case (group)
      LSM_GROUP_FAIL_SAFE: return "fail-safe";
      LSM_GROUP_CODE_BUS: return "code bus";
      LSM_GROUP_IN_CREDIT: return "input credit";
      default: return "output channel";
    endcase
  endfunction

  function automatic string lsm_bit_name(int unsigned obs_bit);
    if (obs_bit == LSM_FAIL_SAFE_BIT) return "fail_safe";
    if (obs_bit == LSM_OUT_VALID_BIT) return "out_valid";
    if (obs_bit < LSM_IN_CREDIT_BIT) return $sformatf("out_data[%0d]", obs_bit - LSM_OUT_DATA_LSB);
    if (obs_bit == LSM_IN_CREDIT_BIT) return "in_credit";
    if (obs_bit < LSM_PSEN_N_BIT) return $sformatf("address[%0d]", obs_bit - LSM_ADDRESS_LSB);
    if (obs_bit == LSM_PSEN_N_BIT) return "psen_n";
    return $sformatf("code[%0d]", obs_bit - LSM_CODE_LSB);
  endfunction

  // A bundle from a solver's port group.
  function automatic lsm_obs_t lsm_bundle(logic [7:0] code, logic psen_n, logic [14:0] address,
                                          logic in_credit, logic [7:0] out_data, logic out_valid,
                                          logic fail_safe);
    lsm_obs_t obs;
    obs = '0;
    obs[LSM_CODE_LSB+:LSM_DATA_W] = code;
    obs[LSM_PSEN_N_BIT] = psen_n;
    obs[LSM_ADDRESS_LSB+:LSM_ADDRESS_W] = address;
    obs[LSM_IN_CREDIT_BIT] = in_credit;
    obs[LSM_OUT_DATA_LSB+:LSM_DATA_W] = out_data;
    obs[LSM_OUT_VALID_BIT] = out_valid;
    obs[LSM_FAIL_SAFE_BIT] = fail_safe;
    return obs;
  endfunction

  // What the model takes in one cycle: the comparator's inputs and the lanes
  // that a bench force holds quiet (a forced flag net reads 0).
  typedef struct packed {
    logic           rst_n;
    logic           in_valid;
    lsm_data_t      in_data;
    logic           out_credit;
    logic           selftest_req;
    lsm_obs_t       primary_obs;
    lsm_obs_t       shadow_obs;
    lsm_group_vec_t quiet_a;
    lsm_group_vec_t quiet_b;
  } lsm_inputs_t;

  // Every output of the comparator in the evaluated cycle.
  typedef struct packed {
    logic       primary_rst_n;
    logic       primary_in_valid;
    lsm_data_t  primary_in_data;
    logic       primary_out_credit;
    logic       shadow_rst_n;
    logic       shadow_in_valid;
    lsm_data_t  shadow_in_data;
    logic       shadow_out_credit;
    logic       in_credit;
    logic       out_valid;
    lsm_data_t  out_data;
    logic       fail_safe;
    lsm_cause_t cause;
    logic       selftest_done;
    logic       selftest_pass;
  } lsm_outputs_t;

  // The specification's observation nets in the evaluated cycle, and the
  // cause the cycle would record.
  typedef struct packed {
    lsm_obs_t       primary_delayed;
    lsm_group_vec_t inject_a;
    lsm_group_vec_t inject_b;
    lsm_group_vec_t flag_a;
    lsm_group_vec_t flag_b;
    lsm_group_vec_t mismatch;
    lsm_group_vec_t selftest_fail;
    logic           trip;
    lsm_cause_t     trip_cause;
    lsm_state_t     state;
    logic           request_taken;
  } lsm_nets_t;

  // The class belongs with its package, not in a file of its own name.
  /* verilator lint_off DECLFILENAME */

  // The comparator cycle by cycle. Per cycle: reset() while rst_ni is low,
  // evaluate() with the cycle's inputs (outputs and nets of that cycle), and
  // clock_edge() for the rising edge that ends it with rst_ni high.
  class glint_lockstep_model;
    local int unsigned delay_cycles;
    // Entry k holds the value of k + 1 cycles before; D entries.
    local lsm_obs_t primary_line[$];
    local logic [LSM_STREAM_W-1:0] stream_line[$];
    // Edges with rst_ni high since the reset, counted up to D.
    local int unsigned edges_released;
    local logic fail_safe_q;
    local lsm_cause_t cause_q;
    local logic out_valid_q;
    local lsm_data_t out_data_q;
    local lsm_state_t state_q;
    local logic done_q;
    local logic pass_q;

    // Read by the benches through the model's handle, which Verilator's usage
    // tracking does not follow.
    /* verilator lint_off UNUSEDSIGNAL */
    lsm_inputs_t inputs;
    lsm_outputs_t outputs;
    lsm_nets_t nets;
    /* verilator lint_on UNUSEDSIGNAL */
    // Cycles since the reset release: cycle 0 is the first that ends with an
    // edge at which rst_ni is high.
    int unsigned cycle;

    function new(int unsigned delay);
      if (delay > LSM_DELAY_MAX) $fatal(1, "glint_lockstep_model: DELAY_CYCLES %0d", delay);
      delay_cycles = delay;
      inputs = '0;
      reset();
    endfunction

    function void reset();
      primary_line.delete();
      stream_line.delete();
      repeat (delay_cycles) begin
        primary_line.push_back(LSM_OBS_RESET);
        stream_line.push_back('0);
      end
      edges_released = 0;
      fail_safe_q = 1'b0;
      cause_q = LSM_CAUSE_NONE;
      out_valid_q = 1'b0;
      out_data_q = '0;
      // the power-on self-test needs no request
      state_q = LSM_STATE_FS_A;
      done_q = 1'b0;
      pass_q = 1'b0;
      cycle = 0;
    endfunction

    // A primary flit sent and not yet released: in the delay line, or with
    // include_current on the port in the evaluated cycle.
    function bit primary_flit_pending(bit include_current);
      if (include_current && inputs.primary_obs[LSM_OUT_VALID_BIT]) return 1'b1;
      foreach (primary_line[k]) if (primary_line[k][LSM_OUT_VALID_BIT]) return 1'b1;
      return 1'b0;
    endfunction

    function logic fail_safe();
      return fail_safe_q;
    endfunction

    function lsm_state_t state();
      return state_q;
    endfunction

    local function lsm_cause_t priority_cause(logic primary_fail_safe, lsm_group_vec_t mismatch,
                                              lsm_group_vec_t selftest_fail,
                                              lsm_group_vec_t inject_b);
      // lowest value wins
      if (primary_fail_safe) return LSM_CAUSE_PRI_FS;
      for (int unsigned group = 0; group < LSM_NUM_GROUPS; group++) begin
        if (mismatch[group]) return lsm_mismatch_cause(group);
      end
      for (int unsigned group = 0; group < LSM_NUM_GROUPS; group++) begin
        if (selftest_fail[group]) begin
          return lsm_selftest_cause(group, inject_b[group] ? LSM_LANE_B : LSM_LANE_A);
        end
      end
      return LSM_CAUSE_NONE;
    endfunction

    function void evaluate(lsm_inputs_t now);
      lsm_obs_t primary_delayed;
      lsm_obs_t shadow_lane[LSM_NUM_LANES];
      lsm_group_vec_t inject[LSM_NUM_LANES];
      lsm_group_vec_t flag[LSM_NUM_LANES];
      lsm_group_vec_t quiet[LSM_NUM_LANES];
      logic [LSM_STREAM_W-1:0] stream_now;
      logic [LSM_STREAM_W-1:0] shadow_stream;
      logic both_fetch;

      inputs = now;
      stream_now = {now.in_valid, now.in_data, now.out_credit};
      primary_delayed = (delay_cycles == 0) ? now.primary_obs : primary_line[delay_cycles-1];
      shadow_stream = (delay_cycles == 0) ? stream_now : stream_line[delay_cycles-1];

      inject[LSM_LANE_A] = lsm_inject_of(state_q, LSM_LANE_A);
      inject[LSM_LANE_B] = lsm_inject_of(state_q, LSM_LANE_B);
      quiet[LSM_LANE_A] = now.quiet_a;
      quiet[LSM_LANE_B] = now.quiet_b;
      both_fetch = !primary_delayed[LSM_PSEN_N_BIT] && !now.shadow_obs[LSM_PSEN_N_BIT];
      for (int unsigned lane = 0; lane < LSM_NUM_LANES; lane++) begin
        lsm_obs_t difference;
        shadow_lane[lane] = now.shadow_obs;
        for (int unsigned group = 0; group < LSM_NUM_GROUPS; group++) begin
          if (inject[lane][group]) begin
            shadow_lane[lane][lsm_injected_bit(group)] = !now.shadow_obs[lsm_injected_bit(group)];
          end
        end
        difference = primary_delayed ^ shadow_lane[lane];
        for (int unsigned group = 0; group < LSM_NUM_GROUPS; group++) begin
          lsm_obs_t compared;
          compared = lsm_group_bits(group);
          if (group == LSM_GROUP_CODE_BUS && both_fetch) compared |= LSM_CODE_BITS;
          flag[lane][group] = |(difference & compared) && !quiet[lane][group];
        end
      end

      nets.primary_delayed = primary_delayed;
      nets.inject_a = inject[LSM_LANE_A];
      nets.inject_b = inject[LSM_LANE_B];
      nets.flag_a = flag[LSM_LANE_A];
      nets.flag_b = flag[LSM_LANE_B];
      for (int unsigned group = 0; group < LSM_NUM_GROUPS; group++) begin
        // the lane under test is left out; its twin keeps comparing
        if (nets.inject_a[group]) nets.mismatch[group] = nets.flag_b[group];
        else if (nets.inject_b[group]) nets.mismatch[group] = nets.flag_a[group];
        else nets.mismatch[group] = nets.flag_a[group] || nets.flag_b[group];
        nets.selftest_fail[group] = (nets.inject_a[group] && !nets.flag_a[group]) ||
            (nets.inject_b[group] && !nets.flag_b[group]);
      end
      nets.trip = now.primary_obs[LSM_FAIL_SAFE_BIT] || (|nets.mismatch) || (|nets.selftest_fail);
      nets.trip_cause = priority_cause(now.primary_obs[LSM_FAIL_SAFE_BIT], nets.mismatch,
                                       nets.selftest_fail, nets.inject_b);
      nets.state = state_q;
      nets.request_taken = now.selftest_req && state_q == LSM_STATE_IDLE && !fail_safe_q &&
          !nets.trip;

      outputs.primary_rst_n = now.rst_n;
      outputs.primary_in_valid = now.in_valid;
      outputs.primary_in_data = now.in_data;
      outputs.primary_out_credit = now.out_credit;
      outputs.shadow_rst_n = now.rst_n && edges_released >= delay_cycles;
      {outputs.shadow_in_valid, outputs.shadow_in_data, outputs.shadow_out_credit} = shadow_stream;
      outputs.in_credit = now.primary_obs[LSM_IN_CREDIT_BIT] && !fail_safe_q;
      outputs.out_valid = out_valid_q;
      outputs.out_data = out_data_q;
      outputs.fail_safe = fail_safe_q;
      outputs.cause = cause_q;
      outputs.selftest_done = done_q;
      outputs.selftest_pass = pass_q;
    endfunction

    // The edge that ends the evaluated cycle, rst_ni high at it.
    function void clock_edge();
      logic released;
      lsm_state_t state_next;
      logic stop;
      if (!inputs.rst_n) begin
        reset();
        return;
      end
      stop = nets.trip || fail_safe_q;
      released = nets.primary_delayed[LSM_OUT_VALID_BIT] && !stop;
      if (fail_safe_q) state_next = LSM_STATE_IDLE;
      else if (nets.trip) state_next = LSM_STATE_IDLE;
      else if (state_q == LSM_STATE_IDLE)
        state_next = inputs.selftest_req ? LSM_STATE_FS_A : state_q;
      else state_next = lsm_next_step(state_q);

      if (stop) pass_q = 1'b0;
      else if (nets.request_taken) pass_q = 1'b0;
      else if (state_q == LSM_STATE_OC_B) pass_q = 1'b1;
      if (!fail_safe_q) cause_q = nets.trip ? nets.trip_cause : LSM_CAUSE_NONE;
      fail_safe_q = fail_safe_q || nets.trip;
      out_valid_q = released;
      if (released) out_data_q = nets.primary_delayed[LSM_OUT_DATA_LSB+:LSM_DATA_W];
      state_q = state_next;
      done_q  = (state_next == LSM_STATE_IDLE);

      if (delay_cycles != 0) begin
        primary_line.push_front(inputs.primary_obs);
        void'(primary_line.pop_back());
        stream_line.push_front({inputs.in_valid, inputs.in_data, inputs.out_credit});
        void'(stream_line.pop_back());
      end
      if (edges_released < delay_cycles) edges_released++;
      cycle++;
    endfunction
  endclass

  /* verilator lint_on DECLFILENAME */

endpackage
