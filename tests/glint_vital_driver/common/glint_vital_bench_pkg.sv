// glint_vital_bench_pkg: the timing and the usual field of the benches of
// glint_vital_driver, shared by their harness, their monitor and the benches'
// own background processes, so that all of them agree on when in a cycle
// stimulus is applied and sampled.
package glint_vital_bench_pkg;

  localparam int unsigned CLK_HALF = 5;
  localparam int unsigned CLOCK_PERIOD = 2 * CLK_HALF;
  // Stimulus is applied this long after a clock edge, when every flop of the
  // edge has settled; background watches look one step later, after the
  // test's decisions.
  localparam int unsigned DRIVE_DELAY = 2;
  localparam int unsigned RESET_CYCLES = 3;
  localparam int unsigned MAX_ERRORS = 20;
  // The limit from time 0 until a test sets its own.
  localparam int unsigned DEFAULT_CYCLE_LIMIT = 100_000;
  // A cycle not seen yet.
  localparam int unsigned NEVER = 32'hFFFF_FFFF;
  localparam int unsigned JITTER_PERCENT = 50;
  localparam int unsigned USUAL_LATENCY_LIMIT = 5;

  // A field that follows every edge: up to READBACK_CYCLES - 3 cycles late
  // passes with jitter (specification, "Window"); the benches' usual field is
  // at most 5 clocks late, the specification's figure at the default window.
  function automatic int unsigned field_latency_max(input int unsigned readback_cycles);
    return (readback_cycles - 3 < USUAL_LATENCY_LIMIT) ? readback_cycles - 3 : USUAL_LATENCY_LIMIT;
  endfunction

endpackage
