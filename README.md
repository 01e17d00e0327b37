# glint-solver

A programmable interlock logic solver in synthesizable SystemVerilog, and the
companion blocks that build a vital system around it. One clock domain, 50 MHz
on sky130hd. Each block has its own specification, file list, tests,
constraints and flow settings, and is usable alone.

| block | what it is | specification | file list |
| --- | --- | --- | --- |
| `glint_solver` | 8-bit accumulator engine running the instruction table of the *Wimp51 Microprocessor* slides (section "Wimp51 Instructions"); reads track and point status bytes from a credit-based input channel, evaluates route-locking equations with ANL, ORL and XRL, sends signal-aspect bytes on a credit-based output channel; a safety supervisor drives a sticky `fail_safe_o` | `doc/specification.rst`, test plan `doc/test-plan.rst` | `rtl/glint_solver.f` |
| `glint_lockstep` | two-channel lockstep comparator: runs a primary and a shadow solver DELAY_CYCLES apart, compares code bus, input credit, output channel and fail-safe every cycle, releases a flit only after a matching compare, with a sticky cause register and a latent-fault self-test that walks one injected difference over every compared bit of both lanes | `doc/lockstep.rst`, test plan `doc/lockstep-test-plan.rst` | `rtl/glint_lockstep.f` |
| `glint_vital_driver` | pulsed vital-output driver: the receiver of a credit channel whose command bytes energize up to 8 outputs as toggling drives, each on its own slot of one shared half-period frame so that crossed or shorted readbacks show, stopped on health loss, stale command, readback fault or protocol fault, with a dynamic master enable that has its own readback | `doc/vital-driver.rst`, test plan `doc/vital-driver-test-plan.rst` | `rtl/glint_vital_driver.f` |
| `glint_signature_checker` | boot-time program-store signature checker: between the solver's code bus and the store, it holds the solver in reset, runs a CRC-32 known-answer test, signs the store and releases the solver only on a match, with a sticky `fail_safe_o` and cause otherwise | `doc/signature-checker.rst`, test plan `doc/signature-checker-test-plan.rst` | `rtl/glint_signature_checker.f` |
| `glint_link_monitor` | passive credit-channel link monitor: models the sender's credits, checks flits without credit, credits beyond the limit, frame sequence numbers and the flit and credit timeouts; sticky flags, saturating counters, first-error capture, a masked `alarm_o`, APB3 registers | `doc/link-monitor.rst`, test plan `doc/link-monitor-test-plan.rst` | `rtl/glint_link_monitor.f` |
| `glint_event_recorder` | timestamped input-change event recorder: a passive tap on a credit channel that records the first byte of each slot of the scan frame and every change with its timestamp, the tick counter's wrap and the freeze, one event per clock into a circular buffer in two SRAM macros of the kit (through the RAM wrapper `glint_ram`), overwriting the oldest with a lost count; frozen by a fail-safe and read out over APB3 | `doc/event-recorder.rst`, test plan `doc/event-recorder-test-plan.rst` | `rtl/glint_event_recorder.f` |

The blocks share only `rtl/glint_assert.svh` (the assertion macros),
`rtl/glint_sync.sv` (the one synchronizer wrapper, used by the vital driver)
and `rtl/glint_apb_slave.sv` (the APB3 slave adapter of the diagnostic
companions, specified in `doc/apb-slave.rst` together with the bench's
master BFM). Each companion has its own package and needs none of the
solver's units; the companions' system benches run them with real solvers.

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
HALF_PERIOD_CYCLES ((NUM_OUTPUTS + 1) x (READBACK_CYCLES + 1) to 65,536,
default 250), READBACK_CYCLES (3 to 32,767, default 8), REFRESH_CYCLES (16
to 16,777,216, default 8192) and SENDER_CREDITS (1 to 16, default 4);
`glint_signature_checker` takes STORE_BYTES (1 to 256, default 256);
`glint_link_monitor` takes CREDITS (1 to 16, default 4), FRAME_FLITS (1 to
64, default 8), SEQ_BITS (1 to 8, default 4), FLIT_TIMEOUT_CYCLES and
CREDIT_TIMEOUT_CYCLES (16 to 16,777,216, default 4,096 each). An
out-of-range value of any block stops elaboration in the simulator, the
linters and Yosys.

## Build and test

The tools are Verilator 5.052, slang, Verible, Yosys with read_slang,
SymbiYosys with yosys-smtbmc, yices and abc, eqy (the mutants proved
equivalent), GNU make, g++, python3 and openssl, all on
PATH on the build machine (Debian packages neither slang, Verible nor the
read_slang plug-in, and its Verilator and Yosys are older; `.ci/run`
installs what it takes from Debian, checks that every tool is there and
fails if one is missing). The layout flow needs
OpenROAD-flow-scripts (`FLOW_HOME`) and the sky130A kit (`PDK_ROOT`); the
gate-level test needs Icarus Verilog.

The test command, which CI runs:

    make lint test elab coverage formal mutants

Each target runs its jobs side by side on every core (`nproc`), and when
only these targets are asked for, make runs them side by side too (`-j`,
each target's output in one piece): coverage waits for test, whose data it
reads; test runs at a lower priority, lint and mutants at the lowest. The
Verilator builds compile through ccache, whose cache is `build/ccache`:
every build compiles the same runtime library, and a mutant changes one
module. Lint, test, elab, formal and mutants count one verdict per check,
build or run they start: one that ends without a verdict (a crash, a
killed job) fails by name.

- `lint`: Verilator `-Wall` and slang (warnings are errors) on every block
  (`rtl/*.f`) and on every bench build of the regression lists, and Verible's
  format check on every `.sv` and `.svh` file. Waivers are in `lint/*.vlt`,
  each with its reason. Logs in `build/lint/`.
- `test`: `tests/regress.sh` builds every build of `tests/cases/*.list` once
  with Verilator (assertions on, random initial state, line, expression and
  user coverage counted), runs every test on its seed and ends with `N
  passed, N failed`; a run passes only on exit status 0, a `TEST PASSED`
  line and no error line. Every bench has a cycle watchdog; the runner also
  kills a run after `REGRESS_TIMEOUT` seconds of wall clock (900 by default),
  which counts as a failure. `tests/regress.sh BUILD...` runs only the named
  builds. Logs and coverage data are in `build/sim/logs/`.
- `elab`: Yosys reads each block with read_slang at every build of its list
  `lint/<top>.elab` (the default, the smallest and largest legal builds and
  the odd-sized builds the tests use) and fails on a latch, an undriven or
  multiply driven net, or a combinational loop; the list's `refuse` lines
  must be refused with the range message.
- `coverage`: runs `test` first if it has not run in the same make
  invocation, then `tests/coverage/check_coverage.py` reads that run's data
  and fails a block below 90 % of its lines or branches, and any cover point
  of a test plan that is unhit. Exclusions, each with its reason:
  `tests/coverage/exclusions_<top>.txt`.
- `formal`: every task of every block's SymbiYosys proofs
  (`tests/formal/<top>.sby`; unbounded: k-induction or PDR); any result but
  PASS fails. The same properties run as concurrent SVA in the regression:
  bound into the regular bench builds of the solver, the lockstep comparator
  and the vital driver (their bench file lists `tests/formal/*tb.f`, run
  lines also in `tests/cases/formal_sva*.list`), and in builds of their own
  for the signature checker and the link monitor
  (`tests/cases/formal_sva_signature.list`, `formal_sva_link.list`).
- `mutants`: the deliberate one-line RTL faults of every block's table
  (`tests/mutants/*.tsv`, one per released block, 30 each; the solver's is
  `mutants.tsv`), each planted in a copy under
  `build/mutants/<table>/` and run against the test that must catch it; a
  survivor fails.

Outside CI:

    make pnr  BLOCK=<top>   # stock OpenROAD flow, sky130hd, flow/<top>/config.mk, in build/pnr/<top>/
    make gate BLOCK=<top>   # gate-level test of the block's netlist, Icarus, from X (the released blocks)

`make pnr` ends with `flow/pnr_check.py`, which fails unless every net is
routed, the router reports no DRC violation and the worst setup and hold
slack are not negative at the slow and the fast corner (it re-times the
routed design per corner with OpenSTA, since the stock reports give only the
worst over both). `make gate GATE_NETLIST=<path>/1_2_yosys.v` runs the gate
test on the synthesized netlist. `BLOCK` defaults to `glint_solver`. `make
clean` removes what these targets built.

## What works

All six blocks are built and wired; nothing is tied off. `glint_solver`,
`glint_lockstep`, `glint_vital_driver`, `glint_signature_checker`
and `glint_link_monitor` are released as 1.0 (sections below);
`glint_event_recorder` is built with its specification, both benches and a
passing layout, but not released (no proofs, mutants or gate-level test
yet). What was run, from a fresh clone with an empty
environment on 8 cores: `.ci/run` (its installs and the six targets side by
side) passed in 32 min 38 s, with nothing else running, on the tree
before the commit that records the run (which changes only this README
and the link monitor's test plan). The figures below are that run's.

- `make lint`: clean, with the waivers of `lint/*.vlt`.
- `make test`: 1,754 passed, 0 failed, no `known` line: unit benches of the solver's
  five units, the testbench library's self-test, the solver's top-level
  tests with the formal checkers' SVA bound in, the lockstep and vital unit
  benches with theirs, the SVA twins of the signature checker's and link
  monitor's proofs on their unit benches, the gate-level benches on the RTL,
  and the unit and system benches of every companion.
- `make elab`: no latch, loop, undriven or multiply driven net in any block
  at any build of its `lint/<top>.elab`; every out-of-range value listed is
  refused.
- `make coverage`: every block at 100 % of its lines and branches (solver
  105/105 lines, 174/174 branches; lockstep 81/81, 278/278; vital driver
  58/58, 168/168; signature checker 58/58, 118/118; link monitor 114/114,
  262/262), but the event recorder's branches, 240/241 (its lines 116/116):
  the RAM wrapper's idle-read arm is never taken, since the recorder reads
  every cycle, and is not excluded; three exclusions with their reasons and
  the files with no point declared; all 231 cover points of the test plans
  hit.
- `make formal`: all 94 tasks PASS: the solver's 15, the
  lockstep comparator's 15, the vital driver's 13, the signature checker's
  20 and the link monitor's 31 (their properties in the release sections
  below). Proved on the whole solver with free code, channel and reset
  inputs: no output flit without a credit and credits in hand at most
  OUT_CREDITS; input credit conservation and no honored flit dropped,
  changed or reordered; the fail-safe state (no flit, credit, fetch or
  retire; sticky fail-safe and cause; trip priority); the stall freeze and no
  pop on an empty buffer (all four at the default and at IN_CREDITS 3,
  OUT_CREDITS 2); the illegal-opcode trip and the branch target (default
  parameters only); the watchdog trip cycle at WDOG_CYCLES 16, 4,096 and
  16,777,216. Not proved: the RTL's own assertions (simulated only), and the
  event recorder.
- `make mutants`: the 150 deliberate test bugs of the five released blocks'
  tables: 144 killed, 6 proved equivalent by eqy, none survived or waived
  (solver 30 killed, lockstep 25 killed and 5 equivalent, vital driver 30
  killed, signature checker 30 killed, link monitor 29 killed and 1
  equivalent).

Outside CI, `make pnr BLOCK=...` on this RTL, these constraints (every port
with its latest and earliest arrival, flop outputs due at 15 % of the cycle)
and these flow settings, read by `flow/pnr_check.py`; one run per block, each
in a fresh copy of the tree:

| block | slow corner setup / hold | fast corner setup / hold | router DRC | unrouted nets | cells (synthesis / layout) | area, utilization | worst setup path (slow) | check |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| glint_solver | +0.197 / +0.147 ns | +1.923 / +0.072 ns | 0 | 0 of 1,059 | 946 / 1,458 | 12,087 um2, 38 % | `fail_safe_o` flop to its port | PASS |
| glint_lockstep (DELAY_CYCLES 2) | +0.103 / +0.541 ns | +0.692 / +0.170 ns | 0 | 0 of 802 | 535 / 1,060 | 8,848 um2, 35 % | `primary_in_credit_i` to `in_credit_o` (the credit gate's 1 ns) | PASS |
| glint_vital_driver (defaults) | +0.390 / +0.256 ns | +2.001 / +0.132 ns | 0 | 0 of 656 | 564 / 919 | 7,550 um2, 34 % | `drive_o[3]` flop to its port | PASS |
| glint_signature_checker (defaults) | +0.398 / +0.345 ns | +0.781 / +0.172 ns | 0 | 0 of 608 | 440 / 702 | 6,202 um2, 52 % | `store_code_i` to `solver_code_o` (the feed-through's 1 ns) | PASS |
| glint_link_monitor (defaults) | +0.379 / +0.181 ns | +2.014 / +0.040 ns | 0 | 0 of 1,917 | 1,760 / 2,593 | 21,417 um2, 41 % | `prdata_o[31]` flop to its port | PASS |
| glint_event_recorder (defaults, two SRAM macros) | +0.064 / +0.397 ns | +1.845 / +0.054 ns | 0 | 0 of 3,139 | 2,591 / 7,182 (about 4,060 of them tap cells), plus two macros | 39,231 um2, 55 % of the 980 x 700 um core, macros counted | flops to `prdata_o` | PASS |

The flow repairs hold against the earliest arrivals after clock-tree
synthesis: it put 17 delay cells on the solver's inputs (`code_i`,
`in_data_i`, `rst_ni`), 48 on the lockstep comparator's, 11 on the vital
driver's, 1 on the signature checker's `rst_ni` and 20 on the link
monitor's; none on a feed-through. The worst hold paths are reset removal
and channel or APB inputs into their first flops.

`make gate` (outside CI), Icarus with the kit's cell models, from X, on the
routed and on the synthesized netlist of the run above, seeds 1 to 3, each
TEST PASSED:

- `BLOCK=glint_solver`: the model-checked route scan, all 240 flits sent and
  120 received on each seed.
- `BLOCK=glint_lockstep`: a clean route scan released exactly as the model
  predicts and one corruption that trips in the model's cycle with its
  cause; every control output known from reset release. The two solvers
  around the comparator are Yosys's plain-Verilog translation of the
  solver's RTL (Icarus 13 cannot read the RTL); the Verilator run that writes
  the vectors uses the RTL itself.
- `BLOCK=glint_vital_driver`: commands, a readback fault and a health loss
  against the model, every output known in every cycle.
- `BLOCK=glint_signature_checker`: a boot cut by a reset, a pass (the
  solver's reset released in cycle 267) with the solver's bus handed over,
  and two failing boots against the model, every output compared in every
  cycle and known from the first cycle of reset.
- `BLOCK=glint_link_monitor`: a clean channel with credit withholding, every
  error kind, both timeouts at the default 4,096 cycles, the capture, the
  clears, a masked and an unmasked alarm and APB errors against the model,
  every output compared in every cycle and known from the first cycle of
  reset.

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
| glint_lockstep | self-test length | 70 clocks on a running pair, at most 310 with fetch waits | 70 (selftest_reset, selftest_request); 310 (selftest_fetch_wait) |
| glint_lockstep | self-test finds a blind compare bit or qualifier | every one of the 70 steps | all 70 bits and both qualifiers, each in its step, with its cause and bit (selftest_stuck_bit, selftest_stuck_qualifier) |
| glint_vital_driver | command flit to first edge | at most HALF_PERIOD_CYCLES + 2 clocks | 2 to 251 clocks at the default, both ends of the frame reached (cmd_latency) |
| glint_vital_driver | command flit to drive off | at most 2 clocks | 2 clocks (cmd_latency) |
| glint_vital_driver | `healthy_i` low, a global fault, an expired command, an open fault to its stop | at most 1 clock | 1 clock (health_loss_phase, master_open, master_stuck_on, wiring_*, freshness_expiry, open_circuit; sys_trip_illegal, sys_trip_watchdog) |
| glint_vital_driver | slot edges of two sources | at least READBACK_CYCLES + 1 apart | at least 27 at the default, the slot spacing on every build (slot_stagger, the stagger watch of every test) |
| glint_vital_driver | wiring and master-enable faults | the cycles of the specification's Wiring faults table | at the table's cycles in every case run (wiring_crossed, wiring_shorted, wiring_short_to_master, master_open, master_stuck_on) |
| glint_vital_driver | toggle half period | exactly HALF_PERIOD_CYCLES | exactly 250 at the default, every half of every output and the master enable (half_period, the stagger watch) |
| glint_vital_driver | credit return; flit rate | the clock after each flit; a flit every clock | the clock after each flit; 1.00 flit per clock at SENDER_CREDITS 2 or more (credit_return) |
| glint_signature_checker | `rst_ni` rising to the solver's reset released | at most 256 + 16 = 272 clocks at STORE_BYTES 256 | 267 clocks; 11 + STORE_BYTES at 1, 77, 255 and 256 (release_cycle, sys_route_scan) |
| glint_link_monitor | every check flags | the cycle after its cause | 1 clock for all five checks (no_credit, overflow, sequence, flit_timeout, credit_timeout) |
| glint_link_monitor | flits monitored | one per clock, none missed | 2,001 flits in 2,001 clocks, all counted, at CREDITS 2 or more (flit_rate) |
| glint_link_monitor | timeouts | at their exact cycle | exact, and none one cycle short (flit_timeout, credit_timeout, error_pairs, sys_credit_timeout) |
| glint_link_monitor | APB read latency | 2 clocks | 2 clocks (apb_access) |
| glint_event_recorder | events written | one per clock, sustained | 784 events in 784 clocks on the default build, 832 in 832 on the largest (per_clock) |
| glint_event_recorder | APB read latency | 2 clocks | 2 clocks in every read (every test) |
| glint_event_recorder | timestamps | exact | every event checked against the time of its cause cycle, none off (every test) |

## Release 1.0 of glint_solver

The solver is released as 1.0: its RTL is feature complete, every unit runs
at the top level, and the checks of a release pass on this commit:
`make lint test elab coverage formal mutants` (figures above), `make pnr`
(every net routed, no router DRC violation, no negative setup or hold slack
at either corner, with the latest and earliest arrival, drive and load on
every port), and `make gate` (the synthesized and the routed netlist of that
layout pass the model-checked route scan from X in Icarus). It has no failing
test and no known data corruption or hang. Its known issues are the first
group of the list below.

## Release 1.0 of glint_lockstep

Released on this commit, with the walking self-test of every compared bit:

- `make test`: unit bench at DELAY_CYCLES 0, 1, 2 and 8 and system bench
  with two real solvers at 0, 2 and 8, every test against the cycle model;
  each of the 70 self-test steps forced blind, and each lane's fetch
  qualifier, fails the self-test with its cause and bit.
- `make coverage`: 100 % of its lines and branches, every cover point of
  its test plan hit.
- `make formal`: `tests/formal/glint_lockstep.sby`, unbounded proofs at
  DELAY_CYCLES 0, 2 and 8 of the release rule (no flit leaves unless it is
  the delayed primary flit of a cycle in which every group matched and
  nothing tripped, with its data), trip latency (any difference in any
  compared bit trips in one clock in every self-test state), the fail-safe
  state (sticky, stable cause, no release, no input credit) and the delays
  (the shadow's reset, stream and compared bundle exactly DELAY_CYCLES
  behind), plus cover tasks; the same properties as concurrent SVA on the
  unit bench (`tests/cases/formal_sva_lockstep.list`). The self-test's step
  order, length and done/pass timing are checked by the unit bench, not
  proved.
- `make mutants`: the 30 deliberate test bugs of
  `tests/mutants/glint_lockstep.tsv`, 25 killed, 5 proved equivalent by
  eqy, none survived or waived.
- `make pnr BLOCK=glint_lockstep` and `make gate BLOCK=glint_lockstep` on
  the routed and synthesized netlists pass (figures above).

Its known issues are in the list below.

## Release 1.0 of glint_vital_driver

Released on this commit, with the slot frame and the master-enable
readback:

- `make test`: unit bench on six builds and system bench with a real
  solver on two, every test against the cycle and field-circuit models;
  crossed, shorted and master-enable wiring faults detected at the
  specification's cycles; the stagger watched on every edge of every test.
- `make coverage`: 100 % of its lines and branches, every cover point of
  its test plan hit.
- `make formal`: `tests/formal/glint_vital_driver.sby`, unbounded
  k-induction proofs at the default build and a small one: `healthy_i` low
  stops every drive and the master enable within one clock and holds them
  to reset; global faults sticky and stopping everything; a drive toggles
  only while commanded, fresh, healthy and free of faults; every half period
  exact and no two slot edges within READBACK_CYCLES (also at two more
  builds); credit conservation and a credit only the cycle after a taken
  flit; plus a cover task. The same properties as concurrent SVA on the unit
  bench (`tests/cases/formal_sva_vital.list`).
- `make mutants`: the 30 deliberate test bugs of
  `tests/mutants/glint_vital_driver.tsv`, 30 killed.
- `make pnr BLOCK=glint_vital_driver` and `make gate
  BLOCK=glint_vital_driver` on the routed and synthesized netlists pass
  (figures above).

Its known issues are in the list below.

## Release 1.0 of glint_signature_checker

Released on this commit:

- `make test`: unit bench at STORE_BYTES 256, 1, 77 and 255 and system bench
  with a real solver at 256 and 77, every test against the bench's own
  CRC-32 and cycle model; every single-bit corruption of a store fails, every
  stuck register bit fails the known-answer test; the release in cycle
  11 + STORE_BYTES (267 at the default, target at most 272).
- `make coverage`: 100 % of its lines and branches, every cover point of its
  test plan hit.
- `make formal`: `tests/formal/glint_signature_checker.sby`, unbounded
  k-induction at STORE_BYTES 256, 1 and 77: the sequence cycle by cycle and
  its restart on a reset; the solver's reset released exactly after a pass,
  and a pass only in the compare cycle with the register equal to the
  expected signature after a known answer of CBF43926h; the status outputs of
  each outcome, sticky; the code bus the checker's until the pass and the
  solver's after it, the select static, no store read before the known
  answer passed, reads 0 to STORE_BYTES - 1 in order; the control groups also
  with the CRC register cut free (any engine, a broken one included); plus
  cover tasks. The same properties as concurrent SVA on the unit bench
  (`tests/cases/formal_sva_signature.list`).
- `make mutants`: the 30 deliberate test bugs of
  `tests/mutants/glint_signature_checker.tsv`, 30 killed.
- `make pnr BLOCK=glint_signature_checker` and `make gate
  BLOCK=glint_signature_checker` on the routed and synthesized netlists pass
  (figures above).

Its known issues are in the list below.

## Release 1.0 of glint_link_monitor

Released on this commit:

- `make test`: unit bench on four builds (the defaults, the smallest, an odd
  and the widest) and system bench on a real solver's output channel on two,
  every test against the bench's cycle model; each error alone and in pairs
  in one cycle, the timeouts at their exact cycle and none one cycle short,
  counter saturation, clear races, APB errors.
- `make coverage`: 100 % of its lines and branches, every cover point of its
  test plan hit.
- `make formal`: `tests/formal/glint_link_monitor.sby`, unbounded
  k-induction at the four unit builds (and the timeout group at timeouts of
  16,777,216): the credit model and the no-credit and overflow strobes in
  their cause cycle; the sequence check and its resynchronization; both
  timeouts at their exact cycle; flags set the cycle after their cause,
  cleared only by W1C, `alarm_o` the OR of the enabled flags from flops;
  counters saturating, never wrapping; the first-error capture and its
  priority and clear races; APB PREADY, PSLVERR and PRDATA of every word;
  plus cover tasks. The same properties as concurrent SVA on the unit bench
  (`tests/cases/formal_sva_link.list`).
- `make mutants`: the 30 deliberate test bugs of
  `tests/mutants/glint_link_monitor.tsv`, 29 killed, 1 proved equivalent by
  eqy.
- `make pnr BLOCK=glint_link_monitor` and `make gate BLOCK=glint_link_monitor`
  on the routed and synthesized netlists pass (figures above).

Its known issues are in the list below.

## Repository layout

| path | contents |
| --- | --- |
| `rtl/` | the design, one module per file; `<top>.f` is each block's file list |
| `tests/common/` | shared testbench pieces: code-store model, channel BFMs, APB master BFM, the solver system of the companions' system benches, reference model, program emitter with the route-scan and trip-scan programs, decoder coverage |
| `tests/unit/`, `tests/top/`, `tests/gate/` | the solver's unit and top-level benches; every block's gate-level bench |
| `tests/glint_<block>/` | each companion's models, unit bench and system bench (with real solvers) |
| `tests/formal/`, `tests/coverage/`, `tests/mutants/` | proofs and their checkers per block, the coverage check and its exclusions per block, the mutant tables per block and their runner |
| `tests/cases/` | regression lists (builds and runs) |
| `tests/regress.sh` | the regression runner |
| `lint/` | Verilator waivers, elaboration builds per block, the Yosys elaboration checks |
| `constraints/` | one SDC per block |
| `flow/` | OpenROAD flow settings per block (`flow/<top>/config.mk`) and the layout report check |
| `doc/` | specifications and test plans, and the shared APB interface |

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
  caught only by the design's own reset assertion. m04 (a credit overflow
  ignored in the cycle of a sent flit) cannot be seen at the top level: a
  PDR proof on the whole solver (OUT_CREDITS 1, 3 and 4, inputs free) shows
  that the overflow never meets a sent flit there, so only the supervisor
  bench's `random` test kills it. The top-level test `out_credit_flit_cycle`
  checks the credit returned in the cycle of a sent flit.
- Formal: the illegal-opcode and branch groups are proved at the default
  parameters only; the RTL's own assertions are simulated, not proved.
- Layout: both corners are timed on the flow's one RC extraction; the drive
  and load of the constraints are assumptions of the specification (buf_2,
  0.05 pF), not figures from an integrator.
- The gate-level test is one route scan on three seeds; its expected flits
  are computed by a Verilator run of the reference model, since Icarus 13
  cannot compile the class-based model.

glint_lockstep:

- `in_credit_o` is not a flop of the block but the primary's credit flop
  ANDed with the pair's fail-safe flop, since the block's architecture keeps
  the primary's credit undelayed (the specification's Ports and parameters
  and Timing say so).
- The self-test cannot exercise the logic after the lane flags (lane
  select, trip OR, fail-safe flop, release gate) without tripping; a fault
  in its own sequencer shows only as `selftest_done_o` staying low, which
  the system must time out; a fetch qualifier stuck at "fetch" is not looked
  for (it blinds nothing and can only trip). All 16 cause values are in use.
- The twin lanes are kept apart by keeping each lane's hierarchy in
  synthesis; `make pnr` fails if a lane module is missing, but does not
  count each lane's gates (checked once on a Yosys netlist).
- Formal: the eqy proofs of the five equivalent mutants are at DELAY_CYCLES
  2 only; three of them are enum value lines, which the candidate filter of
  the mutant draw does not leave out.
- Gate level: the solvers around the comparator are Yosys's translation of
  the solver's RTL; the X check cannot find a missing reset on a flop that
  reloads every cycle during reset.

glint_vital_driver:

- An output starts on its slot, up to HALF_PERIOD_CYCLES + 1 clocks after
  its command (251 at the default). Stop edges fall outside the slots; the
  edge spacing holds for slot edges only.
- A crossing or short between two outputs that are both off is not seen
  until one rises; a master readback stuck high from reset is seen only
  after the master enable's first fall; a crossing that appears while
  running may first latch only one output open (first verdict within
  HALF_PERIOD_CYCLES + READBACK_CYCLES cycles).
- A sender that clears and sets a bit again before each falling slot edge
  hides a stuck-on readback until the command stays off; with REFRESH_CYCLES
  below HALF_PERIOD_CYCLES a command that is not refreshed can expire before
  its output's slot, so the output never starts.
- A readback glitch wholly inside a window is not seen; with SENDER_CREDITS
  of 2 or more no protocol fault can occur (every credit returns the next
  clock).
- Gate level: default build only, its readbacks replayed from the expected
  drives; the field model's short is a wired OR only.

glint_signature_checker:

- The known-answer test checks only the CRC engine: a signature comparator
  stuck at "equal" would pass any store. The check string never sets
  register bit 29, so that bit stuck at 0 passes the known-answer test and
  fails as a mismatch (fail-safe, with the wrong cause).
- CRC-32 guards against faults, not tampering; the store is checked once
  per reset.
- Behind the checker the store gets 6 ns (30 % of the cycle) from its
  address to its byte, against 9 ns on the solver alone; the code-byte
  feed-through (1 ns) is the tightest path of the block.
- Not proved: the CRC-32 arithmetic (the unit bench's cycle model checks it
  every cycle); `store_psen_n_o` at the hand-over edge. The gate-level test
  does not produce a known-answer failure (the netlists have no force point)
  and runs one store size; three of the 30 mutants are seen on observation
  nets and the RTL's assertions only, not at a port (m14, m23, m27; the
  table's notes).
- The benches force a bit of the variable `crc_q`, which slang allows only
  with a pragma in the bench files; no fault is injected into the
  comparators, the sequencer, the mux or the status flops; the system bench
  cannot see a `psen_n` leak before the pass (the unit bench does).

glint_link_monitor:

- A single corrupted sequence number counts twice (the corrupted header,
  and the next one checked against it plus one); a skip counts once.
- No bench runs the largest timeouts (16,777,216 cycles); only `make elab`
  builds them. FRAME_COUNT and ERR_SEQUENCE are not driven to saturation on
  the 64-flit-frame build.
- Formal: the lemmas that make the proofs inductive read the units' flops by
  hierarchical name, beyond the specification's observation points, so a
  renamed flop breaks the proof build; on the 16-credit build the flag,
  counter, capture and APB groups take the credit-timeout strobe as the
  design shows it (the timeout group proves that strobe on the same build);
  `timeout_wide` is the slowest task (169 s and 290 s in the last two CI
  runs, of its 900 s limit); the proofs are two-valued (no X check) and
  sample `rst_ni` once per cycle.
- Mutant m10 (the condition that only places a pointer-range assertion) is
  proved equivalent by eqy; six kills are first seen by the RTL's own
  assertions, and the bench's model compare fails on each of them as well.
- The gate-level test runs the default build only; a fault in one credit
  stamp of one queue entry showed on one of three seeds only (each entry
  times out once or twice per seed).
- The longest runs are minutes of wall clock at -O0: the link monitor's
  saturation tests and the vital driver's refresh expiry on its widest build
  (about four minutes); the runner's wall-clock limit is 900 s.

glint_event_recorder (not released; no proofs, mutants or gate-level test
yet):

- Its layout passes with thin margins: +0.064 ns setup at the slow corner
  (flops to `prdata_o`: the clock tree over the 1,000 x 720 um die takes up
  to 1.8 ns of the outputs' 3 ns) and +0.054 ns hold at the fast corner,
  after a repair aimed 50 ps beyond zero. The macros' supply hookup was
  checked outside the flow (OpenROAD's `check_power_grid` found every VDD
  and VSS shape connected, and reports both macros unconnected without
  `sram_power.tcl`); `make pnr` itself does not run that check.
- The layout reads, from its work folder, a copy of the macro's LEF with
  the layers renamed to the platform's and copies of its Liberty files
  without the 40 ps input-transition limit. The macro's SS and FF Liberty
  files are both 1.8 V and 25 C (they differ in process only), while the
  cells' corners are ss 100 C 1.60 V and ff -40 C 1.95 V.
- Two files name the macro: the wrapper and its black-box port declaration
  `rtl/glint_ram_macro_ports.sv` (synthesis only).
- Flop-mapped and macro-mapped builds run the same behavioral `glint_ram`
  in simulation; no macro model or netlist was run. The recorder reads its
  RAM every cycle, so the wrapper's idle-read branch is never hit.
- WRAP at TICK_CYCLES 65,536 is not reached in a test; under sustained
  changes with frequent WRAPs the collision queue drops events, counted in
  the lost count, as the specification states.
- No mutant or fault-injection run has been made on its benches.
- The queue bounds of the specification (a WRAP is always kept, at most one
  event is dropped a cycle) are not RTL assertions; the assertion that the
  FREEZE is accepted holds by construction. Test `wrap` requires a drop
  only at TICK_CYCLES 1, and no test changes PWDATA within a read of the
  recorder (the link monitor's APB proofs leave it free).

All blocks:

- CI time: 32 min 38 s for `.ci/run` on 8 cores (What works), over the
  half-hour aim (the run before on the same targets took 27 min 15 s, with
  other jobs on the machine part of the time); `make mutants`, at the idle
  priority, ends last, about six minutes after `make test`; the builds are
  most of it (66 regression builds and 155 mutant builds, partly served by
  ccache; a mutant that changes a package recompiles most of its bench). 121 runs of the
  `formal_sva*.list` files repeat, on the same build and seed, runs of the
  regular lists, since the solver's, lockstep's and vital driver's twins are
  now bound into those builds (about 4 CPU-minutes); the signature checker's
  and link monitor's twins still have 7 builds of their own. The link
  monitor's slowest proof (`timeout_wide`) took 290 s in that run.
- The runners `tests/regress.sh` and `tests/mutants/mutants.sh` give each
  job a slot token, which a job killed by a signal (the out-of-memory
  killer) never returns: with one slot, as `make mutants` runs each copy's
  tests, the runner then hangs until CI's own time-out instead of failing.
- `make formal` and `make mutants` run the proof files and tables that
  exist; nothing ties them to the released blocks, so a released block's
  `tests/formal/<top>.sby` or `tests/mutants/<top>.tsv` that went missing
  would leave CI without a line.
- Port budgets: a flop's output is due at 15 % of the cycle at its own pin,
  and a chained input (the lockstep comparator's feed-through and credit
  inputs, the signature checker's `solver_address_i`) is taken at 15 % at
  the other block's pin, so nothing is left for the wire between two blocks:
  the integrator keeps those wires short, and no check covers them. The
  lockstep's 15 % on `in_valid_i`, `in_data_i` and `out_credit_i` assumes a
  partner that drives them straight from a flop.
- Layout margins are thin: the tightest setup paths are the 1 ns
  feed-throughs and the flop outputs into 50 fF (table above, from +0.064 ns
  for the event recorder); the tightest hold slacks are reset removal and
  the first flops behind the inputs at the fast corner (from +0.040 ns, the
  link monitor). The flow's `buffer_ports` puts a delay cell
  (`clkdlybuf4s15_1`) on every port; the lockstep comparator and the
  signature checker take `buf_4` instead (`BUFFER_PORTS_ARGS`), which on the
  solver, the vital driver and the link monitor raised setup slack but
  lowered the worst hold slack (solver +0.072 to +0.034 ns, link monitor
  +0.040 to +0.013 ns at the fast corner), so they keep the flow's choice; a
  hold-repair margin was tried on the event recorder only.
- The companions' benches still repeat some code: the system benches share
  one solver system (`tests/common/glint_solver_system.sv`) and one route-scan
  and one trip-scan task, but each still checks the solver's flits against
  the model in its own process, and the signature checker's bench package
  keeps its own copy of the route scan; the link monitor's and event
  recorder's register files share a shape. The formal checkers each define
  the same one-expression assertion macro, and the gate-level benches each
  write their own clock, reset and per-cycle compare scaffolding (`duplicates
  --repo tests` lists the pairs). `glint_bench_pkg` imports
  `glint_pkg::data_t`, so the companions' unit benches also compile
  `rtl/glint_pkg.sv`.
- Verilator 5.052's expression coverage (`--coverage-expr`, on in `make
  test`) evaluates a function call inside `&&` or `||` a second time. A bench
  that draws random numbers there gets other stimulus in the coverage build
  than in the mutant builds; the link monitor's unit bench draws in
  statements of their own, but the vital driver's field model
  (`glint_vital_field_model.sv`) and the link monitor's gate vectors still
  draw inside such expressions, so their stimulus differs between the two
  builds (each is still checked against its model).
- Verilator 5.052 evaluates `$past` wrongly on a variable declared inside a
  generate-for block (all but one copy fail falsely); no assertion of the
  project uses that pattern. It also does not apply two nonblocking writes
  to one variable in one time step in order; the APB master BFM avoids the
  pattern.
