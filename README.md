# glint-solver

A programmable interlock logic solver in synthesizable SystemVerilog: an 8-bit
accumulator engine that runs the instruction table of the *Wimp51
Microprocessor* slides (section "Wimp51 Instructions"). It reads track and
point status bytes from a credit-based input channel, evaluates route-locking
equations with ANL, ORL and XRL, and sends signal-aspect bytes on a
credit-based output channel. Fetch overlaps execute, so a one-byte instruction
retires every clock. A safety supervisor drives a sticky `fail_safe_o` on an
illegal opcode, a credit violation on either channel, or a watchdog timeout.
One clock domain, 50 MHz on sky130hd.

The specification is `doc/specification.rst`; the test plan is
`doc/test-plan.rst`.

## Ports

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

## Parameters

| parameter | default | legal range | meaning |
| --- | --- | --- | --- |
| `IN_CREDITS` | 4 | 1 to 16 | input buffer depth and the sender's initial credits |
| `OUT_CREDITS` | 4 | 1 to 16 | output credits in hand after reset |
| `WDOG_CYCLES` | 4096 | 16 to 16,777,216 | longest run of cycles without an output flit |

An out-of-range value stops elaboration in the simulator, the linters and
Yosys.

## Build and test

The tools are Verilator 5.052, slang, Verible, Yosys with read_slang, GNU make
and g++, all on PATH on the build machine (Debian packages none of the first
four in the versions used; `.ci/run` checks that each is there and fails if
one is missing). The layout flow needs OpenROAD-flow-scripts (`FLOW_HOME`) and
the sky130A kit (`PDK_ROOT`); the gate-level test needs Icarus Verilog.

The test command, which CI runs:

    make lint test elab

- `lint`: Verilator `-Wall` and slang (warnings are errors) on the design and
  on every testbench build of the regression lists, and Verible's format
  check on every `.sv` and `.svh` file. Waivers are in `lint/verilator.vlt`,
  each with its reason.
- `test`: `tests/regress.sh` builds every build of `tests/cases/*.list` with
  Verilator (assertions on, random initial state), runs every test on its
  seed and ends with `N passed, N failed`; a run passes only on exit status
  0, a `TEST PASSED` line and no error line. Every bench has a cycle
  watchdog; the runner also kills a run after `REGRESS_TIMEOUT` seconds of
  wall clock (300 by default), which counts as a failure. Logs are in
  `build/sim/logs/`.
- `elab`: Yosys reads the design with read_slang and fails on a latch, an
  undriven or multiply driven net, or a combinational loop, at the default
  parameters, at `IN_CREDITS=3 OUT_CREDITS=2` and at the smallest legal
  build; it also checks that `IN_CREDITS=0` and `17` are refused.

`.ci/run` installs the Debian packages the build uses (after `apt-get
update`), checks the tools, and runs the same command with an empty `HOME`.

Outside CI:

    make pnr     # stock OpenROAD flow, sky130hd, flow/glint_solver/config.mk, in build/pnr/glint_solver/
    make gate    # gate-level smoke test of the routed netlist, Icarus, from X

`make gate GATE_NETLIST=<path>/1_2_yosys.v` runs it on the synthesized
netlist instead. `make clean` removes what these targets built.

## What works

All six units are built in their final form and wired into the top; nothing
is tied off. What was run and passes on this commit:

- `make lint`: clean, with the waivers of `lint/verilator.vlt`.
- `make test`: unit benches of all five units, the shared testbench library's
  self-test, the top-level tests and the gate-level bench on the RTL: 395
  passed, 0 failed, no `known` line. `.ci/run` from a fresh clone with an
  empty `HOME` took 5 min 50 s on 8 cores, installs and all three targets.
- `make elab`: no latch, loop, undriven or multiply driven net at the three
  parameter sets; out-of-range IN_CREDITS refused.
- `make pnr` (outside CI, run on this RTL): every stage finished, 0 router
  DRC violations, worst setup slack +3.75 ns at the slow corner, no setup or
  hold violation at either corner, 946 cells after synthesis, 11,891 um2 at
  37 % utilization.
- `make gate` (outside CI) on the routed and on the synthesized netlist of
  that run: passes, every control output known from reset release on.

Targets of the requirements against this design, measured by `make test`
(test named in brackets):

| figure | requirement | design point | measured |
| --- | --- | --- | --- |
| one-byte instruction | 1 clock | 1 clock | 1 clock (instr_timing) |
| two-byte instruction | 2 clocks | 2 clocks | 2 clocks (instr_timing) |
| taken SJMP, taken JZ | at most 3 clocks | 2 clocks | 2 clocks each (instr_timing) |
| not-taken JZ | 2 clocks | 2 clocks | 2 clocks (instr_timing) |
| scan of 48 one-byte, 8 two-byte, 4 taken branches | at most 76 cycles | 72 cycles | 72 cycles on every pass (perf_scan) |
| stalled pop resumes | the clock after the flit | cycle k+1 | cycle k+1, 30 of 30 (stall_pop_resume) |

The clock target, 50 MHz on sky130hd at the slow and fast corners with every
port constrained, is met by `make pnr` (figures above).

## Repository layout

| path | contents |
| --- | --- |
| `rtl/` | the design, one module per file; `glint_solver.f` is the file list |
| `tests/common/` | shared testbench pieces: code-store model, channel BFMs, reference model, program emitter |
| `tests/unit/`, `tests/top/` | unit and top-level benches |
| `tests/cases/` | regression lists (builds and runs) |
| `tests/regress.sh` | the regression runner |
| `lint/` | Verilator waivers and the Yosys elaboration checks |
| `constraints/` | SDC |
| `flow/` | OpenROAD flow settings for sky130hd |
| `doc/` | specification and test plan |

Everything built goes under `build/`, which is not tracked.

## Known issues

No test fails and no target is missed. Not yet built, and weaknesses found
by review or by probes run outside the project:

- Not built: the `coverage`, `formal` and `mutants` targets, which the
  requirements add to CI once every unit runs at the top level. The test
  plan's cover points are declared in the top-level bench, but no make target
  reads them yet.
- Coverage blind spots of the simulator, found by a one-off coverage run:
  Verilator 5.052 puts no line or branch points into a package function
  (`glint_pkg::decode_opcode`) or into a continuous assign without `?:`
  unless `--coverage-expr` is given; the `default` arm of the carry update in
  `glint_datapath.sv` cannot be reached (its guard excludes the only value
  left). A coverage target must handle all three.
- WDOG_CYCLES is simulated up to 65,537 (supervisor unit bench) and 4,096 at
  the top level, not at its maximum of 16,777,216: one trip there would take
  about 45 s of simulation.
- First trip wins: every pair of causes is checked in the supervisor unit
  bench; at the top level (first_trip_wins) each cause is followed by the
  later causes that can be provoked from outside, but no test lands three
  causes in one cycle.
- The output port's own halt gate cannot be seen at the top level (the fetch
  unit already blocks a push while halted); only the output-port unit bench
  checks it.
- The timing constraints set no input drive or output load, since the
  specification gives no figures for them; the slack above is for ideal
  input transitions and unloaded outputs.
- The gate-level test is a smoke test: one fixed program on the netlist, not
  the model-checked top-level suite.
