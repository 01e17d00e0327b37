// glint_event_regs: register file of glint_event_recorder. The register map's
// decode and read mux, the snapshot and pop strobes of the event reads, the
// interrupt enable, W1C status and threshold, and the irq_o flop.
`include "glint_assert.svh"

module glint_event_regs
  import glint_event_pkg::*;
#(
    parameter int unsigned NUM_SLOTS   = 16,
    parameter int unsigned TICK_CYCLES = 50,
    parameter int unsigned DEPTH       = 256,
    parameter int unsigned TIME_BITS   = 32
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        req_i,
    input  logic        write_i,
    input  word_index_t addr_i,
    input  word_t       wdata_i,
    output word_t       rdata_o,
    output logic        error_o,
    input  count_t      count_i,
    input  logic        full_i,
    input  logic        frozen_i,
    input  logic        queued_i,
    input  lost_t       lost_i,
    input  stamp_t      time_i,
    input  word_t       event_lo_i,
    input  word_t       event_hi_i,
    input  logic        freeze_strobe_i,
    output logic        snapshot_o,
    output logic        pop_request_o,
    output logic        irq_o
);

  `GLINT_STATIC_RANGE(g_num_slots_range, NUM_SLOTS, NUM_SLOTS_MIN, NUM_SLOTS_MAX)
  `GLINT_STATIC_RANGE(g_tick_cycles_range, TICK_CYCLES, TICK_CYCLES_MIN, TICK_CYCLES_MAX)
  `GLINT_STATIC_RANGE(g_depth_range, DEPTH, DEPTH_MIN, DEPTH_MAX)
  `GLINT_STATIC_RANGE(g_time_bits_range, TIME_BITS, TIME_BITS_MIN, TIME_BITS_MAX)

  localparam word_t WORD_ZERO = '0;
  localparam count_t THRESHOLD_RESET = '0;

  // CONFIG and TICK are fixed at elaboration.
  localparam config_word_t CONFIG_VALUE = '{
      reserved_31_30: '0,
      time_bits: 6'(TIME_BITS),
      reserved_23: 1'b0,
      num_slots: 7'(NUM_SLOTS),
      reserved_15_9: '0,
      depth: count_t'(DEPTH)
  };
  localparam word_t TICK_VALUE = word_t'(TICK_CYCLES);

  irq_set_t     enable_d;
  irq_set_t     enable_q;
  irq_set_t     status_d;
  irq_set_t     status_q;
  count_t       threshold_d;
  count_t       threshold_q;
  logic         above_q;
  logic         full_q;
  logic         irq_d;
  logic         irq_q;
  logic         above;
  irq_set_t     strobes;
  irq_set_t     status_w1c;
  reg_offset_e  offset;
  logic         mapped;
  logic         writable;
  logic         write_accepted;
  logic         read_accepted;
  status_word_t status_word;

  function automatic word_t irq_word(input irq_set_t irqs);
    return {{(APB_DATA_W - NUM_IRQS) {1'b0}}, irqs};
  endfunction

  function automatic word_t count_word(input count_t count);
    return {{(APB_DATA_W - COUNT_W) {1'b0}}, count};
  endfunction

  // The adapter gives a word index; the map is written in byte offsets.
  assign offset = reg_offset_e'({addr_i, 2'b00});

  always_comb begin
    mapped   = 1'b1;
    writable = 1'b0;
    unique case (offset)
      REG_IRQ_ENABLE, REG_IRQ_STATUS, REG_IRQ_THRESHOLD: writable = 1'b1;
      REG_ID, REG_CONFIG, REG_TICK, REG_STATUS, REG_LOST, REG_TIME, REG_EVENT_LO, REG_EVENT_HI:
      writable = 1'b0;
      default: mapped = 1'b0;
    endcase
  end

  // An unmapped word, or a write to a read-only one, is refused and changes
  // nothing, the event reads' side effects included.
  assign error_o = !mapped || (write_i && !writable);
  assign write_accepted = req_i && write_i && !error_o;
  assign read_accepted = req_i && !write_i && !error_o;

  assign snapshot_o = read_accepted && offset == REG_EVENT_LO;
  assign pop_request_o = read_accepted && offset == REG_EVENT_HI;

  // The causes: COUNT rising above the threshold, the buffer becoming full,
  // the freeze cycle.
  assign above = (count_i > threshold_q);
  always_comb begin
    strobes                    = NO_IRQS;
    strobes[IRQ_THRESHOLD_BIT] = above && !above_q;
    strobes[IRQ_FULL_BIT]      = full_i && !full_q;
    strobes[IRQ_FROZEN_BIT]    = freeze_strobe_i;
  end

  assign status_w1c = (write_accepted && offset == REG_IRQ_STATUS) ? wdata_i[NUM_IRQS-1:0] : NO_IRQS;
  // A cause in the cycle of the W1C write wins.
  assign status_d = (status_q & ~status_w1c) | strobes;
  assign enable_d = (write_accepted && offset == REG_IRQ_ENABLE) ? wdata_i[NUM_IRQS-1:0] : enable_q;
  assign threshold_d = (write_accepted && offset == REG_IRQ_THRESHOLD) ? wdata_i[COUNT_W-1:0] : threshold_q;
  assign irq_d = ((status_d & enable_d) != NO_IRQS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q    <= NO_IRQS;
      status_q    <= NO_IRQS;
      threshold_q <= THRESHOLD_RESET;
      above_q     <= 1'b0;
      full_q      <= 1'b0;
      irq_q       <= 1'b0;
    end else begin
      enable_q    <= enable_d;
      status_q    <= status_d;
      threshold_q <= threshold_d;
      above_q     <= above;
      full_q      <= full_i;
      irq_q       <= irq_d;
    end
  end

  assign irq_o = irq_q;

  always_comb begin
    status_word        = '0;
    status_word.count  = count_i;
    status_word.full   = full_i;
    status_word.frozen = frozen_i;
    status_word.queued = queued_i;
  end

  // One mux level of 11 words from the address; the event words come from the
  // buffer's bypass mux and snapshot flops.
  always_comb begin
    rdata_o = WORD_ZERO;
    unique case (offset)
      REG_ID:            rdata_o = ID_VALUE;
      REG_CONFIG:        rdata_o = CONFIG_VALUE;
      REG_TICK:          rdata_o = TICK_VALUE;
      REG_STATUS:        rdata_o = status_word;
      REG_LOST:          rdata_o = {{(APB_DATA_W - LOST_W) {1'b0}}, lost_i};
      REG_TIME:          rdata_o = time_i;
      REG_EVENT_LO:      rdata_o = event_lo_i;
      REG_EVENT_HI:      rdata_o = event_hi_i;
      REG_IRQ_ENABLE:    rdata_o = irq_word(enable_q);
      REG_IRQ_STATUS:    rdata_o = irq_word(status_q);
      REG_IRQ_THRESHOLD: rdata_o = count_word(threshold_q);
      default:           rdata_o = WORD_ZERO;
    endcase
  end

  `GLINT_ASSERT(a_status_set_by_cause, 1'b1 |=> ((status_q & $past(strobes)) == $past(strobes)))
  `GLINT_ASSERT(a_status_rises_by_cause, 1'b1 |=> ((status_q & ~$past(status_q) & ~$past(strobes)
                                         ) == NO_IRQS))
  `GLINT_ASSERT(a_status_falls_by_w1c, 1'b1 |=> ((~status_q & $past(status_q) & ~$past(status_w1c)
                                       ) == NO_IRQS))
  `GLINT_ASSERT(a_irq_is_enabled_status, irq_o == ((status_q & enable_q) != NO_IRQS))
  `GLINT_ASSERT(
      a_refused_changes_nothing,
      (req_i && error_o) |-> (status_w1c == NO_IRQS && enable_d == enable_q && threshold_d == threshold_q && !snapshot_o && !pop_request_o))
  `GLINT_ASSERT(
      a_no_effect_without_request,
      !req_i |-> (status_w1c == NO_IRQS && enable_d == enable_q && threshold_d == threshold_q && !snapshot_o && !pop_request_o))
  `GLINT_ASSERT(a_known_request, !$isunknown(req_i))
  `GLINT_ASSERT(a_known_access, req_i |-> !$isunknown({write_i, addr_i}))
  `GLINT_ASSERT_RESET(
      a_reset_values,
      status_q == NO_IRQS && enable_q == NO_IRQS && threshold_q == THRESHOLD_RESET && !irq_o)

endmodule
