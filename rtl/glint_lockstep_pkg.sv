// glint_lockstep_pkg: limits, the solver's reset output values, the observation
// bundle that is delayed and compared, compare groups, trip causes and
// self-test steps of the glint_lockstep comparator. It stands alone: the
// comparator needs none of the solver's units or its package.

// A unit, or the package linted alone, uses only some of these constants;
// the whole block uses them all.
/* verilator lint_off UNUSEDPARAM */
package glint_lockstep_pkg;

  localparam int unsigned LS_DATA_W = 8;
  localparam int unsigned LS_ADDR_W = 15;

  typedef logic [LS_DATA_W-1:0] ls_data_t;
  typedef logic [LS_ADDR_W-1:0] ls_addr_t;

  // Legal range of DELAY_CYCLES, checked at elaboration. 0 is plain lockstep;
  // every stage costs 46 flops (bundle, input stream, shadow reset), and 8
  // stages (160 ns) already outlast the transients time diversity is for.
  localparam int unsigned LS_DELAY_CYCLES_MIN = 0;
  localparam int unsigned LS_DELAY_CYCLES_MAX = 8;
  localparam int unsigned LS_DELAY_CYCLES_DEFAULT = 2;

  // Compare groups. The order is the self-test order and, after the
  // primary's own fail-safe, the cause priority: a solver that fails safe
  // also raises psen_n and stops its credits in the same cycle, and the
  // fail-safe group names that root cause rather than its symptoms.
  typedef enum logic [1:0] {
    LS_GROUP_FAIL_SAFE   = 2'd0,
    LS_GROUP_CODE_BUS    = 2'd1,
    LS_GROUP_IN_CREDIT   = 2'd2,
    LS_GROUP_OUT_CHANNEL = 2'd3
  } ls_group_e;

  localparam int unsigned LS_NUM_GROUPS = 4;

  // One bit per compare group, indexed by ls_group_e.
  typedef logic [LS_NUM_GROUPS-1:0] ls_group_vec_t;

  // Every group is compared by two identical lanes, so that one can be
  // tested while the other keeps comparing.
  typedef enum logic {
    LS_LANE_A = 1'b0,
    LS_LANE_B = 1'b1
  } ls_lane_e;

  // Code-bus group, 24 bits. The address is in the low bits: bit 0, which
  // the self-test flips, is compared in every cycle, while the code byte is
  // compared only in cycles in which both solvers fetch (psen_n low on both).
  typedef struct packed {
    ls_data_t code;     // [23:16] byte the solver read from its store
    logic     psen_n;   // [15]
    ls_addr_t address;  // [14:0]
  } ls_code_bus_t;

  // Output-channel group, 9 bits, valid in bit 0. Data is compared in every
  // cycle: the solver's out_data_o is a flop that holds between flits.
  typedef struct packed {
    ls_data_t data;   // [8:1]
    logic     valid;  // [0]
  } ls_out_channel_t;

  // Everything the comparator sees of one solver, 35 bits. The primary's
  // copy goes through the delay line and meets the shadow's here.
  typedef struct packed {
    ls_code_bus_t    code_bus;     // [34:11]
    logic            in_credit;    // [10]
    ls_out_channel_t out_channel;  // [9:1]
    logic            fail_safe;    // [0]
  } ls_obs_t;

  // The system's inputs that reach the shadow DELAY_CYCLES late, 10 bits.
  typedef struct packed {
    logic     in_valid;    // [9]
    ls_data_t in_data;     // [8:1]
    logic     out_credit;  // [0]
  } ls_in_stream_t;

  localparam int unsigned LS_CODE_BUS_W = $bits(ls_code_bus_t);
  localparam int unsigned LS_OUT_CHANNEL_W = $bits(ls_out_channel_t);
  localparam int unsigned LS_OBS_W = $bits(ls_obs_t);
  localparam int unsigned LS_IN_STREAM_W = $bits(ls_in_stream_t);

  // The solver's outputs in reset and in its cycle 0. The delay line resets
  // to them, so the comparison is exact from the first cycle after reset.
  localparam ls_addr_t LS_SOLVER_ADDRESS_RESET = '0;
  localparam logic LS_SOLVER_PSEN_N_RESET = 1'b1;
  localparam logic LS_SOLVER_IN_CREDIT_RESET = 1'b0;
  localparam logic LS_SOLVER_OUT_VALID_RESET = 1'b0;
  localparam ls_data_t LS_SOLVER_OUT_DATA_RESET = '0;
  localparam logic LS_SOLVER_FAIL_SAFE_RESET = 1'b0;
  // The store drives no defined byte while psen_n is high; the value only
  // keeps the flops known, since psen_n = 1 masks it from the comparison.
  localparam ls_data_t LS_CODE_RESET = '0;

  localparam ls_obs_t LS_OBS_RESET = '{
      code_bus: '{
          code: LS_CODE_RESET,
          psen_n: LS_SOLVER_PSEN_N_RESET,
          address: LS_SOLVER_ADDRESS_RESET
      },
      in_credit: LS_SOLVER_IN_CREDIT_RESET,
      out_channel: '{data: LS_SOLVER_OUT_DATA_RESET, valid: LS_SOLVER_OUT_VALID_RESET},
      fail_safe: LS_SOLVER_FAIL_SAFE_RESET
  };

  // No flit, no data, no credit: what the shadow sees until the delay line
  // has filled.
  localparam ls_in_stream_t LS_IN_STREAM_RESET = '{
      in_valid: 1'b0,
      in_data: '0,
      out_credit: 1'b0
  };

  // Trip causes, ordered by priority when several are present in one cycle:
  // the lowest value wins. Kept in cause_o from the first trip until reset.
  typedef enum logic [3:0] {
    LS_CAUSE_NONE                   = 4'd0,
    LS_CAUSE_PRIMARY_FAIL_SAFE      = 4'd1,   // primary's fail_safe_o, undelayed
    LS_CAUSE_MISMATCH_FAIL_SAFE     = 4'd2,   // in practice: the shadow failed safe
    LS_CAUSE_MISMATCH_CODE_BUS      = 4'd3,
    LS_CAUSE_MISMATCH_IN_CREDIT     = 4'd4,
    LS_CAUSE_MISMATCH_OUT_CHANNEL   = 4'd5,
    LS_CAUSE_SELFTEST_FAIL_SAFE_A   = 4'd6,   // a lane did not flag its injection
    LS_CAUSE_SELFTEST_FAIL_SAFE_B   = 4'd7,
    LS_CAUSE_SELFTEST_CODE_BUS_A    = 4'd8,
    LS_CAUSE_SELFTEST_CODE_BUS_B    = 4'd9,
    LS_CAUSE_SELFTEST_IN_CREDIT_A   = 4'd10,
    LS_CAUSE_SELFTEST_IN_CREDIT_B   = 4'd11,
    LS_CAUSE_SELFTEST_OUT_CHANNEL_A = 4'd12,
    LS_CAUSE_SELFTEST_OUT_CHANNEL_B = 4'd13
  } ls_cause_e;

  // Self-test sequencer: one step per lane, group by group, lane A first.
  // The reset state is the first step, so the power-on self-test runs in
  // cycles 0 to 7 without a request.
  typedef enum logic [3:0] {
    LS_SELFTEST_IDLE          = 4'd0,
    LS_SELFTEST_FAIL_SAFE_A   = 4'd1,
    LS_SELFTEST_FAIL_SAFE_B   = 4'd2,
    LS_SELFTEST_CODE_BUS_A    = 4'd3,
    LS_SELFTEST_CODE_BUS_B    = 4'd4,
    LS_SELFTEST_IN_CREDIT_A   = 4'd5,
    LS_SELFTEST_IN_CREDIT_B   = 4'd6,
    LS_SELFTEST_OUT_CHANNEL_A = 4'd7,
    LS_SELFTEST_OUT_CHANNEL_B = 4'd8
  } ls_selftest_e;

  localparam ls_selftest_e LS_SELFTEST_FIRST = LS_SELFTEST_FAIL_SAFE_A;
  localparam ls_selftest_e LS_SELFTEST_LAST = LS_SELFTEST_OUT_CHANNEL_B;
  localparam int unsigned LS_SELFTEST_STEPS = 8;

  // Cause recorded when group's compare lanes flag a real difference.
  function automatic ls_cause_e ls_mismatch_cause(input ls_group_e group);
    case (group)
      LS_GROUP_FAIL_SAFE: return LS_CAUSE_MISMATCH_FAIL_SAFE;
      LS_GROUP_CODE_BUS: return LS_CAUSE_MISMATCH_CODE_BUS;
      LS_GROUP_IN_CREDIT: return LS_CAUSE_MISMATCH_IN_CREDIT;
      default: return LS_CAUSE_MISMATCH_OUT_CHANNEL;
    endcase
  endfunction

  // Cause recorded when the lane under test in a self-test step fails to
  // flag; LS_CAUSE_NONE when idle.
  function automatic ls_cause_e ls_selftest_cause(input ls_selftest_e step);
    case (step)
      LS_SELFTEST_FAIL_SAFE_A: return LS_CAUSE_SELFTEST_FAIL_SAFE_A;
      LS_SELFTEST_FAIL_SAFE_B: return LS_CAUSE_SELFTEST_FAIL_SAFE_B;
      LS_SELFTEST_CODE_BUS_A: return LS_CAUSE_SELFTEST_CODE_BUS_A;
      LS_SELFTEST_CODE_BUS_B: return LS_CAUSE_SELFTEST_CODE_BUS_B;
      LS_SELFTEST_IN_CREDIT_A: return LS_CAUSE_SELFTEST_IN_CREDIT_A;
      LS_SELFTEST_IN_CREDIT_B: return LS_CAUSE_SELFTEST_IN_CREDIT_B;
      LS_SELFTEST_OUT_CHANNEL_A: return LS_CAUSE_SELFTEST_OUT_CHANNEL_A;
      LS_SELFTEST_OUT_CHANNEL_B: return LS_CAUSE_SELFTEST_OUT_CHANNEL_B;
      default: return LS_CAUSE_NONE;
    endcase
  endfunction

  // Groups whose given lane takes the injection in a step: one bit for the
  // lane under test, none for the other lane and none when idle.
  function automatic ls_group_vec_t ls_selftest_inject(input ls_selftest_e step,
                                                       input ls_lane_e lane);
    ls_group_vec_t inject;
    inject = '0;
    case (step)
      LS_SELFTEST_FAIL_SAFE_A: inject[LS_GROUP_FAIL_SAFE] = (lane == LS_LANE_A);
      LS_SELFTEST_FAIL_SAFE_B: inject[LS_GROUP_FAIL_SAFE] = (lane == LS_LANE_B);
      LS_SELFTEST_CODE_BUS_A: inject[LS_GROUP_CODE_BUS] = (lane == LS_LANE_A);
      LS_SELFTEST_CODE_BUS_B: inject[LS_GROUP_CODE_BUS] = (lane == LS_LANE_B);
      LS_SELFTEST_IN_CREDIT_A: inject[LS_GROUP_IN_CREDIT] = (lane == LS_LANE_A);
      LS_SELFTEST_IN_CREDIT_B: inject[LS_GROUP_IN_CREDIT] = (lane == LS_LANE_B);
      LS_SELFTEST_OUT_CHANNEL_A: inject[LS_GROUP_OUT_CHANNEL] = (lane == LS_LANE_A);
      LS_SELFTEST_OUT_CHANNEL_B: inject[LS_GROUP_OUT_CHANNEL] = (lane == LS_LANE_B);
      default: inject = '0;
    endcase
    return inject;
  endfunction

  // Bits a lane flips in its copy of the shadow's bundle: bit 0 of each
  // injected group (fail_safe, address[0], in_credit, out valid).
  function automatic ls_obs_t ls_inject_mask(input ls_group_vec_t inject);
    ls_obs_t mask;
    mask                     = '0;
    mask.fail_safe           = inject[LS_GROUP_FAIL_SAFE];
    mask.code_bus.address[0] = inject[LS_GROUP_CODE_BUS];
    mask.in_credit           = inject[LS_GROUP_IN_CREDIT];
    mask.out_channel.valid   = inject[LS_GROUP_OUT_CHANNEL];
    return mask;
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */
