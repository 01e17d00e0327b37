// glint_vital_pkg: parameter limits, command and readback types and width
// helpers of the glint_vital_driver pulsed vital-output driver. It imports
// nothing, so that the driver is usable without the solver.
package glint_vital_pkg;

  // A command byte: bit n energizes output n.
  localparam int unsigned CMD_W = 8;

  typedef logic [CMD_W-1:0] cmd_byte_t;

  // Depth of the readback synchronizer. READBACK_CYCLES is counted at its
  // output, so these cycles are part of every readback window.
  localparam int unsigned SYNC_STAGES = 2;

  // A package is linted alone too, where nothing uses its constants; the
  // driver's top and units use them.
  /* verilator lint_off UNUSEDPARAM */

  // Legal parameter ranges of glint_vital_driver, checked at elaboration.
  // One command bit per output.
  localparam int unsigned NUM_OUTPUTS_MIN = 1;
  localparam int unsigned NUM_OUTPUTS_MAX = CMD_W;
  // A perfect field still shows its edge SYNC_STAGES cycles late, one more
  // when the edge lands on the sampling clock: a shorter window would fault
  // a healthy circuit.
  localparam int unsigned READBACK_CYCLES_MIN = SYNC_STAGES + 1;
  // Keeps the frame counter at 16 bits: 381 Hz at 50 MHz.
  localparam int unsigned HALF_PERIOD_CYCLES_MAX = 65536;
  // The half period holds one slot of READBACK_CYCLES + 1 clocks for each
  // output and one for the master enable, so that every readback window
  // closes before another source's edge. The widest window is the one that
  // a frame of one output and the master enable fits in the longest half
  // period, and the shortest half period holds that frame at the shortest
  // window.
  localparam int unsigned READBACK_CYCLES_MAX = HALF_PERIOD_CYCLES_MAX / (NUM_OUTPUTS_MIN + 1) - 1;
  localparam int unsigned HALF_PERIOD_CYCLES_MIN = (NUM_OUTPUTS_MIN + 1) * (READBACK_CYCLES_MIN + 1);
  // The range of the solver's watchdog, which already bounds the gap between
  // the flits of a solver that is running.
  localparam int unsigned REFRESH_CYCLES_MIN = 16;
  localparam int unsigned REFRESH_CYCLES_MAX = 16777216;
  // The sender's OUT_CREDITS, whose range this is.
  localparam int unsigned SENDER_CREDITS_MIN = 1;
  localparam int unsigned SENDER_CREDITS_MAX = 16;

  // Off is the low level: drives, the master enable and the synchronizer
  // stages all reset to it, and a stopped output is held at it.
  localparam logic LEVEL_OFF = 1'b0;

  /* verilator lint_on UNUSEDPARAM */

  // What one output's readback checker concludes in a cycle. Outside the
  // window the readback must equal the drive; a mismatch is classified by
  // the drive level, since a low drive that reads back high cannot be cured
  // by the drive.
  typedef enum logic [1:0] {
    RB_SETTLING,  // inside the window after a drive edge: not compared
    RB_MATCH,     // compared, readback equals drive
    RB_OPEN,      // drive high, readback low: open circuit or stuck-off
    RB_STUCK_ON   // drive low, readback high
  } readback_verdict_e;

  // Width of a counter that holds 0..max_value.
  function automatic int unsigned vital_count_width(input int unsigned max_value);
    return (max_value < 2) ? 1 : $clog2(max_value + 1);
  endfunction

  // Width of an index into depth entries (at least one bit).
  function automatic int unsigned vital_index_width(input int unsigned depth);
    return (depth < 2) ? 1 : $clog2(depth);
  endfunction

  // The shortest half period of a build: a slot of readback_cycles + 1
  // clocks for each output and for the master enable.
  function automatic int unsigned vital_frame_min(input int unsigned num_outputs,
                                                  input int unsigned readback_cycles);
    return (num_outputs + 1) * (readback_cycles + 1);
  endfunction

  // Spacing of the slots in the frame: the frame spread evenly over the half
  // period, so that the edges keep the largest distance the build allows.
  function automatic int unsigned vital_slot_cycles(input int unsigned half_period_cycles,
                                                    input int unsigned num_outputs);
    return half_period_cycles / (num_outputs + 1);
  endfunction

endpackage
