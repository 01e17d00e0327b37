// glint_vital_toggle: one dynamic output of glint_vital_driver. A drive flop
// and its own half-period phase counter; the drive toggles every
// HALF_PERIOD_CYCLES clocks while run_i is high and is held low otherwise.
`include "glint_assert.svh"

module glint_vital_toggle
  import glint_vital_pkg::*;
#(
    parameter int unsigned HALF_PERIOD_CYCLES = 250,
    // Derived; not to be overridden.
    localparam int unsigned PHASE_W = vital_index_width(HALF_PERIOD_CYCLES)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               run_i,
    output logic               drive_o,
    output logic [PHASE_W-1:0] phase_count_o
);

  `GLINT_STATIC_RANGE(g_half_period_cycles_range, HALF_PERIOD_CYCLES, HALF_PERIOD_CYCLES_MIN,
                      HALF_PERIOD_CYCLES_MAX)

  typedef logic [PHASE_W-1:0] phase_count_t;

  localparam phase_count_t PHASE_FIRST = '0;
  localparam phase_count_t PHASE_ONE = phase_count_t'(1);
  localparam phase_count_t PHASE_LAST = phase_count_t'(HALF_PERIOD_CYCLES - 1);

  logic         drive_d;
  logic         drive_q;
  phase_count_t phase_count_d;
  phase_count_t phase_count_q;
  logic         phase_end;

  assign phase_end = (phase_count_q == PHASE_LAST);

  // A stopped output waits as in the last cycle of a low half, so the first
  // cycle it runs raises the drive: a start costs no wait for a shared edge,
  // and every half, the first included, is exactly HALF_PERIOD_CYCLES long.
  always_comb begin
    drive_d       = drive_q;
    phase_count_d = phase_count_q;
    if (!run_i) begin
      drive_d       = LEVEL_OFF;
      phase_count_d = PHASE_LAST;
    end else if (phase_end) begin
      drive_d       = !drive_q;
      phase_count_d = PHASE_FIRST;
    end else begin
      phase_count_d = phase_count_q + PHASE_ONE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drive_q       <= LEVEL_OFF;
      phase_count_q <= PHASE_LAST;
    end else begin
      drive_q       <= drive_d;
      phase_count_q <= phase_count_d;
    end
  end

  assign drive_o       = drive_q;
  assign phase_count_o = phase_count_q;

  `GLINT_ASSERT(a_stop_gives_off, !run_i |=> (drive_o == LEVEL_OFF && phase_count_o == PHASE_LAST))
  `GLINT_ASSERT(a_drive_changes_at_phase_end, (run_i && !phase_end) |=> $stable(drive_o))
  `GLINT_ASSERT(a_toggle_at_phase_end, (run_i && phase_end) |=> (drive_o != $past(drive_o)))
  // Zero-extended so that the check is not constant when the last phase
  // fills the counter width.
  `GLINT_ASSERT(a_phase_max, {1'b0, phase_count_q} <= {1'b0, PHASE_LAST})
  `GLINT_ASSERT(a_known_run, !$isunknown(run_i))
  `GLINT_ASSERT_RESET(a_reset_values, drive_o == LEVEL_OFF && phase_count_q == PHASE_LAST)

endmodule
