# glint-solver: lint, simulation regression, elaboration checks and layout
# of every block. Every output goes under build/.
SHELL       := bash
.SHELLFLAGS := -euo pipefail -c
.ONESHELL:

# A block is a top module with its file list rtl/<top>.f.
BLOCKS   := $(sort $(basename $(notdir $(wildcard rtl/*.f))))
BLOCK    ?= glint_solver
# Waivers: the shared file and one per companion block, each with its reasons.
VLT      := $(sort $(wildcard lint/*.vlt))
SV_FILES := $(shell find rtl tests -name '*.sv' -o -name '*.svh' | sort)
# Yosys's abc hangs on a long TMPDIR.
YOSYS    := TMPDIR=/tmp yosys -q
ELAB     := build/elab

.PHONY: lint test elab coverage formal mutants pnr gate clean

lint:
	for block in $(BLOCKS); do
	  echo "lint: $$block"
	  verilator --lint-only --quiet -Wall $(VLT) -f rtl/$$block.f --top-module $$block
	  slang -Werror -q -f rtl/$$block.f --top $$block
	done
	# Each bench build of the regression lists: <top> <list.f> [-G...]; a
	# bench's list starts with the file lists of the blocks it instantiates.
	sed 's/#.*//' $(wildcard tests/cases/*.list) /dev/null \
	  | awk '$$1 == "build" { $$1 = $$2 = ""; print }' \
	  | while read -r top list params; do
	    echo "lint: $$top $$list $$params"
	    verilator --lint-only --quiet -Wall --timing $(VLT) -f $$list --top-module $$top $$params
	    slang -Werror -q -f $$list --top $$top $$params
	  done
	# With several files verible wants --inplace; --verify keeps it from writing.
	verible-verilog-format --verify --inplace $(SV_FILES)

test:
	bash tests/regress.sh

# Every block at its default build, its smallest legal one and the odd-sized
# ones the tests use passes the checks; an out-of-range build must be refused
# with the range message.
elab:
	mkdir -p $(ELAB)
	# elab <block> <name> [-G P=V ...]: log and netlist in build/elab/<block>_<name>.*
	elab() { $(YOSYS) -l $(ELAB)/$$1_$$2.log -p "tcl lint/elab.tcl $$1 $(ELAB)/$$1_$$2 $${*:3}"; }
	# refuse <block> <parameter> <value> [-G P=V ...]
	refuse() {
	  if elab $$1 refuse_$$2_$$3 -G $$2=$$3 $${*:4} 2>/dev/null; then
	    echo "elab: $$1 $$2=$$3 was accepted"; exit 1
	  fi
	  grep -q "$$2 = $$3 is outside" $(ELAB)/$$1_refuse_$$2_$$3.log
	  echo "elab: $$1 $$2=$$3 refused, as it must be"
	}
	elab glint_solver default
	elab glint_solver in3_out2 -G IN_CREDITS=3 -G OUT_CREDITS=2
	elab glint_solver min -G IN_CREDITS=1 -G OUT_CREDITS=1 -G WDOG_CYCLES=16
	refuse glint_solver IN_CREDITS 0
	refuse glint_solver IN_CREDITS 17
	elab glint_vital_driver default
	elab glint_vital_driver min -G NUM_OUTPUTS=1 -G HALF_PERIOD_CYCLES=4 -G READBACK_CYCLES=3 \
	  -G REFRESH_CYCLES=16 -G SENDER_CREDITS=1
	elab glint_vital_driver max -G NUM_OUTPUTS=8 -G HALF_PERIOD_CYCLES=65536 -G READBACK_CYCLES=65535 \
	  -G REFRESH_CYCLES=16777216 -G SENDER_CREDITS=16
	for delay in 0 1 2 3 4 5 6 7 8; do
	  elab glint_lockstep d$$delay -G DELAY_CYCLES=$$delay
	done
	refuse glint_lockstep DELAY_CYCLES 9
	refuse glint_vital_driver NUM_OUTPUTS 0
	refuse glint_vital_driver NUM_OUTPUTS 9
	refuse glint_vital_driver READBACK_CYCLES 2
	refuse glint_vital_driver READBACK_CYCLES 250

# Line, branch and expression coverage of the RTL over the whole regression,
# and the cover points of every test plan; the regression itself must pass.
COVERAGE := build/coverage

coverage:
	REGRESS_SIM=$(COVERAGE)/sim REGRESS_VFLAGS="--coverage-line --coverage-expr --coverage-user" \
	  bash tests/regress.sh
	python3 tests/coverage/check_coverage.py $(COVERAGE)/sim | tee $(COVERAGE)/report.txt

# Proofs of the key control properties (tests/formal/glint_solver.sby): one
# sby run per task, so that a failed task cannot hold up the others' job
# slots; at most two solver processes at once. Work folders and logs in
# build/formal/glint_solver_<task>.
FORMAL     := build/formal
FORMAL_SBY := tests/formal/glint_solver.sby

formal:
	mkdir -p $(FORMAL)
	rm -rf $(FORMAL)/glint_solver_*
	tasks=$$(sby --dumptasks $(FORMAL_SBY))
	[[ -n $$tasks ]] || { echo "formal: no task in $(FORMAL_SBY)"; exit 1; }
	failed=0
	for task in $$tasks; do
	  # sby exits non-zero on FAIL, UNKNOWN, TIMEOUT or ERROR; the status
	  # file must say PASS as well, and a missing one fails.
	  TMPDIR=/tmp sby -f -j 2 -d $(FORMAL)/glint_solver_$$task $(FORMAL_SBY) $$task \
	    >$(FORMAL)/glint_solver_$$task.log 2>&1 || failed=1
	  status=$$(cat $(FORMAL)/glint_solver_$$task/status 2>/dev/null || echo MISSING)
	  echo "formal: $$task $$status"
	  [[ $$status == PASS* ]] || failed=1
	done
	((failed == 0))

# One-line RTL faults of tests/mutants/mutants.tsv, each planted in its own
# copy under build/mutants/ and run against the test that must catch it.
mutants:
	bash tests/mutants/mutants.sh

# Layout of one block with the stock OpenROAD flow, outside CI.
PNR := build/pnr/$(BLOCK)

pnr:
	: "$${FLOW_HOME:?set FLOW_HOME to the flow folder of OpenROAD-flow-scripts}"
	: "$${PDK_ROOT:?set PDK_ROOT to the folder holding sky130A}"
	mkdir -p $(PNR)
	TMPDIR=/tmp $(MAKE) -C $(PNR) -f $$FLOW_HOME/Makefile DESIGN_CONFIG=$(CURDIR)/flow/$(BLOCK)/config.mk
	# Routed, DRC-clean, no negative setup or hold slack at any corner.
	python3 flow/pnr_check.py $(PNR)

# Gate-level test of a netlist of make pnr (GATE_NETLIST=.../1_2_yosys.v for
# the synthesized one), in Icarus with the kit's cell models, from X. Icarus
# cannot run the reference model, so the bench's regression build (its build
# line in tests/cases) runs on the RTL first, once per seed, and writes that
# seed's program, stimulus and expected flits for the netlist run.
GATE_NETLIST ?= $(PNR)/results/sky130hd/$(BLOCK)/base/6_final.v
GATE_TOP     := tb_$(BLOCK)_gate
GATE_SEEDS   ?= 1 2 3
GATE         := build/gate/$(BLOCK)

gate:
	: "$${PDK_ROOT:?set PDK_ROOT to the folder holding sky130A}"
	test -f $(GATE_NETLIST) || { echo "gate: no netlist $(GATE_NETLIST), run make pnr first"; exit 1; }
	mkdir -p $(GATE)
	list=$$(sed 's/#.*//' tests/cases/*.list | awk '$$1 == "build" && $$3 == "$(GATE_TOP)" && !found++ { print $$4 }')
	test -n "$$list" || { echo "gate: no regression build of $(GATE_TOP)"; exit 1; }
	verilator --binary --timing --assert -j 0 --x-initial unique --x-assign unique --top-module $(GATE_TOP) \
	  -Mdir $(GATE)/rtl $(VLT) -f $$list >$(GATE)/rtl_build.log
	cells=$$PDK_ROOT/sky130A/libs.ref/sky130_fd_sc_hd/verilog
	iverilog -g2012 -DFUNCTIONAL -DUNIT_DELAY=#1 -s $(GATE_TOP) -o $(GATE)/$(GATE_TOP).vvp \
	  -c tests/gate/$(BLOCK).icarus.f $$cells/primitives.v $$cells/sky130_fd_sc_hd.v $(GATE_NETLIST)
	netlist=$$(basename $(GATE_NETLIST) .v)
	for seed in $(GATE_SEEDS); do
	  $(GATE)/rtl/V$(GATE_TOP) +SEED=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +VECTORS_OUT=$(GATE)/vectors_$$seed.hex | tee $(GATE)/rtl_$$seed.log
	  grep -q '^TEST PASSED' $(GATE)/rtl_$$seed.log
	  vvp -n $(GATE)/$(GATE_TOP).vvp +SEED=$$seed +VECTORS=$(GATE)/vectors_$$seed.hex \
	    | tee $(GATE)/$${netlist}_$$seed.log
	  grep -q '^TEST PASSED' $(GATE)/$${netlist}_$$seed.log
	  ! grep -q 'TEST FAILED' $(GATE)/$${netlist}_$$seed.log
	done

clean:
	rm -rf build/sim build/elab build/coverage build/formal build/mutants build/pnr build/gate
