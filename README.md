# glint-solver

A programmable interlock logic solver in synthesizable SystemVerilog, and the
companion blocks that build a vital system around it. One clock domain, 50 MHz
on sky130hd. Each block has its own specification, file list, tests,
constraints and flow settings, and is usable alone.

| block | what it is | specification | file list |
| --- | --- | --- | --- |
| `glint_solver` | 8-bit accumulator engine running the instruction table of the *Wimp51 Microprocessor* slides (section "Wimp51 Instructions"); reads track and point status bytes from a credit-based input channel, evaluates route-locking equations with ANL, ORL and XRL, sends signal-aspect bytes on a credit-based output channel; a safety supervisor drives a sticky `fail_safe_o` | `doc/specification.rst`, test plan `doc/test-plan.rst` | `rtl/glint_solver.f` |
| `glint_lockstep` | two-channel lockstep comparator: runs a primary and a shadow solver DELAY_CYCLES apart, compares code bus, input credit, output channel and fail-safe every cycle, releases a flit only after a matching compare, with a sticky cause register and a latent-fault self-test | `doc/lockstep.rst` (test plan inside) | `rtl/glint_lockstep.f` |
| `glint_vital_driver` | pulsed vital-output driver: the receiver of a credit channel whose command bytes energize up to 8 outputs as toggling drives, stopped on health loss, stale command, readback fault or protocol fault, with a dynamic master enable | `doc/vital-driver.rst` (test plan inside) | `rtl/glint_vital_driver.f` |

The solver's blocks and the companions share only `rtl/glint_assert.svh`
(the assertion macros); each companion has its own package
(`glint_lockstep_pkg`, `glint_vital_pkg`) and needs none of the solver's
units. `glint_sync` (`rtl/glint_sync.sv`) is the one synchronizer wrapper.

## glint_solver ports and parameters

| port | dir | width | meaning |
| --- | --- | --- | --- |
| `clk_i` | in | 1 | clock |
| `rst_ni` | in | 1 | asynchronous reset, active low; deassertion synchronous to `clk_i` (the integrator's synchronizer) |
| `address_o` | out | 15 | code address, `{7'b0, PC}` |
| `psen_n_o` | out | 1 | low while the core fetches |
| `code_i` | in | 8 | code byte from an asynchronous 256-byte program store, valid within the cycle |
| `in_valid_i`, `in_data_i` | in | 1, 8 | input channel flit |
| `in_credit_o` | out | 1 | one pulse per input flit consumed |
| `out_valid_o`, `out_data_o` | out | 1, 8 | output channel flit |
| `out_credit_i` | in | 1 | one pulse per credit returned |
| `fail_safe_o` | out | 1 | sticky until reset; no output flit leaves while it is high |

Every output comes from a flop.

| parameter | default | legal range | meaning |
| --- | --- | --- | --- |
| `IN_CREDITS` | 4 | 1 to 16 | input buffer depth and the sender's initial credits |
| `OUT_CREDITS` | 4 | 1 to 16 | output credits in hand after reset |
| `WDOG_CYCLES` | 4096 | 16 to 16,777,216 | longest run of cycles without an output flit |

The companions' ports and parameters are in their specifications (section
"Ports and parameters"): `glint_lockstep` takes DELAY_CYCLES (0 to 8,
default 2); `glint_vital_driver` takes NUM_OUTPUTS (1 to 8, default 8),
HALF_PERIOD_CYCLES (4 to 65,536, default 250), READBACK_CYCLES (3 to
HALF_PERIOD_CYCLES - 1, default 8), REFRESH_CYCLES (16 to 16,777,216,
default 8192) and SENDER_CREDITS (1 to 16, default 4). An out-of-range value
of any block stops elaboration in the simulator, the linters and Yosys.

## Build and test

The tools are Verilator 5.052, slang, Verible, Yosys with read_slang,
SymbiYosys with yosys-smtbmc and yices, GNU make, g++ and python3, all on
PATH on the build machine (Debian packages neither slang, Verible nor the
read_slang plug-in, and its Verilator and Yosys are older; `.ci/run`
installs what it takes from Debian, checks that every tool is there and
fails if one is missing). The layout flow needs
OpenROAD-flow-scripts (`FLOW_HOME`) and the sky130A kit (`PDK_ROOT`); the
gate-level test needs Icarus Verilog.

The test command, which CI runs:

    make lint test elab coverage formal mutants

- `lint`: Verilator `-Wall` and slang (warnings are errors) on every block
  (`rtl/*.f`) and on every bench build of the regression lists, and Verible's
  format check on every `.sv` and `.svh` file. Waivers are in `lint/*.vlt`,
  each with its reason.
- `test`: `tests/regress.sh` builds every build of `tests/cases/*.list` with
  Verilator (assertions on, random initial state), runs every test on its
  seed and ends with `N passed, N failed`; a run passes only on exit status
  0, a `TEST PASSED` line and no error line. Every bench has a cycle
  watchdog; the runner also kills a run after `REGRESS_TIMEOUT` seconds of
  wall clock (300 by default), which counts as a failure. `tests/regress.sh
  BUILD...` runs only the named builds. Logs are in `build/sim/logs/`.
- `elab`: Yosys reads each block with read_slang and fails on a latch, an
  undriven or multiply driven net, or a combinational loop, at the default
  parameters, at the smallest legal build and at the odd-sized builds the
  tests use (every DELAY_CYCLES of the lockstep comparator); it also checks
  that out-of-range values are refused with the range message.
- `coverage`: the whole regression again with Verilator line, expression and
  user coverage, in `build/coverage/`; `tests/coverage/check_coverage.py`
  fails a block below 90 % of its lines or branches, and any cover point of
  a test plan that is unhit. Exclusions, each with its reason:
  `tests/coverage/exclusions.txt`.
- `formal`: SymbiYosys proofs (unbounded: k-induction or PDR) of the
  solver's key control properties, `tests/formal/glint_solver.sby`; any
  result but PASS fails. The same properties run as concurrent SVA in the
  regression (`tests/cases/formal_sva.list`).
- `mutants`: the 30 deliberate one-line RTL faults of
  `tests/mutants/mutants.tsv`, each planted in a copy under `build/mutants/`
  and run against the test that must catch it; a survivor fails.

Outside CI:

    make pnr  BLOCK=<top>   # stock OpenROAD flow, sky130hd, flow/<top>/config.mk, in build/pnr/<top>/
    make gate BLOCK=glint_solver   # gate-level route scan of the netlist, Icarus, from X

`make pnr` ends with `flow/pnr_check.py`, which fails unless every net is
routed, the router reports no DRC violation and the worst setup and hold
slack are not negative at the slow and the fast corner (it re-times the
routed design per corner with OpenSTA, since the stock reports give only the
worst over both). `make gate GATE_NETLIST=<path>/1_2_yosys.v` runs the gate
test on the synthesized netlist. `BLOCK` defaults to `glint_solver`. `make
clean` removes what these targets built.

## What works

All three blocks are built in their final form and wired; nothing is tied
off. What was run on this commit, by `.ci/run` from a fresh clone with an
empty environment on 8 cores, in 29 min 21 s with its installs and all six
targets:

- `make lint`: clean, with the waivers of `lint/*.vlt`.
- `make test`: 926 passed, 0 failed, no `known` line: unit benches of
  the solver's five units, the testbench library's self-test, the solver's
  top-level tests, the formal checker's SVA on top-level tests, the
  gate-level bench on the RTL, and the unit and system benches of both
  companions.
- `make elab`: no latch, loop, undriven or multiply driven net in any block
  at any of its builds; every out-of-range value tried is refused.
- `make coverage`: 100 % of lines and branches of every block (solver
  105/105 lines, 174/174 branches; lockstep 68/68, 146/146; vital driver
  52/52, 145/145), one unreachable arm and the files with no point excluded
  with their reasons; every cover point of the three test plans hit.
- `make formal`: every task PASS (13 unbounded proofs and two cover tasks).
  Proved on the whole solver with free code, channel and reset inputs: no
  output flit without a credit and credits in hand at most OUT_CREDITS;
  input credit conservation and no honored flit dropped, changed or
  reordered; the fail-safe state (no flit, credit, fetch or retire; sticky
  fail-safe and cause; trip priority); the stall freeze and no pop on an
  empty buffer (all four at the default and at IN_CREDITS 3, OUT_CREDITS 2);
  the illegal-opcode trip and the branch target (default parameters only);
  the watchdog trip cycle at WDOG_CYCLES 16, 4,096 and 16,777,216. Not
  proved: the RTL's own assertions (simulated only), and the companions.
- `make mutants`: 30 of 30 deliberate test bugs killed, none survived,
  none waived.

Outside CI, on this RTL and these constraints (`make pnr BLOCK=...`, read by
`flow/pnr_check.py`, which passed for each):

| block | slow corner setup / hold | fast corner setup / hold | router DRC | unrouted nets | cells (synthesis / layout) | area, utilization |
| --- | --- | --- | --- | --- | --- | --- |
| glint_solver | +3.656 / +0.971 ns | +6.716 / +0.306 ns | 0 | 0 of 1,037 | 946 / 1,436 | 11,964 um2, 38 % |
| glint_lockstep (DELAY_CYCLES 2) | +2.441 / +0.709 ns | +6.593 / +0.215 ns | 0 | 0 of 534 | 335 / 676 | 6,177 um2, 37 % |
| glint_vital_driver (defaults) | +12.768 / +0.711 ns | +15.000 / +0.217 ns | 0 | 0 of 897 | 802 / 1,153 | 10,037 um2, 46 % |

`make gate` (outside CI) on the solver's routed and synthesized netlists of
that run: the route scan passes on seeds 1 to 3 with every flit as the
reference model predicts, and every control output is known from reset
release on.

Targets of the requirements against the solver, measured by `make test`
(test named in brackets):

| figure | requirement | design point | measured |
| --- | --- | --- | --- |
| one-byte instruction | 1 clock | 1 clock | 1 clock (instr_timing) |
| two-byte instruction | 2 clocks | 2 clocks | 2 clocks (instr_timing) |
| taken SJMP, taken JZ | at most 3 clocks | 2 clocks | 2 clocks each (instr_timing) |
| not-taken JZ | 2 clocks | 2 clocks | 2 clocks (instr_timing) |
| scan of 48 one-byte, 8 two-byte, 4 taken branches | at most 76 cycles | 72 cycles | 72 cycles on every pass (perf_scan) |
| stalled pop resumes | the clock after the flit | cycle k+1 | cycle k+1, 30 of 30 (stall_pop_resume) |
| clock | 50 MHz on sky130hd, slow and fast corners | | met (`make pnr`, table above) |

Targets of the companions' specifications, measured by `make test`:

| block | figure | target | measured |
| --- | --- | --- | --- |
| glint_lockstep | release latency | DELAY_CYCLES + 1 clocks, every flit | 1, 3 and 9 clocks at DELAY_CYCLES 0, 2, 8, every flit (clean_route_scan, release_burst, release_latency) |
| glint_lockstep | throughput | one flit per clock | bursts of OUT_CREDITS flits released one per clock (release_burst) |
| glint_lockstep | mismatch to `fail_safe_o` | at most 2 clocks, every group | 1 clock for every group and bit, both sides (corrupt_each_bit, mismatch_each_bit) |
| glint_lockstep | clean pair | never trips, never loses or reorders a flit | 301 route scans per run, no trip, every flit released in order as predicted (clean_route_scan) |
| glint_vital_driver | command flit to drive change | at most 2 clocks | 2 clocks (cmd_latency) |
| glint_vital_driver | `healthy_i` low to drives and master enable stopped | at most 1 clock | 1 clock (health_loss_phase; sys_trip_illegal, sys_trip_watchdog) |
| glint_vital_driver | credit return; flit rate | the clock after each flit; a flit every clock | the clock after each flit; 1.00 flit per clock at SENDER_CREDITS 2 or more (credit_return) |
| glint_vital_driver | toggle half period | exactly HALF_PERIOD_CYCLES | exactly 250 at the default, every half (half_period) |

## Release 1.0 of glint_solver

The solver is released as 1.0 on this commit: its RTL is feature complete,
every unit runs at the top level, and the checks of a release pass:

- `make lint test elab coverage formal mutants` (figures above);
- `make pnr` (BLOCK=glint_solver): every net routed, no router DRC
  violation, no negative setup or hold slack at either corner, with delays,
  drive and load on every port;
- `make gate`: the synthesized and the routed netlist pass the model-checked
  route scan from X in Icarus.

It has no failing test and no known data corruption or hang. Its known
issues are the first group of the list below. The companion blocks are not
part of this release.

## Repository layout

| path | contents |
| --- | --- |
| `rtl/` | the design, one module per file; `<top>.f` is each block's file list |
| `tests/common/` | shared testbench pieces: code-store model, channel BFMs, reference model, program emitter, decoder coverage |
| `tests/unit/`, `tests/top/`, `tests/gate/` | the solver's unit, top-level and gate-level benches |
| `tests/glint_lockstep/`, `tests/glint_vital_driver/` | each companion's model, unit bench and system bench (with real solvers) |
| `tests/formal/`, `tests/coverage/`, `tests/mutants/` | proofs and their bound checker, the coverage check, the mutant table and its runner |
| `tests/cases/` | regression lists (builds and runs) |
| `tests/regress.sh` | the regression runner |
| `lint/` | Verilator waivers and the Yosys elaboration checks |
| `constraints/` | one SDC per block |
| `flow/` | OpenROAD flow settings per block (`flow/<top>/config.mk`) and the layout report check |
| `doc/` | specifications and test plans |

Everything built goes under `build/`, which is not tracked.

## Known issues

No test fails (no `known` line in `tests/cases/`) and no target of the
requirements is missed. Not built, and weaknesses found by review, by the
checks themselves or by probes run outside the project:

glint_solver:

- WDOG_CYCLES is simulated up to 65,537 (supervisor unit bench) and 4,096 at
  the top level; at its maximum of 16,777,216 it is proved by `make formal`
  (group p6), not simulated.
- The output port's own halt gate cannot be seen at the top level (the fetch
  unit already blocks a push while halted); only the output-port unit bench
  checks it.
- Coverage counts lines, branches and expression terms, not toggles. The
  decoder `glint_pkg::decode_opcode` is counted through the covergroup
  `cg_decode` on its input, since Verilator 5.052 places no point in a
  package function; the unreachable `default` arm of the carry update is
  excluded with its reason.
- Mutants: m11 (the fetch address's reset value, which no port shows) is
  caught only by the design's own reset assertion; m04 (a credit overflow in
  the cycle of a sent flit) only by the supervisor bench's `random` test,
  with no directed test for that case.
- Formal: the illegal-opcode and branch groups are proved at the default
  parameters only; the RTL's own assertions are simulated, not proved.
- Layout: both corners are timed on the flow's one RC extraction; the drive
  and load of the constraints are assumptions of the specification (buf_2,
  0.05 pF), not figures from an integrator.
- The gate-level test is one route scan on three seeds; its expected flits
  are computed by a Verilator run of the reference model, since Icarus 13
  cannot compile the class-based model.

glint_lockstep and glint_vital_driver (not released; no release is claimed
for them):

- Neither has formal proofs, mutants or a gate-level test yet; `make
  coverage` covers both, `make pnr BLOCK=...` was run once each.
- glint_lockstep: `in_credit_o` is not a flop of the block but the
  primary's credit flop ANDed with the pair's fail-safe flop, since the
  block's architecture keeps the primary's credit undelayed (the
  specification's Ports and parameters and Timing say so).
- glint_lockstep: the self-test flips bit 0 of each group in each lane; the
  XORs of the other bits are not exercised by it (each has its twin in the
  other lane, so a blind bit needs two faults). The twin lanes are kept
  apart by keeping each lane's hierarchy in synthesis; `make pnr` fails if a
  lane module is missing, but does not count each lane's gates (that count
  was checked once on the netlist: 35 XORs per lane).
- glint_lockstep: the system bench never requests a self-test while the pair
  is failed safe; only the unit bench covers that case.
- glint_vital_driver: the specification's Limitations: two outputs energized
  by the same flit toggle in phase, so a readback crossed between them is not
  seen; the master enable has no readback; a readback glitch wholly inside a
  window is not seen; with SENDER_CREDITS of 2 or more no protocol fault can
  occur (every credit returns the next clock).
- glint_vital_driver: the system bench reads the monitor's cycle count on the
  clock edge on which the monitor advances it, so it depends on the
  simulator's order of those two processes; it passes with Verilator 5.052.
- Verilator 5.052 evaluates `$past` wrongly on a variable declared inside a
  generate-for block (all but one copy fail falsely); no assertion of the
  project uses that pattern.
- Bench code still repeated: the solver's input-port, output-port and
  supervisor unit benches share checking boilerplate; `glint_bench_pkg`
  imports `glint_pkg::data_t`, so the companions' unit benches also compile
  `rtl/glint_pkg.sv`; the route-scan program is written once in the solver's
  top bench, once in the gate bench and once in the lockstep system bench.
