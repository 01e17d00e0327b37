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

# The goals of CI run side by side when only they are asked for (make with
# no goal too): make -j without a limit, since every recipe keeps a pool of
# job slots of its own; coverage waits for test, whose data it reads. Each
# goal's output comes in one piece. The proofs of formal (each against its
# time-out), elab and coverage keep the CPU they need: test runs at the lowest
# priority of the normal class, lint and mutants in the idle class, in the
# time the others leave.
ifeq ($(filter-out lint test elab coverage formal mutants,$(MAKECMDGOALS)),)
MAKEFLAGS += -j --output-sync=target
endif
LOWER  := nice -n 19
LOWEST := chrt --idle 0

# Verilator -Wall and slang on every block and on every bench build of the
# regression lists (<top> <list.f> [-G...]; a bench's list starts with the file
# lists of the blocks it instantiates), side by side, one log each in
# build/lint/; then Verible's format check on every source.
LINT := build/lint

lint:
	mkdir -p $(LINT)
	rm -f $(LINT)/*
	# check <name> <top> <list> [params] [--timing]: writes <name>.log and, as
	# its verdict, the exit status in <name>.rc; -e spares an if condition, so
	# a failing slang cannot end the job before its status is written.
	check() {
	  local name=$$1 top=$$2 list=$$3 params=$$4 timing=$${5:-}
	  if { $(LOWEST) verilator --lint-only --quiet -Wall $$timing $(VLT) -f $$list --top-module $$top $$params &&
	    $(LOWEST) slang -Werror -q -f $$list --top $$top $$params; } >$(LINT)/$$name.log 2>&1; then
	    echo 0
	  else
	    echo $$?
	  fi >$(LINT)/$$name.rc
	}
	checks=()
	for block in $(BLOCKS); do
	  check block_$$block $$block rtl/$$block.f "" &
	  checks+=(block_$$block)
	done
	sed 's/#.*//' $(wildcard tests/cases/*.list) /dev/null \
	  | awk '$$1 == "build" { name = $$2; $$1 = $$2 = ""; print name, $$0 }' >$(LINT)/benches.txt
	while read -r name top list params; do
	  while (($$(jobs -rp | wc -l) >= $$(nproc))); do wait -n || true; done
	  check bench_$$name $$top $$list "$$params" --timing &
	  checks+=(bench_$$name)
	done <$(LINT)/benches.txt
	wait
	# A check without a verdict (an empty or missing .rc) fails, and so do two
	# checks of one name: there must be one verdict per check started.
	failed=0
	for name in "$${checks[@]}"; do
	  rc=$$(cat $(LINT)/$$name.rc 2>/dev/null || true)
	  if [[ -z $$rc ]]; then echo "lint: $$name FAILED, no verdict"; failed=1
	  elif [[ $$rc == 0 ]]; then echo "lint: $$name clean"
	  else echo "lint: $$name FAILED"; cat $(LINT)/$$name.log; failed=1; fi
	done
	verdicts=$$(find $(LINT) -name '*.rc' -size +0 | wc -l)
	echo "lint: $$verdicts verdicts of $${#checks[@]} checks"
	((failed == 0 && verdicts == $${#checks[@]} && verdicts > 0))
	# With several files verible wants --inplace; --verify keeps it from writing.
	verible-verilog-format --verify --inplace $(SV_FILES)

# The regression is built once, with line, expression and user coverage on,
# so that make coverage reads the data of this same run instead of building
# and running every bench a second time.
# The benches are compiled at -O0: the C++ of the large benches takes minutes
# at -Os and seconds at -O0, while their runs are short either way.
COVERAGE_VFLAGS := --coverage-line --coverage-expr --coverage-user
FAST_VFLAGS     := -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0
SIM             := build/sim

test:
	REGRESS_SIM=$(SIM) REGRESS_VFLAGS="$(COVERAGE_VFLAGS) $(FAST_VFLAGS)" $(LOWER) bash tests/regress.sh

# Every block's builds of lint/<top>.elab: each "elab <name> [-G P=V ...]"
# must pass the checks of lint/elab.tcl, each "refuse <P> <V> [-G ...]" must be
# refused with the range message. A block without a list, or a list without a
# build, fails. The builds run side by side; one verdict line each, and a run
# without one fails.
elab:
	mkdir -p $(ELAB)
	rm -f $(ELAB)/*.verdict
	# run <block> <line> <kind> <name|P> [V] [-G P=V ...]: writes
	# <block>_line<line>.verdict, named by its line so that a run without one
	# can be named.
	run() {
	  local block=$$1 line=$$2 kind=$$3 name=$$4 stem verdict=$(ELAB)/$${1}_line$$2.verdict
	  shift
	  if [[ $$kind == elab ]]; then
	    stem=$(ELAB)/$${block}_$$name
	    if $(YOSYS) -l $$stem.log -p "tcl lint/elab.tcl $$block $$stem $${*:4}" >/dev/null 2>&1; then
	      echo "elab: $$block $$name clean"
	    else
	      echo "elab: $$block $$name FAILED, see $$stem.log"
	    fi >$$verdict
	  else
	    # The line number keeps two refusals of the same value apart.
	    stem=$(ELAB)/$${block}_refuse_$${name}_$${4}_line$$line
	    if $(YOSYS) -l $$stem.log -p "tcl lint/elab.tcl $$block $$stem -G $$name=$$4 $${*:5}" >/dev/null 2>&1; then
	      echo "elab: $$block $$name=$$4 was accepted: FAILED"
	    elif grep -q "$$name = $$4 is outside" $$stem.log; then
	      echo "elab: $$block $$name=$$4 refused, as it must be"
	    else
	      echo "elab: $$block $$name=$$4 failed without the range message: FAILED, see $$stem.log"
	    fi >$$verdict
	  fi
	}
	runs=()
	for block in $(BLOCKS); do
	  test -f lint/$$block.elab || { echo "elab: $$block has no lint/$$block.elab"; exit 1; }
	  line=0 before=$${#runs[@]}
	  while read -r kind rest || [[ -n $$kind ]]; do
	    line=$$((line + 1))
	    [[ -z $$kind || $$kind == \#* ]] && continue
	    [[ $$kind == elab || $$kind == refuse ]] || { echo "elab: lint/$$block.elab:$$line: cannot parse $$kind $$rest"; exit 1; }
	    while (($$(jobs -rp | wc -l) >= $$(nproc))); do wait -n || true; done
	    run $$block $$line $$kind $$rest &
	    runs+=("$$block $$line")
	  done <lint/$$block.elab
	  (($${#runs[@]} > before)) || { echo "elab: lint/$$block.elab has no build"; exit 1; }
	done
	wait
	verdicts=0 failed=0
	for run in "$${runs[@]}"; do
	  read -r block line <<<"$$run"
	  verdict=$(ELAB)/$${block}_line$$line.verdict
	  if [[ -s $$verdict ]]; then
	    cat $$verdict
	    verdicts=$$((verdicts + 1))
	    if grep -q FAILED $$verdict; then failed=1; fi
	  else
	    echo "elab: $$block lint/$$block.elab:$$line has no verdict: FAILED"
	  fi
	done
	echo "elab: $$verdicts verdicts of $${#runs[@]} runs"
	((failed == 0 && verdicts == $${#runs[@]} && verdicts > 0))

# Line, branch and expression coverage of the RTL over the whole regression
# of make test, and the cover points of every test plan; it needs a passing
# make test of this tree, which it runs first.
coverage: test
	python3 tests/coverage/check_coverage.py $(SIM) | tee $(SIM)/coverage_report.txt

# Proofs of every block's key control properties: every task of every
# tests/formal/<top>.sby, side by side, one solver process each. Work folders
# and logs in build/formal/<top>_<task>; any status but PASS fails, and so does
# a proof file without a task.
FORMAL := build/formal

formal:
	mkdir -p $(FORMAL)
	rm -rf $(FORMAL)/*
	jobs=()
	for sby_file in tests/formal/*.sby; do
	  block=$$(basename $$sby_file .sby)
	  tasks=$$(sby --dumptasks $$sby_file)
	  [[ -n $$tasks ]] || { echo "formal: no task in $$sby_file"; exit 1; }
	  for task in $$tasks; do
	    while (($$(jobs -rp | wc -l) >= $$(nproc))); do wait -n || true; done
	    # sby exits non-zero on FAIL, UNKNOWN, TIMEOUT or ERROR; the status
	    # file must say PASS as well, and a missing one fails.
	    TMPDIR=/tmp sby -f -j 1 -d $(FORMAL)/$${block}_$$task $$sby_file $$task \
	      >$(FORMAL)/$${block}_$$task.log 2>&1 &
	    jobs+=($${block}_$$task)
	  done
	done
	wait || true
	failed=0
	for job in "$${jobs[@]}"; do
	  status=$$(cat $(FORMAL)/$$job/status 2>/dev/null || echo MISSING)
	  echo "formal: $$job $$status"
	  [[ $$status == PASS* ]] || failed=1
	done
	((failed == 0))

# One-line RTL faults of every block's table tests/mutants/*.tsv, each planted
# in its own copy under build/mutants/ and run against the test that must
# catch it.
mutants:
	$(LOWEST) bash tests/mutants/mutants.sh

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
	test -n "$(strip $(GATE_SEEDS))" || { echo "gate: no seed in GATE_SEEDS"; exit 1; }
	mkdir -p $(GATE)
	list=$$(sed 's/#.*//' tests/cases/*.list | awk '$$1 == "build" && $$3 == "$(GATE_TOP)" && !found++ { print $$4 }')
	test -n "$$list" || { echo "gate: no regression build of $(GATE_TOP)"; exit 1; }
	verilator --binary --timing --assert -j 0 --x-initial unique --x-assign unique --top-module $(GATE_TOP) \
	  -Mdir $(GATE)/rtl $(VLT) -f $$list >$(GATE)/rtl_build.log
	cells=$$PDK_ROOT/sky130A/libs.ref/sky130_fd_sc_hd/verilog
	# Icarus 13 cannot read the solver's RTL: a bench whose Icarus file list
	# names the solver's translation gets Yosys's plain-Verilog version of it.
	if grep -q glint_solver_translated.v tests/gate/$(BLOCK).icarus.f; then
	  $(YOSYS) -l $(GATE)/solver_translate.log -p "read_slang -D SYNTHESIS -f rtl/glint_solver.f --top glint_solver; \
	    proc; bwmuxmap; opt_clean; write_verilog -noattr $(GATE)/glint_solver_translated.v"
	fi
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
	  # -e spares a command under !, so the failure is spelled out.
	  if grep -q 'TEST FAILED' $(GATE)/$${netlist}_$$seed.log; then echo "gate: seed $$seed: TEST FAILED"; exit 1; fi
	done

clean:
	rm -rf build/sim build/lint build/elab build/formal build/mutants build/pnr build/gate
