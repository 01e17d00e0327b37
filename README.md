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

Each target runs its jobs side by side on every core (`nproc`):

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
  PASS fails. The same properties run as concurrent SVA in the regression
  (`tests/cases/formal_sva*.list`).
- `mutants`: the deliberate one-line RTL faults of every block's table
  (`tests/mutants/*.tsv`, one per released block, 30 each; the solver's is `mutants.tsv`), each planted in a copy under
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
`glint_lockstep` and `glint_vital_driver` are released as 1.0 (sections
below); `glint_signature_checker`, `glint_link_monitor` and
`glint_event_recorder` are built with their specifications and both benches
but not released (no proofs, mutants or gate-level test yet). What was run
on this tree, from a fresh clone with an empty environment on 8 cores:
`.ci/run` ran lint, test and elab and stopped at coverage, in 32 min 33 s
with its installs; the coverage check had failed on a bug of its own (it
skipped runs numbered past 999) and on cover-point names shared by two
benches. Both were fixed; the fixed check then passed on that run's data,
with the three system benches whose cover points were renamed run again.
`make formal` and `make mutants` then ran on the same clone (99 s and 19 min 57 s). A
whole `.ci/run` of this commit was not run; its expected time, the sum of
the above, is about 55 minutes.

- `make lint`: clean, with the waivers of `lint/*.vlt`.
- `make test`: 1,641 passed, 0 failed, no `known` line: unit benches of
  the solver's five units, the testbench library's self-test, the solver's
  top-level tests, the formal checkers' SVA on the solver's top-level bench
  and the lockstep and vital unit benches, the gate-level benches on the RTL,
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
- `make formal`: all 43 tasks PASS in 99 s on 8 cores (37 unbounded proofs
  and 6 cover tasks): the solver's 15, the lockstep comparator's 15 and the
  vital driver's 13 (their properties in the release sections below).
  Proved on the whole solver with free code, channel and reset inputs: no
  output flit without a credit and credits in hand at most OUT_CREDITS;
  input credit conservation and no honored flit dropped, changed or
  reordered; the fail-safe state (no flit, credit, fetch or retire; sticky
  fail-safe and cause; trip priority); the stall freeze and no pop on an
  empty buffer (all four at the default and at IN_CREDITS 3, OUT_CREDITS 2);
  the illegal-opcode trip and the branch target (default parameters only);
  the watchdog trip cycle at WDOG_CYCLES 16, 4,096 and 16,777,216. Not
  proved: the RTL's own assertions (simulated only), and the three
  unreleased blocks.
- `make mutants`: the 90 deliberate test bugs of the three released blocks'
  tables: 85 killed, 5 proved equivalent by eqy (the lockstep comparator's),
  none survived or waived (solver 30 killed, lockstep 25 killed and 5
  equivalent, vital driver 30 killed).

Outside CI, `make pnr BLOCK=...` on this RTL and these constraints, read by
`flow/pnr_check.py`:

| block | slow corner setup / hold | fast corner setup / hold | router DRC | unrouted nets | cells (synthesis / layout) | area, utilization | check |
| --- | --- | --- | --- | --- | --- | --- | --- |
| glint_solver | +3.656 / +0.971 ns | +6.716 / +0.306 ns | 0 | 0 of 1,037 | 946 / 1,436 | 11,964 um2, 38 % | PASS |
| glint_lockstep (DELAY_CYCLES 2) | +2.226 / +0.698 ns | +6.403 / +0.212 ns | 0 | 0 of 753 | 535 / 1,012 | 8,622 um2, 34 % | PASS |
| glint_vital_driver (defaults) | +13.273 / +0.707 ns | +14.965 / +0.215 ns | 0 | 0 of 642 | 564 / 904 | 7,397 um2, 34 % | PASS |
| glint_signature_checker (defaults) | +0.209 / +0.924 ns | +0.715 / +0.294 ns | 0 | 0 of 608 | 440 / 702 | 6,524 um2, 55 % | PASS |
| glint_link_monitor (defaults) | +10.239 / +0.936 ns | +14.273 / +0.298 ns | 0 | 0 of 1,894 | 1,760 / 2,569 | 21,163 um2, 40 % | PASS |
| glint_event_recorder (defaults, two SRAM macros) | not finished: detailed routing still had 1,477 violations in its second pass when the run ended; after clock-tree synthesis (estimated parasitics) setup +5.85 / +8.74 ns, hold +0.84 / +0.28 ns (slow / fast) | | | | about 2,600 cells after synthesis, plus two macros | die 1,000 x 720 um | no result |

`make gate` (outside CI), Icarus with the kit's cell models, from X:

- `BLOCK=glint_lockstep`, on the routed netlist of the run above and on its
  synthesized netlist: seeds 1 to 3, a clean route scan released exactly as
  the model predicts and one corruption that trips in the model's cycle;
  every control output known from reset release. The two solvers around the
  comparator are Yosys's plain-Verilog translation of the solver's RTL
  (Icarus 13 cannot read the RTL); the Verilator run that writes the vectors
  uses the RTL itself.
- `BLOCK=glint_vital_driver`, on the routed and the synthesized netlist of
  the run above: seeds 1 to 3 (commands, a readback fault, a health loss)
  against the model, every output known from reset release.
- `BLOCK=glint_solver`: not run again this time (the solver's RTL is
  unchanged since its release run, where the routed and synthesized
  netlists passed the route scan on seeds 1 to 3).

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
| glint_link_monitor | flits monitored | one per clock, none missed | 2,001 flits in 2,000 clocks all counted (flit_rate) |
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
at either corner, with delays, drive and load on every port), and `make
gate` (the synthesized and the routed netlist pass the model-checked route
scan from X in Icarus; run on this RTL at its release). It has no failing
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

## Repository layout

| path | contents |
| --- | --- |
| `rtl/` | the design, one module per file; `<top>.f` is each block's file list |
| `tests/common/` | shared testbench pieces: code-store model, channel BFMs, APB master BFM, reference model, program emitter, decoder coverage |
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

glint_signature_checker (not released; no proofs, mutants or gate-level test
yet):

- The known-answer test checks only the CRC engine: a signature comparator
  stuck at "equal" would pass any store. The check string never sets
  register bit 29, so that bit stuck at 0 passes the known-answer test and
  fails as a mismatch (fail-safe, with the wrong cause).
- CRC-32 guards against faults, not tampering; the store is checked once
  per reset.
- The constraints give the store 7 ns from address to code byte and assume
  the solver's `address_o` within 2 ns of the edge, which the solver's own
  constraints do not enforce; the code-byte feed-through is the tightest
  path of the block.
- The benches force a bit of the variable `crc_q`, which slang allows only
  with a pragma in the bench files; no fault is injected into the
  comparators, the sequencer, the mux or the status flops; the system bench
  cannot see a `psen_n` leak before the pass (the unit bench does).

glint_link_monitor (not released; no proofs, mutants or gate-level test yet):

- A single corrupted sequence number counts twice (the corrupted header,
  and the next one checked against it plus one); a skip counts once.
- No bench runs the largest timeouts (16,777,216 cycles); only `make elab`
  builds them. FRAME_COUNT and ERR_SEQUENCE are not driven to saturation on
  the 64-flit-frame build.
- The APB adapter checks that PWDATA is held from setup to access on writes
  only.
- The longest runs are minutes of wall clock at -O0: the link monitor's
  saturation tests and the vital driver's refresh expiry on its widest build
  (about four minutes); the runner's wall-clock limit is 900 s.

glint_event_recorder (not released; no proofs, mutants or gate-level test
yet):

- `make pnr BLOCK=glint_event_recorder` has not passed: one attempt, whose
  detailed routing still had 1,477 violations (mostly met1 shorts near the
  macros) in its second pass when it ended; figures in the table above. A
  second attempt is not made yet. The macro's power hookup
  (`flow/glint_event_recorder/sram_power.tcl`) is unproven, and the
  macro halo does not keep standard-cell rows away from the macro edges.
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

All blocks:

- CI time: about 55 minutes for the six targets on 8 cores (What works), above
  the half-hour aim; the bench builds are most of it (64 regression builds
  and 90 mutant builds). Not done yet: fewer parameter builds per bench, and
  the formal checkers' SVA bound into the regular bench builds instead of
  builds of their own.
- The companions' benches repeat code: the system benches set up the solver,
  its code store and BFMs each in their own way, and the route-scan program
  is written in several benches; the link monitor's and event recorder's
  register files share a shape. `glint_bench_pkg` imports
  `glint_pkg::data_t`, so the companions' unit benches also compile
  `rtl/glint_pkg.sv`.
- Verilator 5.052 evaluates `$past` wrongly on a variable declared inside a
  generate-for block (all but one copy fail falsely); no assertion of the
  project uses that pattern. It also does not apply two nonblocking writes
  to one variable in one time step in order; the APB master BFM avoids the
  pattern.
