// glint_lockstep_selftest: latent-fault self-test sequencer. At reset
// release and on request it steps through the eight compare lanes, one per
// cycle, injecting a difference into the lane under test.
`include "glint_assert.svh"

module glint_lockstep_selftest
  import glint_lockstep_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          req_i,
    input  logic          trip_i,
    input  logic          fail_safe_i,
    output ls_group_vec_t inject_a_o,
    output ls_group_vec_t inject_b_o,
    output logic          done_o,
    output logic          pass_o
);

  localparam ls_group_vec_t NO_GROUP = '0;

  // The state keeps the package's encoding, the one the benches observe and
  // the specification's flop count assumes; an unused value leaves through
  // the default branch to idle. A one-hot recoding would add five flops.
  ls_selftest_e state_d;
  (* fsm_encoding = "none" *)
  ls_selftest_e state_q;
  logic         done_d;
  logic         done_q;
  logic         pass_d;
  logic         pass_q;
  logic         stop;
  logic         request_taken;

  // Any trip ends a running self-test and keeps the sequencer idle: from
  // then on the comparator is failed safe and a test would prove nothing.
  assign stop          = trip_i || fail_safe_i;
  // The request is a level sampled every clock; it is taken only when idle
  // and healthy, and nothing is queued while a self-test runs.
  assign request_taken = (state_q == LS_SELFTEST_IDLE) && req_i && !stop;

  // Steps run group by group, lane A first, one per cycle.
  always_comb begin
    state_d = state_q;
    if (stop) begin
      state_d = LS_SELFTEST_IDLE;
    end else begin
      unique case (state_q)
        LS_SELFTEST_IDLE:          state_d = req_i ? LS_SELFTEST_FIRST : LS_SELFTEST_IDLE;
        LS_SELFTEST_FAIL_SAFE_A:   state_d = LS_SELFTEST_FAIL_SAFE_B;
        LS_SELFTEST_FAIL_SAFE_B:   state_d = LS_SELFTEST_CODE_BUS_A;
        LS_SELFTEST_CODE_BUS_A:    state_d = LS_SELFTEST_CODE_BUS_B;
        LS_SELFTEST_CODE_BUS_B:    state_d = LS_SELFTEST_IN_CREDIT_A;
        LS_SELFTEST_IN_CREDIT_A:   state_d = LS_SELFTEST_IN_CREDIT_B;
        LS_SELFTEST_IN_CREDIT_B:   state_d = LS_SELFTEST_OUT_CHANNEL_A;
        LS_SELFTEST_OUT_CHANNEL_A: state_d = LS_SELFTEST_OUT_CHANNEL_B;
        LS_SELFTEST_OUT_CHANNEL_B: state_d = LS_SELFTEST_IDLE;
        default:                   state_d = LS_SELFTEST_IDLE;
      endcase
    end
  end

  // Pass means the last self-test ran all its steps and nothing has tripped
  // since; a new self-test clears it until it completes.
  always_comb begin
    done_d = (state_d == LS_SELFTEST_IDLE);
    pass_d = pass_q;
    if (stop || request_taken) begin
      pass_d = 1'b0;
    end else if (state_q == LS_SELFTEST_LAST) begin
      pass_d = 1'b1;
    end
  end

  // The reset state is the first step: the power-on self-test needs no
  // request.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LS_SELFTEST_FIRST;
      done_q  <= 1'b0;
      pass_q  <= 1'b0;
    end else begin
      state_q <= state_d;
      done_q  <= done_d;
      pass_q  <= pass_d;
    end
  end

  // Decoded from the state flop alone, so the path from trip into the
  // sequencer ends in a flop and cannot loop back into the lanes.
  assign inject_a_o = ls_selftest_inject(state_q, LS_LANE_A);
  assign inject_b_o = ls_selftest_inject(state_q, LS_LANE_B);
  assign done_o     = done_q;
  assign pass_o     = pass_q;

  `GLINT_ASSERT(a_done_iff_idle, done_o == (state_q == LS_SELFTEST_IDLE))
  `GLINT_ASSERT(a_pass_needs_done, pass_o |-> done_o)
  `GLINT_ASSERT(a_idle_after_trip, trip_i |=> (state_q == LS_SELFTEST_IDLE))
  `GLINT_ASSERT(
      a_steps_in_order,
      (state_q != LS_SELFTEST_IDLE && !stop) |=> (($past(state_q)
      == LS_SELFTEST_LAST) ? (state_q == LS_SELFTEST_IDLE) : (state_q == ls_selftest_e'($past
      (state_q) + 4'd1))))
  `GLINT_ASSERT(
      a_no_injection_idle,
      (state_q == LS_SELFTEST_IDLE) |-> (inject_a_o == NO_GROUP && inject_b_o == NO_GROUP))
  `GLINT_ASSERT(a_state_legal, state_q <= LS_SELFTEST_LAST)
  `GLINT_ASSERT(a_known_request, !$isunknown(req_i))
  `GLINT_ASSERT_RESET(a_selftest_reset, state_q == LS_SELFTEST_FIRST && !done_o && !pass_o)

endmodule
