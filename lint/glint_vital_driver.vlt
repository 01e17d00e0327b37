`verilator_config
// The specification's observation nets in the driver's top (sender_credits,
// fresh_count, frame_count, settle_count, master_settle_count) exist for the
// benches, which read them by hierarchical reference or bind; no RTL reads
// them.
lint_off -rule UNUSEDSIGNAL -file "*/glint_vital_driver.sv" -match "*: 'sender_credits'"
lint_off -rule UNUSEDSIGNAL -file "*/glint_vital_driver.sv" -match "*: 'fresh_count'"
lint_off -rule UNUSEDSIGNAL -file "*/glint_vital_driver.sv" -match "*: 'frame_count'"
lint_off -rule UNUSEDSIGNAL -file "*/glint_vital_driver.sv" -match "*: 'settle_count'"
lint_off -rule UNUSEDSIGNAL -file "*/glint_vital_driver.sv" -match "*: 'master_settle_count'"
