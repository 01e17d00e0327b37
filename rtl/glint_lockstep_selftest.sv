// glint_lockstep_selftest: latent-fault self-test sequencer. At reset release
// and on request it walks one injected difference over every bundle bit in
// lane A, then in lane B, one step a clock; a code-byte step waits, within a
// bound, for a cycle in which both solvers fetch.
`include "glint_assert.svh"

module glint_lockstep_selftest
  import glint_lockstep_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          req_i,
    input  logic          trip_i,
    input  logic          fail_safe_i,
    input  logic          primary_psen_n_i,
    input  logic          shadow_psen_n_i,
    output ls_group_vec_t inject_a_o,
    output ls_group_vec_t inject_b_o,
    output ls_obs_t       inject_mask_a_o,
    output ls_obs_t       inject_mask_b_o,
    output logic          check_o,
    output logic          fetch_timeout_o,
    output ls_bit_t       step_bit_o,
    output logic          done_o,
    output logic          pass_o
);

  localparam ls_group_vec_t NO_GROUP = '0;
  localparam ls_obs_t NO_BITS = '0;
  localparam ls_bit_t FIRST_BIT = '0;
  localparam ls_bit_t BIT_ONE = ls_bit_t'(1);
  localparam ls_wait_t WAIT_ONE = ls_wait_t'(1);

  // The state keeps the package's encoding, the one the benches observe; the
  // step is the lane and the bundle bit, held at lane A, bit 0 while idle.
  ls_selftest_e  state_d;
  (* fsm_encoding = "none" *)
  ls_selftest_e  state_q;
  ls_lane_e      lane_d;
  ls_lane_e      lane_q;
  ls_bit_t       bit_d;
  ls_bit_t       bit_q;
  ls_wait_t      wait_d;
  ls_wait_t      wait_q;
  logic          done_d;
  logic          done_q;
  logic          pass_d;
  logic          pass_q;

  logic          running;
  logic          stop;
  logic          request_taken;
  logic          code_step;
  logic          both_fetch;
  logic          step_waits;
  logic          last_bit;
  ls_obs_t       bit_mask;
  ls_group_vec_t bit_group;

  assign running       = (state_q == LS_SELFTEST_RUN);
  // Any trip ends a running self-test and keeps the sequencer idle: from
  // then on the comparator is failed safe and a test would prove nothing.
  assign stop          = trip_i || fail_safe_i;
  // The request is a level sampled every clock; it is taken only when idle
  // and healthy, and nothing is queued while a self-test runs.
  assign request_taken = !running && req_i && !stop;

  // The code byte is compared only while both solvers fetch, so its steps
  // are checked only then. This decode is the sequencer's own, apart from
  // each lane's qualifier, which the step is there to prove.
  assign code_step     = running && (bit_q >= LS_CODE_LSB);
  assign both_fetch    = !primary_psen_n_i && !shadow_psen_n_i;
  assign step_waits    = code_step && !both_fetch;
  assign last_bit      = (bit_q == LS_BIT_LAST);

  // Steps run bit by bit in bundle order, lane A first; a code-byte step
  // stays while it waits for a fetch.
  always_comb begin
    state_d = state_q;
    lane_d  = lane_q;
    bit_d   = bit_q;
    wait_d  = wait_q;
    if (stop || !running) begin
      state_d = (request_taken) ? LS_SELFTEST_RUN : LS_SELFTEST_IDLE;
      lane_d  = LS_LANE_A;
      bit_d   = FIRST_BIT;
      wait_d  = LS_WAIT_NONE;
    end else if (step_waits) begin
      wait_d = wait_q + WAIT_ONE;
    end else begin
      wait_d = LS_WAIT_NONE;
      if (!last_bit) begin
        bit_d = bit_q + BIT_ONE;
      end else if (lane_q == LS_LANE_A) begin
        lane_d = LS_LANE_B;
        bit_d  = FIRST_BIT;
      end else begin
        state_d = LS_SELFTEST_IDLE;
        lane_d  = LS_LANE_A;
        bit_d   = FIRST_BIT;
      end
    end
  end

  // Pass means the last self-test checked all its steps and nothing has
  // tripped since; a new self-test clears it until it completes.
  always_comb begin
    done_d = (state_d == LS_SELFTEST_IDLE);
    pass_d = pass_q;
    if (stop || request_taken) begin
      pass_d = 1'b0;
    end else if (running && (lane_q == LS_LANE_B) && last_bit && !step_waits) begin
      pass_d = 1'b1;
    end
  end

  // The reset state is the first step: the power-on self-test needs no
  // request.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LS_SELFTEST_RUN;
      lane_q  <= LS_LANE_A;
      bit_q   <= FIRST_BIT;
      wait_q  <= LS_WAIT_NONE;
      done_q  <= 1'b0;
      pass_q  <= 1'b0;
    end else begin
      state_q <= state_d;
      lane_q  <= lane_d;
      bit_q   <= bit_d;
      wait_q  <= wait_d;
      done_q  <= done_d;
      pass_q  <= pass_d;
    end
  end

  // Decoded from the sequencer's flops alone, so the masks settle early in
  // the cycle and the path from trip into the sequencer ends in a flop.
  always_comb begin
    bit_group                      = NO_GROUP;
    bit_group[ls_bit_group(bit_q)] = 1'b1;
  end

  assign bit_mask        = ls_bit_mask(bit_q);
  assign inject_mask_a_o = (running && lane_q == LS_LANE_A) ? bit_mask : NO_BITS;
  assign inject_mask_b_o = (running && lane_q == LS_LANE_B) ? bit_mask : NO_BITS;
  assign inject_a_o      = (running && lane_q == LS_LANE_A) ? bit_group : NO_GROUP;
  assign inject_b_o      = (running && lane_q == LS_LANE_B) ? bit_group : NO_GROUP;
  assign check_o         = !step_waits;
  // The bound: a code-byte step that has not met a fetch by its last cycle
  // fails in it, so no step waits forever.
  assign fetch_timeout_o = step_waits && (wait_q == LS_WAIT_LAST);
  assign step_bit_o      = bit_q;
  assign done_o          = done_q;
  assign pass_o          = pass_q;

  `GLINT_ASSERT(a_done_iff_idle, done_o == !running)
  `GLINT_ASSERT(a_pass_needs_done, pass_o |-> done_o)
  `GLINT_ASSERT(a_idle_after_trip, trip_i |=> !running)
  // Step order: a waiting step stays with its count one up; otherwise the
  // next bit, lane B after lane A's last bit, and idle with pass after lane
  // B's.
  `GLINT_ASSERT(a_step_waits, (running && !stop && step_waits) |=> (running && $stable(lane_q)
                              && $stable(bit_q) && wait_q == $past(wait_q) + WAIT_ONE))
  `GLINT_ASSERT(a_step_next_bit,
                (running && !stop && !step_waits && !last_bit) |=> (running && $stable(lane_q)
                && bit_q == $past(bit_q) + BIT_ONE && wait_q == LS_WAIT_NONE))
  `GLINT_ASSERT(
      a_step_next_lane,
      (running && !stop && !step_waits && last_bit && lane_q == LS_LANE_A) |=> (running && lane_q == LS_LANE_B && bit_q == FIRST_BIT && wait_q == LS_WAIT_NONE))
  `GLINT_ASSERT(
      a_step_last,
      (running && !stop && !step_waits && last_bit && lane_q == LS_LANE_B) |=> (!running && pass_o))
  `GLINT_ASSERT(a_idle_step_zero,
                !running |-> (lane_q == LS_LANE_A && bit_q == FIRST_BIT && wait_q == LS_WAIT_NONE))
  `GLINT_ASSERT(a_bit_in_range, bit_q <= LS_BIT_LAST)
  `GLINT_ASSERT(a_wait_code_only, (wait_q != LS_WAIT_NONE) |-> code_step)
  `GLINT_ASSERT(
      a_mask_one_hot, running ? ($onehot({inject_mask_a_o, inject_mask_b_o})
      && ((lane_q == LS_LANE_A) ? inject_mask_a_o[bit_q] : inject_mask_b_o[bit_q])) : ({inject_mask_a_o, inject_mask_b_o} == {NO_BITS, NO_BITS}))
  `GLINT_ASSERT(a_known_request, !$isunknown(req_i))
  `GLINT_ASSERT_RESET(
      a_selftest_reset,
      running && lane_q == LS_LANE_A && bit_q == FIRST_BIT && wait_q == LS_WAIT_NONE && !done_o && !pass_o)

endmodule
