`verilator_config
// primary_delayed is an observation net of the specification: the benches
// read the whole delayed bundle by hierarchical reference or bind, while the
// top itself passes only its output channel on to the release flops (the
// compare unit reads the rest through its own output).
lint_off -rule UNUSEDSIGNAL -file "*/glint_lockstep.sv" -match "*: 'primary_delayed'*"
