// glint_signature_crc32: CRC-32 engine of glint_signature_checker. One byte
// per clock: the eight bit steps of the reflected polynomial unrolled into one
// cycle, the register kept with the final XOR applied.
`include "glint_assert.svh"

module glint_signature_crc32
  import glint_signature_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       init_i,
    input  logic       step_i,
    input  code_byte_t byte_i,
    output crc_t       crc_o
);

  localparam int unsigned BITS_PER_BYTE = CODE_BYTE_W;

  crc_t crc_d;
  crc_t crc_q;
  crc_t step_value;

  // The textbook state is the register inverted: the inversions on either
  // side fold into the XOR tree, and the register reads as the finished
  // CRC-32 at every byte, so the compares and signature_o need no gate.
  always_comb begin
    crc_t crc_state;
    crc_state = ~crc_q ^ crc_t'(byte_i);
    for (int bit_index = 0; bit_index < BITS_PER_BYTE; bit_index++) begin
      crc_state = (crc_state >> 1) ^ (crc_state[0] ? CRC_POLY : '0);
    end
    step_value = ~crc_state;
  end

  always_comb begin
    crc_d = crc_q;
    if (init_i) begin
      crc_d = CRC_EMPTY;
    end else if (step_i) begin
      crc_d = step_value;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= CRC_EMPTY;
    end else begin
      crc_q <= crc_d;
    end
  end

  assign crc_o = crc_q;

  `GLINT_ASSERT(a_init_excludes_step, !(init_i && step_i))
  `GLINT_ASSERT(a_init_empties, init_i |=> (crc_o == CRC_EMPTY))
  `GLINT_ASSERT(a_hold_when_idle, !(init_i || step_i) |=> $stable(crc_o))
  `GLINT_ASSERT(a_known_controls, !$isunknown({init_i, step_i}))
  `GLINT_ASSERT(a_known_byte, step_i |-> !$isunknown(byte_i))
  `GLINT_ASSERT_RESET(a_reset_value, crc_q == CRC_EMPTY)

endmodule
