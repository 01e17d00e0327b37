// Assertion macros used by every glint module. Each module names its clock
// clk_i and its reset rst_ni; the checks compile away under SYNTHESIS.
`ifndef GLINT_ASSERT_SVH
`define GLINT_ASSERT_SVH

`ifdef SYNTHESIS

`define GLINT_ASSERT(name, prop)
`define GLINT_ASSERT_RESET(name, expr)

`else

// Concurrent property on clk_i, disabled while rst_ni is low.
`define GLINT_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

// Holds at every clock edge that finds rst_ni low for the second edge
// running: by then the reset values must show, even if rst_ni was already low
// at time zero and no falling edge reset the flops asynchronously.
`define GLINT_ASSERT_RESET(name, expr) \
  name : assert property (@(posedge clk_i) (!rst_ni ##1 !rst_ni) |-> (expr)) \
    else $error("%m: reset assertion %s failed", `"name`");

`endif

// Parameter range check at elaboration; kept in synthesis so that Yosys and
// the layout flow refuse an illegal configuration too. The message prints the
// limits from the package, so it cannot drift from them.
`define GLINT_STATIC_RANGE(name, param, low, high) \
  if (!((param) >= (low) && (param) <= (high))) begin : name \
    $fatal(1, "%s = %0d is outside its legal range %0d..%0d", `"param`", param, low, high); \
  end

`endif
