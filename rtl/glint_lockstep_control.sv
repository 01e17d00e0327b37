// glint_lockstep_control: lane selection, trip collection and cause
// priority, the sticky fail-safe flop, the cause and failing-bit registers,
// the release flops of the output channel and the fail-safe gate of the
// input credit.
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
    input  logic            check_i,
    input  logic            fetch_timeout_i,
    input  ls_bit_t         step_bit_i,
    input  logic            primary_fail_safe_i,
    input  logic            primary_in_credit_i,
    input  ls_out_channel_t release_i,
    output logic            trip_o,
    output logic            fail_safe_o,
    output ls_cause_e       cause_o,
    output ls_bit_t         selftest_bit_o,
    output logic            out_valid_o,
    output ls_data_t        out_data_o,
    output logic            in_credit_o
);

  localparam ls_group_vec_t NO_GROUP = '0;

  // Observation nets named by the specification.
  ls_group_vec_t mismatch;
  ls_group_vec_t selftest_fail;

  ls_cause_e     cause_now;
  logic          real_trip;
  logic          selftest_trip;
  logic          release_now;

  logic          fail_safe_d;
  logic          fail_safe_q;
  ls_cause_e     cause_d;
  ls_cause_e     cause_q;
  ls_bit_t       selftest_bit_d;
  ls_bit_t       selftest_bit_q;
  logic          out_valid_d;
  logic          out_valid_q;
  ls_data_t      out_data_d;
  ls_data_t      out_data_q;

  // In a step of one lane, its twin alone stands for the group, so a real
  // difference still trips in the same cycle; elsewhere either lane trips.
  assign mismatch = (flag_a_i & ~inject_a_i) | (flag_b_i & ~inject_b_i);
  // The lane under test must flag the bit it was given, in a cycle in which
  // that bit is compared.
  assign selftest_fail = check_i ? ((inject_a_i & ~flag_a_i) | (inject_b_i & ~flag_b_i)) : NO_GROUP;

  assign real_trip = primary_fail_safe_i || (mismatch != NO_GROUP);
  assign selftest_trip = (selftest_fail != NO_GROUP) || fetch_timeout_i;
  assign trip_o = real_trip || selftest_trip;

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
    end else if (fetch_timeout_i) begin
      // The bound only runs out in a code-byte step.
      cause_now = inject_a_i[LS_GROUP_CODE_BUS] ? LS_CAUSE_SELFTEST_NO_FETCH_A :
          LS_CAUSE_SELFTEST_NO_FETCH_B;
    end
  end

  // The first trip wins: fail-safe, cause and failing bit load once and hold
  // to reset. The bit is kept only when a self-test cause is the one
  // recorded, which is when no real source is present; that select sits
  // beside the priority encoder, from the same sources.
  always_comb begin
    fail_safe_d = fail_safe_q || trip_o;
    cause_d = fail_safe_q ? cause_q : cause_now;
    selftest_bit_d = fail_safe_q ? selftest_bit_q :
        (selftest_trip && !real_trip) ? step_bit_i : LS_BIT_NONE;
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
      fail_safe_q    <= 1'b0;
      cause_q        <= LS_CAUSE_NONE;
      selftest_bit_q <= LS_BIT_NONE;
      out_valid_q    <= LS_SOLVER_OUT_VALID_RESET;
      out_data_q     <= LS_SOLVER_OUT_DATA_RESET;
    end else begin
      fail_safe_q    <= fail_safe_d;
      cause_q        <= cause_d;
      selftest_bit_q <= selftest_bit_d;
      out_valid_q    <= out_valid_d;
      out_data_q     <= out_data_d;
    end
  end

  assign fail_safe_o    = fail_safe_q;
  assign cause_o        = cause_q;
  assign selftest_bit_o = selftest_bit_q;
  assign out_valid_o    = out_valid_q;
  assign out_data_o     = out_data_q;
  // Undelayed, so the sender's credit loop keeps the solver's timing: an AND
  // of the primary's credit flop and the fail-safe flop, with nothing before
  // it. Reset clears both.
  assign in_credit_o    = primary_in_credit_i && !fail_safe_q;

  `GLINT_ASSERT(a_no_release_after_trip, trip_o |=> !out_valid_o)
  `GLINT_ASSERT(a_no_release_in_fail_safe, !(fail_safe_o && out_valid_o))
  `GLINT_ASSERT(a_no_credit_in_fail_safe, !(fail_safe_o && in_credit_o))
  `GLINT_ASSERT(a_fail_safe_sticky, fail_safe_o |=> fail_safe_o)
  `GLINT_ASSERT(a_trip_sets_fail_safe, trip_o |=> fail_safe_o)
  `GLINT_ASSERT(a_cause_iff_fail_safe, (cause_o != LS_CAUSE_NONE) == fail_safe_o)
  `GLINT_ASSERT(a_cause_stable, fail_safe_o |=> $stable(cause_o))
  `GLINT_ASSERT(a_bit_iff_selftest_cause, (selftest_bit_o != LS_BIT_NONE) == ls_is_selftest_cause(
                cause_o))
  `GLINT_ASSERT(a_bit_stable, fail_safe_o |=> $stable(selftest_bit_o))
  `GLINT_ASSERT(a_bit_legal, (selftest_bit_o == LS_BIT_NONE) || (selftest_bit_o <= LS_BIT_LAST))
  `GLINT_ASSERT(a_unchecked_no_fail, !check_i |-> (selftest_fail == NO_GROUP))
  // One step runs at a time, and it is either checked or waiting, so at most
  // one self-test cause can be present.
  `GLINT_ASSERT(a_one_selftest_fail, $onehot0({selftest_fail, fetch_timeout_i}))
  `GLINT_ASSERT(a_known_trip_sources, !$isunknown({primary_fail_safe_i, flag_a_i, flag_b_i,
                                                   check_i, fetch_timeout_i}))
  `GLINT_ASSERT_RESET(
      a_control_reset,
      !fail_safe_o && cause_o == LS_CAUSE_NONE && selftest_bit_o == LS_BIT_NONE && !out_valid_o && out_data_o == LS_SOLVER_OUT_DATA_RESET && in_credit_o == primary_in_credit_i)

endmodule
