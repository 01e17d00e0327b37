// glint_signature_status: status flops of glint_signature_checker. Done, pass,
// the sticky fail-safe flag and cause, and the signature the verdict was taken
// on, loaded once by the verdict and held until reset.
`include "glint_assert.svh"

module glint_signature_status
  import glint_signature_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  verdict_e         verdict_i,
    input  crc_t             crc_i,
    output logic             done_o,
    output logic             pass_o,
    output logic             fail_safe_o,
    output signature_cause_e cause_o,
    output crc_t             signature_o
);

  localparam crc_t SIGNATURE_NONE = '0;

  logic             done_q;
  logic             pass_q;
  logic             fail_safe_q;
  signature_cause_e cause_q;
  signature_cause_e cause_d;
  crc_t             signature_q;
  logic             decide;

  // The sequencer gives one verdict per check and then stays in a state that
  // only reset leaves, so the flops load once and hold until reset.
  assign decide = (verdict_i != VERDICT_NONE);

  always_comb begin
    unique case (verdict_i)
      VERDICT_KAT:      cause_d = SIG_CAUSE_KAT;
      VERDICT_MISMATCH: cause_d = SIG_CAUSE_MISMATCH;
      default:          cause_d = SIG_CAUSE_NONE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q      <= 1'b0;
      pass_q      <= 1'b0;
      fail_safe_q <= 1'b0;
      cause_q     <= SIG_CAUSE_NONE;
      signature_q <= SIGNATURE_NONE;
    end else if (decide) begin
      done_q      <= 1'b1;
      pass_q      <= (verdict_i == VERDICT_PASS);
      fail_safe_q <= (verdict_i != VERDICT_PASS);
      cause_q     <= cause_d;
      signature_q <= crc_i;
    end
  end

  assign done_o      = done_q;
  assign pass_o      = pass_q;
  assign fail_safe_o = fail_safe_q;
  assign cause_o     = cause_q;
  assign signature_o = signature_q;

`ifndef SYNTHESIS
  logic [CRC_W+4:0] status_word;
  logic             at_reset_values;
  assign status_word = {done_q, pass_q, fail_safe_q, cause_q, signature_q};
  assign at_reset_values = !done_q && !pass_q && !fail_safe_q && cause_q == SIG_CAUSE_NONE &&
                           signature_q == SIGNATURE_NONE;
`endif

  `GLINT_ASSERT(a_done_is_verdict, done_q == (pass_q || fail_safe_q))
  `GLINT_ASSERT(a_pass_excludes_fail, !(pass_q && fail_safe_q))
  `GLINT_ASSERT(a_status_held, done_q |=> $stable(status_word))
  `GLINT_ASSERT(a_cause_with_fail, (cause_q == SIG_CAUSE_NONE) == !fail_safe_q)
  `GLINT_ASSERT(a_cause_legal, cause_q inside {SIG_CAUSE_NONE, SIG_CAUSE_KAT, SIG_CAUSE_MISMATCH})
  `GLINT_ASSERT(a_fail_safe_sticky, fail_safe_q |=> fail_safe_q)
  `GLINT_ASSERT(a_no_signature_before_done, !done_q |-> (signature_q == SIGNATURE_NONE))
  `GLINT_ASSERT(a_known_verdict, !$isunknown(verdict_i))
  `GLINT_ASSERT_RESET(a_reset_values, at_reset_values)

endmodule
