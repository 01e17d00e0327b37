// glint_out_port: output credit port. Credits in hand, the out_valid_o and
// out_data_o flops, and the credit-overflow trip.
`include "glint_assert.svh"

module glint_out_port
  import glint_pkg::*;
#(
    parameter int unsigned OUT_CREDITS = 4
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  push_i,
    input  data_t push_data_i,
    input  logic  halt_i,
    output logic  out_valid_o,
    output data_t out_data_o,
    input  logic  out_credit_i,
    output logic  credit_avail_o,
    output logic  flit_sent_o,
    output logic  overflow_o
);

  `GLINT_STATIC_RANGE(g_out_credits_range, OUT_CREDITS, OUT_CREDITS_MIN, OUT_CREDITS_MAX)

  localparam int unsigned COUNT_W = count_width(OUT_CREDITS);

  typedef logic [COUNT_W-1:0] count_t;

  localparam count_t COUNT_ZERO = '0;
  localparam count_t COUNT_ONE = count_t'(1);
  localparam count_t COUNT_FULL = count_t'(OUT_CREDITS);
  localparam data_t OUT_DATA_RESET = 8'h00;

  count_t credits_q;
  count_t credits_d;
  logic   out_valid_q;
  data_t  out_data_q;
  data_t  out_data_d;
  logic   push_accept;
  logic   credits_full;

  // halt_i covers the trip cycle too, so no flit loads once a trip is seen.
  assign push_accept  = push_i && !halt_i;
  assign credits_full = (credits_q == COUNT_FULL);
  assign overflow_o   = out_credit_i && credits_full;

  // Credits keep counting after a trip so that a later overflow is still
  // seen; an excess credit saturates at OUT_CREDITS instead of wrapping.
  always_comb begin
    credits_d = credits_q;
    unique case ({
      push_accept, out_credit_i
    })
      2'b10:   credits_d = credits_q - COUNT_ONE;
      2'b01:   credits_d = credits_full ? COUNT_FULL : credits_q + COUNT_ONE;
      default: credits_d = credits_q;
    endcase
  end

  always_comb begin
    out_data_d = out_data_q;
    if (push_accept) begin
      out_data_d = push_data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q   <= COUNT_FULL;
      out_valid_q <= 1'b0;
      out_data_q  <= OUT_DATA_RESET;
    end else begin
      credits_q   <= credits_d;
      out_valid_q <= push_accept;
      out_data_q  <= out_data_d;
    end
  end

  assign out_valid_o    = out_valid_q;
  assign out_data_o     = out_data_q;
  assign credit_avail_o = (credits_q != COUNT_ZERO);
  assign flit_sent_o    = out_valid_q;

  `GLINT_ASSERT(a_push_needs_credit, push_accept |-> credit_avail_o)
  // Zero-extended so that the check is not constant when OUT_CREDITS fills
  // the count width.
  `GLINT_ASSERT(a_credits_max, {1'b0, credits_q} <= {1'b0, COUNT_FULL})
  `GLINT_ASSERT(a_valid_after_push, 1'b1 |=> (out_valid_o == $past(push_accept)))
  `GLINT_ASSERT(a_data_loaded, push_accept |=> (out_data_o == $past(push_data_i)))
  `GLINT_ASSERT(a_data_held, !push_accept |=> $stable(out_data_o))
  `GLINT_ASSERT_RESET(a_reset_values,
                      !out_valid_o && out_data_o == OUT_DATA_RESET && credits_q == COUNT_FULL)

endmodule
