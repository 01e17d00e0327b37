`verilator_config
// The specification's observation net kat_index in the checker's top exists
// for the benches, which read it by hierarchical reference or bind; no RTL
// reads it.
lint_off -rule UNUSEDSIGNAL -file "*/glint_signature_checker.sv" -match "*: 'kat_index'"
