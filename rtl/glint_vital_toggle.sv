// glint_vital_toggle: one dynamic output of glint_vital_driver. A drive flop
// that toggles on its slot of the shared frame while run_i is high and is
// held low otherwise.
`include "glint_assert.svh"

module glint_vital_toggle
  import glint_vital_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  logic run_i,
    input  logic slot_i,
    output logic drive_o
);

  logic drive_d;
  logic drive_q;

  // A stopped output falls at once, wherever it is in its phase; a running
  // one changes only on its own slot, so every half is exactly one frame
  // long and its edges keep their distance from every other source's.
  always_comb begin
    drive_d = drive_q;
    if (!run_i) begin
      drive_d = LEVEL_OFF;
    end else if (slot_i) begin
      drive_d = !drive_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drive_q <= LEVEL_OFF;
    end else begin
      drive_q <= drive_d;
    end
  end

  assign drive_o = drive_q;

  `GLINT_ASSERT(a_stop_gives_off, !run_i |=> (drive_o == LEVEL_OFF))
  `GLINT_ASSERT(a_hold_between_slots, (run_i && !slot_i) |=> $stable(drive_o))
  `GLINT_ASSERT(a_toggle_on_slot, (run_i && slot_i) |=> (drive_o != $past(drive_o)))
  `GLINT_ASSERT(a_known_inputs, !$isunknown({run_i, slot_i}))
  `GLINT_ASSERT_RESET(a_reset_values, drive_o == LEVEL_OFF)

endmodule
