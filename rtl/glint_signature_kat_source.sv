// glint_signature_kat_source: known-answer source of glint_signature_checker.
// Presents the check string "123456789" one byte per clock from its index
// flop; the index holds at the last byte.
`include "glint_assert.svh"

module glint_signature_kat_source
  import glint_signature_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         advance_i,
    output code_byte_t                   kat_byte_o,
    output logic                         kat_last_o,
    output logic       [KAT_INDEX_W-1:0] kat_index_o
);

  typedef logic [KAT_INDEX_W-1:0] kat_index_t;

  localparam kat_index_t INDEX_FIRST = '0;
  localparam kat_index_t INDEX_LAST = kat_index_t'(KAT_LENGTH - 1);
  localparam kat_index_t INDEX_ONE = kat_index_t'(1);

  kat_index_t kat_index_d;
  kat_index_t kat_index_q;
  logic       at_last;

  assign at_last = (kat_index_q == INDEX_LAST);

  // Held at the last byte, so the index can never leave the string.
  always_comb begin
    kat_index_d = kat_index_q;
    if (advance_i && !at_last) begin
      kat_index_d = kat_index_q + INDEX_ONE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kat_index_q <= INDEX_FIRST;
    end else begin
      kat_index_q <= kat_index_d;
    end
  end

  // The index never passes INDEX_LAST, so the read stays inside the string.
  assign kat_byte_o  = KAT_STRING[kat_index_q];
  assign kat_last_o  = at_last;
  assign kat_index_o = kat_index_q;

`ifndef SYNTHESIS
  kat_index_t next_index;
  assign next_index = kat_index_q + INDEX_ONE;
`endif

  `GLINT_ASSERT(a_index_in_string, kat_index_q <= INDEX_LAST)
  `GLINT_ASSERT(a_index_moves_on_advance, !advance_i |=> $stable(kat_index_q))
  `GLINT_ASSERT(a_index_steps, (advance_i && !at_last) |=> kat_index_q == $past(next_index))
  `GLINT_ASSERT(a_last_at_end, kat_last_o == (kat_index_q == INDEX_LAST))
  `GLINT_ASSERT(a_known_advance, !$isunknown(advance_i))
  `GLINT_ASSERT_RESET(a_reset_value, kat_index_q == INDEX_FIRST)

endmodule
