// glint_vital_frame: the shared half-period frame of glint_vital_driver. One
// free-running frame counter and the slot strobes of the master enable and of
// every output, spread evenly over the frame so that no two edges meet.
`include "glint_assert.svh"

module glint_vital_frame
  import glint_vital_pkg::*;
#(
    parameter  int unsigned NUM_OUTPUTS        = 8,
    parameter  int unsigned HALF_PERIOD_CYCLES = 250,
    // Derived; not to be overridden.
    localparam int unsigned FRAME_W            = vital_index_width(HALF_PERIOD_CYCLES)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    output logic [    FRAME_W-1:0] frame_count_o,
    output logic [NUM_OUTPUTS-1:0] slot_o,
    output logic                   master_slot_o
);

  // The unit does not see the readback window; this is the frame of its
  // outputs at the shortest window, and the top checks the build's own.
  localparam int unsigned HALF_PERIOD_CYCLES_LOW = vital_frame_min(
      NUM_OUTPUTS, READBACK_CYCLES_MIN
  );

  `GLINT_STATIC_RANGE(g_num_outputs_range, NUM_OUTPUTS, NUM_OUTPUTS_MIN, NUM_OUTPUTS_MAX)
  `GLINT_STATIC_RANGE(g_half_period_cycles_range, HALF_PERIOD_CYCLES, HALF_PERIOD_CYCLES_LOW,
                      HALF_PERIOD_CYCLES_MAX)

  localparam int unsigned SLOT_CYCLES = vital_slot_cycles(HALF_PERIOD_CYCLES, NUM_OUTPUTS);

  typedef logic [FRAME_W-1:0] frame_count_t;

  localparam frame_count_t FRAME_FIRST = '0;
  localparam frame_count_t FRAME_ONE = frame_count_t'(1);
  localparam frame_count_t FRAME_LAST = frame_count_t'(HALF_PERIOD_CYCLES - 1);
  // The master enable owns the first slot, so that it rises in cycle 1 as
  // soon as reset is released; output n owns slot n + 1.
  localparam frame_count_t MASTER_SLOT = FRAME_FIRST;

  frame_count_t frame_count_d;
  frame_count_t frame_count_q;

  // Free-running from reset release: nothing stops or restarts it, so the
  // frame position of every cycle is its number modulo the half period.
  always_comb begin
    if (frame_count_q == FRAME_LAST) begin
      frame_count_d = FRAME_FIRST;
    end else begin
      frame_count_d = frame_count_q + FRAME_ONE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_count_q <= FRAME_FIRST;
    end else begin
      frame_count_q <= frame_count_d;
    end
  end

  // Constant compares of the counter flop: the strobes are early against the
  // stop terms that meet them in the toggles' next-state mux.
  for (genvar output_index = 0; output_index < NUM_OUTPUTS; output_index++) begin : g_slot
    localparam frame_count_t SLOT_POSITION = frame_count_t'((output_index + 1) * SLOT_CYCLES);
    assign slot_o[output_index] = (frame_count_q == SLOT_POSITION);
    `GLINT_ASSERT(a_slot_position, slot_o[output_index] == (frame_count_o == SLOT_POSITION))
  end

  assign master_slot_o = (frame_count_q == MASTER_SLOT);
  assign frame_count_o = frame_count_q;

  // Zero-extended so that the check is not constant when the last position
  // fills the counter width.
  `GLINT_ASSERT(a_frame_max, {1'b0, frame_count_q} <= {1'b0, FRAME_LAST})
  `GLINT_ASSERT(a_frame_wraps, (frame_count_o == FRAME_LAST) |=> (frame_count_o == FRAME_FIRST))
  `GLINT_ASSERT(a_frame_steps,
                (frame_count_q != FRAME_LAST) |-> (frame_count_d == frame_count_q + FRAME_ONE))
  `GLINT_ASSERT(a_one_slot_at_a_time, $onehot0({master_slot_o, slot_o}))
  `GLINT_ASSERT(a_master_slot_position, master_slot_o == (frame_count_o == MASTER_SLOT))
  `GLINT_ASSERT_RESET(a_reset_values, frame_count_q == FRAME_FIRST)

endmodule
