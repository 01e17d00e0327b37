// glint_vital_readback_check: readback window of one output, or of the master
// enable, of glint_vital_driver. Counts the cycles since the last drive edge
// and, once the window has closed, classifies a readback that disagrees with
// the drive.
`include "glint_assert.svh"

module glint_vital_readback_check
  import glint_vital_pkg::*;
#(
    parameter int unsigned READBACK_CYCLES = 8,
    // Derived; not to be overridden.
    localparam int unsigned SETTLE_W = vital_count_width(READBACK_CYCLES)
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             drive_i,
    input  logic                             readback_i,
    output logic              [SETTLE_W-1:0] settle_count_o,
    output readback_verdict_e                verdict_o
);

  // The unit does not see the frame; the top checks that the window fits in
  // a slot of it.
  `GLINT_STATIC_RANGE(g_readback_cycles_range, READBACK_CYCLES, READBACK_CYCLES_MIN,
                      READBACK_CYCLES_MAX)

  typedef logic [SETTLE_W-1:0] settle_count_t;

  localparam settle_count_t SETTLE_EDGE = '0;
  localparam settle_count_t SETTLE_ONE = settle_count_t'(1);
  localparam settle_count_t SETTLE_DONE = settle_count_t'(READBACK_CYCLES);

  logic          prev_drive_q;
  settle_count_t settle_age_d;
  settle_count_t settle_age_q;
  settle_count_t settle_count;
  logic          window_closed;
  logic          edge_seen;

  // The edge is seen in the cycle the drive flop changes, not a cycle later,
  // so the window counts from the edge itself and the synchronizer's cycles
  // fall inside it.
  assign edge_seen     = (drive_i != prev_drive_q);
  assign settle_count  = edge_seen ? SETTLE_EDGE : settle_age_q;
  assign window_closed = (settle_count == SETTLE_DONE);

  always_comb begin
    settle_age_d = settle_count;
    if (!window_closed) begin
      settle_age_d = settle_count + SETTLE_ONE;
    end
  end

  // A mismatch is classified by the drive level alone: a low drive that
  // reads back high is energized from elsewhere and no drive can cure it.
  always_comb begin
    if (!window_closed) begin
      verdict_o = RB_SETTLING;
    end else if (readback_i == drive_i) begin
      verdict_o = RB_MATCH;
    end else if (drive_i != LEVEL_OFF) begin
      verdict_o = RB_OPEN;
    end else begin
      verdict_o = RB_STUCK_ON;
    end
  end

  // In reset the drive before cycle 0 counts as low and its window as long
  // closed, so an off output is checked from the first cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_drive_q <= LEVEL_OFF;
      settle_age_q <= SETTLE_DONE;
    end else begin
      prev_drive_q <= drive_i;
      settle_age_q <= settle_age_d;
    end
  end

  assign settle_count_o = settle_count;

  `GLINT_ASSERT(a_settling_iff_open_window,
                (verdict_o == RB_SETTLING) == ({1'b0, settle_count_o} < {1'b0, SETTLE_DONE}))
  // Zero-extended so that the check is not constant when the window fills
  // the count width.
  `GLINT_ASSERT(a_settle_max, {1'b0, settle_count_o} <= {1'b0, SETTLE_DONE})
  `GLINT_ASSERT(a_edge_restarts_window, $changed(drive_i) |-> (settle_count_o == SETTLE_EDGE))
  `GLINT_ASSERT(a_open_needs_high_drive, (verdict_o == RB_OPEN) |-> (drive_i != LEVEL_OFF))
  `GLINT_ASSERT(a_stuck_on_needs_low_drive, (verdict_o == RB_STUCK_ON) |-> (drive_i == LEVEL_OFF))
  `GLINT_ASSERT(a_known_inputs, !$isunknown({drive_i, readback_i}))
  `GLINT_ASSERT_RESET(a_reset_values, prev_drive_q == LEVEL_OFF && settle_age_q == SETTLE_DONE)

endmodule
