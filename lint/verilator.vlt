`verilator_config
// The assertion macros disable their checks on rst_ni, which Verilator counts
// as a synchronous use of the asynchronous reset. Only assertions use rst_ni
// that way; every flop resets asynchronously.
lint_off -rule SYNCASYNCNET -file "*rtl/glint_*.sv" -match "*'rst_ni'"
// The benches' concurrent checks disable on their reset net in the same way.
lint_off -rule SYNCASYNCNET -file "*tests/*" -match "*.rst_n*'"
// The specification's observation nets in the top (retire_pc, stall, carry,
// trip_cause) exist for the testbench, which reads them through bind; no RTL
// reads them.
lint_off -rule UNUSEDSIGNAL -file "*/glint_solver.sv" -match "*: 'retire_pc'"
lint_off -rule UNUSEDSIGNAL -file "*/glint_solver.sv" -match "*: 'stall'"
lint_off -rule UNUSEDSIGNAL -file "*/glint_solver.sv" -match "*: 'carry'"
lint_off -rule UNUSEDSIGNAL -file "*/glint_solver.sv" -match "*: 'trip_cause'"

// A unit or bench built on its own uses only some of the package's shared
// constants; the whole design uses them all.
lint_off -rule UNUSEDPARAM -file "*rtl/glint_pkg.sv"

// The simulator expands a covergroup into members of its own (option,
// type_option, bin counts) that nothing reads. The file has no other signal
// than its four inputs, which the covergroup reads.
lint_off -rule UNUSEDSIGNAL -file "*tests/common/glint_decode_coverage.sv"
