// glint_event_slots: slot counter and shadow table of glint_event_recorder.
// Gives the current cycle's flit event (INITIAL or CHANGE) with its slot, the
// shadow byte and the flit's byte, and keeps each slot's last byte.
`include "glint_assert.svh"

module glint_event_slots
  import glint_event_pkg::*;
#(
    parameter  int unsigned NUM_SLOTS  = 16,
    // Derived; not to be overridden.
    localparam int unsigned SLOT_IDX_W = event_index_width(NUM_SLOTS)
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         ch_valid_i,
    input  data_t                        ch_data_i,
    output logic                         flit_event_o,
    output event_kind_e                  flit_kind_o,
    output logic        [SLOT_IDX_W-1:0] flit_slot_o,
    output data_t                        flit_old_o,
    output data_t                        flit_new_o
);

  `GLINT_STATIC_RANGE(g_num_slots_range, NUM_SLOTS, NUM_SLOTS_MIN, NUM_SLOTS_MAX)

  typedef logic [SLOT_IDX_W-1:0] slot_t;

  localparam slot_t LAST_SLOT = slot_t'(NUM_SLOTS - 1);
  localparam slot_t FIRST_SLOT = '0;

  slot_t                 slot_d;
  slot_t                 slot_q;
  logic  [NUM_SLOTS-1:0] shadow_valid_d;
  logic  [NUM_SLOTS-1:0] shadow_valid_q;
  data_t                 shadow_byte_q  [NUM_SLOTS];
  logic                  slot_valid;
  data_t                 slot_byte;

  // The slot is the flit's count since reset modulo NUM_SLOTS.
  assign slot_d = !ch_valid_i ? slot_q : (slot_q == LAST_SLOT) ? FIRST_SLOT : slot_q + slot_t'(1);

  assign slot_valid = shadow_valid_q[slot_q];
  assign slot_byte = shadow_byte_q[slot_q];

  always_comb begin
    shadow_valid_d = shadow_valid_q;
    if (ch_valid_i) begin
      shadow_valid_d[slot_q] = 1'b1;
    end
  end

  // A slot's first flit is INITIAL; a later one is a CHANGE when its byte
  // differs from the slot's last.
  assign flit_event_o = ch_valid_i && (!slot_valid || slot_byte != ch_data_i);
  assign flit_kind_o  = slot_valid ? KIND_CHANGE : KIND_INITIAL;
  assign flit_slot_o  = slot_q;
  assign flit_old_o   = slot_valid ? slot_byte : '0;
  assign flit_new_o   = ch_data_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q         <= FIRST_SLOT;
      shadow_valid_q <= '0;
    end else begin
      slot_q         <= slot_d;
      shadow_valid_q <= shadow_valid_d;
    end
  end

  // The bytes are data: none is read before its valid bit is set.
  always_ff @(posedge clk_i) begin
    if (ch_valid_i) begin
      shadow_byte_q[slot_q] <= ch_data_i;
    end
  end

  `GLINT_ASSERT(a_slot_in_range, int'(slot_q) < NUM_SLOTS)
  `GLINT_ASSERT(a_slot_steps_on_flit, !ch_valid_i |=> slot_q == $past(slot_q))
  `GLINT_ASSERT(a_shadow_valid_only_rises, 1'b1 |=> ((~shadow_valid_q & $past(shadow_valid_q)
                                           ) == '0))
  `GLINT_ASSERT(a_event_only_on_flit, flit_event_o |-> ch_valid_i)
  `GLINT_ASSERT(a_known_valid, !$isunknown(ch_valid_i))
  `GLINT_ASSERT(a_known_data, ch_valid_i |-> !$isunknown(ch_data_i))
  `GLINT_ASSERT_RESET(a_reset_values, slot_q == FIRST_SLOT && shadow_valid_q == '0)

endmodule
