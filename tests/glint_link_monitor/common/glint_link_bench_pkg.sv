// glint_link_bench_pkg: the timing of the benches of glint_link_monitor,
// shared by their harness, channel driver and test processes, so that all of
// them agree on when in a cycle stimulus is applied and sampled.
package glint_link_bench_pkg;

  localparam int unsigned CLK_HALF = 5;
  localparam int unsigned CLOCK_PERIOD = 2 * CLK_HALF;
  // Test processes act this long after a clock edge, when every flop of the
  // edge has settled; the monitor samples at the falling edge.
  localparam int unsigned DRIVE_DELAY = 2;
  localparam int unsigned RESET_CYCLES = 3;
  localparam int unsigned MAX_ERRORS = 20;
  // The limit from time 0 until a test sets its own.
  localparam int unsigned DEFAULT_CYCLE_LIMIT = 100_000;
  // A cycle not seen yet.
  localparam int unsigned NEVER = 32'hFFFF_FFFF;

endpackage
