// glint_vital_fresh_timer: command freshness timer of glint_vital_driver.
// Counts the quiet cycles since the last taken flit and flags the expiry.
`include "glint_assert.svh"

module glint_vital_fresh_timer
  import glint_vital_pkg::*;
#(
    parameter int unsigned REFRESH_CYCLES = 8192,
    // Derived; not to be overridden.
    localparam int unsigned FRESH_W = vital_count_width(REFRESH_CYCLES)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               flit_taken_i,
    output logic               expired_o,
    output logic [FRESH_W-1:0] fresh_count_o
);

  `GLINT_STATIC_RANGE(g_refresh_cycles_range, REFRESH_CYCLES, REFRESH_CYCLES_MIN,
                      REFRESH_CYCLES_MAX)

  typedef logic [FRESH_W-1:0] fresh_count_t;

  localparam fresh_count_t FRESH_START = '0;
  localparam fresh_count_t FRESH_ONE = fresh_count_t'(1);
  localparam fresh_count_t FRESH_LIMIT = fresh_count_t'(REFRESH_CYCLES);

  fresh_count_t fresh_count_d;
  fresh_count_t fresh_count_q;
  logic         at_limit;

  // A compare of the count flop alone: the expiry never depends on this
  // cycle's flit, so a late flit is applied and still reported stale.
  assign at_limit = (fresh_count_q == FRESH_LIMIT);

  // Counts like the solver's watchdog: 0 in the cycle after a taken flit,
  // one more in every quiet cycle, held at the limit so it cannot wrap into
  // a fresh-looking value.
  always_comb begin
    fresh_count_d = fresh_count_q;
    if (flit_taken_i) begin
      fresh_count_d = FRESH_START;
    end else if (!at_limit) begin
      fresh_count_d = fresh_count_q + FRESH_ONE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_count_q <= FRESH_START;
    end else begin
      fresh_count_q <= fresh_count_d;
    end
  end

  assign expired_o     = at_limit;
  assign fresh_count_o = fresh_count_q;

  // Zero-extended so that the check is not constant when the limit fills the
  // count width.
  `GLINT_ASSERT(a_count_max, {1'b0, fresh_count_q} <= {1'b0, FRESH_LIMIT})
  `GLINT_ASSERT(a_restart_after_flit, flit_taken_i |=> (fresh_count_o == FRESH_START))
  `GLINT_ASSERT(a_count_grows, !flit_taken_i |=> (fresh_count_o != FRESH_START))
  `GLINT_ASSERT(a_hold_at_limit, (!flit_taken_i && at_limit) |=> expired_o)
  `GLINT_ASSERT(a_known_flit, !$isunknown(flit_taken_i))
  `GLINT_ASSERT_RESET(a_reset_values, fresh_count_q == FRESH_START && !expired_o)

endmodule
