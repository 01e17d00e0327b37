// glint_lockstep_pkg: limits, the solver's reset output values, the observation
// bundle that is delayed and compared, its bit positions, compare groups, trip
// causes and the walking self-test of the glint_lockstep comparator. It stands
// alone: the comparator needs none of the solver's units or its package.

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

  // Compare groups. After the primary's own fail-safe, this order is the
  // cause priority: a solver that fails safe also raises psen_n and stops
  // its credits in the same cycle, and the fail-safe group names that root
  // cause rather than its symptoms.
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

  // Code-bus group, 24 bits. The code byte is compared only in cycles in
  // which both solvers fetch (psen_n low on both), the rest in every cycle.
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

  // Bit positions in ls_obs_t: the self-test walks them in this order, and
  // the failing-bit register names a bit by its position.
  typedef logic [$clog2(LS_OBS_W)-1:0] ls_bit_t;

  localparam int unsigned LS_OUT_CHANNEL_POS = 1;
  localparam int unsigned LS_IN_CREDIT_POS = LS_OUT_CHANNEL_POS + LS_OUT_CHANNEL_W;
  localparam int unsigned LS_CODE_BUS_POS = LS_IN_CREDIT_POS + 1;
  localparam int unsigned LS_PSEN_N_POS = LS_CODE_BUS_POS + LS_ADDR_W;

  localparam ls_bit_t LS_FAIL_SAFE_BIT = ls_bit_t'(0);
  localparam ls_bit_t LS_OUT_CHANNEL_LSB = ls_bit_t'(LS_OUT_CHANNEL_POS);
  localparam ls_bit_t LS_IN_CREDIT_BIT = ls_bit_t'(LS_IN_CREDIT_POS);
  localparam ls_bit_t LS_CODE_BUS_LSB = ls_bit_t'(LS_CODE_BUS_POS);
  localparam ls_bit_t LS_PSEN_N_BIT = ls_bit_t'(LS_PSEN_N_POS);
  localparam ls_bit_t LS_CODE_LSB = ls_bit_t'(LS_PSEN_N_POS + 1);
  localparam ls_bit_t LS_BIT_LAST = ls_bit_t'(LS_OBS_W - 1);
  // No bundle has this bit: the failing-bit register's value while no
  // self-test step has failed.
  localparam ls_bit_t LS_BIT_NONE = '1;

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
  // Every value of the four bits is a cause.
  typedef enum logic [3:0] {
    LS_CAUSE_NONE                   = 4'd0,
    LS_CAUSE_PRIMARY_FAIL_SAFE      = 4'd1,   // primary's fail_safe_o, undelayed
    LS_CAUSE_MISMATCH_FAIL_SAFE     = 4'd2,   // in practice: the shadow failed safe
    LS_CAUSE_MISMATCH_CODE_BUS      = 4'd3,
    LS_CAUSE_MISMATCH_IN_CREDIT     = 4'd4,
    LS_CAUSE_MISMATCH_OUT_CHANNEL   = 4'd5,
    LS_CAUSE_SELFTEST_FAIL_SAFE_A   = 4'd6,   // a lane did not flag its injected bit
    LS_CAUSE_SELFTEST_FAIL_SAFE_B   = 4'd7,
    LS_CAUSE_SELFTEST_CODE_BUS_A    = 4'd8,
    LS_CAUSE_SELFTEST_CODE_BUS_B    = 4'd9,
    LS_CAUSE_SELFTEST_IN_CREDIT_A   = 4'd10,
    LS_CAUSE_SELFTEST_IN_CREDIT_B   = 4'd11,
    LS_CAUSE_SELFTEST_OUT_CHANNEL_A = 4'd12,
    LS_CAUSE_SELFTEST_OUT_CHANNEL_B = 4'd13,
    LS_CAUSE_SELFTEST_NO_FETCH_A    = 4'd14,  // a code-byte step met no fetch
    LS_CAUSE_SELFTEST_NO_FETCH_B    = 4'd15
  } ls_cause_e;

  localparam ls_cause_e LS_CAUSE_SELFTEST_FIRST = LS_CAUSE_SELFTEST_FAIL_SAFE_A;

  // Self-test sequencer: running or idle. The step itself is a lane and a
  // bundle bit; the reset state is running at the first step, so the
  // power-on self-test needs no request.
  typedef enum logic {
    LS_SELFTEST_IDLE = 1'b0,
    LS_SELFTEST_RUN  = 1'b1
  } ls_selftest_e;

  // One step per bundle bit and lane: 35 in lane A, then 35 in lane B.
  localparam int unsigned LS_SELFTEST_STEPS = 2 * LS_OBS_W;

  // A code-byte step is checked in a cycle in which both solvers fetch, and
  // waits for one at most this many cycles, its last included. A running
  // pair fetches in every cycle, so a step that runs out of the bound means
  // that neither solver fetched while nothing else tripped.
  localparam int unsigned LS_SELFTEST_FETCH_WAIT = 16;
  typedef logic [$clog2(LS_SELFTEST_FETCH_WAIT)-1:0] ls_wait_t;
  localparam ls_wait_t LS_WAIT_NONE = '0;
  localparam ls_wait_t LS_WAIT_LAST = ls_wait_t'(LS_SELFTEST_FETCH_WAIT - 1);

  // The compare group a bundle bit belongs to. Each group's bits are
  // contiguous in ls_obs_t.
  function automatic ls_group_e ls_bit_group(input ls_bit_t bit_index);
    if (bit_index == LS_FAIL_SAFE_BIT) begin
      return LS_GROUP_FAIL_SAFE;
    end else if (bit_index < LS_IN_CREDIT_BIT) begin
      return LS_GROUP_OUT_CHANNEL;
    end else if (bit_index == LS_IN_CREDIT_BIT) begin
      return LS_GROUP_IN_CREDIT;
    end
    return LS_GROUP_CODE_BUS;
  endfunction

  // The one bundle bit a lane flips in the step of bit_index.
  function automatic ls_obs_t ls_bit_mask(input ls_bit_t bit_index);
    return ls_obs_t'(LS_OBS_W'(1) << bit_index);
  endfunction

  // Self-test causes: a step failed or a code-byte step met no fetch.
  function automatic logic ls_is_selftest_cause(input ls_cause_e cause);
    return cause >= LS_CAUSE_SELFTEST_FIRST;
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */
