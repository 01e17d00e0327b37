// glint_link_regs: register file of glint_link_monitor. The sticky flags with
// their W1C clear, the alarm mask, the clear strobes, the register map's
// decode and read mux, and the alarm_o flop.
`include "glint_assert.svh"

module glint_link_regs
  import glint_link_pkg::*;
#(
    parameter  int unsigned CREDITS     = 4,
    parameter  int unsigned FRAME_FLITS = 8,
    parameter  int unsigned SEQ_BITS    = 4,
    // Derived; not to be overridden.
    localparam int unsigned CREDIT_W    = link_count_width(CREDITS)
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       req_i,
    input  logic                       write_i,
    input  word_index_t                addr_i,
    input  word_t                      wdata_i,
    output word_t                      rdata_o,
    output logic                       error_o,
    input  check_set_t                 errors_i,
    input  logic        [CREDIT_W-1:0] credits_i,
    input  logic        [CREDIT_W-1:0] outstanding_i,
    input  cycle_t                     cycle_i,
    input  counters_t                  counters_i,
    input  capture_t                   capture_i,
    output logic                       clear_counters_o,
    output logic                       clear_capture_o,
    output logic                       alarm_o
);

  `GLINT_STATIC_RANGE(g_credits_range, CREDITS, CREDITS_MIN, CREDITS_MAX)
  `GLINT_STATIC_RANGE(g_frame_flits_range, FRAME_FLITS, FRAME_FLITS_MIN, FRAME_FLITS_MAX)
  `GLINT_STATIC_RANGE(g_seq_bits_range, SEQ_BITS, SEQ_BITS_MIN, SEQ_BITS_MAX)

  localparam word_t WORD_ZERO = '0;

  // CONFIG is fixed at elaboration.
  localparam config_word_t CONFIG_VALUE = '{
      reserved_31_23: '0,
      frame_flits: 7'(FRAME_FLITS),
      reserved_15_12: '0,
      seq_bits: 4'(SEQ_BITS),
      reserved_7_5: '0,
      credits: 5'(CREDITS)
  };

  check_set_t         flags_d;
  check_set_t         flags_q;
  check_set_t         mask_d;
  check_set_t         mask_q;
  logic               alarm_d;
  logic               alarm_q;
  reg_offset_e        offset;
  logic               mapped;
  logic               writable;
  logic               write_accepted;
  check_set_t         flags_w1c;
  credit_model_word_t credit_model;
  capture_info_word_t capture_info;

  function automatic word_t count_word(input count_t count);
    return {{(APB_DATA_W - COUNT_W) {1'b0}}, count};
  endfunction

  function automatic word_t check_set_word(input check_set_t checks);
    return {{(APB_DATA_W - NUM_CHECKS) {1'b0}}, checks};
  endfunction

  // The adapter gives a word index; the map is written in byte offsets.
  assign offset = reg_offset_e'({addr_i, 2'b00});

  always_comb begin
    mapped   = 1'b1;
    writable = 1'b0;
    unique case (offset)
      REG_FLAGS, REG_MASK, REG_CLEAR: writable = 1'b1;
      REG_ID, REG_CONFIG, REG_CREDIT_MODEL, REG_FLIT_COUNT, REG_FRAME_COUNT, REG_CREDIT_COUNT,
      REG_ERR_NO_CREDIT, REG_ERR_OVERFLOW, REG_ERR_SEQUENCE, REG_ERR_FLIT_TIMEOUT,
      REG_ERR_CREDIT_TIMEOUT, REG_CAPTURE_INFO, REG_CAPTURE_CYCLE, REG_CAPTURE_FLIT, REG_CYCLE:
      writable = 1'b0;
      default: mapped = 1'b0;
    endcase
  end

  // An unmapped word, or a write to a read-only one, is refused and changes
  // nothing.
  assign error_o = !mapped || (write_i && !writable);
  assign write_accepted = req_i && write_i && !error_o;

  assign flags_w1c = (write_accepted && offset == REG_FLAGS) ? wdata_i[NUM_CHECKS-1:0] : NO_CHECKS;
  assign clear_counters_o = write_accepted && offset == REG_CLEAR && wdata_i[CLEAR_COUNTERS_BIT];
  assign clear_capture_o = write_accepted && offset == REG_CLEAR && wdata_i[CLEAR_CAPTURE_BIT];

  // A cause in the cycle of the W1C write wins, so no error is lost.
  assign flags_d = (flags_q & ~flags_w1c) | errors_i;
  assign mask_d = (write_accepted && offset == REG_MASK) ? wdata_i[NUM_CHECKS-1:0] : mask_q;
  // Loaded with the next flags and mask, so the alarm rises with its flag
  // and falls with the clear or the mask write that removes it.
  assign alarm_d = ((flags_d & mask_d) != NO_CHECKS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_q <= NO_CHECKS;
      mask_q  <= MASK_RESET;
      alarm_q <= 1'b0;
    end else begin
      flags_q <= flags_d;
      mask_q  <= mask_d;
      alarm_q <= alarm_d;
    end
  end

  assign alarm_o = alarm_q;

  always_comb begin
    credit_model             = '0;
    credit_model.held        = 5'(credits_i);
    credit_model.outstanding = 5'(outstanding_i);
    capture_info             = '0;
    capture_info.valid       = capture_i.valid;
    capture_info.kinds       = capture_i.kinds;
    capture_info.kind        = capture_i.kind;
    capture_info.data        = capture_i.data;
  end

  // One mux level of 18 words from the address; every word is a flop, a
  // constant or the outstanding count (a 5-bit subtract of the H flop), so
  // the read path has no add chained before it.
  always_comb begin
    rdata_o = WORD_ZERO;
    unique case (offset)
      REG_ID:                 rdata_o = ID_VALUE;
      REG_CONFIG:             rdata_o = CONFIG_VALUE;
      REG_FLAGS:              rdata_o = check_set_word(flags_q);
      REG_MASK:               rdata_o = check_set_word(mask_q);
      REG_CLEAR:              rdata_o = WORD_ZERO;
      REG_CREDIT_MODEL:       rdata_o = credit_model;
      REG_FLIT_COUNT:         rdata_o = count_word(counters_i.flits);
      REG_FRAME_COUNT:        rdata_o = count_word(counters_i.frames);
      REG_CREDIT_COUNT:       rdata_o = count_word(counters_i.credits);
      REG_ERR_NO_CREDIT:      rdata_o = count_word(counters_i.errors[CHECK_NO_CREDIT]);
      REG_ERR_OVERFLOW:       rdata_o = count_word(counters_i.errors[CHECK_CREDIT_OVERFLOW]);
      REG_ERR_SEQUENCE:       rdata_o = count_word(counters_i.errors[CHECK_SEQUENCE]);
      REG_ERR_FLIT_TIMEOUT:   rdata_o = count_word(counters_i.errors[CHECK_FLIT_TIMEOUT]);
      REG_ERR_CREDIT_TIMEOUT: rdata_o = count_word(counters_i.errors[CHECK_CREDIT_TIMEOUT]);
      REG_CAPTURE_INFO:       rdata_o = capture_info;
      REG_CAPTURE_CYCLE:      rdata_o = capture_i.stamp;
      REG_CAPTURE_FLIT:       rdata_o = count_word(capture_i.flit);
      REG_CYCLE:              rdata_o = cycle_i;
      default:                rdata_o = WORD_ZERO;
    endcase
  end

  `GLINT_ASSERT(a_flag_set_by_cause, 1'b1 |=> ((flags_q & $past(errors_i)) == $past(errors_i)))
  `GLINT_ASSERT(a_flag_falls_by_w1c, 1'b1 |=> ((~flags_q & $past(flags_q) & ~$past
                                     (flags_w1c & ~errors_i)) == NO_CHECKS))
  `GLINT_ASSERT(a_flag_rises_by_cause, 1'b1 |=> ((flags_q & ~$past(flags_q) & ~$past(errors_i)
                                       ) == NO_CHECKS))
  `GLINT_ASSERT(a_alarm_is_masked_flags, alarm_o == ((flags_q & mask_q) != NO_CHECKS))
  `GLINT_ASSERT(
      a_refused_changes_nothing,
      (req_i && error_o) |-> (flags_w1c == NO_CHECKS && mask_d == mask_q && !clear_counters_o && !clear_capture_o))
  `GLINT_ASSERT(
      a_no_write_without_request,
      !req_i |-> (flags_w1c == NO_CHECKS && mask_d == mask_q && !clear_counters_o && !clear_capture_o))
  `GLINT_ASSERT(a_known_request, !$isunknown(req_i))
  `GLINT_ASSERT(a_known_access, req_i |-> !$isunknown({write_i, addr_i}))
  `GLINT_ASSERT(a_known_errors, !$isunknown(errors_i))
  `GLINT_ASSERT_RESET(a_reset_values, flags_q == NO_CHECKS && mask_q == MASK_RESET && !alarm_o)

endmodule
