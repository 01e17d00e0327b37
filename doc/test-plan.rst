=======================
glint-solver: test plan
=======================

.. contents::
   :local:
   :depth: 2

Approach
========

Module-based SystemVerilog on Verilator (``--binary --timing --assert``),
plain modules, tasks and classes. Every test is self-checking: expected
values come from the reference model or from an expectation written in the
test from the specification, never from the design. Every test has a cycle
watchdog (a kill after a fixed number of clock cycles fails the test; in the
top-level bench a default of 100,000 cycles holds from time zero, and a test
that sets no limit of its own fails), runs
from random initial state (``--x-initial unique``, ``+verilator+rand+reset+2``
with the run's seed), prints its seed and its measured figures, and ends with
``TEST PASSED`` or ``TEST FAILED``. A bench selects its test with
``+TEST=<name>`` and its seed with ``+SEED=<n>``.

Environment
===========

``tests/common/`` holds what the benches share; ``tests/top/`` holds the
top-level bench and its monitors.

==========================  ================================================
piece                       what it does
==========================  ================================================
``glint_bench_pkg``         the unit benches' checker (error and check
                            counts, the pass rule: no error and at least one
                            check, the per-cycle watchdog) and the cycle
                            watchdog task
``glint_tb_pkg``            classes ``glint_program`` (program emitter),
                            ``glint_ref_model`` (instruction-set model) and
                            ``glint_prog_gen`` (random legal programs)
code-store model            asynchronous 256-byte array read at
                            ``address_o`` while ``psen_n_o`` is low; drives a
                            fresh random byte while it is high; flags
                            ``address_o[14:8] != 0``
sender BFM                  holds IN_CREDITS credits, spends one per flit
                            from the cycle after each credit pulse, random
                            gaps on the run's seed; a mode that sends one
                            flit without a credit, with ``violation_done()``
                            telling whether it really left without one
receiver BFM                takes every flit, returns its credit after a
                            random delay (withholding credits at random on
                            the run's seed); a mode that returns one credit
                            too many, with ``extra_was_excess()`` telling
                            whether that pulse really was one too many
retire monitor              bound into glint_solver on the observation nets
                            of the specification; steps the model on every
                            retire and compares PC, ACC, C and Z; keeps a
                            cycle model of the X stage, the credit counts and
                            the watchdog, and checks stall, retire, pops,
                            pushes, ``in_credit_o``, ``out_valid_o`` and the
                            trip cycle and cause
output scoreboard           compares every output flit, in order, with the
                            model's pushes; at the end checks that every
                            expected flit came
protocol checks             SVA from the testbench side: no output flit
                            without a credit in hand, no ``out_valid_o``
                            while ``fail_safe_o``, no credit pulse beyond the
                            sender's count, outputs at their reset values in
                            reset, ``fail_safe_o`` never falls without reset
==========================  ================================================

Program emitter
---------------

``glint_program`` holds a 256-byte image (unused bytes filled with A5h, an
illegal opcode, so that a run-away fetch trips) and a cursor. One method per
mnemonic writes the table's encoding at the cursor: ``mov_a_imm``,
``addc_a_imm``, ``mov_rn_a``, ``mov_a_rn``, ``addc_a_rn``, ``orl_a_rn``,
``anl_a_rn``, ``xrl_a_rn``, ``swap_a``, ``clr_c``, ``setb_c``, ``sjmp``,
``jz``. Branches take a label (forward or backward, resolved by ``resolve``)
or a raw ``rel`` byte (``sjmp_rel``, ``jz_rel``). ``org`` moves the cursor,
``label`` names it, ``raw`` writes any byte (for illegal opcodes). No
assembler and no program files.

Reference model
---------------

``glint_ref_model`` is written from the specification's instruction table,
not from the RTL and not from ``glint_pkg``. It holds ACC, C, R0-R6, PC and
the code image, takes the input flit stream in order (``give_input``) and on
``step`` executes one instruction: it returns retired (with the opcode
address, the next PC, ACC, C, Z and any pushed byte), waiting for input (an
R7 read with no flit; nothing changes) or illegal opcode (nothing changes).
It has no notion of time.

Regression lists
================

``tests/cases/<list>.list`` name the builds and the runs; ``make test``
(``tests/regress.sh``) reads them all, builds every build in ``build/sim/``
and runs every run. Lines:

::

  build <build> <top module> <source list .f> [-G<PARAM>=<value> ...]
  run   <build> <test> <seed> [+plusarg ...]
  known <build> <test> <seed> [+plusarg ...] -- <reason>

A ``run`` line passes only with exit status 0, a ``TEST PASSED`` line and no
``TEST FAILED``, ``%Error`` or ``%Fatal`` line. A ``known`` line is a test
that fails today: it runs, its result is printed, and it does not fail
``make test``; it is also listed in the README's known issues.

==============  ====================  =============================================
list            bench                 builds (parameters)
==============  ====================  =============================================
``unit_a``      tb_glint_in_port      in_port_c1, c3, c4, c16 (IN_CREDITS)
``unit_a``      tb_glint_out_port     out_port_c1, c2, c4, c16 (OUT_CREDITS)
``unit_a``      tb_glint_supervisor   supervisor_w16, w37, w4096, w65537
                                      (WDOG_CYCLES; 65537 needs a 17-bit count)
``top``         tb_glint_solver       top_default (IN_CREDITS 4, OUT_CREDITS 4,
                                      WDOG_CYCLES 4096), top_in3_out2 (3, 2, 4096),
                                      top_wdog64 (4, 4, 64)
``formal_sva``  tb_glint_solver       runs only: a sample of tests on the three top
                                      builds, which carry the formal checker (see
                                      Formal)
``tb_lib``      tb_glint_tb_lib       tb_lib (4, 4), tb_lib_3_1 (3, 1)
``gate``        tb_glint_solver_gate  gate_rtl (default parameters)
``unit_b``      tb_glint_fetch_ctrl   fetch_ctrl (no parameters)
``unit_b``      tb_glint_datapath     datapath (no parameters)
==============  ====================  =============================================

The companion blocks' lists (``lockstep_*``, ``vital_*``) are in their own
specifications' test plans.

Unit tests
==========

Each unit has its own bench in ``tests/unit/<unit>/`` and its own
expectation, written from the specification's unit interface. Every test of
``unit_a`` runs at seeds 1, 2 and 3 on every build of its bench, except that
supervisor_w65537 runs only its watchdog and reset tests, at seed 1.

glint_in_port
-------------

``tb_glint_in_port``, a queue model of the buffer and a count of the
sender's credits. Builds at IN_CREDITS 1, 3, 4 and 16.

==============  ==============================================================
test            what it shows
==============  ==============================================================
overflow        input overflow exactly when the sender holds no credit, also
                in the cycle of an ``in_credit_o`` pulse; the overflowing flit
                is never stored
credit_timing   ``in_credit_o`` high exactly in the cycle after each pop
write_pop       a write and a pop in one cycle: the head leaves, the new flit
                queues
full            fill to IN_CREDITS and drain by different amounts, so that the
                indices wrap at IN_CREDITS from every start position
reset_buffered  reset with flits buffered and a credit pulse owed: buffer
                empty, pulse gone, IN_CREDITS credits back, stale flits never
                shown
random          random traffic in phases of different send, pop and violation
                rates, with resets at random cycles; occupancy invariant
==============  ==============================================================

glint_out_port
--------------

``tb_glint_out_port``, a counter model of the credits in hand. Builds at
OUT_CREDITS 1, 2, 4 and 16.

==================  ==========================================================
test                what it shows
==================  ==========================================================
push_valid          ``out_valid_o`` and ``out_data_o`` one cycle after each
                    push, ``out_data_o`` held between flits
halt                ``halt_i`` blocks the output flops and spends no credit
credit_overflow     credit overflow exactly with OUT_CREDITS in hand, also
                    when a push spends a credit in the same cycle; none one
                    below
credits_exhausted   pushing every credit drops ``credit_avail_o`` in the next
                    cycle; a credit in cycle t raises it in t+1, not in t
credit_saturation   after a credit overflow the count stays at OUT_CREDITS;
                    exactly OUT_CREDITS pushes then empty it
reset_mid           reset with a flit on the output and credits spent
random              random traffic in phases of different push, credit, halt
                    and violation rates, with resets at random cycles
==================  ==========================================================

glint_supervisor
----------------

``tb_glint_supervisor``, trip sources and flits driven by the bench. Builds
at WDOG_CYCLES 16, 37, 4096 and 65537.

================  ============================================================
test              what it shows
================  ============================================================
cause_each        each cause alone: ``halt_o`` in the trip cycle,
                  ``fail_safe_o`` and the cause from the next
priority          every combination of causes in one cycle, recorded in the
                  specification's priority; the watchdog joins at cycle
                  WDOG_CYCLES
first_wins        a later cause, of any priority, changes nothing visible
sticky            ``fail_safe_o`` and ``halt_o`` stay high until reset; a new
                  trip after reset records its own cause
wdog_reset        no flit: trip cycle WDOG_CYCLES, also when a reset restarts
                  the count part way
wdog_flit         after a flit in cycle f the trip cycle is
                  f + WDOG_CYCLES + 1; a chain of flits each in the last
                  permitted cycle holds it off
wdog_last_cycle   a flit in cycle WDOG_CYCLES - 1 prevents the trip; the next
                  trip comes WDOG_CYCLES + 1 cycles after that flit
wdog_late_flit    a flit in the trip cycle itself does not prevent the trip
reset_trip        ``rst_ni`` inside a trip cycle records nothing; reset in the
                  fail-safe state clears it
random            random flit gaps and causes in phases, fail-safe held for a
                  random time, resets at random cycles
================  ============================================================

glint_datapath
--------------

``tb_glint_datapath`` with its own decoder of the table
(``tb_glint_ref_decode_pkg``) and an independent model. ``+TEST=all`` runs
every test.

==================  ==========================================================
test                what it shows
==================  ==========================================================
reset_values        ACC = 00h, C = 0, Z = 1, R0-R6 = 00h
instr_each          every instruction's effect on ACC, C, Z and R0-R6, R7
                    source from ``pop_data_i``
addc_ff_01_carry    FFh + 01h + C = 1 gives 01h, C = 1, Z = 0; FFh + 00h + 1
                    gives 00h
no_retire           no write without ``retire_i``
branch_target_all   branch target for all 256 x 256 base and rel values
random              random instructions and operands against the model;
                    Z == (ACC == 0) at every cycle
==================  ==========================================================

glint_fetch_ctrl
----------------

``tb_glint_fetch_ctrl``: a code-store array, flop-driven Z, stall and trip
inputs, a supervisor-style halt, and a cycle model of the specification's
pipeline compared with the unit every cycle. ``+TEST=all`` runs every test.

===================  =========================================================
test                 what it shows
===================  =========================================================
reset_first_fetch    ``psen_n_o`` high in cycle 0, fetch of 00h in cycle 1,
                     first retire in cycle 2
one_byte_b2b         one retire per clock
two_byte             two-byte instructions at every odd address up to FFh,
                     the last taking its operand from 00h
branches             taken SJMP, taken JZ and not-taken JZ resolved in the
                     opcode phase; wrong-path bytes are illegal and never
                     fetched
rel_wrap_negative    backward rel past 00h (SJMP and JZ), forward past FFh
stall                pop and push stalls freeze fetch and resume in the first
                     cycle the flag is up; two-byte instructions never stall
illegal_each         each of the 201 illegal opcodes trips in its opcode phase
                     and never retires; the same value as an operand does not
halt                 a trip from another cause in cycle t: no retire and no
                     fetch from t on, ``psen_n_o`` high from t + 1
halt_release         ``halt_i`` high for one or more cycles at each kind of
                     point (idle, one-byte, opcode phase of a two-byte
                     instruction and of a branch, operand phase, stall, the
                     unit's own illegal opcode), then low: halted until
                     reset, no retire, pop or push, ``psen_n_o`` high,
                     ``address_o`` held; after reset the first fetch from 00h
reset_mid_stall      reset while a pop or a push is stalled; the first fetch
                     then runs as after any reset
random               random closed programs, stall inputs and Z, occasional
                     illegal opcodes, trips and resets in operation
===================  =========================================================

Library self-test
-----------------

``tb_glint_tb_lib`` tests the shared library without the core: the emitter's
encodings and labels, the reference model on programs worked by hand from
the specification (``model``, including all 201 illegal opcodes), the
generator's guarantees over many seeds (``generator``), the code store
(``code_store``) and both channel BFMs back to back through a
credit-honoring loop (``channels``: credit timing, gaps, delays,
withholding, extra credit, violation, reset mid-stream) and a replay check
that the same ``+SEED`` gives the same flit and credit cycles whatever
Verilator's own seed (part of ``channels``). Each BFM and the code store draw from
their own ``glint_rng`` stream, seeded by ``set_seed()``. The lists run
``+TEST=all``, which runs ``emitter``, ``model``, ``generator``,
``code_store`` and ``channels``, at IN_CREDITS 4 with OUT_CREDITS 4, and at
IN_CREDITS 3 with OUT_CREDITS 1.

Top-level tests
===============

Run on ``tb_glint_solver`` selected by ``+TEST=<name>``, with the default
parameters (build top_default), with a non-power-of-two build (top_in3_out2:
IN_CREDITS = 3, OUT_CREDITS = 2) and with a small watchdog (top_wdog64:
WDOG_CYCLES = 64). top_default runs every test; top_in3_out2 every test but
watchdog; top_wdog64 runs watchdog, stall_pop_resume and stall_push_resume.
Random tests run on several seeds.

=======================  ======================================================
test                     what it shows
=======================  ======================================================
instr_each               every instruction of the table, with every register
                         R0-R7 where it takes one, against the model
instr_timing             from the retire strobes: one-byte 1 clock, two-byte 2
                         clocks, taken SJMP, taken JZ and not-taken JZ 2
                         clocks each; ``address_o`` and ``psen_n_o`` from
                         reset release on, and in each opcode and operand
                         phase
perf_scan                48 one-byte, 8 two-byte and 4 taken branches: each
                         pass, less its channel waits, takes 72 cycles (design
                         point) and at most 76 (requirement); prints the
                         figure
route_scan               a route-locking scan (pop track and point bytes, ANL,
                         ORL, XRL, push aspects, SJMP back), hundreds of scans
                         with random input, sender gaps (short and long
                         phases every 50 scans) and credit holds up to 150
                         cycles on fixed seeds; requires pop stalls on a
                         sender gap, withheld credits, push stalls and
                         credits running out before the drain
stall_pop_resume         a pop stalled on an empty buffer executes in cycle
                         k+1 after the flit of cycle k; ``in_credit_o`` in k+2
stall_push_resume        a push stalled on no credit executes in the cycle
                         after the credit pulse
random_prog              24 random legal programs per seed with bounded
                         forward and backward branches, a fixed number of
                         retirements, against the model; every third with a
                         slow sender; requires pops, pop stalls, pushes, push
                         stalls and both JZ outcomes
reset_in_operation       random program with ``rst_ni`` asserted at random
                         cycles, 60 segments; after each reset the model
                         restarts and both channel partners reset; requires
                         resets landing with X stalled, with an input flit in
                         flight and with an output flit or credit owed
addc_ff_01_carry         corner: ADDC with FFh + 01h + C = 1 gives 01h, C = 1,
                         Z = 0 (immediate, register and R7 forms)
rel_wrap_negative        corner: a negative rel near 00h wraps the target past
                         00h to the top of the store; sequential fetch wraps
                         from FFh to 00h
pop_stall_credit_return  corner: a pop stalls in the same cycle as an
                         ``in_credit_o`` pulse, and in the same cycle as an
                         ``out_credit_i`` pulse; it still resumes in the cycle
                         after its flit
reset_mid_stall          corner: ``rst_ni`` asserted while a pop or a push is
                         stalled and flits are in flight on both channels; a
                         flit presented during reset is not received
illegal_opcode           each of the 201 illegal opcodes: trip, no retire,
                         ``fail_safe_o`` the next cycle, ``psen_n_o`` high, no
                         output flit afterwards; the same byte as an operand
                         does not trip; 24 seeded random programs replayed
                         with one executed opcode made illegal trip at the
                         model's predicted place
in_overflow              the sender sends without a credit: trip in that
                         cycle, also when it falls in an ``in_credit_o`` cycle
out_credit_overflow      the receiver returns one credit too many: trip; one
                         extra credit while a flit's credit is owed is legal;
                         an extra credit in the cycle of a push with every
                         credit in hand trips and the push does not happen
out_credit_flit_cycle    corner: credit pulses in the cycle of a sent flit
                         (``out_valid_o`` high), where the push has spent a
                         credit: an extra credit there is counted, not an
                         overflow, and the held-back credit of that flit
                         then trips in its own cycle; a second extra credit
                         in the cycle right after the flit trips there, and
                         the flit still reaches the receiver
first_trip_wins          each cause first, then every later cause that can be
                         provoked from outside (a flit with no credit, an
                         excess credit, both in one cycle, a wait past
                         WDOG_CYCLES): trip cause, ``fail_safe_o``,
                         ``psen_n_o``, ``out_valid_o``, ``in_credit_o`` and
                         retire unchanged; an input overflow and a credit
                         overflow in one cycle record the input overflow
watchdog                 trip cycle exact from reset and from a flit; a flit
                         in the last permitted cycle prevents the trip, one a
                         cycle later does not
=======================  ======================================================

Corner cases of the requirements
--------------------------------

Each corner of the requirements is a named test, at the top and, where the
unit can show it, in a unit bench.

================================================  =======================  =============================
corner                                            top-level test           unit test
================================================  =======================  =============================
ADDC with FFh plus 01h plus a set carry           addc_ff_01_carry         datapath: addc_ff_01_carry
a negative rel that wraps the PC past 00h         rel_wrap_negative        fetch_ctrl: rel_wrap_negative
a pop stall in the same cycle as a credit return  pop_stall_credit_return  none: the stall and both
                                                                           channels meet only at the top
reset asserted mid-stall with flits in flight     reset_mid_stall          fetch_ctrl: reset_mid_stall;
                                                                           in_port: reset_buffered;
                                                                           out_port: reset_mid
================================================  =======================  =============================

Gate-level test
===============

``tests/gate/tb_glint_solver_gate.sv`` runs a route-locking scan on glint_solver
at the default parameters: six pops (through MOV, ANL, ORL, XRL and ADDC
A,R7) and three pushes per scan, every instruction of the table, JZ both
ways. 240 random input bytes (30 % 00h, 30 % FFh), random sender gaps (short,
and long every other 40 flits) and random credit holds (15 % of 40 to 150
cycles), on the seed. The reference model gives the 120 expected output
flits. The bench checks that the flits arrive in order with the model's
values and no extra one; that every output is known from reset release on and
at its reset value in cycle 0; that ``fail_safe_o`` stays low; that no fetch
leaves the 256-byte store; that no flit leaves without a credit; that every
stall, seen on the ports, ends in the cycle after its flit or credit, and both
kinds occur; that the input buffer fills; and that the sender holds its
IN_CREDITS credits again at the end. It has no internal names, so it runs on a
netlist.

- ``make test`` runs it on the RTL (build gate_rtl, test route_scan, seeds 1
  to 3), where ``glint_gate_vectors`` runs the model.
- ``make gate`` runs the same build on the RTL once per seed, which writes
  that seed's vectors to ``build/gate/<block>/``, then Icarus (the kit's cell
  models, ``-DFUNCTIONAL -DUNIT_DELAY=#1``, from X) on the netlist of
  ``make pnr`` (``6_final.v``, or ``GATE_NETLIST=.../1_2_yosys.v``); there
  ``tests/gate/icarus/glint_gate_vectors.sv`` reads the file, since Icarus
  cannot compile the class-based model. It fails if ``PDK_ROOT`` is not set
  or the netlist or a vector file is missing. It is not part of ``make test``.

Cover points
============

``make test`` builds every build of ``tests/cases/*.list`` once, with
``--coverage-line --coverage-expr --coverage-user``, and ``make coverage``
(which runs ``make test`` first unless it ran in the same invocation) reads
that regression's data: ``tests/coverage/check_coverage.py`` merges the data
of every run. Per RTL file and per block (``rtl/<top>.f``)
it counts lines (every block of statements, each decision arm included) and
branches (every if/else, case and ``?:`` arm and every expression-coverage
term, the only point a continuous assign gets); each block needs 90 % of both,
and every name in a "Cover points" table of ``doc/*.rst`` must be hit.
Benches, assertions and toggle coverage are not counted. Each exclusion in
``tests/coverage/exclusions_glint_solver.txt`` carries its reason: the unreachable
``default`` arm of the carry update, and files in which Verilator places no
point (the wiring-only top, and the packages). The simulator places no point
in the package function ``glint_pkg::decode_opcode``; its arms are counted as
the bins ``cg_decode.cp_opcode.*`` below, a covergroup on the decoder's input
bound into glint_fetch_ctrl (``tests/common/glint_decode_coverage.sv``) whose
bins follow the specification's opcode map.

The cover properties and bins below are declared in the benches.

Separately, the retire monitor counts each event by the same name, and some
tests require their events from those counts: instr_each (the three branch
outcomes), route_scan, random_prog and reset_in_operation (the events named
in their rows below),
addc_ff_01_carry, rel_wrap_negative, pop_stall_credit_return (both credit
events, and ``pop_stall_both_credits``), in_overflow (buffer full) and watchdog
(last permitted cycle, watchdog trip).

===============================  =============================================
cover property                   event
===============================  =============================================
cp_addc_ff_01_carry              ADDC retires with ACC = FFh, source 01h, C = 1
cp_rel_wrap_negative             taken branch with negative rel and target
                                 above its PC
cp_pop_stall_in_credit           pop stalled while ``in_credit_o`` is high
cp_pop_stall_out_credit          pop stalled while ``out_credit_i`` is high
cp_pop_stall_both_credits        pop stalled while ``in_credit_o`` and
                                 ``out_credit_i`` are both high
cp_pop_stall                     pop stalled on an empty input buffer
cp_reset_mid_stall               ``rst_ni`` falls while X is stalled and a
                                 flit is buffered or on the channel
cp_push_stall                    MOV R7,A stalled on no credit
cp_simultaneous_write_pop        input buffer written and popped in one cycle
cp_buffer_full                   input buffer occupancy reaches IN_CREDITS
cp_credits_exhausted             no output credit in hand
cp_taken_sjmp                    SJMP retires
cp_taken_jz                      JZ retires taken
cp_not_taken_jz                  JZ retires not taken
cp_trip_illegal_opcode           trip on an illegal opcode
cp_trip_in_overflow              trip on an input overflow
cp_trip_out_credit_overflow      trip on a credit overflow
cp_trip_watchdog                 watchdog trip
cp_wdog_last_cycle               flit in the last permitted watchdog cycle
cg_decode.cp_opcode.mov_a_imm    decoded: MOV A,#D (74h)
cg_decode.cp_opcode.addc_a_imm   decoded: ADDC A,#D (34h)
cg_decode.cp_opcode.swap_a       decoded: SWAP A (C4h)
cg_decode.cp_opcode.clr_c        decoded: CLR C (C3h)
cg_decode.cp_opcode.setb_c       decoded: SETB C (D3h)
cg_decode.cp_opcode.sjmp         decoded: SJMP rel (80h)
cg_decode.cp_opcode.jz           decoded: JZ rel (60h)
cg_decode.cp_opcode.mov_rn_a     decoded: MOV Rn,A, n = 0 to 6 (F8h-FEh)
cg_decode.cp_opcode.mov_r7_a     decoded: MOV R7,A (FFh)
cg_decode.cp_opcode.mov_a_rn     decoded: MOV A,Rn, n = 0 to 6 (E8h-EEh)
cg_decode.cp_opcode.mov_a_r7     decoded: MOV A,R7 (EFh)
cg_decode.cp_opcode.addc_a_rn    decoded: ADDC A,Rn, n = 0 to 6 (38h-3Eh)
cg_decode.cp_opcode.addc_a_r7    decoded: ADDC A,R7 (3Fh)
cg_decode.cp_opcode.orl_a_rn     decoded: ORL A,Rn, n = 0 to 6 (48h-4Eh)
cg_decode.cp_opcode.orl_a_r7     decoded: ORL A,R7 (4Fh)
cg_decode.cp_opcode.anl_a_rn     decoded: ANL A,Rn, n = 0 to 6 (58h-5Eh)
cg_decode.cp_opcode.anl_a_r7     decoded: ANL A,R7 (5Fh)
cg_decode.cp_opcode.xrl_a_rn     decoded: XRL A,Rn, n = 0 to 6 (68h-6Eh)
cg_decode.cp_opcode.xrl_a_r7     decoded: XRL A,R7 (6Fh)
cg_decode.cp_opcode.illegal      decoded: any other opcode
===============================  =============================================

All are declared in ``tests/top/glint_retire_monitor.sv`` except
cp_reset_mid_stall, which is declared in ``tests/top/tb_glint_solver.sv``
(the reset task counts the event just before it drives ``rst_ni`` low).

Formal
======

``make formal`` runs SymbiYosys on ``tests/formal/glint_solver.sby``, one task per
property group and parameter set, on the whole glint_solver with the checker
``glint_solver_checker`` bound in. ``code_i``, ``in_valid_i``, ``in_data_i``,
``out_credit_i`` and, after cycle 0, ``rst_ni`` are free; the only assumption is
the first reset. Every proof is unbounded (k-induction with yices; PDR for the
input flit order): output credits, input credit conservation and flit order,
the fail-safe state and trip priority, the stall freeze, the illegal opcode
trip, the watchdog trip cycle and the branch target, at the default and at
IN_CREDITS = 3, OUT_CREDITS = 2, and the watchdog at WDOG_CYCLES = 16, 4096 and
16,777,216. Two cover tasks reach every antecedent. Each property is also
concurrent SVA in the same checker, bound into the three top builds (their
file list ``tests/formal/tb.f``), so it runs on every top-level test;
``tests/cases/formal_sva.list`` runs the sample of 29 tests it was first run
on. Not proved: the illegal-opcode and branch groups at
IN_CREDITS = 3, OUT_CREDITS = 2 (they do not depend on the credit counts), and
the RTL's own assertions, which sby does not read (they are under ``ifndef
SYNTHESIS``).

=====  ==============================================  =====================  ======
group  proves                                          parameters             engine
=====  ==============================================  =====================  ======
p1     no flit without a credit in hand (a credit      default, 3/2           k-ind.
       pulsed in t usable from t + 1); credits in
       hand at most OUT_CREDITS; an excess credit
       trips
p2     occupancy + sender's credits + pending pulse    default, 3/2           PDR
       = IN_CREDITS; one credit pulse per pop, the
       next cycle; an honored flit is kept unchanged
       and leaves in order
p3     in fail-safe no flit, no credit, no fetch, no   default, 3/2           k-ind.
       retire, address held; ``fail_safe_o`` rises
       the cycle after the first cause and holds;
       the recorded cause follows the priority and
       holds
p4     the stall formula; a stall changes no           default, 3/2           k-ind.
       architectural or pipeline state, moves no
       flit or credit; no pop on an empty buffer
p5     an illegal opcode never retires and trips in    default                k-ind.
       its execute cycle
p6     the watchdog trips in the cycle of the          WDOG_CYCLES 16, 4096,  k-ind.
       Watchdog table, neither earlier nor later       16,777,216
p7     a taken branch loads (opcode address + 2 +      default                k-ind.
       rel) mod 256; a not-taken JZ + 2; Z = (ACC
       = 0)
=====  ==============================================  =====================  ======

Mutants
=======

``make mutants`` runs the 30 one-line RTL faults of ``tests/mutants/mutants.tsv``
(15 control, 15 data), drawn once with ``shuf`` from a fixed random source
(``tests/mutants/mutants.sh draw tests/mutants/mutants.tsv`` repeats the draw) among the logic lines of
the six units; the top is wiring only and is not drawn from. Each fault is
planted in its own copy under ``build/mutants/mutants/<id>/``, never in ``rtl/``, and
the test of ``tests/cases/*.list`` named in its row runs there; it must fail by
a check or a bench watchdog, and the unmutated copy must pass the same tests.
A build error, a wall-clock time-out, a survivor neither proved equivalent by
eqy nor waived (at most two, with reasons) or fewer than 30 rows fails the
target. Three rows are caught first by a design assertion: m11 (the reset
value of the fetch address, which no port shows since the first fetch
overwrites it) only by ``a_reset_values``; m16 and m21 also by the bench's
own checks when assertions are off. m04 (a credit overflow ignored in the
cycle of a sent flit) is caught only by the supervisor bench's ``random``
test: at the top the two never meet, since a flit on ``out_valid_o`` means
its push spent a credit, so K is below OUT_CREDITS in that cycle and no
pulse there can overflow. ``out_credit_flit_cycle`` runs that cycle at
the top and passes with m04 planted.
