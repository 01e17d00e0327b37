// glint_bench_pkg: what the unit benches share: a checker object that counts
// checks and errors and applies the pass rule, the percent draw of the random
// tests and the cycle watchdog of a bench without a model monitor. A package,
// not an include of macros: the counters live in one object, and the two bench
// nets it needs (clock and reset level) are handed in by the bench.
package glint_bench_pkg;
  import glint_pkg::data_t;

  localparam int unsigned PERCENT_MAX = 99;

  // True in percent of the draws, from the calling process's random stream.
  function automatic logic chance(int unsigned percent);
    return $urandom_range(PERCENT_MAX, 0) < percent;
  endfunction

  // The checker class belongs with its package, not in a file of its own name.
  /* verilator lint_off DECLFILENAME */

  // Checks and errors of one bench run. The pass rule: TEST PASSED only with
  // no error and at least one check; the run stops failing at error_limit
  // errors or after cycle_limit checked cycles. The bench keeps reset_n equal
  // to its reset net, so that an error message says when it came in reset.
  class glint_bench_checker;
    string       bench_name;
    int unsigned max_errors;
    int unsigned max_cycles;
    int unsigned error_count;
    int unsigned check_count;
    int unsigned total_cycles;
    int unsigned cycle;  // the cycle of the latest mid-cycle check
    logic        reset_n;

    function new(string name, int unsigned error_limit, int unsigned cycle_limit);
      bench_name   = name;
      max_errors   = error_limit;
      max_cycles   = cycle_limit;
      error_count  = 0;
      check_count  = 0;
      total_cycles = 0;
      cycle        = 0;
      reset_n      = 1'b0;
    endfunction

    function void finish_test();
      if (error_count == 0 && check_count != 0) begin
        $display("TEST PASSED");
        $finish;
      end else begin
        $display("TEST FAILED");
        $fatal(1, "%s: %0d errors", bench_name, error_count);
      end
    endfunction

    function void report_error(string what);
      string reset_note;
      reset_note = reset_n ? "" : " in reset";
      error_count++;
      $display("ERROR cycle %0d%s (time %0t): %s", cycle, reset_note, $time, what);
      if (error_count >= max_errors) finish_test();
    endfunction

    function void report_mismatch(string name, string actual, string expected);
      report_error($sformatf("%s is %s, expected %s", name, actual, expected));
    endfunction

    function void check_bit(string name, logic actual, logic expected);
      check_count++;
      if (actual !== expected)
        report_mismatch(name, $sformatf("%b", actual), $sformatf("%b", expected));
    endfunction

    function void check_byte(string name, data_t actual, data_t expected);
      check_count++;
      if (actual !== expected)
        report_mismatch(name, $sformatf("%h", actual), $sformatf("%h", expected));
    endfunction

    // Called at the start of every mid-cycle check with the cycle since the
    // reset release; a run that outlives max_cycles fails.
    function void start_cycle(int unsigned cycle_index);
      cycle = cycle_index;
      total_cycles++;
      if (total_cycles > max_cycles) begin
        report_error("cycle watchdog expired");
        finish_test();
      end
    endfunction
  endclass

  /* verilator lint_on DECLFILENAME */

  // Counts rising edges of clk in cycle_count and fails the run when the
  // count reaches limit: a hung or runaway test fails.
  task automatic run_cycle_watchdog(ref logic clk, ref int unsigned cycle_count,
                                    input int unsigned limit);
    cycle_count = 0;
    forever begin
      @(posedge clk);
      cycle_count++;
      if (cycle_count >= limit) begin
        $display("ERROR: watchdog: %0d cycles without completion", cycle_count);
        $display("TEST FAILED");
        $fatal(1, "cycle watchdog expired");
      end
    end
  endtask

endpackage
