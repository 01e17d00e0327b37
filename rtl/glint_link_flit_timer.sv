// glint_link_flit_timer: flit timeout of glint_link_monitor. Counts the
// cycles in a row in which the sender holds a credit and sends nothing, and
// flags the FLIT_TIMEOUT_CYCLES-th one, once per stretch.
`include "glint_assert.svh"

module glint_link_flit_timer
  import glint_link_pkg::*;
#(
    parameter int unsigned FLIT_TIMEOUT_CYCLES = 4096
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic ch_valid_i,
    input  logic holds_credit_i,
    output logic flit_timeout_o
);

  `GLINT_STATIC_RANGE(g_flit_timeout_cycles_range, FLIT_TIMEOUT_CYCLES, TIMEOUT_CYCLES_MIN,
                      TIMEOUT_CYCLES_MAX)

  // The count holds the idle cycles of the stretch before this one, at most
  // FLIT_TIMEOUT_CYCLES - 1: the cycle that finds it there is the cause.
  localparam int unsigned IDLE_W = link_count_width(FLIT_TIMEOUT_CYCLES - 1);

  typedef logic [IDLE_W-1:0] idle_count_t;

  localparam idle_count_t IDLE_NONE = '0;
  localparam idle_count_t IDLE_ONE = idle_count_t'(1);
  localparam idle_count_t IDLE_LIMIT = idle_count_t'(FLIT_TIMEOUT_CYCLES - 1);

  idle_count_t idle_count_d;
  idle_count_t idle_count_q;
  logic        fired_d;
  logic        fired_q;
  logic        idle;
  logic        at_limit;

  // A flit, or a cycle with no credit held, ends the stretch.
  assign idle           = holds_credit_i && !ch_valid_i;
  assign at_limit       = (idle_count_q == IDLE_LIMIT);

  // One error per stretch: the fired bit re-arms only when the stretch ends.
  assign flit_timeout_o = idle && at_limit && !fired_q;

  // The count stops at the limit, so a stretch of any length cannot wrap it.
  always_comb begin
    idle_count_d = IDLE_NONE;
    fired_d      = 1'b0;
    if (idle) begin
      idle_count_d = at_limit ? idle_count_q : idle_count_q + IDLE_ONE;
      fired_d      = fired_q || at_limit;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_count_q <= IDLE_NONE;
      fired_q      <= 1'b0;
    end else begin
      idle_count_q <= idle_count_d;
      fired_q      <= fired_d;
    end
  end

  // Zero-extended so that the check is not constant when the limit fills the
  // count width.
  `GLINT_ASSERT(a_count_max, {1'b0, idle_count_q} <= {1'b0, IDLE_LIMIT})
  `GLINT_ASSERT(a_fired_at_limit, fired_q |-> at_limit)
  `GLINT_ASSERT(a_fire_once, flit_timeout_o |=> (fired_q && !flit_timeout_o))
  `GLINT_ASSERT(a_stretch_ends, !idle |=> (idle_count_q == IDLE_NONE && !fired_q))
  `GLINT_ASSERT(a_stretch_counts, (idle && !at_limit) |=> (idle_count_q == $past(idle_count_q)
                                  + IDLE_ONE))
  `GLINT_ASSERT(a_known_inputs, !$isunknown({ch_valid_i, holds_credit_i}))
  `GLINT_ASSERT_RESET(a_reset_values, idle_count_q == IDLE_NONE && !fired_q)

endmodule
