// glint_link_sequence: frame and sequence checker of glint_link_monitor. The
// frame position of every flit on the wire, the header strobe, and the check
// of each header's sequence number against the previous header's plus one.
`include "glint_assert.svh"

module glint_link_sequence
  import glint_link_pkg::*;
#(
    parameter int unsigned FRAME_FLITS = 8,
    parameter int unsigned SEQ_BITS    = 4
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  ch_valid_i,
    input  data_t ch_data_i,
    output logic  header_o,
    output logic  sequence_error_o
);

  `GLINT_STATIC_RANGE(g_frame_flits_range, FRAME_FLITS, FRAME_FLITS_MIN, FRAME_FLITS_MAX)
  `GLINT_STATIC_RANGE(g_seq_bits_range, SEQ_BITS, SEQ_BITS_MIN, SEQ_BITS_MAX)

  localparam int unsigned POSITION_W = link_index_width(FRAME_FLITS);

  typedef logic [POSITION_W-1:0] position_t;
  typedef logic [SEQ_BITS-1:0] sequence_t;

  localparam position_t POSITION_FIRST = '0;
  localparam position_t POSITION_ONE = position_t'(1);
  localparam position_t POSITION_LAST = position_t'(FRAME_FLITS - 1);
  localparam sequence_t SEQUENCE_ZERO = '0;
  localparam sequence_t SEQUENCE_ONE = sequence_t'(1);

  position_t position_d;
  position_t position_q;
  logic      header_seen_d;
  logic      header_seen_q;
  sequence_t expected_d;
  sequence_t expected_q;
  sequence_t received;
  logic      header;

  // Every flit on the wire steps the frame, with or without a credit, so a
  // protocol error does not also shift the frame boundaries.
  assign header = ch_valid_i && (position_q == POSITION_FIRST);
  assign received = ch_data_i[SEQ_BITS-1:0];

  // The first header after reset only sets the numbering.
  assign sequence_error_o = header && header_seen_q && (received != expected_q);
  assign header_o = header;

  // The expected number always follows the received one, so after a break
  // the frames are checked against the new numbering and one break counts
  // once. The increment feeds only the flop, never the compare.
  always_comb begin
    position_d    = position_q;
    header_seen_d = header_seen_q;
    expected_d    = expected_q;
    if (ch_valid_i) begin
      position_d = (position_q == POSITION_LAST) ? POSITION_FIRST : position_q + POSITION_ONE;
    end
    if (header) begin
      header_seen_d = 1'b1;
      expected_d    = received + SEQUENCE_ONE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      position_q    <= POSITION_FIRST;
      header_seen_q <= 1'b0;
      expected_q    <= SEQUENCE_ZERO;
    end else begin
      position_q    <= position_d;
      header_seen_q <= header_seen_d;
      expected_q    <= expected_d;
    end
  end

  if (SEQ_BITS < DATA_W) begin : g_upper_data_bits
    // Only the low SEQ_BITS of a header carry its number; the rest is the
    // payload, which the monitor does not check.
    logic unused_upper_data_bits;
    assign unused_upper_data_bits = ^ch_data_i[DATA_W-1:SEQ_BITS];
  end

  // Only a frame that does not fill the position's width could leave it.
  if (2 ** POSITION_W != FRAME_FLITS) begin : g_position_check
    `GLINT_ASSERT(a_position_in_frame, position_q <= POSITION_LAST)
  end
  `GLINT_ASSERT(a_error_only_on_header, sequence_error_o |-> header_o)
  `GLINT_ASSERT(a_first_header_no_error, (header_o && !header_seen_q) |-> !sequence_error_o)
  `GLINT_ASSERT(a_expected_follows_received, header_o |=> (header_seen_q && expected_q == $past
                                             (received + SEQUENCE_ONE)))
  `GLINT_ASSERT(a_position_steps_with_flit, !ch_valid_i |=> $stable(position_q))
  `GLINT_ASSERT(a_known_valid, !$isunknown(ch_valid_i))
  `GLINT_ASSERT(a_known_header_data, header_o |-> !$isunknown(received))
  `GLINT_ASSERT_RESET(a_reset_values,
                      position_q == POSITION_FIRST && !header_seen_q && expected_q == SEQUENCE_ZERO)

endmodule
