// glint_supervisor: collects the trip causes of glint-solver, runs the output
// watchdog and holds the sticky fail-safe flop and the first trip cause.
`include "glint_assert.svh"

module glint_supervisor
  import glint_pkg::*;
#(
    parameter int unsigned WDOG_CYCLES = 4096
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        illegal_opcode_i,
    input  logic        in_overflow_i,
    input  logic        out_overflow_i,
    input  logic        flit_sent_i,
    output logic        halt_o,
    output logic        fail_safe_o,
    output trip_cause_e trip_cause_o
);

  `GLINT_STATIC_RANGE(g_wdog_cycles_range, WDOG_CYCLES, WDOG_CYCLES_MIN, WDOG_CYCLES_MAX)

  localparam int unsigned WDOG_W = count_width(WDOG_CYCLES);
  typedef logic [WDOG_W-1:0] wdog_count_t;
  localparam wdog_count_t WDOG_LIMIT = wdog_count_t'(WDOG_CYCLES);
  localparam wdog_count_t WDOG_ONE = wdog_count_t'(1);

  wdog_count_t wdog_count_d;
  wdog_count_t wdog_count_q;
  logic        fail_safe_d;
  logic        fail_safe_q;
  trip_cause_e trip_cause_d;
  trip_cause_e trip_cause_q;

  logic        wdog_trip;
  logic        any_trip;
  trip_cause_e trip_now;

  // The count equals the number of cycles since reset or since the cycle
  // after the last flit, so it reaches the limit after WDOG_CYCLES quiet
  // cycles. It holds at the limit and once fail-safe is set.
  assign wdog_trip = (wdog_count_q == WDOG_LIMIT);

  always_comb begin
    wdog_count_d = wdog_count_q;
    if (!fail_safe_q) begin
      if (flit_sent_i) begin
        wdog_count_d = '0;
      end else if (!wdog_trip) begin
        wdog_count_d = wdog_count_q + WDOG_ONE;
      end
    end
  end

  // Same-cycle causes are recorded in the priority order of trip_cause_e.
  always_comb begin
    trip_now = TRIP_NONE;
    if (illegal_opcode_i) begin
      trip_now = TRIP_ILLEGAL_OPCODE;
    end else if (in_overflow_i) begin
      trip_now = TRIP_IN_OVERFLOW;
    end else if (out_overflow_i) begin
      trip_now = TRIP_OUT_CREDIT_OVERFLOW;
    end else if (wdog_trip) begin
      trip_now = TRIP_WATCHDOG;
    end
  end

  assign any_trip = (trip_now != TRIP_NONE);

  // The first trip wins: cause and fail-safe load once and hold to reset.
  always_comb begin
    fail_safe_d  = fail_safe_q;
    trip_cause_d = trip_cause_q;
    if (!fail_safe_q && any_trip) begin
      fail_safe_d  = 1'b1;
      trip_cause_d = trip_now;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wdog_count_q <= '0;
      fail_safe_q  <= 1'b0;
      trip_cause_q <= TRIP_NONE;
    end else begin
      wdog_count_q <= wdog_count_d;
      fail_safe_q  <= fail_safe_d;
      trip_cause_q <= trip_cause_d;
    end
  end

  // Halt acts in the trip cycle itself, so the offending instruction never
  // retires and the output flops never load.
  assign halt_o       = any_trip || fail_safe_q;
  assign fail_safe_o  = fail_safe_q;
  assign trip_cause_o = trip_cause_q;

  `GLINT_ASSERT_RESET(a_reset_values,
                      wdog_count_q == '0 && !fail_safe_q && trip_cause_q == TRIP_NONE)
  `GLINT_ASSERT(a_fail_safe_sticky, fail_safe_o |=> fail_safe_o)
  `GLINT_ASSERT(a_halt_in_fail_safe, fail_safe_o |-> halt_o)
  `GLINT_ASSERT(a_trip_sets_fail_safe, any_trip |=> fail_safe_o)
  `GLINT_ASSERT(a_cause_stable, trip_cause_o != TRIP_NONE |=> $stable(trip_cause_o))
  `GLINT_ASSERT(a_cause_iff_fail_safe, (trip_cause_o != TRIP_NONE) == fail_safe_o)
  `GLINT_ASSERT(a_wdog_bounded, wdog_count_q <= WDOG_LIMIT)
  `GLINT_ASSERT(a_wdog_frozen_in_fail_safe, fail_safe_o |=> $stable(wdog_count_q))
  `GLINT_ASSERT(a_known_trip_sources, !$isunknown({illegal_opcode_i, in_overflow_i}))
  `GLINT_ASSERT(a_known_channel_inputs, !$isunknown({out_overflow_i, flit_sent_i}))

endmodule
