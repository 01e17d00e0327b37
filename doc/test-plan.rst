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
watchdog (a kill after a fixed number of clock cycles fails the test), runs
from random initial state (``--x-initial unique``, ``+verilator+rand+reset+2``
with the run's seed), prints its seed and its measured figures, and ends with
``TEST PASSED`` or ``TEST FAILED``.

Environment
===========

``tests/common/`` holds what the top-level tests share.

==========================  ================================================
piece                       what it does
==========================  ================================================
``glint_tb_pkg``            classes ``glint_program`` (program emitter),
                            ``glint_ref_model`` (instruction-set model) and
                            ``glint_prog_gen`` (random legal programs)
code-store model            asynchronous 256-byte array read at
                            ``address_o`` while ``psen_n_o`` is low; drives a
                            changing garbage byte while it is high; flags
                            ``address_o[14:8] != 0``
sender BFM                  holds IN_CREDITS credits, spends one per flit
                            from the cycle after each credit pulse, random
                            gaps on the run's seed; a mode that sends one
                            flit without a credit
receiver BFM                takes every flit, returns its credit after a
                            random delay (withholding credits at random);
                            a mode that returns one credit too many
retire monitor              bound into glint_solver on the observation nets
                            of the specification; steps the model on every
                            retire and compares PC, ACC, C and Z
output scoreboard           compares every output flit, in order, with the
                            model's pushes; at the end checks that every
                            expected flit came
protocol checks             SVA from the testbench side: no output flit
                            without a credit in hand, no ``out_valid_o``
                            while ``fail_safe_o``, no credit pulse beyond the
                            sender's count, ``fail_safe_o`` never falls
                            without reset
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

Unit tests
==========

Each unit has its own bench in ``tests/unit/<unit>/`` and its own
expectation, written from the specification's unit interface.

==============  ==============================================================
unit            checks
==============  ==============================================================
in_port         random write / pop traffic against a queue model at depths 1,
                3 and 4; occupancy invariant; ``in_credit_o`` exactly one
                cycle after each pop; overflow exactly when the sender holds
                no credit; the overflowing flit is not stored; reset with
                flits buffered
out_port        random push / credit traffic against a counter model at
                OUT_CREDITS 1, 2 and 4; ``out_valid_o`` one cycle after a
                push with the pushed data; ``halt_i`` blocks loading;
                overflow exactly at OUT_CREDITS in hand; ``credit_avail_o``
supervisor      each cause alone; causes in the same cycle (priority of the
                specification); later causes do not change the recorded one;
                ``fail_safe_o`` sticky until reset; ``halt_o`` in the trip
                cycle; watchdog trip cycle exact from reset and from a flit,
                a flit in the last permitted cycle, small WDOG_CYCLES
datapath        every instruction's effect on ACC, C, Z and R0-R6 against an
                independent model, random operands, R7 source from
                ``pop_data_i``; no write without ``retire_i``; branch target
                for all 256 x 256 base and rel values; reset values
fetch_ctrl      a code-store array and random stall inputs; address sequence,
                phase, retire strobes and retire PC against a cycle model of
                the specification's pipeline; stall freeze; taken and
                not-taken branches resolved in the opcode phase; every one of
                the 201 illegal opcodes trips and is never retired; an
                operand byte equal to an illegal opcode does not trip;
                ``halt_i`` stops fetch and raises ``psen_n_o``
==============  ==============================================================

Top-level tests
===============

Run on ``tb_glint_solver`` selected by ``+TEST=<name>``, with the default
parameters and with a non-power-of-two build (IN_CREDITS = 3,
OUT_CREDITS = 2).

======================  =======================================================
test                    what it shows
======================  =======================================================
instr_each              every instruction of the table, with every register
                        R0-R7 where it takes one, against the model
instr_timing            one-byte 1 clock, two-byte 2 clocks, taken SJMP, taken
                        JZ and not-taken JZ 2 clocks each, from the retire
                        strobes
perf_scan               48 one-byte, 8 two-byte and 4 taken branches with no
                        channel waits: requires at most 76 cycles per scan
                        and reports the figure against the design point 72
route_scan              a route-locking scan (pop track and point bytes,
                        ANL / ORL / XRL, push aspects, SJMP back), hundreds of
                        scans with random input, sender gaps and credit
                        withholding on fixed seeds
stall_pop_resume        a pop stalled on an empty buffer executes in cycle
                        k+1 after the flit of cycle k
stall_push_resume       a push stalled on no credit executes in the cycle
                        after the credit pulse
random_prog             random legal programs with bounded forward and
                        backward branches, a fixed number of retirements,
                        against the model
reset_in_operation      random program with ``rst_ni`` asserted at random
                        cycles; after each reset the model restarts and both
                        channel partners reset
addc_ff_01_carry        corner: ADDC with FFh + 01h + C = 1 gives 01h, C = 1,
                        Z = 0 (immediate and register forms)
rel_wrap_negative       corner: a negative rel near 00h wraps the target past
                        00h to the top of the store
pop_stall_credit_return corner: a pop stalls in the same cycle as an
                        ``in_credit_o`` pulse, and in the same cycle as an
                        ``out_credit_i`` pulse
reset_mid_stall         corner: ``rst_ni`` asserted while a pop or push is
                        stalled and flits are in flight on both channels
illegal_opcode          each of the 201 illegal opcodes: trip, no retire,
                        ``fail_safe_o`` the next cycle, ``psen_n_o`` high, no
                        output flit afterwards
in_overflow             sender sends without a credit: trip in that cycle
out_credit_overflow     receiver returns one credit too many: trip
watchdog                no flit: trip cycle WDOG_CYCLES; a flit in the last
                        permitted cycle prevents it
======================  =======================================================

Cover points
============

Each is a named ``cover property`` in the top-level bench; the coverage run
reads them from the coverage data file.

=============================  ================================================
cover point                    event
=============================  ================================================
cp_addc_ff_01_carry            ADDC retires with ACC = FFh, source 01h, C = 1
cp_rel_wrap_negative           taken branch with negative rel and target > PC
cp_pop_stall_in_credit         pop stalled while ``in_credit_o`` is high
cp_pop_stall_out_credit        pop stalled while ``out_credit_i`` is high
cp_reset_mid_stall             ``rst_ni`` falls while X is stalled and a flit
                               is buffered or on the channel
cp_push_stall                  MOV R7,A stalled on no credit
cp_simultaneous_write_pop      input buffer written and popped in one cycle
cp_buffer_full                 input buffer occupancy reaches IN_CREDITS
cp_credits_exhausted           no output credit in hand
cp_taken_sjmp, cp_taken_jz,    each branch outcome
cp_not_taken_jz
cp_trip_<cause>                each of the four trip causes
cp_wdog_last_cycle             flit in the last permitted watchdog cycle
=============================  ================================================

Regression lists
================

``tests/cases/*.list`` name the builds and the runs; ``make test`` reads them
all. Lines:

::

  build <build> <top module> <source list .f> [-G<PARAM>=<value> ...]
  run   <build> <test> <seed> [+plusarg ...]
  known <build> <test> <seed> [+plusarg ...] -- <reason>

A ``known`` line is a test that fails today: it runs, its result is printed,
and it does not fail ``make test``. It is also listed in the README's known
issues. A ``run`` line passes only with exit status 0, a ``TEST PASSED``
line and no error line.
