// glint_lockstep_model_pkg: cycle model of the comparator, written from
// "glint_lockstep: two-channel lockstep comparator" (sections "Cycle model",
// "Compare groups", "Trips and fail-safe", "Self-test"), with the bundle
// layout, causes and steps of its tables, and the lane faults a bench force
// makes. It shares nothing with glint_lockstep_pkg, so an encoding that
// strays from the document shows.
package glint_lockstep_model_pkg;

  localparam int unsigned LSM_OBS_W = 35;
  localparam int unsigned LSM_DATA_W = 8;
  localparam int unsigned LSM_ADDRESS_W = 15;
  localparam int unsigned LSM_STREAM_W = 10;
  localparam int unsigned LSM_CAUSE_W = 4;
  localparam int unsigned LSM_BIT_W = 6;
  localparam int unsigned LSM_WAIT_W = 4;
  localparam int unsigned LSM_NUM_GROUPS = 4;
  localparam int unsigned LSM_NUM_LANES = 2;
  localparam int unsigned LSM_DELAY_MAX = 8;

  typedef logic [LSM_OBS_W-1:0] lsm_obs_t;
  typedef logic [LSM_NUM_GROUPS-1:0] lsm_group_vec_t;
  typedef logic [LSM_CAUSE_W-1:0] lsm_cause_t;
  typedef logic [LSM_BIT_W-1:0] lsm_bit_t;
  typedef logic [LSM_WAIT_W-1:0] lsm_wait_t;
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

  // Values of the cause register (table "Cause register"): every value of
  // the four bits is a cause.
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
  localparam lsm_cause_t LSM_CAUSE_ST_NF_A = 4'd14;
  localparam lsm_cause_t LSM_CAUSE_ST_NF_B = 4'd15;

  // The walking self-test (section "Self-test", table "Steps"): step s
  // injects bundle bit s mod 35, into lane A for s < 35, then lane B. A
  // code-byte step waits for a cycle in which both sides fetch, at most
  // LSM_FETCH_WAIT cycles; its wait count tops out at LSM_FETCH_WAIT - 1.
  localparam int unsigned LSM_STEPS_PER_LANE = LSM_OBS_W;
  localparam int unsigned LSM_SELFTEST_STEPS = LSM_NUM_LANES * LSM_STEPS_PER_LANE;
  localparam int unsigned LSM_FETCH_WAIT = 16;
  localparam int unsigned LSM_CODE_STEPS = LSM_NUM_LANES * LSM_DATA_W;
  // Table "Length": a running pair, and every code-byte step checked in its
  // 16th cycle. The lockstep benches measure them; the gate bench's vectors,
  // which also use this package, do not.
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned LSM_SELFTEST_LENGTH = LSM_SELFTEST_STEPS;
  localparam int unsigned LSM_SELFTEST_LENGTH_MAX =
      LSM_SELFTEST_STEPS + LSM_CODE_STEPS * (LSM_FETCH_WAIT - 1);
  /* verilator lint_on UNUSEDPARAM */
  localparam lsm_bit_t LSM_BIT_NONE = 6'h3F;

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

  // A group's lowest bundle bit (its bit 0) and its width: group bit k is
  // bundle bit low + k.
  function automatic int unsigned lsm_group_low_bit(int unsigned group);
    case (group)
      LSM_GROUP_FAIL_SAFE: return LSM_FAIL_SAFE_BIT;
      LSM_GROUP_CODE_BUS: return LSM_ADDRESS_LSB;
      LSM_GROUP_IN_CREDIT: return LSM_IN_CREDIT_BIT;
      default: return LSM_OUT_VALID_BIT;
    endcase
  endfunction

  function automatic int unsigned lsm_group_width(int unsigned group);
    case (group)
      LSM_GROUP_FAIL_SAFE: return 1;
      LSM_GROUP_CODE_BUS: return LSM_ADDRESS_W + 1 + LSM_DATA_W;
      LSM_GROUP_IN_CREDIT: return 1;
      default: return 1 + LSM_DATA_W;
    endcase
  endfunction

  function automatic bit lsm_is_code_bit(int unsigned obs_bit);
    return obs_bit >= LSM_CODE_LSB;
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

  function automatic lsm_cause_t lsm_no_fetch_cause(int unsigned lane);
    return (lane == LSM_LANE_A) ? LSM_CAUSE_ST_NF_A : LSM_CAUSE_ST_NF_B;
  endfunction

  function automatic bit lsm_is_selftest_cause(lsm_cause_t cause);
    return cause >= LSM_CAUSE_ST_FS_A;
  endfunction

  // Step numbering of the table "Steps".
  function automatic int unsigned lsm_step_index(int unsigned lane, int unsigned obs_bit);
    return lane * LSM_STEPS_PER_LANE + obs_bit;
  endfunction

  function automatic int unsigned lsm_step_lane(int unsigned step);
    return step / LSM_STEPS_PER_LANE;
  endfunction

  function automatic int unsigned lsm_step_bit(int unsigned step);
    return step % LSM_STEPS_PER_LANE;
  endfunction

  function automatic string lsm_lane_name(int unsigned lane);
    return (lane == LSM_LANE_A) ? "A" : "B";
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
      LSM_CAUSE_ST_NF_A: return "ST_NF_A";
      default: return "ST_NF_B";
    endcase
  endfunction

  function automatic string lsm_step_name(logic running, int unsigned lane, int unsigned obs_bit);
    if (!running) return "idle";
    return $sformatf("%s/%0d", lsm_lane_name(lane), obs_bit);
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

  // What the model takes in one cycle: the comparator's inputs and the lane
  // faults of the bench's forces (section "Lane faults"): the compare XOR
  // outputs held at 0 per lane, by bundle bit (blind); the code-bus lane's
  // fetch qualifier held at 0 (no_fetch); a lane's flag net held at 0
  // (quiet), by group.
  typedef struct packed {
    logic           rst_n;
    logic           in_valid;
    lsm_data_t      in_data;
    logic           out_credit;
    logic           selftest_req;
    lsm_obs_t       primary_obs;
    lsm_obs_t       shadow_obs;
    lsm_obs_t       blind_a;
    lsm_obs_t       blind_b;
    logic           no_fetch_a;
    logic           no_fetch_b;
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
    lsm_bit_t   selftest_bit;
  } lsm_outputs_t;

  // The specification's observation nets in the evaluated cycle, and the
  // cause the cycle would record.
  typedef struct packed {
    lsm_obs_t       primary_delayed;
    lsm_group_vec_t inject_a;
    lsm_group_vec_t inject_b;
    lsm_obs_t       inject_mask_a;
    lsm_obs_t       inject_mask_b;
    lsm_group_vec_t flag_a;
    lsm_group_vec_t flag_b;
    lsm_group_vec_t mismatch;
    lsm_group_vec_t selftest_fail;
    logic           check;
    logic           fetch_timeout;
    lsm_bit_t       step_bit;
    logic           trip;
    lsm_cause_t     trip_cause;
    logic           running;
    logic           lane;
    lsm_bit_t       bit_index;
    lsm_wait_t      wait_count;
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
    local lsm_bit_t selftest_bit_q;
    local logic out_valid_q;
    local lsm_data_t out_data_q;
    // The sequencer's step: running, lane, bundle bit, wait count.
    local logic running_q;
    local int unsigned lane_q;
    local int unsigned bit_q;
    local int unsigned wait_q;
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
    // Cycles the current self-test has run, from its first step.
    int unsigned selftest_cycles;

    function new(int unsigned delay);
      if (delay > LSM_DELAY_MAX) $fatal(1, "glint_lockstep_model: DELAY_CYCLES %0d", delay);
      delay_cycles = delay;
      inputs = '0;
      reset();
    endfunction

    local function void go_idle();
      running_q = 1'b0;
      lane_q = LSM_LANE_A;
      bit_q = 0;
      wait_q = 0;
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
      selftest_bit_q = LSM_BIT_NONE;
      out_valid_q = 1'b0;
      out_data_q = '0;
      // the power-on self-test needs no request: step 0 runs from reset
      go_idle();
      running_q = 1'b1;
      done_q = 1'b0;
      pass_q = 1'b0;
      cycle = 0;
      selftest_cycles = 0;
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

    function logic running();
      return running_q;
    endfunction

    function int unsigned step_lane();
      return lane_q;
    endfunction

    function int unsigned step_bit();
      return bit_q;
    endfunction

    // The step number of the table, or -1 while idle.
    function int step_number();
      return running_q ? int'(lsm_step_index(lane_q, bit_q)) : -1;
    endfunction

    local function lsm_cause_t priority_cause(logic primary_fail_safe, lsm_group_vec_t mismatch,
                                              lsm_group_vec_t selftest_fail,
                                              lsm_group_vec_t inject_b, logic fetch_timeout);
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
      if (fetch_timeout) return lsm_no_fetch_cause(lane_q);
      return LSM_CAUSE_NONE;
    endfunction

    function void evaluate(lsm_inputs_t now);
      lsm_obs_t primary_delayed;
      lsm_obs_t shadow_copy[LSM_NUM_LANES];
      lsm_obs_t inject_mask[LSM_NUM_LANES];
      lsm_group_vec_t inject[LSM_NUM_LANES];
      lsm_group_vec_t flag[LSM_NUM_LANES];
      lsm_group_vec_t quiet[LSM_NUM_LANES];
      lsm_obs_t blind[LSM_NUM_LANES];
      logic no_fetch[LSM_NUM_LANES];
      logic [LSM_STREAM_W-1:0] stream_now;
      logic [LSM_STREAM_W-1:0] shadow_stream;
      logic code_step;
      logic both_fetch;

      inputs = now;
      stream_now = {now.in_valid, now.in_data, now.out_credit};
      primary_delayed = (delay_cycles == 0) ? now.primary_obs : primary_line[delay_cycles-1];
      shadow_stream = (delay_cycles == 0) ? stream_now : stream_line[delay_cycles-1];

      code_step = running_q && lsm_is_code_bit(bit_q);
      both_fetch = !primary_delayed[LSM_PSEN_N_BIT] && !now.shadow_obs[LSM_PSEN_N_BIT];
      nets.check = !code_step || both_fetch;
      nets.fetch_timeout = code_step && !both_fetch && wait_q == LSM_FETCH_WAIT - 1;

      quiet[LSM_LANE_A] = now.quiet_a;
      quiet[LSM_LANE_B] = now.quiet_b;
      blind[LSM_LANE_A] = now.blind_a;
      blind[LSM_LANE_B] = now.blind_b;
      no_fetch[LSM_LANE_A] = now.no_fetch_a;
      no_fetch[LSM_LANE_B] = now.no_fetch_b;
      for (int unsigned lane = 0; lane < LSM_NUM_LANES; lane++) begin
        lsm_obs_t difference;
        logic fetch;
        inject_mask[lane] = '0;
        inject[lane] = '0;
        if (running_q && lane_q == lane) begin
          inject_mask[lane][bit_q] = 1'b1;
          inject[lane][lsm_group_of_bit(bit_q)] = 1'b1;
        end
        shadow_copy[lane] = now.shadow_obs ^ inject_mask[lane];
        // the lane's own qualifier reads the lane's copy
        fetch = !primary_delayed[LSM_PSEN_N_BIT] && !shadow_copy[lane][LSM_PSEN_N_BIT] &&
            !no_fetch[lane];
        difference = (primary_delayed ^ shadow_copy[lane]) & ~blind[lane];
        for (int unsigned group = 0; group < LSM_NUM_GROUPS; group++) begin
          lsm_obs_t compared;
          compared = lsm_group_bits(group);
          if (group == LSM_GROUP_CODE_BUS && fetch) compared |= LSM_CODE_BITS;
          flag[lane][group] = |(difference & compared) && !quiet[lane][group];
        end
      end

      nets.primary_delayed = primary_delayed;
      nets.inject_a = inject[LSM_LANE_A];
      nets.inject_b = inject[LSM_LANE_B];
      nets.inject_mask_a = inject_mask[LSM_LANE_A];
      nets.inject_mask_b = inject_mask[LSM_LANE_B];
      nets.flag_a = flag[LSM_LANE_A];
      nets.flag_b = flag[LSM_LANE_B];
      for (int unsigned group = 0; group < LSM_NUM_GROUPS; group++) begin
        // the lane under test stands aside; its twin keeps comparing
        nets.mismatch[group] = (nets.flag_a[group] && !nets.inject_a[group]) ||
            (nets.flag_b[group] && !nets.inject_b[group]);
        nets.selftest_fail[group] = nets.check && ((nets.inject_a[group] && !nets.flag_a[group]) ||
                                                   (nets.inject_b[group] && !nets.flag_b[group]));
      end
      nets.trip = now.primary_obs[LSM_FAIL_SAFE_BIT] || (|nets.mismatch) ||
          (|nets.selftest_fail) || nets.fetch_timeout;
      nets.trip_cause = priority_cause(
          now.primary_obs[LSM_FAIL_SAFE_BIT],
          nets.mismatch,
          nets.selftest_fail,
          nets.inject_b,
          nets.fetch_timeout
      );
      nets.step_bit = lsm_bit_t'(running_q ? bit_q : 0);
      nets.running = running_q;
      nets.lane = lane_q[0];
      nets.bit_index = lsm_bit_t'(bit_q);
      nets.wait_count = lsm_wait_t'(wait_q);
      nets.request_taken = now.selftest_req && !running_q && !fail_safe_q && !nets.trip;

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
      outputs.selftest_bit = selftest_bit_q;
    endfunction

    // The edge that ends the evaluated cycle, rst_ni high at it.
    function void clock_edge();
      logic released;
      logic stop;
      logic code_step;
      logic last_step;
      if (!inputs.rst_n) begin
        reset();
        return;
      end
      stop = nets.trip || fail_safe_q;
      released = nets.primary_delayed[LSM_OUT_VALID_BIT] && !stop;
      code_step = running_q && lsm_is_code_bit(bit_q);
      last_step = running_q && lane_q == LSM_LANE_B && bit_q == LSM_STEPS_PER_LANE - 1;

      if (stop) pass_q = 1'b0;
      else if (nets.request_taken) pass_q = 1'b0;
      else if (last_step && nets.check) pass_q = 1'b1;
      if (!fail_safe_q) begin
        cause_q = nets.trip ? nets.trip_cause : LSM_CAUSE_NONE;
        selftest_bit_q = (nets.trip && lsm_is_selftest_cause(nets.trip_cause)) ? lsm_bit_t'(bit_q) :
            LSM_BIT_NONE;
      end
      fail_safe_q = fail_safe_q || nets.trip;
      out_valid_q = released;
      if (released) out_data_q = nets.primary_delayed[LSM_OUT_DATA_LSB+:LSM_DATA_W];

      if (running_q) selftest_cycles++;
      if (stop) begin
        go_idle();
      end else if (!running_q) begin
        if (inputs.selftest_req) begin
          running_q = 1'b1;
          selftest_cycles = 0;
        end
      end else if (code_step && !nets.check) begin
        wait_q++;
      end else if (last_step) begin
        go_idle();
      end else if (bit_q == LSM_STEPS_PER_LANE - 1) begin
        lane_q = LSM_LANE_B;
        bit_q  = 0;
        wait_q = 0;
      end else begin
        bit_q++;
        wait_q = 0;
      end
      done_q = !running_q;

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
