`verilator_config
// The recorder taps the whole credit channel but records flits as they come,
// credited or not (its specification, section "Limitations"): the credit wire
// is an input of the tap that no logic reads.
lint_off -rule UNUSEDSIGNAL -file "*/glint_event_recorder.sv" -match "*: 'ch_credit_i'"
// The register file takes the whole APB write word; the writable registers
// are narrower (IRQ_ENABLE and IRQ_STATUS 3 bits, IRQ_THRESHOLD 9), and a
// write to their unused bits is ignored, as the register map says.
lint_off -rule UNUSEDSIGNAL -file "*/glint_event_regs.sv" -match "*: 'wdata_i'[31:9]"
// A unit or unit bench built on its own uses only some of the package's
// constants; the whole recorder uses them all.
lint_off -rule UNUSEDPARAM -file "*rtl/glint_event_pkg.sv"
