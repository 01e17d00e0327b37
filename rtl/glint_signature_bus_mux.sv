// glint_signature_bus_mux: code-bus mux of glint_signature_checker toward the
// store. The checker's read request until a pass, the solver's after it; the
// select is a flop, set once by the pass and cleared only by reset.
`include "glint_assert.svh"

module glint_signature_bus_mux
  import glint_signature_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          hand_over_i,
    input  code_request_t check_bus_i,
    input  code_request_t solver_bus_i,
    output code_request_t store_bus_o,
    output logic          select_o
);

  logic select_d;
  logic select_q;

  assign select_d = select_q || hand_over_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_q <= 1'b0;
    end else begin
      select_q <= select_d;
    end
  end

  // The one gate the checker adds to the solver's address path; the select
  // is a flop that is static after the pass, so the path is a plain mux.
  assign store_bus_o = select_q ? solver_bus_i : check_bus_i;
  assign select_o    = select_q;

  `GLINT_ASSERT(a_select_sticky, select_q |=> select_q)
  `GLINT_ASSERT(a_select_after_hand_over, $rose(select_q) |-> $past(hand_over_i))
  `GLINT_ASSERT(a_checker_bus_before, !select_q |-> (store_bus_o == check_bus_i))
  `GLINT_ASSERT(a_solver_bus_after, select_q |-> (store_bus_o == solver_bus_i))
  `GLINT_ASSERT(a_known_hand_over, !$isunknown(hand_over_i))
  `GLINT_ASSERT_RESET(a_reset_value, !select_q && store_bus_o == check_bus_i)

endmodule
