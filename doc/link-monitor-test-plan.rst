=============================
glint_link_monitor: test plan
=============================

.. contents::
   :local:
   :depth: 1

Tests of the credit-channel link monitor, written from its specification,
*glint_link_monitor: credit-channel link monitor*, and from the shared APB
interface, *glint_apb_slave: shared APB3 slave port*; "the specification"
below is the first.

Approach
========

As in the solver's test plan, section "Approach": module-based SystemVerilog
on Verilator (``--binary --timing --assert``), self-checking tests, expected
values from the cycle model or from an expectation written in the test from
the specification, never from the design. Every test has a cycle watchdog,
runs from random initial state (``--x-initial unique``,
``+verilator+rand+reset+2``), prints its seed and its measured figures and
ends with ``TEST PASSED`` or ``TEST FAILED``; ``+TEST=<name>`` and
``+SEED=<n>`` select the test and the seed.

Two layers of checks run in every test. The harness compares every output
(``alarm_o``, ``prdata_o``, ``pready_o``, ``pslverr_o``) and the three
observation points (``u_credit.credits_q``, ``error_strobes``,
``u_counters.cycle_q``) with the cycle model in every cycle, so every
register read is predicted. On top, each directed test checks the cycles and
values the specification gives for its case (cause cycles of the strobes,
``alarm_o``'s rise and fall, register values read over APB) with numbers it
computes itself.

Environment
===========

``tests/glint_link_monitor/`` holds the block's benches, each folder with
its ``tb.f``, which starts with ``-f rtl/glint_link_monitor.f`` (the system
bench's with ``-f rtl/glint_solver.f`` before it).

=================================  ==============================================================
piece                              what it does
=================================  ==============================================================
``glint_link_model_pkg``           class ``glint_link_model``: a cycle model of the
(``common/``)                      specification and of the APB adapter's transfer, written from
                                   them and not from the RTL or from ``glint_link_pkg``. Each
                                   step takes one cycle's channel and APB inputs as sampled at
                                   the edge, gives the cycle's five cause strobes and moves to
                                   the next cycle: H, the outstanding flits with their send
                                   cycles (each timed on its own deadline, in absolute cycles,
                                   so without the RTL's modulo stamps), frame position,
                                   expected number with resync, the idle stretch, the
                                   saturating counters, the flit number, the capture with its
                                   kind set and priority, FLAGS with W1C, MASK, CLEAR with "the
                                   new event wins", ``alarm_o``, and PREADY, PSLVERR and PRDATA
                                   of the adapter; ``read_reg`` gives every register of the map
``glint_link_harness``             clock, reset, the monitor, the APB master BFM and the
(``common/``)                      falling-edge monitor that compares the outputs and
                                   observation points with the model in every cycle; records of
                                   the design's cause cycles and ``alarm_o`` edges for the tests;
                                   the cover points both benches share; the tasks of the tests
                                   (ticks, resets at random points of a cycle, register reads
                                   and writes with the test's expectation)
``glint_apb_master_bfm``           the shared APB3 master (*glint_apb_slave*, section "The
(``tests/common/``)                master BFM"): PSEL, PENABLE, PWRITE, PADDR and PWDATA from
                                   flops, ``apb_read`` and ``apb_write``, a ``back_to_back``
                                   bit, a PREADY bound of 16 cycles that ends the test, and the
                                   slave-side protocol checks; a transfer cut by reset returns
                                   PSLVERR and counts as lost
``glint_link_channel_driver``      the unit bench's channel: sender and receiver in one module,
(``unit/``)                        wires from flops. As a clean pair it sends with random gaps
                                   and returns credits after random delays with random
                                   withholding on the run's seed; a guard sends at the latest
                                   in the FLIT_TIMEOUT_CYCLES-th idle cycle and returns each
                                   credit at the latest in its flit's deadline cycle, so the
                                   clean pair also works the two edges where nothing may flag.
                                   Forces of the next cycle's valid, credit and data, and a
                                   sequence skip, inject the errors
``tb_glint_link_monitor``          the unit bench: channel driver and harness
(``unit/``)
``tb_glint_link_system``           the system bench: a glint_solver with the solver's code-store
(``system/``)                      model, sender BFM on its input channel, receiver BFM on its
                                   output channel, program emitter and instruction-set model;
                                   the monitor taps ``out_valid_o``, ``out_data_o`` and the
                                   receiver's ``out_credit_i`` (CREDITS = OUT_CREDITS); every
                                   solver flit is checked against the instruction-set model
=================================  ==============================================================

Regression builds
=================

The list format is the solver's test plan's, section "Regression lists".

=======================  =============  ============================================================
list                     build          parameters
=======================  =============  ============================================================
``link_monitor_unit``    lm_default     CREDITS 4, FRAME_FLITS 8, SEQ_BITS 4, FLIT_TIMEOUT_CYCLES
                                        4096, CREDIT_TIMEOUT_CYCLES 4096 (the defaults)
``link_monitor_unit``    lm_min         1, 1, 1, 16, 16: the smallest legal build (every flit a
                                        header, one credit, the shortest timeouts)
``link_monitor_unit``    lm_odd         3, 5, 3, 17, 23: queue, frame and number fill no power
                                        of two, timeouts of different lengths
``link_monitor_unit``    lm_wide        16, 64, 8, 16, 24: the widest queue, frame and number,
                                        the shortest flit timeout
``link_monitor_system``  lmsys_default  solver IN_CREDITS 4, OUT_CREDITS 4, WDOG_CYCLES 4096;
                                        monitor FRAME_FLITS 8, SEQ_BITS 4, timeouts 4096
``link_monitor_system``  lmsys_short    solver 4, 2, 4096; monitor FRAME_FLITS 3, SEQ_BITS 3,
                                        FLIT_TIMEOUT_CYCLES 700, CREDIT_TIMEOUT_CYCLES 200
``gate_link``            gate_link_rtl  the gate-level bench on the RTL, the defaults (see
                                        Gate-level test)
``formal_sva_link``      four builds    the proofs' SVA twins bound into the unit bench at the
                                        four unit builds' parameters (see Formal proofs)
=======================  =============  ============================================================

Runs: every unit test but the saturation tests on each build at seeds 1 and
2 (``clean_random`` and ``random`` at 1 to 3 on lm_default); ``saturation``
at seed 1 on every build; ``saturate_timeouts`` at seed 1 on lm_wide, where
16 credits time out per burst and the flit timeout is the shortest legal
(about 1.4 million cycles for 65,536 of each). Every system test on both
system builds at seeds 1 to 3.

``make elab`` reads glint_link_monitor at the builds of
``lint/glint_link_monitor.elab`` (the designer's list: the default, the
smallest legal build, lm_odd's parameters and the largest build) and checks
the refusals of every parameter just outside its range. No bench runs the
largest build's timeouts (16,777,216 cycles).

Unit tests
==========

``tb_glint_link_monitor``, every test against the model in every cycle.

====================  ==================================================================
test                  what it shows
====================  ==================================================================
reset_values          each register read first after a reset: ID, CONFIG of the build,
                      FLAGS 0, MASK 1Fh, CLEAR 0, CREDIT_MODEL H = CREDITS, every
                      counter and the capture 0, CYCLE = the setup cycle; outputs low in
                      reset; ``alarm_o`` low in cycle 0
clean_random          12 phases of a clean pair, each 4,000 cycles plus three timeouts:
                      a flit as often as credits allow, short gaps with bursts of
                      withholding, gaps and holds past both timeouts (the guard sends
                      and returns at the last permitted cycle), and mixed; background
                      reads of random registers: no cause, no alarm, FLAGS 0, the
                      counters equal to the driver's flits, headers and credits
no_credit             a flit with H = 0: NO_CREDIT in its cycle only, flag and
                      ``alarm_o`` in the next, ERR_NO_CREDIT 1, the capture (kind 0, set
                      00001b, the flit's byte and number, the cycle); a flit with H = 0
                      beside a credit pulse is no credit all the same; the capture
                      keeps the first
overflow              a credit with H = CREDITS and no flit: CREDIT_OVERFLOW, byte 00h
                      in the capture; again beside a flit (the flit takes its credit)
sequence              the first header after reset sets the number whatever it is; a
                      wrong number: one error, the frames after it clean (resync); skips
                      under the clean pair count once each, a single corrupted number
                      followed by the old numbering counts twice (the specification's
                      limitation)
flit_timeout          a sender that never starts: cause in FLIT_TIMEOUT_CYCLES - 1, flag
                      in FLIT_TIMEOUT_CYCLES, one error however long the stretch; after
                      a flit in f the stretch starts in f + 1 (f + 2 at CREDITS 1): the
                      cause at its exact cycle; a flit in the stretch's
                      FLIT_TIMEOUT_CYCLES-th cycle: none; the check re-armed after it
credit_timeout        CREDITS flits with every credit withheld: each times out in its
                      own cycle s + CREDIT_TIMEOUT_CYCLES, the ones behind the oldest
                      too; credits returned in the deadline cycles themselves: none;
                      one cycle late: the oldest and every flit behind it time out
error_pairs           from a fresh reset each: no credit and sequence on one header; no
                      credit and credit timeout; overflow and sequence; overflow and
                      flit timeout; sequence and credit timeout (CREDITS >= 2 +
                      (CTO - 1) / (FTO - 1)); both timeouts (FTO <= CTO < 2 FTO,
                      CREDITS 2 with equal timeouts, else 3); the triple no credit,
                      sequence and credit timeout. Each: the strobes of exactly that set
                      in that cycle, every flag of the set, each counter, the capture's
                      kind set and lowest kind. Overflow with credit timeout, and any
                      set with both NO_CREDIT and CREDIT_OVERFLOW, cannot happen (H
                      would be CREDITS and below it at once); a build where a pair
                      cannot happen alone says so in its log
saturation            flits every clock with no credit and every header on one number,
                      then a credit every clock with all held: FLIT_COUNT,
                      CREDIT_COUNT, ERR_NO_CREDIT and ERR_OVERFLOW at FFFFh and staying
                      there, and FRAME_COUNT and ERR_SEQUENCE too on frames of up to 8
                      flits (lm_wide's 64-flit frames would take 4 million cycles)
saturate_timeouts     bursts whose credits all time out and stretches that time out:
                      ERR_CREDIT_TIMEOUT and ERR_FLIT_TIMEOUT at FFFFh
apb_access            every register read; a write to every RO word: PSLVERR, nothing
                      changes; unmapped words read and written: PSLVERR, PRDATA 0;
                      misaligned reads and writes of FLAGS, MASK and CLEAR: PSLVERR and
                      no effect; MASK written and read back (unused bits ignored), FLAGS
                      and CLEAR writes of unused bits do nothing, CLEAR reads 0; 40
                      back-to-back transfers; the read latency
w1c_clear             W1C of each flag alone; ``alarm_o`` falls the cycle after the
                      write's setup cycle; a masked flag raises no alarm, unmasking
                      raises it the cycle after, masking drops it; CLEAR bit 0 clears
                      the eight counters and not CYCLE; CLEAR bit 1 returns the capture
                      to 0, the next error is captured with the flit number that never
                      stopped
clear_race            in one cycle: W1C of a flag and its check's cause (the flag stays
                      set); W1C of one flag while another causes; CLEAR of the counters
                      beside a flit with an overflowing credit (FLIT_COUNT, CREDIT_COUNT
                      and ERR_OVERFLOW 1, the others 0); CLEAR of the capture beside a
                      new error (the capture holds the new error); W1C of every flag
                      beside a wrong header (only SEQUENCE left)
reset_mid_frame       12 resets at random points of a cycle, mid-frame with flits
                      outstanding and an APB transfer in flight: monitor and channel
                      together (no cause after, the transfer lost), and every third the
                      monitor alone while the channel runs on (the model predicts what
                      it flags)
flit_rate             a flit every clock with credits (CREDITS >= 2): every one counted;
                      a flit every clock with none held: every one counted and flagged;
                      prints flits per clock
random                40 phases of clean pair, random wires, clean pair with random
                      forces and skips, and unguarded random gaps and holds; a host that
                      reads, writes W1C, MASK and CLEAR at random, with bad addresses and
                      back-to-back transfers; random resets; against the model
====================  ==================================================================

System tests
============

``tb_glint_link_system``. The scan program sends a frame header (the
sequence number in R5) with ``MOV R7,A``, pops a control byte, adds it and 1
to the number with ``SETB C`` and ``ADDC A,R6``, then pops FRAME_FLITS - 1
status bytes and sends each XORed with a mask; so FRAME_FLITS is the scan's
flit count. The sender BFM feeds control bytes of 0 (1 to skip a number) and
random status bytes; the receiver BFM returns credits after 1 to 6 cycles
with random withholding (30 %, periods up to 8 cycles).

====================  ==================================================================
test                  what it shows
====================  ==================================================================
sys_clean             300 scans: every flit as the instruction-set model predicts, every
                      register read as the cycle model predicts; no cause, no alarm,
                      FLAGS 0, FLIT_COUNT, FRAME_COUNT and CREDIT_COUNT equal to the
                      channel's flits, headers and credits
sys_overflow          the feed stops, every credit comes home, the receiver returns one
                      more: CREDIT_OVERFLOW in the pulse's cycle (the solver trips on
                      it too), flag, counter, capture (byte 00h, the flit number) read
                      over APB
sys_credit_timeout    the receiver withholds every credit: the solver spends its
                      OUT_CREDITS and stalls; each flit's CREDIT_TIMEOUT in its own
                      cycle s + CREDIT_TIMEOUT_CYCLES, ERR_CREDIT_TIMEOUT = OUT_CREDITS,
                      the capture at the oldest's deadline, CREDIT_MODEL all outstanding
sys_sequence_skip     the program skips one number: SEQUENCE on the header that skipped
                      (found from the header bytes on the wire), once; 40 frames after
                      it clean
sys_reset             six resets of solver, sender, receiver and monitor in operation:
                      no cause before or after any of them
====================  ==================================================================

Targets
=======

=====================================  ==========================================================
figure                                 measured by
=====================================  ==========================================================
every check flags in the cycle after   no_credit, overflow, sequence, flit_timeout,
its cause                              credit_timeout (``alarm_o``'s rise against the cause
                                       cycle; each prints the flag latency); the harness
                                       compares the flags and ``alarm_o`` with the model in
                                       every cycle of every test
flits monitored, one per clock         flit_rate (prints flits per clock), saturation
timeouts at their exact cycle          flit_timeout, credit_timeout, error_pairs,
                                       sys_credit_timeout
APB read latency, 2 clocks             apb_access (prints it, from the BFM's setup and ready
                                       edges)
=====================================  ==========================================================

Cover points
============

Each name is a ``cover property`` of that label: those starting ``cp_lms_``
in the system bench, the others in the harness both benches share.

======================================  ===========================================================
cover point                             event
======================================  ===========================================================
cp_no_credit                            NO_CREDIT alone in a cycle
cp_overflow                             CREDIT_OVERFLOW alone
cp_sequence                             SEQUENCE alone
cp_flit_timeout                         FLIT_TIMEOUT alone
cp_credit_timeout                       CREDIT_TIMEOUT alone
cp_pair_no_credit_sequence              NO_CREDIT and SEQUENCE, nothing else, in one cycle
cp_pair_no_credit_credit_timeout        NO_CREDIT and CREDIT_TIMEOUT
cp_pair_overflow_sequence               CREDIT_OVERFLOW and SEQUENCE
cp_pair_overflow_flit_timeout           CREDIT_OVERFLOW and FLIT_TIMEOUT
cp_pair_sequence_credit_timeout         SEQUENCE and CREDIT_TIMEOUT
cp_pair_both_timeouts                   FLIT_TIMEOUT and CREDIT_TIMEOUT
cp_triple_no_credit_sequence_timeout    NO_CREDIT, SEQUENCE and CREDIT_TIMEOUT
cp_overflow_beside_flit                 CREDIT_OVERFLOW in a cycle with a flit
cp_flit_one_short                       a flit in the cycle that would have been the
                                        FLIT_TIMEOUT_CYCLES-th idle one
cp_flit_timeout_after_reset             FLIT_TIMEOUT in cycle FLIT_TIMEOUT_CYCLES - 1
cp_credit_at_deadline                   the oldest flit's credit in its deadline cycle itself
cp_credit_timeout_behind                a CREDIT_TIMEOUT of a flit behind the oldest
cp_counter_saturated                    a counted event with its counter at FFFFh
cp_flag_clear_race                      a W1C of a flag in its check's cause cycle
cp_counter_clear_race                   a counter clear in a cycle with a flit, credit or error
cp_capture_clear_race                   a capture clear in a cause cycle
cp_capture_replace_race                 a capture clear in a cause cycle with a valid capture
cp_capture_clear_idle                   a capture clear with no cause
cp_flag_w1c_falls                       a flag falls after its W1C
cp_alarm_fall_clear                     ``alarm_o`` falls after a W1C
cp_alarm_fall_mask                      ``alarm_o`` falls after a MASK write
cp_apb_misaligned                       a transfer to a misaligned address
cp_apb_unmapped                         a transfer to an unmapped word
cp_apb_write_ro                         a write to a read-only word
cp_apb_back_to_back                     a setup cycle right after an access cycle
cp_header_checked                       a header checked clean against an earlier one
cp_flit_every_clock                     flits taken with a credit in three cycles in a row
cp_reset_mid_frame                      ``rst_ni`` falls mid-frame with flits outstanding
cp_reset_mid_transfer                   ``rst_ni`` falls in an APB transfer
cp_lms_overflow                         CREDIT_OVERFLOW on the solver's channel
cp_lms_credit_timeout                   CREDIT_TIMEOUT on the solver's channel
cp_lms_sequence                         SEQUENCE on a solver header
======================================  ===========================================================

Formal proofs
=============

``make formal`` runs ``tests/formal/glint_link_monitor.sby``: SymbiYosys in
prove mode, k-induction with yices (``smtbmc yices``, depth 1; the
``prove_*`` properties are read as immediate assertions), on the whole
monitor with ``tests/formal/glint_link_monitor_checker.sv`` bound in and every
input free after a reset in the first cycle (``rst_ni`` again in any cycle,
any channel wires, any APB master, a broken one included). The checker keeps
its own cycle model of the specification: H and the outstanding flits with
their ages in a ring from the oldest, the frame position and expected number,
the idle-with-credit run, the flags, mask, counters, CYCLE, flit number and
capture, and the register values a read returns. Lemmas tie the model to the
unit state (``prove_tie_*``: H, the queue's expiry pointer, tail, armed count
and the stamps of the armed flits as CYCLE's low W bits, the frame and
sequence flops, the flit timer's count and fired bit, the counters, capture,
FLAGS and MASK), together with the model's own invariants
(``prove_model_*``); each task proves the lemmas its group needs again.

Parameter sets (CREDITS, FRAME_FLITS, SEQ_BITS, FLIT_TIMEOUT_CYCLES,
CREDIT_TIMEOUT_CYCLES), those of the unit bench: ``_default`` (4, 8, 4, 4,096,
4,096), ``_min`` (1, 1, 1, 16, 16), ``_odd`` (3, 5, 3, 17, 23), ``_wide``
(16, 64, 8, 16, 24), and ``timeout_max`` (4, 8, 4, 16,777,216, 16,777,216).

=====================  ================================================================  ===============
tasks                  what is proved                                                    engine
=====================  ================================================================  ===============
``credit_*``           H never above CREDITS, CREDITS in cycle 0, minus one per taken    smtbmc yices,
                       flit and plus one per returned credit, from the H the design      k-induction
                       shows; the no-credit and overflow strobes exactly in their cause
                       cycle (a credit beside a flit with H = 0, a flit beside a credit
                       with H = CREDITS, not counted)
``sequence_*``         the sequence strobe exactly on a header after the first one       smtbmc yices,
                       since reset whose number is not the previous header's plus one,   k-induction
                       the model resynchronizing on every header; never on the first
                       header
``timeout_*``          the flit timeout exactly on the FLIT_TIMEOUT_CYCLES-th            smtbmc yices,
                       idle-with-credit cycle of a stretch, once per stretch; the        k-induction
                       credit timeout exactly when an outstanding flit reaches
                       CREDIT_TIMEOUT_CYCLES cycles with no credit, a credit in that
                       cycle in time, every flit on its own deadline; directly: a
                       sender that never starts trips in cycle FLIT_TIMEOUT_CYCLES - 1,
                       and the first flit after reset times out CREDIT_TIMEOUT_CYCLES
                       cycles after it was sent; also at 16,777,216 (``timeout_max``)
``flags_*``            every cause sets its flag in the next cycle, a W1C write of its   smtbmc yices,
                       bit in the same cycle notwithstanding; a flag rises only by its   k-induction
                       cause and falls only by a W1C write with no cause; ``alarm_o``
                       equal to the OR of FLAGS AND MASK in every cycle, of the model
                       and of the design's registers (so a cause or clear shows one
                       cycle later, with no path from the inputs of the cycle); FLAGS
                       0, MASK 1Fh and ``alarm_o`` low in reset
``count_*``            every counter steps by its event, saturates at FFFFh and never    smtbmc yices,
                       wraps; a counter clear leaves 1 where the clear's cycle had an    k-induction
                       event and 0 elsewhere; CYCLE 0 in cycle 0 and one more each
                       clock, the flit number one more per flit, neither cleared
``capture_*``          the capture loads in the first cause cycle after reset or a       smtbmc yices,
                       capture clear (a clear racing an error keeps the new error) with  k-induction
                       the kind set, its lowest bit as the kind, CYCLE, the flit number
                       and the byte (00h without a flit); holds until cleared; a clear
                       with no error returns it to 0; an invalid capture is all 0
``apb_*``              PREADY exactly in the cycle after a setup cycle; PSLVERR there    smtbmc yices,
                       exactly for a misaligned address, a word outside the map or a     k-induction
                       write to a read-only word, and only with PREADY; PRDATA the
                       register's value of the setup cycle on a read without error
                       (every word of the map, from the model), 0 on any other
                       transfer, held between transfers; a read, a refused write or no
                       transfer changes no FLAGS, MASK, counter or capture beyond what
                       the channel does; every output low in reset
``cover_odd``          the odd build: each check alone, two at once, a resynchronized    smtbmc yices,
                       header, the flag, counter and capture clear races, a capture      cover, depth 32
                       clear with no error, a flag and ``alarm_o`` falling, each kind
                       of PSLVERR, a capture read; a flit timeout with and without a
                       flit since reset, a credit timeout, a credit in the deadline
                       cycle, a timeout behind a timed-out flit, both timeouts at once
``cover_default``      the defaults: the same without the timeouts                       smtbmc yices,
                                                                                         cover, depth 32
=====================  ================================================================  ===============

All 31 tasks pass: 29 proofs (every group at ``_default``, ``_min``, ``_odd``
and ``_wide``, and ``timeout_max``) and 2 cover tasks. On the 16-credit
build the flags, count, capture and APB groups take the design's
credit-timeout strobe as that check's cause (``GLINT_LINK_CREDIT_TIMEOUT_GIVEN``),
which ``timeout_wide`` proves against the model on the same build; every other
task is end to end. ``timeout_wide`` is the longest task (169 s and
290 s in two CI runs, against its 900 s limit); the others take seconds.

The same properties run as concurrent SVA (``sva_*``, written with ``$past``,
``|->`` and ``|=>``), and the one-expression forms as clocked assertions,
bound into the unit bench at the four builds of the proofs on every unit test,
the random test at seeds 1 to 3 and the timeout counters' saturation on the
wide build (``tests/cases/formal_sva_link.list``, builds
``formal_sva_link_default``, ``_min``, ``_odd`` and ``_wide``).

Not proved: the RTL's own assertions (simulated only); counter saturation is
proved by induction but not covered (65,535 events are beyond a cover's
depth; the unit bench's saturation tests reach it, with the twins on);
``timeout_max`` proves the timeout group only; at ``_wide`` the flags,
counter, capture and APB groups rest on ``timeout_wide`` for the
credit-timeout strobe; that every output comes from a flop is shown only
cycle by cycle (no output depends on the inputs of its own cycle), not
structurally; PRDATA and PSLVERR are two-valued in the proofs (no X); the
master-side APB checks of the adapter (setup before access, transfer held)
are simulated only; the proofs sample ``rst_ni`` once per cycle, so a reset
that falls inside a cycle counts from that cycle (the unit bench runs such
falls); the twins have no build at the largest timeouts, since no bench runs
them.

Gate-level test
===============

``tb_glint_link_monitor_gate`` (``tests/gate/``), for ``make gate
BLOCK=glint_link_monitor``, at the default parameters (CREDITS 4,
FRAME_FLITS 8, SEQ_BITS 4, both timeouts 4,096 cycles), the build that
``make pnr`` lays out. Icarus cannot run the cycle model (class
``glint_link_model`` of ``glint_link_model_pkg``), so the bench takes its
stimulus and its expected outputs from vectors: ``glint_link_gate_vectors``
(Verilator) runs the model over the scenario of the seed and writes one word
per cycle with the channel and APB inputs applied in it and the four outputs
the model expects in it; its Icarus twin of the same module name
(``glint_link_gate_vectors_icarus.sv``) reads the file. The vectors are
computed without simulation time, so their channel and APB master are the
generator's own: a sender and receiver pair with random gaps, random credit
delays and bursts of withholding, guarded like the unit bench's channel
driver so that a clean pair stays inside both timeouts; and transfers of one
setup and one access cycle as the master BFM makes them, back to back at
random, with PADDR, PWRITE and PWDATA random while PSEL is low and PWDATA
random on reads.

The scenario, about 16,300 cycles a seed:

- reset from time 0, held 3 to 6 cycles with every other input unknown (the
  netlist starts from X); every register read after it;
- 3,000 cycles of the clean pair with random reads, then its counters read:
  no cause, FLAGS 0, FLIT_COUNT, FRAME_COUNT and CREDIT_COUNT equal to the
  pair's own flits, headers and credits;
- NO_CREDIT with its bit masked (MASK written with unused bits set): the
  sender spends every credit and sends once more; flag, counter and capture
  (kind, set, byte, cycle, flit number) read with no alarm; MASK opened,
  ``alarm_o`` rises the cycle after the write's setup cycle; a W1C drops it;
- CREDIT_OVERFLOW alone, then beside a flit: the alarm rises unmasked, the
  capture keeps the first error;
- one header of the clean pair skips numbers: one SEQUENCE, three frames
  clean after it;
- CLEAR of the counters and the capture (counters and capture 0, FLAGS and
  CYCLE kept), W1C of every flag;
- CREDITS flits with every credit withheld: the oldest one's credit comes
  back in its deadline cycle itself (in time), the others each time out in
  their own cycle; the stretch that begins with that credit ends with a flit
  in its 4,096th cycle (no error); a capture clear alone;
- CREDITS - 1 flits withheld and silence with one credit held: each credit
  times out, and the last one's cycle is also the flit timeout's; a capture
  clear whose setup cycle is that cycle leaves the capture holding it, kind
  set both timeouts, kind FLIT_TIMEOUT;
- bad accesses: unmapped reads and a write (48h, FCh, a random word above
  44h), misaligned FLAGS, MASK and CLEAR, writes to ID, FLIT_COUNT and
  CYCLE: PSLVERR, PRDATA 0, nothing changed;
- a reset of monitor and channel mid-frame with flits outstanding and a
  read in its access cycle, then 400 cycles of the clean pair.

The vectors fail to build if the model disagrees with what the scenario
computes from the specification: the answer of 114 transfers (register
values typed in or counted from the pair's own wires, each CYCLE read the
number of its setup cycle), every cause cycle and kind set (each timeout at
s + 4,096 or its stretch's 4,096th cycle), every ``alarm_o`` edge, the
credit in its deadline cycle and the flit one cycle short of the flit
timeout, and the clean pair's withholding (the sender stalled at least 50
cycles, due credits held at least 200).

The bench applies each cycle's inputs 4 ns after the edge and compares every
output at the falling edge, named port by port, from the first cycle of
reset on: ``pready_o``, ``pslverr_o`` and ``alarm_o`` must be known in every
cycle, ``prdata_o`` is named apart when it is unknown in an access cycle, and
all four must equal the model's in every cycle. Without the model it checks
the adapter's rules (``pready_o`` only in an access cycle, ``pslverr_o`` only
with ``pready_o``) and that the reads answered, PSLVERR answers,
``alarm_o`` rises and falls and resets it saw at the ports are the vectors'
counts, none zero.

=================  ====================================================================
run                what
=================  ====================================================================
gate_link (RTL)    the regression build ``gate_link_rtl`` (``tests/cases/gate_link.list``,
                   seeds 1 to 3): the RTL in Verilator, with its assertions, against
                   the vectors of its seed; ``make gate`` runs it once per seed to write
                   the vectors
gate_link (gate)   ``make gate BLOCK=glint_link_monitor``: the synthesized
                   (``GATE_NETLIST=.../1_2_yosys.v``) or the routed netlist in Icarus with
                   the kit's cell models (``-DFUNCTIONAL``, unit delays), the same vectors
=================  ====================================================================

Weaknesses of the gate-level test: one build only, and unit delays, so no
timing is measured; the netlist has no observation points, so the cause
strobes, H and CYCLE are seen only through the registers and ``alarm_o``;
counter saturation, the smallest and widest builds and resets at random
points of a cycle stay with the unit tests; each entry of the outstanding
queue is timed out only once or twice a seed, so a fault in the stamp of one
entry shows only on the stamps that entry gets (a planted swap of two stamp
bits of one entry failed seed 3 only).

Mutants
=======

``make mutants`` runs the block's table of deliberate test bugs,
``tests/mutants/glint_link_monitor.tsv``: 30 one-line RTL faults, each
planted by ``tests/mutants/mutants.sh`` in its own copy of the sources
(never in ``rtl/``) and run against the unit-bench test named for it, at
every seed of that test's run lines on its build. A mutant is killed only by
a failed check of that test (a bench check, an assertion or the cycle
watchdog); a build error or a wall-clock time-out counts as an error, not a
kill. The unmutated copy must pass the same tests.

The lines were drawn once with ``shuf`` from the runner's fixed random
source for this table (``mutants.sh draw``), over the candidate logic lines
of the block's units (the package, the shared APB adapter, the credit model,
the sequence checker, the flit timer, the counters and capture, the register
file and the top; not the assertion macros): 15 data lines (the counters
with their saturating step, the cycle counter and the flit number, the
capture's byte, stamp and flit number, PRDATA and the register read mux, the
sequence number received and expected) and 15 control lines (the credit
model and its queue, the frame position, the flit timer, the error strobes,
the capture's load, flags, mask and decode, the register map's offsets). On
each line the fault is one a designer could make: a wrong register offset,
an inverted condition, the stamp clock or the sequence number taken from
the wrong bits, a frame one flit short, a queue pointer that does not wrap,
a wrong reset value or a reset of the valid bit only, a W1C clear that wins
over its cause, swapped operands, a counter clear that drops the event of
its cycle, CYCLE read through a 16-bit counter word, reserved bits set, the
error counters in reverse order, the captured byte taken with no flit.

==========================  =====================================================
result                      count
==========================  =====================================================
killed                      29 (14 control, 15 data)
proved equivalent (eqy)     1 (m10, control)
waived                      0
survived                    0
==========================  =====================================================

Tests named: ``reset_values`` (8), ``no_credit`` (4), ``sequence`` (3),
``clean_random`` (3), ``apb_access`` (2), ``credit_timeout`` (2, on
lm_odd), ``clear_race`` (2), ``flit_timeout`` (1, on lm_min), ``random``
(1), ``flit_rate`` (1), ``w1c_clear`` (1) and ``overflow`` (1); every other
mutant on lm_default. No saturation test is named. Every mutant fails every
seed of its test, and the unmutated copy passes every named test on its
build. No new test was needed. The table ran in 6 minutes of wall clock
with four job slots and the runner's shared compiler cache, on a machine
shared with other builds.

m10 inverts the generate condition that elaborates the credit unit's
pointer-range assertion only where CREDITS is not a power of two: the
fault drops the check from those builds and adds it, constant, to the
others; no logic changes. eqy proves the monitor with and without it
equivalent as Yosys reads it for synthesis, at lm_odd's parameters
(``tests/mutants/glint_link_monitor_m10.eqy``, SAT induction).

Six kills are stopped first by the RTL's own assertions, and the bench's
model compare fails too when the run is let on past them
(``+verilator+error+limit``): the queue tail that does not wrap at
CREDITS 3 (m05, the pointer assertion), the frame position, the capture,
the flit number and CYCLE reset to the wrong value (m06, m11, m19, m23,
the reset assertions), and the error counters written in reverse order
(m30, the counter step assertion). A capture output taken from the next
capture (m12) shows only in a read whose setup cycle is the cycle the
capture loads or clears, which the random host of ``random`` meets; CYCLE
cut to 16 bits (m20) shows only after cycle FFFFh, in ``clean_random``.
