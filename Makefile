# glint-solver: lint, simulation regression, elaboration checks and layout.
# Every output goes under build/.
SHELL       := bash
.SHELLFLAGS := -euo pipefail -c
.ONESHELL:

TOP      := glint_solver
RTL_F    := rtl/glint_solver.f
VLT      := lint/verilator.vlt
SV_FILES := $(shell find rtl tests -name '*.sv' -o -name '*.svh' | sort)
# Yosys's abc hangs on a long TMPDIR.
YOSYS    := TMPDIR=/tmp yosys -q
ELAB     := build/elab

.PHONY: lint test elab pnr gate clean

lint:
	verilator --lint-only --quiet -Wall $(VLT) -f $(RTL_F) --top-module $(TOP)
	slang -Werror -q -f $(RTL_F) --top $(TOP)
	# Each bench build of the regression lists: <top> <list.f> [-G...].
	sed 's/#.*//' $(wildcard tests/cases/*.list) /dev/null \
	  | awk '$$1 == "build" { $$1 = $$2 = ""; print }' \
	  | while read -r top list params; do
	    echo "lint: $$top $$list $$params"
	    verilator --lint-only --quiet -Wall --timing $(VLT) -f $(RTL_F) -f $$list --top-module $$top $$params
	    slang -Werror -q -f $(RTL_F) -f $$list --top $$top $$params
	  done
	# With several files verible wants --inplace; --verify keeps it from writing.
	verible-verilog-format --verify --inplace $(SV_FILES)

test:
	bash tests/regress.sh

# The default build, the odd-sized one the tests use and the smallest legal
# one pass the checks; an out-of-range build must be refused.
elab:
	mkdir -p $(ELAB)
	# elab <name> [-G P=V ...]: log and netlist in build/elab/<name>.*
	elab() { $(YOSYS) -l $(ELAB)/$$1.log -p "tcl lint/elab.tcl $(ELAB)/$$1 $${*:2}"; }
	elab default
	elab in3_out2 -G IN_CREDITS=3 -G OUT_CREDITS=2
	elab min -G IN_CREDITS=1 -G OUT_CREDITS=1 -G WDOG_CYCLES=16
	for credits in 0 17; do
	  if elab refuse_in_credits_$$credits -G IN_CREDITS=$$credits 2>/dev/null; then
	    echo "elab: IN_CREDITS=$$credits was accepted"; exit 1
	  fi
	  grep -q 'IN_CREDITS = '"$$credits"' is outside' $(ELAB)/refuse_in_credits_$$credits.log
	  echo "elab: IN_CREDITS=$$credits refused, as it must be"
	done

# Layout with the stock OpenROAD flow, outside CI.
pnr:
	: "$${FLOW_HOME:?set FLOW_HOME to the flow folder of OpenROAD-flow-scripts}"
	: "$${PDK_ROOT:?set PDK_ROOT to the folder holding sky130A}"
	mkdir -p build/pnr
	$(MAKE) -C build/pnr -f $$FLOW_HOME/Makefile DESIGN_CONFIG=$(CURDIR)/flow/config.mk

# Gate-level smoke test of the netlist of make pnr (GATE_NETLIST=.../1_2_yosys.v
# for the synthesized one), in Icarus with the kit's cell models, from X.
GATE_NETLIST ?= build/pnr/results/sky130hd/glint_solver/base/6_final.v

gate:
	: "$${PDK_ROOT:?set PDK_ROOT to the folder holding sky130A}"
	test -f $(GATE_NETLIST) || { echo "gate: no netlist $(GATE_NETLIST), run make pnr first"; exit 1; }
	mkdir -p build/gate
	cells=$$PDK_ROOT/sky130A/libs.ref/sky130_fd_sc_hd/verilog
	iverilog -g2012 -DFUNCTIONAL -DUNIT_DELAY=#1 -s tb_glint_gate -o build/gate/tb_glint_gate.vvp \
	  -c tests/gate/icarus.f $$cells/primitives.v $$cells/sky130_fd_sc_hd.v $(GATE_NETLIST)
	vvp -n build/gate/tb_glint_gate.vvp | tee build/gate/tb_glint_gate.log
	grep -q '^TEST PASSED' build/gate/tb_glint_gate.log
	! grep -q 'TEST FAILED' build/gate/tb_glint_gate.log

clean:
	rm -rf build/sim build/elab build/pnr build/gate
