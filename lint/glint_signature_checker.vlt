`verilator_config
// The specification's observation net kat_index in the checker's top exists
// for the benches, which read it by hierarchical reference or bind; no RTL
// reads it.
lint_off -rule UNUSEDSIGNAL -file "*/glint_signature_checker.sv" -match "*: 'kat_index'"

// The gate-level bench takes the bench package's CRC-32, cycle model and
// figures, but runs its own clock, error limit and cycle count and cannot make
// the known-answer test fail, so these constants of the unit and system
// benches are unused in its build.
lint_off -rule UNUSEDPARAM -file "*/glint_signature_bench_pkg.sv" -match "*: 'CLOCK_PERIOD'"
lint_off -rule UNUSEDPARAM -file "*/glint_signature_bench_pkg.sv" -match "*: 'DRIVE_DELAY'"
lint_off -rule UNUSEDPARAM -file "*/glint_signature_bench_pkg.sv" -match "*: 'MAX_ERRORS'"
lint_off -rule UNUSEDPARAM -file "*/glint_signature_bench_pkg.sv" -match "*: 'DEFAULT_CYCLE_LIMIT'"
lint_off -rule UNUSEDPARAM -file "*/glint_signature_bench_pkg.sv" -match "*: 'KAT_FAIL_CYCLE'"
