==================================
glint_signature_checker: test plan
==================================

.. contents::
   :local:
   :depth: 1

Tests of the boot-time program-store signature checker, written from its
specification, *glint_signature_checker: boot-time program-store signature
checker*; "the specification" below is that document.

Approach
========

As in the solver's test plan, section "Approach": module-based SystemVerilog
on Verilator (``--binary --timing --assert``), self-checking tests, expected
values from the bench's own models or from an expectation written in the test
from the specification, never from the design. Every test has a cycle
watchdog, runs from random initial state (``--x-initial unique``,
``+verilator+rand+reset+2``), prints its seed and its measured figures and
ends with ``TEST PASSED`` or ``TEST FAILED``; ``+TEST=<name>`` and
``+SEED=<n>`` select the test and the seed.

Two independent expectations stand behind every verdict:

- **the bench's CRC-32**, a bit-serial implementation of the catalogue's
  definition (reflected polynomial EDB88320h, initial value and final XOR
  FFFFFFFFh), which shares nothing with the engine's unrolled step. It is
  checked at the start of every run against the catalogue's check value
  CBF43926h for "123456789" and against 18 vectors computed once with
  python3's ``zlib.crc32`` and typed in (empty input, single bytes, zeros,
  FFh and a ramp at 1, 77, 255 and 256 bytes) and the route-scan image's
  CRC-32 (also from ``zlib.crc32``); a disagreement fails the run;
- **the cycle model** of the checker, written from the specification's
  sequence tables, cycle diagrams, reset table and code-bus table, which
  predicts every port and observation net in every cycle, including a CRC
  register bit stuck as the specification's fault injection describes.

The expected signature of a store is the bench's CRC-32 of its first
STORE_BYTES bytes; the outcome and its cycle are written in each test from
the specification (pass and release in cycle 11 + N, a known-answer failure
in cycle 10, a mismatch in cycle 11 + N, N being STORE_BYTES).

Environment
===========

``tests/glint_signature_checker/`` holds the block's benches, each folder
with its ``tb.f``, which starts with ``-f rtl/glint_signature_checker.f``
(the system bench's with ``-f rtl/glint_solver.f`` before it); the solver's
shared pieces in ``tests/common/`` serve both benches.

===================================  ============================================================
piece                                what it does
===================================  ============================================================
``glint_signature_bench_pkg``        the bench's CRC-32 (``crc_step``, ``crc_of_image``), its
(``common/``)                        known vectors and ``self_test``; the store images (constant
                                     fills, ramp, the route scan of the solver's test plan,
                                     section "Top-level tests", route_scan); the specification's
                                     encodings and figures typed in (states, verdicts, causes,
                                     release overhead 11, first read cycle 10); class
                                     ``glint_signature_model``, the cycle model: ``view()`` gives
                                     the cycle's outputs, ``advance()`` takes the clock edge,
                                     ``stick()`` holds a register bit at a level for every reader
code-store model (``tests/common``)  the solver's asynchronous 256-byte store on the checker's
                                     store side: the loaded byte while ``psen_n`` is low, a fresh
                                     random byte while it is high, and an error on a read above
                                     its 256 bytes
``tb_glint_signature_checker``       the unit bench: the checker with the store and a solver
(``unit/``)                          stand-in that drives a new random ``solver_address_i`` and
                                     ``solver_psen_n_i`` every cycle (bad input: a solver that
                                     fetches while it should be in reset); compares every port
                                     and observation net with the model every cycle, checks the
                                     reset values at once when ``rst_ni`` falls and in every
                                     cycle of reset, and the port-level assertions below; forces
                                     a bit of ``u_crc32.crc_q`` as the specification's fault
                                     injection
``tb_glint_signature_system``        the system bench: a real glint_solver (IN_CREDITS 4,
(``system/``)                        OUT_CREDITS 4, WDOG_CYCLES 4096) whose ``rst_ni``,
                                     ``address_o``, ``psen_n_o`` and ``code_i`` go through the
                                     checker to the code-store model; the solver's sender and
                                     receiver BFMs (reset with the solver, random gaps and
                                     withheld credits); the instruction-set model of
                                     ``glint_tb_pkg`` stepped on every retire strobe (the
                                     solver's specification, "Observation points") and given
                                     every input flit, predicting every retire address and every
                                     output flit
===================================  ============================================================

The port-level checks of both benches, apart from the model (concurrent
assertions): ``solver_rst_no`` high only with ``pass_o``, never with
``fail_safe_o``, never while ``rst_ni`` is low; before a pass the store sees
``psen_n`` low only in cycles 10 to 9 + N, at address c - 10; after a pass
the store's address and ``psen_n`` are the solver's; ``solver_rst_no`` rises
only in cycle 11 + N; the status outputs do not change after ``done_o``. The
system bench adds: the solver's ``psen_n_o`` never low before a pass, and
while its reset is low no credit, flit, fail-safe or fetch.

Full speed (system bench): the solver's retire strobes keep the solver's own
timing through the mux. The cycles from one retire to the next must be the
retiring instruction's bytes (1 or 2; a taken branch also 2, the solver's
specification, section "Pipeline") plus the stall cycles between them, the
first retire counted from the solver's cycle 1; any wait state the checker
added would show as a longer gap.

The release cycle is measured twice: by the cycle model (every cycle's
``solver_rst_no``) and by a separate process that counts the rising edges of
``clk_i`` from the rise of ``rst_ni`` to the rise of ``solver_rst_no``.

Regression lists
================

In the format of the solver's test plan, section "Regression lists".

==========================  =======================  ==============================================
list                        build                    parameters
==========================  =======================  ==============================================
``signature_unit``          sig_default              STORE_BYTES 256 (the default)
``signature_unit``          sig_1                    1: the smallest store, one read cycle
``signature_unit``          sig_77                   77: the odd size of ``make elab``
``signature_unit``          sig_255                  255: the largest odd size, the read address
                                                     never reaching FFh
``signature_system``        sigsys_default           STORE_BYTES 256; solver IN_CREDITS 4,
                                                     OUT_CREDITS 4, WDOG_CYCLES 4096
``signature_system``        sigsys_77                STORE_BYTES 77 (the 48-byte route scan fits;
                                                     random bytes above 77); the same solver
``formal_sva_signature``    formal_sva_sig_default,  the proofs' SVA twins bound into the unit
                            formal_sva_sig_1,        bench at STORE_BYTES 256, 1 and 77 (see
                            formal_sva_sig_77        Formal proofs)
``gate_signature``          gate_signature_rtl       the gate-level bench on the RTL, STORE_BYTES
                                                     256 (see Gate-level test)
==========================  =======================  ==============================================

Runs: every unit test at seeds 1, 2 and 3 on sig_default, sig_1 and sig_77
(corrupt_one_bit and random at 1 to 6), at seeds 1 and 2 on sig_255;
garbage_above on the three builds below 256 only. Every system test at seeds
1, 2 and 3 on both system builds.

``make elab`` (the designer's ``lint/glint_signature_checker.elab``) reads
the block at STORE_BYTES 256, 1 and 77 and checks that 0 and 257 are refused
with the range message.

Unit tests
==========

``tb_glint_signature_checker``, every test against the model in every cycle.
"Base stores" are, in turn: all zero, all FFh, the route scan (its bytes
above 48 the emitter's A5h), a ramp (byte a = a) and random bytes.

=======================  ===================================================================
test                     what it shows
=======================  ===================================================================
crc_model                the bench's CRC-32 against the catalogue's check value, the
                         typed-in zlib vectors and the route scan's typed-in CRC-32 (printed);
                         then the ramp store passes
known_stores             each base store with its CRC-32 as the strap passes: ``done_o``,
                         ``pass_o`` and ``solver_rst_no`` from cycle 11 + N, the release after
                         11 + N clocks, ``signature_o`` the store's CRC-32, which for zeros,
                         FFh and the ramp at 1, 77, 255 and 256 bytes and the route scan at
                         256 also equals the typed-in zlib figure
corrupt_one_bit          one bit of one byte flipped at a random address below N (every bit
                         of the one byte at N = 1), 60 stores, the strap that of the clean
                         store: every one fails with cause MISMATCH in cycle 11 + N,
                         ``signature_o`` the corrupted store's CRC-32, the solver in reset
                         for the next 24 cycles and the store's bus never the solver's
wrong_expected           the route scan with its strap wrong in each of the 32 bits: each a
                         mismatch, ``signature_o`` the store's true CRC-32
garbage_above            N below 256: new random bytes at N .. FFh on every boot (the first
                         always changed), the signed bytes unchanged: every boot passes with
                         the same signature; no read at N or above (model, assertion)
kat_stuck                every register bit stuck at 0 and at 1 from the release (64 boots):
                         63 fail the known-answer test with cause KAT in cycle 10,
                         ``signature_o`` the stuck engine's result (the bench's own run of a
                         stuck register), the store never read; bit 29 at 0 passes the
                         known answer (the specification's blind spot) and then fails the
                         compare as a mismatch with the stuck engine's CRC-32; the count 63
                         is checked, and bit 3 at 1 gives the specification's example
                         7118EE6Eh (also computed with python3)
stuck_mid_read           a random bit stuck at a random level from a random cycle between the
                         second read and the compare: the verdict as the model predicts
                         (a mismatch in every run so far)
reset_mid_check          ``rst_ni`` falls at a random point inside a cycle of the known-answer
                         test, the known-answer check, the store read, the compare, after a
                         pass, after a known-answer failure and after a mismatch (6 rounds of
                         each), held 1 to 4 cycles: the reset values at once, the check
                         restarts from cycle 0 of the known-answer test, its outcome (pass,
                         or mismatch with a byte corrupted in the meantime) in the cycle the
                         specification gives from the new release
release_cycle            six boots with resets of 1 to 6 cycles: ``solver_rst_no`` rises
                         exactly 11 + N clocks after ``rst_ni`` (267 at the default, target
                         at most 272); prints each figure
hand_over                after a pass, 500 cycles of the stand-in's random bus: the store sees
                         every bit of the solver's address and ``psen_n``, the solver the
                         store's byte at its address, the status holds; after a mismatch 500
                         cycles in which no solver read reaches the store; a stand-in quiet
                         in reset passes as well
random                   40 boots: random base store, a corrupted byte in 40 %, a random
                         strap in 10 %, a stuck register bit in 20 %, a reset at a random
                         cycle in 30 %, all against the model
=======================  ===================================================================

System tests
============

``tb_glint_signature_system``. The route scan of the solver's test plan pops
track, point and request bytes, evaluates two routes with ANL, ORL and XRL
and pushes an aspect for each; the sender feeds 00h, FFh and random bytes.

========================  ==================================================================
test                      what it shows
========================  ==================================================================
sys_route_scan            the route scan with its CRC-32 as the strap: the pass and the
                          solver's reset in cycle 11 + N, 11 + N clocks after ``rst_ni``,
                          the first fetch at address 0 in cycle 12 + N (the solver's cycle
                          1); then 300 scans, 600 flits, every retire address and every flit
                          as the instruction-set model predicts, every retire at full speed
                          (the gap check above, some hundreds of stall cycles among them);
                          no fetch before the pass; prints the figures
sys_corrupt_store         one bit flipped in a random byte of the program (twice), anywhere
                          below N (once), and a wrong strap: each fails with MISMATCH in
                          cycle 11 + N, and for WDOG_CYCLES + 1000 cycles from reset the
                          solver's reset stays low, the store is never read, no credit or
                          flit moves; then a reset with the clean store passes and the scan
                          runs
sys_kat_fail              a CRC register bit stuck at 1 from the release: KAT in cycle 10,
                          the solver held as above; then a clean boot passes and the scan
                          runs
sys_reset_in_operation    twelve boots with resets in the check (every third) and in the
                          scan with a flit or a credit in flight: each release checks the
                          store again and the solver restarts with the model; counts both
                          kinds and fails if one never came
========================  ==================================================================

Cover points
============

Each name is the label of a ``cover property`` in one of the benches; the
unit bench's runs hit the ``cp_`` points, the system bench's the
``cp_scs_`` points.

===============================  =================================================================
cover point                      event
===============================  =================================================================
cp_pass                          ``pass_o`` rises
cp_kat_fail                      ``fail_safe_o`` rises with cause KAT
cp_mismatch                      ``fail_safe_o`` rises with cause MISMATCH
cp_first_read                    the store read at address 0 in cycle 10
cp_last_read                     the read of address N - 1, ``psen_n`` high the next cycle
cp_solver_read_after_pass        a solver read reaches the store after a pass
cp_corrupt_mismatch              a mismatch verdict on a store the bench corrupted
cp_garbage_above_pass            a pass verdict with garbage above the signed bytes
cp_stuck_kat_fail                a known-answer verdict with a register bit stuck
cp_stuck_blind_bit_mismatch      a mismatch verdict with bit 29 stuck at 0, which passed the
                                 known-answer test
cp_reset_in_kat                  ``rst_ni`` falls in ``SEQ_KAT``
cp_reset_in_kat_check            ``rst_ni`` falls in ``SEQ_KAT_CHECK``
cp_reset_in_read                 ``rst_ni`` falls in ``SEQ_READ``
cp_reset_in_compare              ``rst_ni`` falls in ``SEQ_COMPARE``
cp_reset_after_pass              ``rst_ni`` falls in ``SEQ_PASS``
cp_reset_after_fail              ``rst_ni`` falls in ``SEQ_FAIL``
cp_scs_first_fetch               the solver's first fetch (address 0) the cycle after the pass
                                 shows
cp_scs_flit_after_pass           an output flit of the solver after the pass
cp_scs_stall_then_retire         a solver retire right after a stall cycle
cp_scs_mismatch_held             the solver still in reset with cause MISMATCH at the end of the
                                 watch (WDOG_CYCLES + 1000 cycles)
cp_scs_kat_fail_held             the same with cause KAT
cp_scs_reset_in_check            ``rst_ni`` falls before ``done_o``
cp_scs_reset_in_scan             ``rst_ni`` falls while the solver runs and a flit or credit is
                                 on a channel
===============================  =================================================================

Coverage
========

``make coverage`` counts the block's lines and branches over both benches'
runs; ``tests/coverage/exclusions_glint_signature_checker.txt`` lists what is
excluded, each line with its reason (the package, in which Verilator places
no point). A bench's own runs are checked with ``check_coverage.py <folder>
--blocks glint_signature_checker --docs doc/signature-checker-test-plan.rst``
on a regression of the two lists built with line, expression and user
coverage.

Formal proofs
=============

``make formal`` runs ``tests/formal/glint_signature_checker.sby``: SymbiYosys
in prove mode, k-induction with yices (``smtbmc yices``, depth 4), on the whole
checker with ``tests/formal/glint_signature_checker_checker.sv`` bound in and
every input free after a reset in the first cycle (``rst_ni`` again in any
cycle, any ``expected_signature_i``, store byte and solver bus). The checker
keeps its own cycle model of the specification (the cycle since the latest
release, the outcome); its verdicts read the register as the design shows it,
``crc_value``. The sequence group ties the model to the observation nets; it
is proved in every task again, as the other groups' lemmas. Every proof task
runs at STORE_BYTES 256 (``_default``), 1 (``_small``) and 77 (``_odd``).

=====================  ================================================================  ===============
tasks                  what is proved                                                    engine
=====================  ================================================================  ===============
``seq_*``              state, known-answer index and byte, engine step, init and byte    smtbmc yices,
                       select, verdict and the checker's address and ``psen_n`` flops    k-induction
                       in every cycle from each release, as the Sequence tables give
                       them (a reset mid-check restarts the count); every output and
                       observation net at its reset value in any cycle with ``rst_ni``
                       low
``release_*``          ``solver_rst_no`` high exactly from the cycle after a pass        smtbmc yices,
                       verdict until reset, rising only in cycle 11 + N and only after   k-induction
                       ``VERDICT_PASS``; a pass only in the compare cycle, with the
                       register equal to ``expected_signature_i``, after a known-answer
                       check that found CBF43926h; ``solver_rst_no`` only with
                       ``pass_o`` and never with ``fail_safe_o``
``status_*``           ``done_o``, ``pass_o``, ``fail_safe_o``, ``cause_o`` and          smtbmc yices,
                       ``signature_o`` as the Status outputs table gives them for each   k-induction
                       outcome; ``pass_o`` and ``fail_safe_o`` never both, ``done_o``
                       their OR, ``cause_o`` never 11 and not NONE exactly with
                       ``fail_safe_o``; ``done_o`` rising in cycle 10 with KAT or in
                       cycle 11 + N otherwise; ``signature_o`` the register of the
                       verdict cycle; all of them and ``solver_rst_no`` unchanged once
                       ``done_o`` is high, until reset
``bus_*``              the store's address and ``psen_n`` the checker's (address c - 10  smtbmc yices,
                       in the read, ``psen_n`` low exactly in cycles 10 .. 9 + N) until  k-induction
                       the pass and the solver's after it; the select equal to
                       ``solver_rst_no`` and static once high; no store read before the
                       known-answer check passed; reads at 0 .. N - 1 in order, one per
                       clock, none at N or above; ``solver_code_o`` equal to
                       ``store_code_i`` in every cycle
``engine_*``           the register 00000000h in reset (from the second clock edge in    smtbmc yices,
                       reset) and in the first read cycle, and unchanged from the        k-induction
                       compare cycle on
``anyengine_*``        the sequence, release, status and bus groups with the register    smtbmc yices,
                       ``u_crc32.crc_q`` cut free (Yosys ``cutpoint``): they hold        k-induction
                       whatever the engine computes, a stuck or broken engine among
                       them
``cover_small``        N = 1: a pass, a mismatch and its cause, the release, the last    smtbmc yices,
                       read, a solver read after the pass, and a pass after a reset in   cover, depth 30
                       the store read
``cover_anyengine``    N = 1 with the register free: the same and a known-answer         smtbmc yices,
                       failure with its cause (the real engine always finds CBF43926h,   cover, depth 30
                       so only the free register reaches it)
=====================  ================================================================  ===============

The same properties run as concurrent SVA (``sva_*``, written with ``$past``,
``$rose``, ``|->`` and ``|=>``) bound into the unit bench at STORE_BYTES 256,
1 and 77 on every unit test, the stuck-bit tests included
(``tests/cases/formal_sva_signature.list``, builds ``formal_sva_sig_default``,
``formal_sva_sig_1`` and ``formal_sva_sig_77``).

Not proved: the CRC-32 arithmetic (the known-answer values K1 .. K9 and the
store's CRC-32), which the unit bench's cycle model checks in every cycle; a
twin of it would fail in the stuck-bit tests, which force the register. Also
not proved: the next state of the two encodings that are no state (6 and 7),
unreachable from reset; ``store_psen_n_o`` high at the hand-over edge, which
depends on the solver's own reset behaviour; the timing paths. The proofs
sample ``rst_ni`` once per cycle, so a reset that falls inside a cycle counts
from that cycle; the unit bench runs the falls inside a cycle.

Gate-level test
===============

``tb_glint_signature_checker_gate`` (``tests/gate/``), for ``make gate
BLOCK=glint_signature_checker``, at the default STORE_BYTES 256. Icarus
cannot run the bench's CRC-32 and cycle model (classes of
``glint_signature_bench_pkg``), so the bench takes its stimulus and its
expected outputs from vectors: ``glint_signature_gate_vectors`` (Verilator)
checks the bench's CRC-32 with ``self_test`` first, then runs
``glint_signature_model`` over the scenario of the seed and writes the two
store images of the run and one word per cycle with the inputs applied in it
and every output the model expects in it; its Icarus twin of the same module
name (``glint_signature_gate_vectors_icarus.sv``) reads the file. A store
model in the bench answers the checker's ``store_address_o`` and
``store_psen_n_o`` as the asynchronous 256-byte store: the image's byte while
``psen_n`` is low, unknown above its bytes, a fresh byte of the vectors while
``psen_n`` is high.

The scenario: reset from time 0 (the netlist starts from X, every other
input unknown until the first vector), held 3 to 6 cycles; a boot cut by a
reset in a random cycle from the known-answer test to the compare; a
passing boot of the clean store (the route scan on seed 1, random bytes on
the others) with its bench-computed CRC-32 as the strap, followed by 64 to
128 cycles of a random solver bus; then, in an order of the seed, the store
with one bit of one signed byte flipped and the clean strap, and the clean
store with one strap bit wrong, each watched 40 to 80 cycles after its
verdict. Before the pass the solver's side is random bad input (a solver
fetching while in reset); after it, its reads have the upper address bits
zero. The strap is random in the first cycle of each reset and the boot's
own from the second. The vectors fail to build if the model disagrees with
the specification's figures: first read in cycle 10, the pass in cycle 11 +
N (267, at most the target 272) with the store's CRC-32 as ``signature_o``
and at least 16 solver reads after it, each mismatch in cycle 11 + N with
cause MISMATCH and the solver never released, one pass, two mismatches and
three resets in operation.

The bench applies each cycle's inputs 4 ns after the edge and compares every
output at the falling edge, named port by port, and fails on any unknown
output in any cycle, from the first cycle of reset on. Without the model it
also checks that ``solver_code_o`` is the store's byte in every cycle, that
``solver_rst_no`` rises only in cycle 11 + N of its boot and only with
``pass_o`` and without ``fail_safe_o``, that from then on the store sees the
solver's address and ``psen_n`` and each solver read gets the image's byte,
and that the releases, mismatch fail-safes and resets it saw at the ports
are the vectors' counts, none zero.

=====================  =====================================================================
run                    what
=====================  =====================================================================
gate_signature (RTL)   the regression build ``gate_signature_rtl``
                       (``tests/cases/gate_signature.list``, seeds 1 to 3): the RTL in
                       Verilator against the vectors of its seed; ``make gate`` runs it
                       once per seed to write the vectors
gate_signature (gate)  ``make gate BLOCK=glint_signature_checker``: the synthesized
                       (``GATE_NETLIST=.../1_2_yosys.v``) or the routed netlist in Icarus
                       with the kit's cell models (``-DFUNCTIONAL``, unit delays), the same
                       vectors
=====================  =====================================================================

Weaknesses of the gate-level test: a known-answer failure is not produced (the
netlist has no force point of the specification's fault injection, whose
register bit names differ between netlists), so cause KAT is not seen at
gate level; the timing of the mux and the feed-through is not measured
(unit delays); one store size only.

Mutants
=======

``make mutants`` runs the block's table of deliberate test bugs,
``tests/mutants/glint_signature_checker.tsv``: 30 one-line RTL faults, each
planted by ``tests/mutants/mutants.sh`` in its own copy of the sources
(never in ``rtl/``) and run against the unit-bench test named for it, at
every seed of that test's run lines on its build. A mutant is killed only by
a failed check of that test (a bench check, an assertion or the cycle
watchdog); a build error or a wall-clock time-out counts as an error, not a
kill. The unmutated copy must pass the same tests.

The lines were drawn once with ``shuf`` from the runner's fixed random
source for this table (``mutants.sh draw``), over the candidate logic lines
of the block's units (the package, the CRC-32 engine, the known-answer
source, the sequencer, the bus mux, the status flops and the top): 15 data
lines (the engine's register and byte step, the check-string byte, the
engine's byte mux and the code-byte feed-through, the read address, the mux
toward the store, the signature flops) and 15 control lines. On each line
the fault is one a designer could make: an inverted condition, a wrong
constant or encoding, the textbook CRC's initial value or inversion where
the register keeps the zlib form, a wrong bit, an off-by-one, swapped mux
operands, a compare cut to 16 bits, a read address counting the wrong way.

==========================  =====================================================
result                      count
==========================  =====================================================
killed                      30 (15 control, 15 data)
proved equivalent (eqy)     0
waived                      0
survived                    0
==========================  =====================================================

Tests named: ``crc_model`` (9), ``known_stores`` (13, three of them on
sig_77 and one on sig_1), ``kat_stuck`` (2), ``wrong_expected`` (2),
``hand_over`` (2) and ``release_cycle`` (2); every other mutant on
sig_default. Every mutant fails all three seeds of its test, and the
unmutated copy passes every named test on its build. No new test was
needed. The table ran in 19 minutes of wall clock with four mutants at a
time, on a machine shared with other builds.

Three kills do not show at a port, and the table says how each is seen:
the sequencer's state output taken from the next state (m14) shows on the
observation net ``state`` and in the top's read-window assertion; a CRC
register that clears instead of holding when idle (m23) shows on
``crc_value`` after the compare and in the engine's hold assertion; a CRC
register reset to FFFFFFFFh (m27) is stopped first by the engine's own reset
assertion, and the bench's model compare fails from cycle 0 when the run is
let on past it.

Weaknesses
==========

- The fault injection is the specification's: one bit of ``crc_q`` forced.
  The bench forces it in the time step of the release (or later), never
  across a clock edge in reset, where the register's own reset assertion
  would flag the stuck bit as a reset fault; a stuck bit is released only
  while ``rst_ni`` is low. Faults of the comparators, the sequencer, the mux
  and the status flops are not injected (the specification's Limitations: the
  known-answer test does not cover them); they are found by the per-cycle
  model compare only where they change an output.
- The unit bench's solver stand-in is random; the store's upper address bits
  are random only while its ``psen_n`` is high, since the code-store model
  flags a read above 256 bytes.
- IEEE 1800 allows a bit select in ``force`` only on a net, and ``crc_q``
  is a variable: both bench files turn slang's check of that rule off with a
  ``pragma diagnostic`` line (kept out of Verible's formatting, which drops
  the pragma's text). Verilator 5.052 forces the bit as meant; another
  simulator may refuse it.
- A force applied after ``rst_ni`` rises in the same time step made
  Verilator 5.052 report the register's reset assertion at the next edge;
  applied before the rise, in the same time step, it does not. The benches
  force before the rise.
- The state encodings 6 and 7 (no state, the specification's Sequence) are
  not injected: the specification names no force point for the state flops.
- A change of ``expected_signature_i`` while ``rst_ni`` is high is not
  tested: the design's own assertion flags it, which fails the run.
- Timing (the mux's and the feed-through's delay) is not measured in
  simulation; the system bench shows only that no cycle is added.
