// glint_lockstep_control: lane selection, trip collection and cause
// priority, the sticky fail-safe flop and cause register, the release flops
// of the output channel and the fail-safe gate of the input credit.
`include "glint_assert.svh"

module glint_lockstep_control
  import glint_lockstep_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  ls_group_vec_t   flag_a_i,
    input  ls_group_vec_t   flag_b_i,
    input  ls_group_vec_t   inject_a_i,
    input  ls_group_vec_t   inject_b_i,
    input  logic            primary_fail_safe_i,
    input  logic            primary_in_credit_i,
    input  ls_out_channel_t release_i,
    output logic            trip_o,
    output logic            fail_safe_o,
    output ls_cause_e       cause_o,
    output logic            out_valid_o,
    output ls_data_t        out_data_o,
    output logic            in_credit_o
);

  localparam ls_group_vec_t NO_GROUP = '0;

  // Observation nets named by the specification.
  ls_group_vec_t mismatch;
  ls_group_vec_t selftest_fail;

  ls_cause_e     cause_now;
  logic          release_now;

  logic          fail_safe_d;
  logic          fail_safe_q;
  ls_cause_e     cause_d;
  ls_cause_e     cause_q;
  logic          out_valid_d;
  logic          out_valid_q;
  ls_data_t      out_data_d;
  ls_data_t      out_data_q;

  // In the step of one lane, its twin alone stands for the group, so a real
  // difference still trips in the same cycle; elsewhere either lane trips.
  assign mismatch = (flag_a_i & ~inject_a_i) | (flag_b_i & ~inject_b_i);
  // The lane under test must flag the difference it was given.
  assign selftest_fail = (inject_a_i & ~flag_a_i) | (inject_b_i & ~flag_b_i);

  assign trip_o = primary_fail_safe_i || (mismatch != NO_GROUP) || (selftest_fail != NO_GROUP);

  // Cause of this cycle's sources, lowest value first: root causes before
  // the symptoms they raise, real differences before self-test failures
  // they can mask. It is NONE exactly when nothing trips, so it is computed
  // beside the trip OR rather than after it.
  always_comb begin
    cause_now = LS_CAUSE_NONE;
    if (primary_fail_safe_i) begin
      cause_now = LS_CAUSE_PRIMARY_FAIL_SAFE;
    end else if (mismatch[LS_GROUP_FAIL_SAFE]) begin
      cause_now = LS_CAUSE_MISMATCH_FAIL_SAFE;
    end else if (mismatch[LS_GROUP_CODE_BUS]) begin
      cause_now = LS_CAUSE_MISMATCH_CODE_BUS;
    end else if (mismatch[LS_GROUP_IN_CREDIT]) begin
      cause_now = LS_CAUSE_MISMATCH_IN_CREDIT;
    end else if (mismatch[LS_GROUP_OUT_CHANNEL]) begin
      cause_now = LS_CAUSE_MISMATCH_OUT_CHANNEL;
    end else if (selftest_fail[LS_GROUP_FAIL_SAFE]) begin
      cause_now = inject_a_i[LS_GROUP_FAIL_SAFE] ? LS_CAUSE_SELFTEST_FAIL_SAFE_A :
          LS_CAUSE_SELFTEST_FAIL_SAFE_B;
    end else if (selftest_fail[LS_GROUP_CODE_BUS]) begin
      cause_now = inject_a_i[LS_GROUP_CODE_BUS] ? LS_CAUSE_SELFTEST_CODE_BUS_A :
          LS_CAUSE_SELFTEST_CODE_BUS_B;
    end else if (selftest_fail[LS_GROUP_IN_CREDIT]) begin
      cause_now = inject_a_i[LS_GROUP_IN_CREDIT] ? LS_CAUSE_SELFTEST_IN_CREDIT_A :
          LS_CAUSE_SELFTEST_IN_CREDIT_B;
    end else if (selftest_fail[LS_GROUP_OUT_CHANNEL]) begin
      cause_now = inject_a_i[LS_GROUP_OUT_CHANNEL] ? LS_CAUSE_SELFTEST_OUT_CHANNEL_A :
          LS_CAUSE_SELFTEST_OUT_CHANNEL_B;
    end
  end

  // The first trip wins: fail-safe and cause load once and hold to reset.
  always_comb begin
    fail_safe_d = fail_safe_q || trip_o;
    cause_d     = fail_safe_q ? cause_q : cause_now;
  end

  // A flit leaves only from a comparison that matched in every group, and
  // never once fail-safe is set; the data flops hold between flits.
  assign release_now = release_i.valid && !trip_o && !fail_safe_q;

  always_comb begin
    out_valid_d = release_now;
    out_data_d  = release_now ? release_i.data : out_data_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_safe_q <= 1'b0;
      cause_q     <= LS_CAUSE_NONE;
      out_valid_q <= LS_SOLVER_OUT_VALID_RESET;
      out_data_q  <= LS_SOLVER_OUT_DATA_RESET;
    end else begin
      fail_safe_q <= fail_safe_d;
      cause_q     <= cause_d;
      out_valid_q <= out_valid_d;
      out_data_q  <= out_data_d;
    end
  end

  assign fail_safe_o = fail_safe_q;
  assign cause_o     = cause_q;
  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;
  // Undelayed, so the sender's credit loop keeps the solver's timing: an AND
  // of the primary's credit flop and the fail-safe flop, with nothing before
  // it. Reset clears both.
  assign in_credit_o = primary_in_credit_i && !fail_safe_q;

  `GLINT_ASSERT(a_no_release_after_trip, trip_o |=> !out_valid_o)
  `GLINT_ASSERT(a_no_release_in_fail_safe, !(fail_safe_o && out_valid_o))
  `GLINT_ASSERT(a_no_credit_in_fail_safe, !(fail_safe_o && in_credit_o))
  `GLINT_ASSERT(a_fail_safe_sticky, fail_safe_o |=> fail_safe_o)
  `GLINT_ASSERT(a_trip_sets_fail_safe, trip_o |=> fail_safe_o)
  `GLINT_ASSERT(a_cause_iff_fail_safe, (cause_o != LS_CAUSE_NONE) == fail_safe_o)
  `GLINT_ASSERT(a_cause_stable, fail_safe_o |=> $stable(cause_o))
  // Values 14 and 15 have no source.
  `GLINT_ASSERT(a_cause_known, cause_o <= LS_CAUSE_SELFTEST_OUT_CHANNEL_B)
  // A lane cannot be under test in two groups at once, so at most one
  // self-test cause can be present.
  `GLINT_ASSERT(a_one_selftest_fail, $onehot0(selftest_fail))
  `GLINT_ASSERT(a_known_trip_sources, !$isunknown({primary_fail_safe_i, flag_a_i, flag_b_i}))
  `GLINT_ASSERT_RESET(
      a_control_reset,
      !fail_safe_o && cause_o == LS_CAUSE_NONE && !out_valid_o && out_data_o == LS_SOLVER_OUT_DATA_RESET && in_credit_o == primary_in_credit_i)

endmodule
