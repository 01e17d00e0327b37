// glint_signature_sequencer: boot sequencer of glint_signature_checker. Runs
// the known-answer test, reads the store from its address and psen_n flops,
// compares, and releases the solver's reset from a flop only after a pass.
`include "glint_assert.svh"

module glint_signature_sequencer
  import glint_signature_pkg::*;
#(
    parameter int unsigned STORE_BYTES = 256
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          kat_last_i,
    input  crc_t          crc_i,
    input  crc_t          expected_signature_i,
    // The state keeps the package's encoding, the one the benches observe,
    // so the encodings no state uses really end in the fail state. The
    // attribute sits on the port, the name synthesis keeps for the flop.
    (* fsm_encoding = "none" *)
    output seq_state_e    state_o,
    output logic          kat_advance_o,
    output logic          kat_select_o,
    output logic          engine_step_o,
    output logic          engine_init_o,
    output code_request_t check_bus_o,
    output logic          release_o,
    output verdict_e      verdict_o
);

  `GLINT_STATIC_RANGE(g_store_bytes_range, STORE_BYTES, STORE_BYTES_MIN, STORE_BYTES_MAX)

  localparam read_address_t ADDRESS_FIRST = '0;
  localparam read_address_t ADDRESS_LAST = read_address_t'(STORE_BYTES - 1);
  localparam read_address_t ADDRESS_ONE = read_address_t'(1);
  // psen_n is active low: high means no read.
  localparam logic PSEN_IDLE = 1'b1;
  localparam logic PSEN_READ = 1'b0;

  seq_state_e    state_d;
  seq_state_e    state_q;
  read_address_t read_address_d;
  read_address_t read_address_q;
  logic          psen_n_d;
  logic          psen_n_q;
  logic          release_d;
  logic          release_q;
  logic          kat_match;
  logic          store_match;
  logic          read_last;
  verdict_e      verdict;

  // Both compares read the engine's register as it is: it already holds the
  // finished CRC-32 of the bytes folded so far.
  assign kat_match   = (crc_i == KAT_RESULT);
  assign store_match = (crc_i == expected_signature_i);
  assign read_last   = (read_address_q == ADDRESS_LAST);

  always_comb begin
    state_d = state_q;
    verdict = VERDICT_NONE;
    unique case (state_q)
      SEQ_KAT: begin
        if (kat_last_i) begin
          state_d = SEQ_KAT_CHECK;
        end
      end
      SEQ_KAT_CHECK: begin
        // A wrong known answer fails before the store is ever read.
        if (kat_match) begin
          state_d = SEQ_READ;
        end else begin
          state_d = SEQ_FAIL;
          verdict = VERDICT_KAT;
        end
      end
      SEQ_READ: begin
        if (read_last) begin
          state_d = SEQ_COMPARE;
        end
      end
      SEQ_COMPARE: begin
        if (store_match) begin
          state_d = SEQ_PASS;
          verdict = VERDICT_PASS;
        end else begin
          state_d = SEQ_FAIL;
          verdict = VERDICT_MISMATCH;
        end
      end
      // Only a reset leaves a verdict.
      SEQ_PASS: state_d = SEQ_PASS;
      SEQ_FAIL: state_d = SEQ_FAIL;
      default: begin
        // Unreachable from reset: two encodings of the flops are no state.
        // Should an upset put one there, the check fails safe.
        state_d = SEQ_FAIL;
        verdict = VERDICT_MISMATCH;
      end
    endcase
  end

  // The address counts through the read and holds at the last byte, so it
  // never shows an address at or above STORE_BYTES.
  always_comb begin
    read_address_d = read_address_q;
    if (state_q == SEQ_READ && !read_last) begin
      read_address_d = read_address_q + ADDRESS_ONE;
    end
  end

  // From flops only, so the store sees a clean strobe: low exactly in the
  // read cycles.
  assign psen_n_d  = (state_d == SEQ_READ) ? PSEN_READ : PSEN_IDLE;
  // Set by the pass alone and held: the solver's reset is released once.
  assign release_d = release_q || (verdict == VERDICT_PASS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= SEQ_KAT;
      read_address_q <= ADDRESS_FIRST;
      psen_n_q       <= PSEN_IDLE;
      release_q      <= 1'b0;
    end else begin
      state_q        <= state_d;
      read_address_q <= read_address_d;
      psen_n_q       <= psen_n_d;
      release_q      <= release_d;
    end
  end

  assign state_o       = state_q;
  assign kat_advance_o = (state_q == SEQ_KAT) && !kat_last_i;
  assign kat_select_o  = (state_q == SEQ_KAT);
  assign engine_step_o = (state_q == SEQ_KAT) || (state_q == SEQ_READ);
  // The store's CRC-32 starts afresh after a right known answer.
  assign engine_init_o = (state_q == SEQ_KAT_CHECK) && kat_match;
  assign check_bus_o   = '{address: code_address_t'(read_address_q), psen_n: psen_n_q};
  assign release_o     = release_q;
  assign verdict_o     = verdict;

`ifndef SYNTHESIS
  logic legal_state;
  logic decided;
  logic reading_allowed;
  logic deciding;
  logic at_reset_values;
  assign legal_state = (state_q inside {SEQ_KAT, SEQ_KAT_CHECK, SEQ_READ, SEQ_COMPARE, SEQ_PASS,
                                        SEQ_FAIL});
  assign decided = (state_q == SEQ_PASS) || (state_q == SEQ_FAIL);
  // A read cycle follows only a right known answer or another read cycle.
  assign reading_allowed = (state_q inside {SEQ_KAT_CHECK, SEQ_READ});
  assign deciding = (state_q inside {SEQ_KAT_CHECK, SEQ_COMPARE});
  assign at_reset_values = state_q == SEQ_KAT && read_address_q == ADDRESS_FIRST &&
                           psen_n_q == PSEN_IDLE && !release_q;
`endif

  `GLINT_ASSERT(a_legal_state, legal_state)
  `GLINT_ASSERT(a_read_strobe, (psen_n_q == PSEN_READ) == (state_q == SEQ_READ))
  `GLINT_ASSERT(a_read_address_in_store, {1'b0, read_address_q} <= {1'b0, ADDRESS_LAST})
  `GLINT_ASSERT(a_read_after_kat_check, (state_q == SEQ_READ) |-> $past(reading_allowed))
  `GLINT_ASSERT(a_release_in_pass, release_q == (state_q == SEQ_PASS))
  `GLINT_ASSERT(a_release_after_pass, $rose(release_q) |-> ($past(verdict) == VERDICT_PASS))
  `GLINT_ASSERT(a_decision_absorbs, decided |=> (state_q == $past(state_q)))
  `GLINT_ASSERT(a_verdict_in_decision_states, (verdict != VERDICT_NONE) |-> deciding)
  `GLINT_ASSERT(a_init_excludes_step, !(engine_init_o && engine_step_o))
  `GLINT_ASSERT(a_expected_stable, $past(rst_ni) |-> $stable(expected_signature_i))
  `GLINT_ASSERT(a_expected_known, (state_q == SEQ_COMPARE) |-> !$isunknown(expected_signature_i))
  `GLINT_ASSERT_RESET(a_reset_values, at_reset_values)

endmodule
