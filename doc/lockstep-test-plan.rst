=========================
glint_lockstep: test plan
=========================

.. contents::
   :local:
   :depth: 1

Tests of the lockstep comparator, written from its specification,
*glint_lockstep: two-channel lockstep comparator*; "the specification" below
is that document.

Approach
========

As in the solver's test plan (*glint-solver: test plan*), section
"Approach": module-based SystemVerilog on Verilator (``--binary --timing
--assert``), no UVM and no imitation of it; every test self-checking, with
expected values from a model or from an expectation written in the test from
the specification, never from the design; a cycle watchdog in every test;
random initial state (``--x-initial unique``, ``+verilator+rand+reset+2``
with the run's seed); ``+TEST=<name>`` and ``+SEED=<n>``; the seed and the
measured figures printed; ``TEST PASSED`` or ``TEST FAILED`` at the end.

Two benches in ``tests/glint_lockstep/`` and a gate-level bench in
``tests/gate/``. The comparator's model and tests are written from the
specification, not from the RTL and not from ``glint_lockstep_pkg``'s helpers
(the package's types may connect the ports, and the enum names
``LS_SELFTEST_RUN`` and ``LS_LANE_B``, whose values the specification leaves to
the package, name the sequencer's state and lane).

Environment
===========

=================  ================================================================
piece              what it does
=================  ================================================================
model              ``glint_lockstep_model``, a class in
                   ``tests/glint_lockstep/glint_lockstep_model_pkg.sv``: the cycle model
                   of Cycle model, fed every cycle with ``rst_ni``, the system
                   inputs, both bundles, the request and the lane faults the bench
                   holds; it predicts every output of the cycle (``selftest_bit_o``
                   included), and every net of Observation points: ``trip``,
                   ``mismatch``, ``selftest_fail``, the injection masks and group
                   vectors, ``selftest_check``, ``fetch_timeout``, ``step_bit`` and
                   the sequencer's state, lane, bit and wait count. It counts the
                   cycles each self-test runs. All three benches use it.
harness            ``glint_lockstep_harness`` in ``tests/glint_lockstep/``: the
                   comparator with its clock, its reset and the bench monitor,
                   and the nets of Observation points; both benches use it. A
                   bench drives the system inputs, the request and the two
                   bundles as the comparator sees them. It also holds the checks
                   both benches share: the trip cycle, ``fail_safe_o`` cycle and
                   cause, the latency table and measures, and the lane forces.
unit bench         ``tb_glint_lockstep`` in ``tests/glint_lockstep/unit/``: the
                   comparator alone. The bench plays both solvers: a random
                   solver-like primary bundle each cycle (``psen_n`` mostly low,
                   ``out_data`` held between flits, random code bytes while
                   ``psen_n`` is high, fail-safe only when a test raises it); a
                   test may hold ``psen_n`` high in chosen compare cycles, on both
                   sides at once, to make fetch waits; the
                   shadow's bundle is the primary's of D cycles before, or reset
                   values while ``shadow_rst_no`` is low. A difference is an XOR
                   mask on either side in a chosen cycle. Every output, the
                   feed-throughs included, is compared with the model in every
                   cycle.
system bench       ``tb_glint_lockstep_system`` in ``tests/glint_lockstep/system/``: two
                   glint_solver instances (``u_primary``, ``u_shadow``) at
                   IN_CREDITS 4, OUT_CREDITS 4 and WDOG_CYCLES 4096; two
                   ``glint_code_store`` instances loaded with one image from the
                   ``glint_program`` emitter; the common sender and receiver BFMs
                   of ``tests/common/`` on the comparator's system ports; the
                   comparator between them.
corruption         system bench: an ``ls_obs_t`` XOR mask per side between each
                   solver (and its store's code byte) and the comparator's inputs,
                   zero except in the chosen cycle; the solver itself keeps seeing
                   its true ``code_i``.
flit prediction    system bench: ``glint_ref_model`` of ``tests/common/``, fed with
                   the sender's flits, predicts the flit stream; a scoreboard
                   checks every released flit in order, and that each leaves
                   D + 1 clocks after the same flit on ``primary_out_valid_i``.
cycle prediction   system bench: ``glint_lockstep_model``, fed with the bundles as
                   the comparator sees them (after corruption), predicts
                   ``fail_safe_o``, ``cause_o``, the release cycles and the
                   self-test outputs.
lane faults        the three forces of the specification's "Lane faults", by the
                   harness's tasks, each also told to the model: ``force_bit``
                   holds one compare XOR output of a lane at 0, ``force_fetch`` a
                   code-bus lane's ``g_code_bus.fetch``, ``force_lane`` a flag net
                   ``u_compare.flag_<group>_<lane>``. The language forces no bit
                   select of a variable (slang refuses ``force diff[k]``), so a lane
                   with a blind bit has its whole ``diff`` forced to its own
                   function, ``primary_i xor shadow_copy``, with the blind bits at
                   0; its other bits follow their XORs. While a force holds, the
                   test makes no real difference in that group, since
                   ``a_lanes_agree`` would rightly fire.
protocol checks    the BFMs' own checks, and SVA in the bench: no ``out_valid_o``
                   or ``in_credit_o`` while ``fail_safe_o``, ``fail_safe_o`` never
                   falls without reset, ``selftest_bit_o`` other than 3Fh exactly
                   with a self-test cause and held in fail-safe, pass only with
                   no failing bit, outputs at their reset values in reset.
gate-level bench   ``tb_glint_lockstep_gate`` in ``tests/gate/`` (see Gate-level
                   test).
=================  ================================================================

Regression lists
================

In the format of the solver's test plan, section "Regression lists".

==========================  ============================  =======================================
list                        bench                         builds (parameters)
==========================  ============================  =======================================
``lockstep_unit.list``      tb_glint_lockstep             lockstep_unit_d0, _d1, _d2, _d8
                                                          (DELAY_CYCLES 0, 1, 2, 8)
``lockstep_system.list``    tb_glint_lockstep_system      lockstep_system_d0, _d2, _d8
                                                          (DELAY_CYCLES 0, 2, 8; solvers at
                                                          IN_CREDITS 4, OUT_CREDITS 4,
                                                          WDOG_CYCLES 4096)
``gate_lockstep.list``      tb_glint_lockstep_gate        gate_lockstep_rtl (default
                                                          parameters: DELAY_CYCLES 2, the
                                                          netlist's build; solvers at their
                                                          defaults)
==========================  ============================  =======================================

The unit bench's file list ``tests/glint_lockstep/unit/tb.f`` starts with
``-f rtl/glint_lockstep.f``; the system bench's ``tests/glint_lockstep/system/tb.f``
with ``-f rtl/glint_solver.f`` and ``-f rtl/glint_lockstep.f``. Every unit
test runs at seeds 1, 2 and 3 on every unit build, ``random`` also at 4 to 6.
Every system test runs at seeds 1 and 2 on every system build,
``clean_route_scan`` and ``reset_in_operation`` also at 3 and 4. The gate-level
bench's ``route_scan`` runs at seeds 1 to 3. The gate bench's file list
``tests/gate/glint_lockstep_tb.f`` starts with ``-f rtl/glint_solver.f`` and
``-f rtl/glint_lockstep.f``.

``make elab`` builds glint_lockstep at every DELAY_CYCLES from 0 to 8 with
the checks of the solver's (no latch, no loop, no undriven or multiply driven
net) and checks that DELAY_CYCLES = 9 is refused with the message of Ports
and parameters. ``make lint`` lints the block and both benches at every
build of the lists.

Unit bench tests
================

``tb_glint_lockstep``, all builds.

==========================  ==========================================================
test                        what it shows
==========================  ==========================================================
reset_values                every output at its reset value in reset and in cycle 0;
                            the feed-throughs follow their inputs also in reset
shadow_reset                ``shadow_rst_no`` rises at the start of cycle D and falls
                            with ``rst_ni`` without a clock; reset pulses of 1 to
                            D + 2 cycles
pass_through                ``primary_*`` feed-throughs in the same cycle;
                            ``in_credit_o`` equals ``primary_in_credit_i`` while
                            healthy
input_delay                 the shadow stream is the system's of D cycles before;
                            reset values in cycles 0 to D - 1; flits presented in
                            reset reach neither side
release_latency             random primary flits, back to back and apart: each leaves
                            D + 1 clocks later with its data, one per clock;
                            ``out_data_o`` holds between flits
mismatch_each_bit           each of the 35 bundle bits on each side flipped in a
                            random cycle: trip cycle, cause and ``fail_safe_o`` cycle
                            of the latency table; the flit compared in the trip cycle
                            and every later one not released
code_byte_masked            code-byte differences while ``psen_n`` is high on one or
                            both sides do not trip; a ``psen_n`` difference trips as
                            MM_CB
fail_safe_sources           ``primary_fail_safe_i`` trips in the cycle it is high
                            (PRI_FS), also at D = 0 together with the fail-safe
                            group; ``shadow_fail_safe_i`` alone trips as MM_FS; both
                            together as PRI_FS
cause_priority              every combination of the six kinds of source (PRI_FS and
                            the four groups, and a self-test failure) in one trip
                            cycle records the lowest value
first_trip_wins             sources after the trip cycle change nothing visible;
                            ``fail_safe_o`` and ``cause_o`` hold until reset;
                            ``out_valid_o`` and ``in_credit_o`` low, ``out_data_o``
                            held
selftest_reset              on a pair that fetches from cycle D + 1: step s (lane, bit,
                            wait count 0, ``inject_mask_a/b``, ``inject_a/b``,
                            ``step_bit``) in cycle s for s = 0 to 69, done and pass in
                            cycle 70, ``selftest_bit_o`` 3Fh, no trip; the model's count
                            of self-test cycles is 70 (printed); flits released during
                            the steps with latency D + 1
selftest_request            a request taken only when idle, healthy and not tripping;
                            the steps of a requested self-test cycle by cycle (r + 1 to
                            r + 70, done and pass from r + 71); ignored while running
                            and in fail-safe; a held request runs self-tests back to
                            back, one idle cycle apart; a request in a trip cycle is not
                            taken; every requested self-test 70 clocks (printed)
selftest_stuck_bit          for each of the 70 steps, that step's compare XOR output of
                            its lane held at 0, from reset and again before a request
                            with traffic running: the self-test trips in that step's
                            cycle (s, or r + 1 + s), cause ST_<g>_<L> of the bit's group
                            and the lane, ``selftest_bit_o`` the bundle bit,
                            ``fail_safe_o`` the next cycle, done high, pass low
selftest_stuck_qualifier    each code-bus lane's fetch qualifier held at 0, from reset
                            and before a request, twice: ST_CB_<L> in the lane's first
                            code-byte step (27 or 62), ``selftest_bit_o`` 27
selftest_stuck_lane         each of the eight flag nets held at 0, from reset and before
                            a request: the lane's first step in the group trips, with its
                            ST cause and the group's lowest bundle bit
selftest_fetch_wait         a code-byte step of a requested self-test in a run of
                            cycles where neither side fetches (1 to 15, and 15 in the
                            first round of each lane): the step waits (wait count 0, 1,
                            ..; ``selftest_check`` low until the fetch), the self-test
                            passes that many cycles later; a run of 16 or more: the 16th
                            cycle raises ``fetch_timeout`` and trips ST_NF_<L> with the
                            step's bit; every one of the 16 code-byte steps checked in
                            its 16th cycle: the longest passing self-test, 310 clocks
                            (printed)
selftest_real_mismatch      in every one of the 70 steps, a difference on the step's bit,
                            on another bit of its group and in another group, on either
                            side: the mismatch's cause in its cycle, as without the
                            self-test, ``selftest_bit_o`` 3Fh
selftest_abort              a trip of each kind (PRI_FS, each group's mismatch, the step's
                            own XOR held at 0 for one cycle) in a random step of the
                            power-on and of a requested self-test: idle from the next
                            cycle, done high, pass low, no further injection
reset_in_operation          ``rst_ni`` at random cycles: mid-flit, with flits in the
                            delay line, mid-self-test and in fail-safe; the model
                            restarts, the power-on self-test runs again
random                      random bundles (``psen_n`` high up to 40 %, so that code-byte
                            steps wait), differences, requests and resets in phases; in
                            some phases a lane made blind for one cycle in its own step
                            (its XOR, or its flag net); against the model every cycle
==========================  ==========================================================

System bench tests
==================

``tb_glint_lockstep_system``, all builds. A "route scan" is the solver's
route-locking scan of its test plan (pop track and point bytes, ANL, ORL, XRL,
push aspects, SJMP back).

======================  ==========================================================
test                    what it shows
======================  ==========================================================
clean_route_scan        300 route scans with random input bytes, sender gaps and
                        credit holds on the seed: never trips; every released
                        flit equals the model's, in order, none missing at the
                        end, each D + 1 clocks after the primary's; the
                        power-on self-test passed in cycle 8; prints the
                        latency seen
release_burst           OUT_CREDITS back-to-back MOV R7,A with every credit in
                        hand: released in consecutive cycles, D + 1 after the
                        primary's
corrupt_each_bit        for each side and each of the 35 bits, one segment after
                        a reset: a route scan runs, then the bit is flipped for
                        one cycle (a code-byte bit in a cycle in which that side
                        fetches; a data bit while that side's flit is valid; the
                        fail-safe bit from 0 to 1): trip cycle, cause and
                        ``fail_safe_o`` cycle of the latency table; no released
                        flit carries a corrupted value and none leaves after the
                        trip cycle
primary_only_trip       an illegal opcode (A5h) in the primary's store copy, at
                        an address the scan reaches after a non-R7 instruction:
                        cause and ``fail_safe_o`` cycle of the worked example;
                        no flit after
shadow_only_trip        the same in the shadow's copy: MM_CB, ``fail_safe_o`` in
                        f + D + 1
common_input_fault      the sender sends a flit without a credit, and in another
                        segment the receiver returns an excess credit: both
                        solvers trip, the cause is PRI_FS, ``fail_safe_o`` the
                        cycle after the primary's
selftest_on_request     requests at random cycles during busy scans, some while a
                        self-test runs: each taken one passes, ignored ones are
                        ignored, and no flit is lost, reordered or delayed
selftest_stuck_lane     each of the eight flags held at 0: the power-on self-test
                        trips in the lane's first step in the group with its ST
                        cause and bit; again with the force applied mid-scan and a
                        request
selftest_stuck_bit      in each lane, one random bit of each group held blind (its
                        XOR output at 0), and the lane's fetch qualifier: the
                        power-on and a mid-scan requested self-test trip in the step
                        of that bit (27 for the qualifier), with cause and bit
selftest_in_fail_safe   the pair failed safe by a shadow mismatch, by the primary's
                        fail-safe, or by a failed power-on self-test (a flag net
                        held at 0); then random request pulses and a level held for
                        two self-test lengths: none is taken, done stays high, pass
                        low, no injection, ``fail_safe_o``, ``cause_o`` and
                        ``selftest_bit_o`` hold, no flit, no credit
selftest_real_mismatch  in every one of the 70 steps, a corruption on the step's
                        bit, on another bit of its group and in another group, each
                        on a side drawn at random: the MM cause in the cycle of the
                        latency table
reset_in_operation      ``rst_ni`` at random cycles, mid-scan, mid-self-test,
                        with flits in the delay line and in fail-safe after a
                        corruption: the pair, the BFMs and the model restart,
                        the power-on self-test passes, the released stream
                        matches the model after every reset
======================  ==========================================================

``clean_route_scan`` and every test that starts a scan check that the
power-on self-test passes in cycle 70, as the specification's table
"Length" has it for a pair whose solvers fetch from their cycle 1.

Gate-level test
===============

``tests/gate/tb_glint_lockstep_gate.sv`` runs glint_lockstep at its default
build (D = 2, the netlist's) between two solvers, each with its own copy of
one program in an asynchronous store of the bench. The program, the 240 input
bytes with their sender gaps and the credit holds of the expected flits are
the solver's gate-level route scan on the seed (``glint_gate_vectors``, whose
instruction-set model also predicts the flits). The solvers' outputs reach the
comparator 4 ns after the edge, the specification's input budget. Two
segments:

- clean: reset, the power-on self-test, a self-test requested at a random
  cycle (300 to 1,500), the whole scan: every predicted flit released in
  order, each D + 1 clocks after the primary sent it, no trip, both self-tests
  passing;
- trip: a reset in operation, the same scan, and one bit of one side (drawn
  on the seed over the 35 bits and both sides) flipped for one cycle, from a
  cycle drawn from 150 to 900 on, in the first cycle in which the corruption
  counts (a code-byte bit while that side fetches, a data bit with a flit, the
  primary's credit only from 1 to 0): the trip cycle and cause of the cycle
  model, which must also be the latency table's, ``fail_safe_o`` the next
  cycle, no flit released after it, self-test outputs idle with
  ``selftest_bit_o`` 3Fh.

In both segments every output of the comparator in every cycle (the system
side, ``selftest_bit_o``, the feed-throughs and the shadow's inputs) must be
the cycle model's, and every output must be known from the first reset on.
The model runs in the bench's Verilator run on the RTL
(``glint_lockstep_gate_vectors.sv``), fed with the comparator's inputs; that
run also checks the RTL against it, and with ``+VECTORS_OUT=<file>`` writes
the vectors, the segment lengths, the corruption's cycle and every cycle's
expected outputs. ``make test`` runs it on the RTL (build gate_lockstep_rtl,
test route_scan, seeds 1 to 3).

``make gate BLOCK=glint_lockstep`` runs that build once per seed to write the
vectors, then Icarus on the netlist (``-DFUNCTIONAL -DUNIT_DELAY=#1``, from
X), where ``glint_lockstep_gate_vectors_icarus.sv`` reads the file; the
segment lengths and the corruption's cycle must be those of the RTL run.
Icarus 13 cannot read the solver's RTL (a struct parameter with named
members, an unpacked array assigned whole), so in the Icarus run the two
solvers are Yosys's plain-Verilog translation of ``rtl/glint_solver.f``
(``read_slang -D SYNTHESIS``, ``proc``, ``bwmuxmap``, ``opt_clean``,
``write_verilog``: processes turned into flops and multiplexers, no cell
mapping), which the Makefile's gate target writes first to
``build/gate/glint_lockstep/glint_solver_translated.v``. Any behaviour of
the translation that differs from the RTL shows as a failed run.

Cover points
============

Each name is the label of a ``cover property`` in the monitor, which both
benches instantiate; the regression's runs hit every one. "Trip" is a trip
cycle; "checked" is a step in a cycle with ``selftest_check`` high.

==========================================  ==================================================
cover point                                 event
==========================================  ==================================================
cp_lockstep_release_back_to_back            ``out_valid_o`` high in two consecutive cycles
cp_lockstep_release_in_selftest             a flit released in a cycle in which a self-test
                                            step runs
cp_lockstep_flit_in_shadow_reset            ``in_valid_i`` high while ``rst_ni`` is high and
                                            ``shadow_rst_no`` low
cp_lockstep_trip_primary_fail_safe          trip with cause PRI_FS
cp_lockstep_trip_mismatch_fail_safe         trip with cause MM_FS
cp_lockstep_trip_mismatch_code_bus          trip with cause MM_CB
cp_lockstep_trip_mismatch_in_credit         trip with cause MM_IC
cp_lockstep_trip_mismatch_out_channel       trip with cause MM_OC
cp_lockstep_trip_selftest_fail_safe_a       trip with cause ST_FS_A: lane A of the group did
                                            not flag its step
cp_lockstep_trip_selftest_fail_safe_b       trip with cause ST_FS_B
cp_lockstep_trip_selftest_code_bus_a        trip with cause ST_CB_A
cp_lockstep_trip_selftest_code_bus_b        trip with cause ST_CB_B
cp_lockstep_trip_selftest_in_credit_a       trip with cause ST_IC_A
cp_lockstep_trip_selftest_in_credit_b       trip with cause ST_IC_B
cp_lockstep_trip_selftest_out_channel_a     trip with cause ST_OC_A
cp_lockstep_trip_selftest_out_channel_b     trip with cause ST_OC_B
cp_lockstep_trip_selftest_qualifier_a       trip ST_CB_A in a checked code-byte step of lane
                                            A: its fetch qualifier or a code-byte XOR blind
cp_lockstep_trip_selftest_qualifier_b       likewise, lane B (ST_CB_B)
cp_lockstep_trip_selftest_no_fetch_a        trip with cause ST_NF_A: the fetch bound of a lane
                                            A code-byte step ran out
cp_lockstep_trip_selftest_no_fetch_b        likewise, lane B (ST_NF_B)
cp_lockstep_selftest_flags_fail_safe_a      a checked step of the fail-safe group in lane A,
                                            the lane flagging
cp_lockstep_selftest_flags_fail_safe_b      likewise, lane B
cp_lockstep_selftest_flags_code_bus_a       a checked step of the code-bus group in lane A,
                                            the lane flagging
cp_lockstep_selftest_flags_code_bus_b       likewise, lane B
cp_lockstep_selftest_flags_in_credit_a      a checked step of the input-credit group in lane
                                            A, the lane flagging
cp_lockstep_selftest_flags_in_credit_b      likewise, lane B
cp_lockstep_selftest_flags_out_channel_a    a checked step of the output-channel group in lane
                                            A, the lane flagging
cp_lockstep_selftest_flags_out_channel_b    likewise, lane B
cp_lockstep_selftest_qualifier_checked_a    the qualifier step: a code-byte step of lane A
                                            checked with both sides fetching, lane A flagging
cp_lockstep_selftest_qualifier_checked_b    likewise, lane B
cp_lockstep_selftest_fetch_wait             a code-byte step waits: no fetch on a side in its
                                            cycle
cp_lockstep_selftest_checked_after_wait     a code-byte step checked after waiting (wait count
                                            above 0)
cp_lockstep_selftest_checked_at_bound       a code-byte step checked in the 16th cycle of its
                                            bound (wait count 15)
cp_lockstep_trip_blocks_flit                trip while ``primary_delayed`` carries a valid
                                            flit
cp_lockstep_trip_with_in_credit             trip while ``in_credit_o`` is high
cp_lockstep_trip_sources_same_cycle         two or more sources in the trip cycle
cp_lockstep_trip_in_selftest                trip of a cause other than a self-test one during
                                            a self-test step
cp_lockstep_code_byte_masked                code bytes differ while a ``psen_n`` is high, and
                                            nothing trips
cp_lockstep_mismatch_on_injected_bit        real difference on the bit the lane under test
                                            flips, in its step
cp_lockstep_selftest_pass_at_reset          ``selftest_pass_o`` rises in cycle 70
cp_lockstep_selftest_pass_on_request        ``selftest_pass_o`` rises after a taken request
cp_lockstep_selftest_request_ignored        ``selftest_req_i`` high during a step
cp_lockstep_selftest_back_to_back           a request taken in the first idle cycle after a
                                            self-test
cp_lockstep_selftest_request_in_fail_safe   ``selftest_req_i`` high while ``fail_safe_o`` is
                                            high
cp_lockstep_reset_in_selftest               ``rst_ni`` falls during a step
cp_lockstep_reset_in_fail_safe              ``rst_ni`` falls while ``fail_safe_o`` is high
cp_lockstep_reset_flit_in_delay             ``rst_ni`` falls while a primary flit is in the
                                            delay line, sent and not yet released
==========================================  ==================================================

Formal proofs
=============

``make formal`` runs ``tests/formal/glint_lockstep.sby``: SymbiYosys in prove
mode (k-induction with yices, or PDR), on the comparator with every
solver-side input free, at DELAY_CYCLES 0, 2 and 8. Groups: ``release``
(no flit leaves unless it is the delayed primary flit of a cycle in which
every group matched and nothing tripped, with its data; none lost),
``trip`` (any difference in any compared bit, the code byte while both
fetch, trips in one clock in every self-test state), ``fail_safe`` (sticky
fail-safe and cause, no release and no input credit from then on, the cause
priority, the failing-bit register) and ``delay`` (the shadow's reset,
stream and compared bundle exactly DELAY_CYCLES behind). Cover tasks show
each antecedent reachable. Not proved: the self-test's step order, length
and done/pass timing (the unit bench's self-test tests check them).

The same properties run as concurrent SVA, bound into the unit bench's
builds ``lockstep_unit_d0``, ``_d2`` and ``_d8`` (their file list
``tests/formal/glint_lockstep_tb.f``), on every unit test of those builds;
``tests/cases/formal_sva_lockstep.list`` runs the sample they were first run
on.

Mutants
=======

``make mutants`` runs the 30 deliberate one-line faults of
``tests/mutants/glint_lockstep.tsv`` (15 control, 15 data, drawn once with
shuf over the comparator's logic lines), each in its own copy, against the
test its row names; five rows are equivalent, each proved by the eqy file
its row names (three enum values that no tool can build differently, a
synthesis attribute, a width check that holds for both instances).
