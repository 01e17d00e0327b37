// glint_link_counters: counters and first-error capture of glint_link_monitor.
// The cycle counter, the free-running flit number, the saturating flit,
// frame, credit and error counters, and the capture of the first error.
`include "glint_assert.svh"

module glint_link_counters
  import glint_link_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       ch_valid_i,
    input  data_t      ch_data_i,
    input  logic       ch_credit_i,
    input  logic       header_i,
    input  check_set_t errors_i,
    input  logic       clear_counters_i,
    input  logic       clear_capture_i,
    output cycle_t     cycle_o,
    output counters_t  counters_o,
    output capture_t   capture_o
);

  localparam cycle_t CYCLE_ZERO = '0;
  localparam cycle_t CYCLE_ONE = cycle_t'(1);
  localparam count_t COUNT_ZERO = '0;
  localparam count_t COUNT_ONE = count_t'(1);
  localparam counters_t COUNTERS_ZERO = '0;
  localparam capture_t CAPTURE_NONE = '0;
  localparam data_t DATA_NONE = '0;

  // CYCLE (observation point): t in cycle t, wrapping; never cleared, it is
  // the time base of the capture and of the credit stamps.
  cycle_t    cycle_q;
  // Flits seen before this cycle, wrapping; never cleared.
  count_t    flit_number_q;
  counters_t counters_d;
  counters_t counters_q;
  capture_t  capture_d;
  capture_t  capture_q;
  capture_t  capture_new;
  logic      any_error;
  logic      capture_load;

  // A counter that saturates instead of wrapping. An event in the cycle of
  // a clear is counted after it, so no event is lost to a clear.
  function automatic count_t count_next(input count_t count, input logic event_now,
                                        input logic clear);
    count_t next = count;
    if (clear) begin
      next = event_now ? COUNT_ONE : COUNT_ZERO;
    end else if (event_now && count != COUNT_MAX) begin
      next = count + COUNT_ONE;
    end
    return next;
  endfunction

  always_comb begin
    counters_d.flits   = count_next(counters_q.flits, ch_valid_i, clear_counters_i);
    counters_d.frames  = count_next(counters_q.frames, header_i, clear_counters_i);
    counters_d.credits = count_next(counters_q.credits, ch_credit_i, clear_counters_i);
    for (int unsigned check = 0; check < NUM_CHECKS; check++) begin
      counters_d.errors[check] =
          count_next(counters_q.errors[check], errors_i[check], clear_counters_i);
    end
  end

  // The capture takes the first cause cycle after reset or a clear; an
  // error in the cycle of the clear is that first one.
  assign any_error    = (errors_i != NO_CHECKS);
  assign capture_load = any_error && (!capture_q.valid || clear_capture_i);

  always_comb begin
    capture_new.valid = 1'b1;
    capture_new.kinds = errors_i;
    capture_new.kind  = link_lowest_kind(errors_i);
    capture_new.stamp = cycle_q;
    capture_new.flit  = flit_number_q;
    capture_new.data  = ch_valid_i ? ch_data_i : DATA_NONE;
  end

  always_comb begin
    capture_d = capture_q;
    if (capture_load) begin
      capture_d = capture_new;
    end else if (clear_capture_i) begin
      capture_d = CAPTURE_NONE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q       <= CYCLE_ZERO;
      flit_number_q <= COUNT_ZERO;
      counters_q    <= COUNTERS_ZERO;
      capture_q     <= CAPTURE_NONE;
    end else begin
      cycle_q       <= cycle_q + CYCLE_ONE;
      flit_number_q <= ch_valid_i ? flit_number_q + COUNT_ONE : flit_number_q;
      counters_q    <= counters_d;
      capture_q     <= capture_d;
    end
  end

  assign cycle_o    = cycle_q;
  assign counters_o = counters_q;
  assign capture_o  = capture_q;

`ifndef SYNTHESIS
  // The counters as one array: the struct is the flit, frame and credit
  // counters followed by the error counters, all 16 bits.
  localparam int unsigned NUM_COUNTERS = NUM_CHECKS + 3;

  typedef count_t [NUM_COUNTERS-1:0] count_array_t;

  // Each counter stays or steps by one, and one at FFFFh stays there.
  function automatic logic counters_step_ok(input counters_t current, input counters_t following);
    logic         ok = 1'b1;
    count_array_t current_all;
    count_array_t following_all;
    current_all   = count_array_t'(current);
    following_all = count_array_t'(following);
    for (int unsigned index = 0; index < NUM_COUNTERS; index++) begin
      if (current_all[index] == COUNT_MAX) begin
        ok = ok && (following_all[index] == COUNT_MAX);
      end else begin
        ok = ok && (following_all[index] == current_all[index] ||
                    following_all[index] == current_all[index] + COUNT_ONE);
      end
    end
    return ok;
  endfunction

  // After a clear every counter is 0, or 1 if it counted in that cycle.
  function automatic logic counters_cleared(input counters_t following);
    logic         ok = 1'b1;
    count_array_t following_all;
    following_all = count_array_t'(following);
    for (int unsigned index = 0; index < NUM_COUNTERS; index++) begin
      ok = ok && (following_all[index] <= COUNT_ONE);
    end
    return ok;
  endfunction

  logic counters_steady;
  logic counters_zeroed;
  assign counters_steady = counters_step_ok(counters_q, counters_d);
  assign counters_zeroed = counters_cleared(counters_d);
`endif

  `GLINT_ASSERT(a_counters_never_wrap, !clear_counters_i |-> counters_steady)
  `GLINT_ASSERT(a_counters_clear, clear_counters_i |-> counters_zeroed)
  `GLINT_ASSERT(a_counters_registered, 1'b1 |=> (counters_q == $past(counters_d)))
  `GLINT_ASSERT(a_capture_changes_by_cause, !(capture_load || clear_capture_i) |=> $stable
                                            (capture_q))
  `GLINT_ASSERT(a_capture_first_only, capture_load |-> (!capture_q.valid || clear_capture_i))
  `GLINT_ASSERT(a_capture_loaded, capture_load |=> (capture_q == $past(capture_new)))
  `GLINT_ASSERT(a_capture_kind_in_set, capture_q.valid |-> capture_q.kinds[capture_q.kind])
  `GLINT_ASSERT(a_capture_valid_or_zero, !capture_q.valid |-> (capture_q == CAPTURE_NONE))
  `GLINT_ASSERT(a_cycle_counts, 1'b1 |=> (cycle_q == $past(cycle_q) + CYCLE_ONE))
  `GLINT_ASSERT(a_known_events, !$isunknown({ch_valid_i, ch_credit_i, header_i, errors_i,
                                             clear_counters_i, clear_capture_i}))
  `GLINT_ASSERT_RESET(
      a_reset_values,
      cycle_q == CYCLE_ZERO && flit_number_q == COUNT_ZERO && counters_q == COUNTERS_ZERO && capture_q == CAPTURE_NONE)

endmodule
