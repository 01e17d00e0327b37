// glint_event_builder: event words and collision queue of glint_event_recorder.
// A cycle's causes (WRAP, the flit event, FREEZE) enter the queue in that
// order; its head goes to the buffer every cycle; what does not fit is
// dropped and counted, except the FREEZE, whose entry is kept free.
`include "glint_assert.svh"

module glint_event_builder
  import glint_event_pkg::*;
#(
    parameter int unsigned SLOT_IDX_W = 4
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          flit_event_i,
    input  event_kind_e                   flit_kind_i,
    input  logic         [SLOT_IDX_W-1:0] flit_slot_i,
    input  data_t                         flit_old_i,
    input  data_t                         flit_new_i,
    input  logic                          wrap_i,
    input  stamp_t                        time_i,
    input  logic                          freeze_i,
    output logic                          head_valid_o,
    output event_t                        head_o,
    output queue_count_t                  queue_count_o,
    output logic                          frozen_o,
    output logic                          freeze_strobe_o,
    output logic         [           1:0] dropped_o
);

  // Entries not counting the FREEZE's own.
  localparam queue_count_t SHARED_ENTRIES = queue_count_t'(QUEUE_DEPTH - 1);
  localparam queue_count_t QUEUE_EMPTY = '0;
  localparam int unsigned NUM_CAUSES = 3;

  event_t       queue_q       [QUEUE_DEPTH];
  event_t       queue_d       [QUEUE_DEPTH];
  queue_count_t count_q;
  queue_count_t count_d;
  logic         frozen_q;
  logic         freeze_strobe;
  logic         recording;
  logic         head_leaves;
  queue_count_t kept;
  event_t       cause_event   [ NUM_CAUSES];
  logic         cause_valid   [ NUM_CAUSES];
  logic         cause_accept  [ NUM_CAUSES];

  assign freeze_strobe = freeze_i && !frozen_q;
  assign recording = !frozen_q;
  assign head_leaves = (count_q != QUEUE_EMPTY);
  // Entries that stay after the head is written.
  assign kept = count_q - queue_count_t'(head_leaves);

  // The cycle's causes in their order: WRAP, the flit event, FREEZE.
  always_comb begin
    cause_event[0]          = EVENT_NONE;
    cause_event[0].kind     = KIND_WRAP;
    cause_event[0].stamp    = time_i;
    cause_event[1]          = EVENT_NONE;
    cause_event[1].kind     = flit_kind_i;
    cause_event[1].slot     = SLOT_W'(flit_slot_i);
    cause_event[1].old_byte = flit_old_i;
    cause_event[1].new_byte = flit_new_i;
    cause_event[1].stamp    = time_i;
    cause_event[2]          = EVENT_NONE;
    cause_event[2].kind     = KIND_FREEZE;
    cause_event[2].stamp    = time_i;
    cause_valid[0]          = wrap_i && recording;
    cause_valid[1]          = flit_event_i && recording;
    cause_valid[2]          = freeze_strobe;
  end

  // Accept in order; WRAP and the flit event only into the shared entries,
  // the FREEZE always. The queue shifts by the head and appends behind what
  // stays.
  always_comb begin
    queue_count_t fill;
    fill = kept;
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      if (entry < QUEUE_DEPTH - 1) begin
        queue_d[entry] = head_leaves ? queue_q[entry+1] : queue_q[entry];
      end else begin
        queue_d[entry] = queue_q[entry];
      end
    end
    for (int cause = 0; cause < NUM_CAUSES; cause++) begin
      cause_accept[cause] = cause_valid[cause] && (cause == NUM_CAUSES - 1 || fill < SHARED_ENTRIES);
      if (cause_accept[cause]) begin
        for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
          if (queue_count_t'(entry) == fill) begin
            queue_d[entry] = cause_event[cause];
          end
        end
        fill = fill + queue_count_t'(1);
      end
    end
    count_d = fill;
  end

  assign dropped_o = 2'(cause_valid[0] && !cause_accept[0]) + 2'(cause_valid[1] && !cause_accept[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q  <= QUEUE_EMPTY;
      frozen_q <= 1'b0;
    end else begin
      count_q  <= count_d;
      frozen_q <= frozen_q || freeze_i;
    end
  end

  // The entries are data: none is read beyond count_q.
  always_ff @(posedge clk_i) begin
    queue_q <= queue_d;
  end

  assign head_valid_o = head_leaves;
  assign head_o = queue_q[0];
  assign queue_count_o = count_q;
  assign frozen_o = frozen_q;
  assign freeze_strobe_o = freeze_strobe;

`ifndef SYNTHESIS
  // Whether the FREEZE event has left the queue, for the no-write-after-freeze
  // check.
  logic freeze_written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freeze_written_q <= 1'b0;
    end else if (head_leaves && queue_q[0].kind == KIND_FREEZE) begin
      freeze_written_q <= 1'b1;
    end
  end
`endif

  `GLINT_ASSERT(a_count_in_range, count_q <= queue_count_t'(QUEUE_DEPTH))
  `GLINT_ASSERT(
      a_last_entry_is_freeze,
      (count_q == queue_count_t'(QUEUE_DEPTH)) |-> (queue_q[QUEUE_DEPTH-1].kind == KIND_FREEZE))
  `GLINT_ASSERT(a_no_cause_after_freeze, frozen_q |-> (count_d <= kept))
  `GLINT_ASSERT(a_freeze_once, freeze_strobe |=> !freeze_strobe_o)
  `GLINT_ASSERT(a_freeze_accepted, freeze_strobe |-> cause_accept[2])
  `GLINT_ASSERT(a_no_write_after_freeze, freeze_written_q |-> !head_valid_o)
  `GLINT_ASSERT(a_frozen_sticky, frozen_q |=> frozen_q)
  `GLINT_ASSERT(a_known_freeze, !$isunknown(freeze_i))
  `GLINT_ASSERT(a_known_causes, !$isunknown({flit_event_i, wrap_i}))
  `GLINT_ASSERT_RESET(a_reset_values, count_q == QUEUE_EMPTY && !frozen_q)

endmodule
