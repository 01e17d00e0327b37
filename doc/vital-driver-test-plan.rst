=============================
glint_vital_driver: test plan
=============================

.. contents::
   :local:
   :depth: 1

Tests of the vital-output driver, written from its specification,
*glint_vital_driver: pulsed vital-output driver*; "the specification" below is
that document.

Approach
========

As in the solver's test plan, section "Approach": module-based SystemVerilog
on Verilator (``--binary --timing --assert``), self-checking tests, expected
values from the reference model or from an expectation written in the test
from the specification, never from the design. Every test has a cycle
watchdog, runs from random initial state, prints its seed and its measured
figures and ends with ``TEST PASSED`` or ``TEST FAILED``; ``+TEST=<name>``
and ``+SEED=<n>`` select the test and the seed.

Environment
===========

``tests/glint_vital_driver/`` holds the block's benches, each folder with its
``tb.f``, which starts with ``-f rtl/glint_vital_driver.f`` (the system
bench's with ``-f rtl/glint_solver.f`` before it); the solver's shared pieces
in ``tests/common/`` serve both benches.

==================================  =============================================================
piece                               what it does
==================================  =============================================================
``glint_vital_model_pkg``           class ``glint_vital_model``: a cycle model of this
(``common/``)                       specification, written from it and not from the RTL or from
                                    ``glint_vital_pkg``. Each cycle it takes ``cmd_valid_i``,
                                    ``cmd_data_i``, ``healthy_i``, ``readback_i`` and
                                    ``master_readback_i`` as sampled at the clock edge, keeps its
                                    own frame counter, slot strobes and two-stage synchronizer of
                                    NUM_OUTPUTS + 1 bits, checks the master enable's readback like
                                    an output's, and predicts every output and every observation
                                    net of the next cycle; reset returns it to the reset table
``glint_vital_field_model``         the field circuits: one readback line per output and one for
(``common/``)                       the master enable; each line follows the circuits wired to it
                                    with a latency of L whole cycles, changing at a fixed point
                                    inside the cycle (30 % of the period after the edge), so that
                                    the lag is exactly L + 2; with jitter on, each change is
                                    delayed by one more cycle at random on the run's seed (lag
                                    L + 3). Circuit faults per line from a chosen cycle: open
                                    circuit (readback low from that cycle, also in the middle of
                                    a high half), stuck-off (the circuit no longer switches on:
                                    low from its next rising edge), missing pulse (one high half
                                    not read back, healthy again after), stuck-on (readback high
                                    from that cycle) and late edge (one chosen edge with a chosen
                                    lag); on the master enable's line open and stuck-on. Wiring
                                    faults, each line reading the OR of the circuits of its
                                    wiring: one readback following another output's drive, two
                                    readbacks crossed (each follows the other's circuit), two
                                    shorted (both read "A or B"), an output's readback shorted to
                                    the master enable's (both read "A or the cut-off") and an
                                    output's readback crossed with the master enable's. Resets
                                    with the driver
``glint_vital_monitor``             compares the driver's ports and observation nets with
(``common/``)                       ``glint_vital_model`` in every cycle
``glint_vital_harness``             clock, reset, the driver, the field model, the monitor and
(``common/``)                       the observation nets, with the checks both benches share
                                    (credit the clock after a taken flit and never otherwise;
                                    every drive and the master enable stopped the clock after
                                    ``healthy_i`` falls) and the bench tasks; both benches
                                    instantiate it. ``glint_vital_bench_pkg`` holds their
                                    timing constants
sender BFM (``tests/common/``)      the solver's sender BFM on the command channel, with
                                    SENDER_CREDITS credits and random gaps on the run's seed,
                                    down to a flit every clock; its violation mode sends a flit
                                    without a credit; an instance with 16 credits is a sender
                                    that believes it holds more than SENDER_CREDITS
``tb_glint_vital_driver``           the unit bench: driver, sender and field model; compares the
(``unit/``)                         ports and the observation nets with the model every cycle
``tb_glint_vital_system``           the system bench: a glint_solver with the solver's code-store
(``system/``)                       model, sender BFM, program emitter and instruction-set model;
                                    the driver on its output channel (``cmd_credit_o`` is the
                                    solver's ``out_credit_i``, ``healthy_i`` is
                                    ``!fail_safe_o``, SENDER_CREDITS = OUT_CREDITS); the field
                                    model on the drives; every solver flit checked against the
                                    instruction-set model, and the driver checked every cycle
                                    against ``glint_vital_model`` fed with the flits as they
                                    appear on the channel
==================================  =============================================================

Regression builds
=================

The list format is the solver's test plan's, section "Regression lists". The
unit bench's parameters are the driver's; the system bench takes IN_CREDITS,
OUT_CREDITS and WDOG_CYCLES for the solver and NUM_OUTPUTS,
HALF_PERIOD_CYCLES, READBACK_CYCLES and REFRESH_CYCLES for the driver.

=================  ======================  ============================================================
list               build                   parameters
=================  ======================  ============================================================
``vital_unit``     vital_default           NUM_OUTPUTS 8, HALF_PERIOD_CYCLES 250, READBACK_CYCLES 8,
                                           REFRESH_CYCLES 8192, SENDER_CREDITS 4 (the defaults;
                                           SC = 27)
``vital_unit``     vital_n1                1, 250, 8, 8192, 4 (SC = 125)
``vital_unit``     vital_short             8, 36, 3, 16, 2: the shortest frame of eight outputs,
                                           the shortest window and refresh (SC = 4 = RB + 1)
``vital_unit``     vital_n3_sc1            3, 28, 6, 64, 1: protocol faults possible, upper command
                                           bits present, the shortest frame of its window (SC = 7)
``vital_unit``     vital_min               1, 8, 3, 16, 1: the smallest legal build (SC = 4)
``vital_unit``     vital_wide              1, 65536, 32767, 262144, 16: the widest window and frame
                                           counter (SC = 32768), a 19-bit freshness count
``vital_system``   vsys_default            solver IN_CREDITS 4, OUT_CREDITS 4, WDOG_CYCLES 4096;
                                           driver 8, 250, 8, 8192
``vital_system``   vsys_short              solver 4, 2, 4096; driver 1, 10, 4, 256 (SC = 5)
``gate_vital``     gate_vital_rtl          the gate-level bench on the RTL, driver defaults
=================  ======================  ============================================================

The builds of release 0 that the slot frame made illegal moved to the
refusals of ``lint/glint_vital_driver.elab``: vital_short (8, 4, 3),
vital_n3_sc1 (3, 16, 6), vital_wide (2, 65536, 65535) and vsys_short's
driver (1, 8, 4); each frame of NUM_OUTPUTS + 1 slots of READBACK_CYCLES + 1
clocks is longer than its half period. Their replacements keep what each
build was for, at the shortest frame that is legal now.

Runs: every unit test on vital_default at seeds 1, 2 and 3 (random at 1 to
6); on vital_n1, vital_short, vital_n3_sc1 and vital_min at seeds 1 and 2,
except wiring_crossed and wiring_shorted, which need two outputs and do not
run on vital_n1 and vital_min (there wiring_short_to_master and
wiring_mid_run pair the output with the master enable's readback); on
vital_wide reset_values, half_period, readback_window_edge,
freshness_expiry and master_open at seed 1. Every system test on
vsys_default and vsys_short at seeds 1 to 3, except sys_stale, which runs
on vsys_short only (on vsys_default the solver's watchdog, 4096, trips
before an expiry at 8192 could come). The gate-level bench's RTL run at
seeds 1 to 3.

``make elab`` reads glint_vital_driver at the builds of
``lint/glint_vital_driver.elab`` (the defaults, the smallest legal build and
the corners of the specification's table of legal builds) and checks its
refusals, among them the builds above.

Unit tests
==========

``tb_glint_vital_driver``, every test against the model in every cycle. In
every test the **stagger watch** checks every edge of every drive and of the
master enable from the ports: a rise falls on its source's slot (cycle c with
c mod HP = P + 1), a fall on its slot or, as a stop edge, before HP has
passed since its rise; slot edges of two different sources are at least
READBACK_CYCLES + 1 cycles apart; every high half that ends on a slot edge is
exactly HP, every low half between slot edges a whole number of HP and
exactly HP when the model says the source ran throughout. Each run prints
the number of slot edges, stop edges and exact halves it checked. The
expected cycle of a start comes from the start rule of the specification
(k + 2 + ((P_n - k - 1) mod HP)), computed in the bench, not from the model.

=======================  ================================================================
test                     what it shows
=======================  ================================================================
reset_values             every port and observation net at its reset value while
                         ``rst_ni`` is low and in cycle 0 (``frame_count`` 0, the master
                         enable's readback nets, both master flags); ``frame_count`` = c
                         mod HP in every cycle; the master enable high from cycle 1; with
                         no flit, ``stale_o`` rises in cycle REFRESH_CYCLES + 1
credit_return            ``cmd_credit_o`` in the cycle after every taken flit and in no
                         other; bursts of a flit every clock taken without a fault
                         (SENDER_CREDITS >= 2); S + ``cmd_credit_o`` = SENDER_CREDITS in
                         every cycle; prints flit-to-credit cycles and the flit rate
protocol_fault           SENDER_CREDITS = 1: a flit in the cycle of the credit pulse is
                         dropped (no credit, no command load, no freshness restart),
                         ``protocol_fault_o``, every drive and the master enable low from
                         the next cycle; later flits taken and credited. SENDER_CREDITS
                         >= 2: a sender sending every clock, and one that believes it
                         holds 16 credits, never cause a fault
cmd_latency              every output, the flit at every frame position (all of them on
                         frames up to 40 clocks, else the two ends and 16 at random): the
                         drive low until, and high from, k + 2 + ((P_n - k - 1) mod HP),
                         at most HP + 2 clocks (the target), both ends 2 and HP + 1
                         reached; a flit that de-energizes: low from k+2, also when it
                         cuts a high half short; every value of the unused bits
                         ``cmd_data_i[7:NUM_OUTPUTS]`` has no effect; prints the start and
                         stop latencies
phase_keep               a flit that keeps a running output's bit (same byte, or other
                         bits changed) leaves its drive untouched; each newly energized
                         output starts on its next slot and keeps that phase
half_period              every running output and the master enable: every high and low
                         run exactly HALF_PERIOD_CYCLES over at least eight periods,
                         outputs started at different times; prints the shortest and
                         longest run
readback_follow          field latency from 0 to READBACK_CYCLES - 3 with jitter on,
                         every output, thousands of edges: no fault
readback_window_edge     every output, rising and falling edges: lag READBACK_CYCLES
                         passes, lag READBACK_CYCLES + 1 faults in cycle e +
                         READBACK_CYCLES (open on a rise, stuck-on on a fall); jitter off
open_circuit             open circuit injected in the window and after it in a high half,
                         in a low half, on an idle output: ``open_fault_o[n]`` and the
                         drive low from the cycle after the model's detection cycle;
                         other outputs and the master enable go on; commands for the
                         output no longer start it
stuck_off                the stuck-off mode: detected READBACK_CYCLES after the next
                         rising edge, the same effects
intermittent_open        one missing readback pulse, the field healthy again after: the
                         fault latches anyway
stuck_on_idle            readback high on an idle output, on an output latched off by an
                         open fault and after a health loss: ``stuck_on_fault_o[n]``;
                         every drive and the master enable low from the next cycle
                         (after the health loss they already are)
stuck_on_toggling        readback stuck high after a falling edge of a running output;
                         an idle output's readback crossed with a running output: stuck-on
fault_both_kinds         open on one output and stuck-on on another in the same cycle:
                         both flags, the global stop
health_loss_phase        ``healthy_i`` low for one cycle and for many, in every cycle of
                         a full period of an output (each cycle of both halves, the
                         cycle of its slot before a rise and before a fall, the cycle
                         before its first rise, the cycle of a flit): every drive and
                         the master enable low from the next cycle and until reset, also
                         after ``healthy_i`` returns; ``health_lost_o``; prints the
                         latency
freshness_expiry         expiry from reset in cycle REFRESH_CYCLES; after a flit in f in
                         cycle f + REFRESH_CYCLES + 1, with ``expiry_stop`` and no output
                         running in it; a flit in the last permitted cycle prevents it; a
                         flit in the expiry cycle is applied, lifts the expiry stop, and
                         ``stale_o`` rises anyway; drives low from f + REFRESH_CYCLES + 2;
                         the master enable goes on
freshness_recovery       after an expiry the next flit energizes each output on its next
                         slot; ``stale_o`` stays high until reset; a second expiry
                         behaves the same
flit_after_fault         after each global cause and after an open fault: flits still
                         taken and credited, ``cmd`` and ``fresh_count`` follow them,
                         the stopped drives stay low
reset_in_operation       ``rst_ni`` asserted at random cycles and held for random times,
                         while outputs run, inside windows, with a credit owed, with each
                         flag set, in an expiry cycle: outputs low at once, the reset
                         table while low, after release as from reset; sender and field
                         model reset with the driver
random                   random commands, sender gaps (some longer than REFRESH_CYCLES),
                         field latencies with jitter, faults of every kind at random
                         cycles (the circuit faults, one readback following another,
                         crossed and shorted pairs, a short to the master enable, the
                         master enable open and stuck-on), health loss and resets, in
                         20 phases, against the model
wiring_crossed           two outputs A and B crossed from before the commands, energized
                         by one flit, by two flits in either order, or A alone, field
                         lags 2 .. RB (RB in every third trial), no jitter: X (the first
                         to rise, in x, from the start rule) and Y (still low): no verdict
                         before x + lag, ``stuck_on_detect[Y]`` in x + lag, with a lag of
                         RB also ``open_detect[X]``; ``stuck_on_fault_o[Y]`` (and then
                         ``open_fault_o[X]``) and every drive and the master enable low
                         from x + lag + 1 until the end; no other flag
wiring_shorted           the same with A and B shorted: ``stuck_on_detect[Y]`` in x +
                         lag, nothing ever on X
wiring_short_to_master   an output's readback shorted to the master enable's from reset,
                         with and without commands, and crossed with it: the master
                         enable's first rise shows on A while A is low:
                         ``stuck_on_detect[A]`` in 1 + lag, everything low from 2 + lag;
                         crossed with a lag of RB also ``master_open_detect`` (the master
                         enable's readback shows A) and its flag
master_open              the master enable's readback low from reset:
                         ``master_open_detect`` in 1 + RB; appearing in a high half after
                         its window: in c + 2; in a low half: in the first checked cycle
                         after the next rise; each time ``master_open_fault_o`` and
                         everything low one cycle later and for a period after
master_stuck_on          the master enable's readback high from reset: seen after its
                         first fall, ``master_stuck_on_detect`` in HP + 1 + RB; appearing
                         in a low half after its window: in c + 2; in a high half: in the
                         first checked cycle after the next fall; the same effects
wiring_mid_run           crossed pairs, shorted pairs and shorts to the master enable
                         appearing at random places of the frame while the outputs run
                         (with jitter): the first verdict on a readback involved, within
                         HP + RB cycles of the fault; a global verdict stops everything
                         one cycle later, an open verdict alone latches only its output
                         off; prints the longest time to the first verdict
slot_stagger             120 random commands over many frames, with stops, restarts
                         shortly after a stop, re-commands and every output running at
                         the end: the stagger watch on every edge; prints the slot edges,
                         stop edges and exact halves checked and the least separation of
                         slot edges of two sources
=======================  ================================================================

System tests
============

``tb_glint_vital_system``. The scan program pops an input byte (track and
point status), combines it with ANL, ORL and XRL, pushes the command byte
with ``MOV R7,A`` and jumps back; the sender BFM feeds random input bytes.

=======================  ================================================================
test                     what it shows
=======================  ================================================================
sys_scan                 hundreds of scans: every flit as the instruction-set model
                         predicts, every drive, the master enable and every credit pulse
                         as the driver model predicts from those flits; no fault, no
                         stale; every output energized and de-energized at least once
sys_trip_illegal         after a random number of scans the program branches, on a
                         chosen input byte, to an illegal opcode: ``fail_safe_o``, and
                         every drive and the master enable low one clock after
                         ``healthy_i`` falls and until the end of the run (at least four
                         periods); no flit after the trip
sys_trip_watchdog        the sender withholds input, the program stalls on a pop and
                         sends nothing, the solver's watchdog trips: the same checks (on
                         vsys_short the command has expired by then and only the master
                         enable still runs)
sys_stale                the sender pauses longer than REFRESH_CYCLES and shorter than
                         WDOG_CYCLES: ``stale_o`` and the drives off at the predicted
                         cycles (f + R + 2), the master enable goes on, the next push
                         energizes each of its outputs on its next slot
sys_reset_in_operation   reset of solver, driver, sender and field at random cycles with
                         flits and credits in flight: everything restarts, S back to
                         SENDER_CREDITS, no fault after release
=======================  ================================================================

The process that checks the solver's flits runs at the falling edge, where
the monitor moves its cycle count on; it reads that count through a
clocking block, which samples it before the edge, so each flit is stamped
with its own cycle whatever order the simulator runs the two processes in.
A copy of the bench that makes the process run after the monitor's (a
``#0`` after its event) still passes; the same copy of the old bench, which
read the count directly, fails sys_trip_watchdog by one cycle.

Gate-level test
===============

``tb_glint_vital_driver_gate`` (``tests/gate/``), for ``make gate
BLOCK=glint_vital_driver``, on the driver's default parameters. Icarus cannot
run the cycle model's class, so the bench takes its stimulus and its expected
outputs from vectors: ``glint_vital_gate_vectors`` (Verilator) runs
``glint_vital_model`` over a scenario on the seed and a field that follows
the expected drives (each line 0 to 5 cycles late), and writes one word per
cycle with the inputs applied in it and every output the model expects in
it; its Icarus twin of the same module name
(``glint_vital_gate_vectors_icarus.sv``) reads the file.
The scenario: reset from time 0 (the netlist starts from X), two outputs
energized by one flit, more by later flits, all eight, a cleared bit and
its restart, refreshes; an open readback on one output; ``healthy_i`` low
for one cycle and flits after it; a reset in operation and a crossed pair
of readbacks from before the commands; another reset and the master
enable's readback open (odd seeds) or stuck-on (even seeds). The bench
applies each cycle's inputs 4 ns after the edge and compares every output at
the falling edge, named port by port, and fails on any unknown output in
any cycle, in reset and from its release on. The vectors fail to build if
the scenario misses any of those cases.

=================  =====================================================================
run                what
=================  =====================================================================
gate_vital (RTL)   the regression build ``gate_vital_rtl`` (seeds 1 to 3): the RTL in
                   Verilator against the vectors of its seed; ``make gate`` runs it
                   once per seed to write the vectors
gate_vital (gate)  ``make gate BLOCK=glint_vital_driver``: the synthesized
                   (``GATE_NETLIST=.../1_2_yosys.v``) or the routed netlist in Icarus
                   with the kit's cell models (``-DFUNCTIONAL``, unit delays), the same
                   vectors
=================  =====================================================================

Targets
=======

The specification's targets and the tests that measure them; each test
prints its figure.

======================================  ============================================================
figure                                  measured by
======================================  ============================================================
command flit to first edge (start)      cmd_latency (every output, both ends of the wait and
                                        random positions, against HP + 2), phase_keep,
                                        freshness_recovery, sys_stale
command flit to drive off               cmd_latency (2 clocks, a high half cut short too)
``healthy_i`` low to everything         health_loss_phase, sys_trip_illegal, sys_trip_watchdog;
stopped                                 the harness's assertion in every test
global fault, expiry and open fault     stuck_on_idle, stuck_on_toggling, protocol_fault,
to their stop                           master_open, master_stuck_on, wiring_crossed,
                                        wiring_shorted, wiring_short_to_master,
                                        freshness_expiry, open_circuit
credit returned; flits accepted         credit_return
toggle half period                      half_period, the stagger watch in every test
slot edges of two sources               slot_stagger, the stagger watch in every test
readback window                         readback_window_edge
wiring faults: the cycles of the        wiring_crossed, wiring_shorted, wiring_short_to_master,
Wiring faults table                     master_open, master_stuck_on; appearing later:
                                        wiring_mid_run
======================================  ============================================================

Cover points
============

Each name is a ``cover property`` of that label: those starting
``cp_sys_`` in the system bench, the others in the unit bench.

=============================  ===============================================================
cover point                    event
=============================  ===============================================================
cp_flit_back_to_back           flits taken in two consecutive cycles
cp_flit_with_credit_pulse      a flit taken while ``cmd_credit_o`` is high
cp_protocol_violation          a flit while S = 0
cp_flit_upper_bits             a flit taken with a bit at or above NUM_OUTPUTS set
cp_energize                    a command bit rises while its output is idle
cp_deenergize_high             a command bit falls while its drive is high
cp_recommand_running           a flit taken that keeps a running output's bit set
cp_all_outputs_running         every output runs in the same cycle
cp_fresh_last_cycle            a flit taken with ``fresh_count`` = REFRESH_CYCLES - 1
cp_expiry_clear                ``expired`` with no flit taken and a non-zero command
cp_flit_in_expiry_cycle        a flit taken in an expiry cycle
cp_recover_after_stale         a command bit rises while ``stale_o`` is high
cp_readback_lag_max            ``readback_sync[n]`` first shows the new level in the cycle
                               in which ``settle_count[n]`` reaches READBACK_CYCLES
cp_open_late_rise              ``open_detect`` in the first checked cycle after a rise
cp_open_mid_half               ``open_detect`` later in a high half
cp_stuck_on_late_fall          ``stuck_on_detect`` in the first checked cycle after a fall
cp_stuck_on_idle               ``stuck_on_detect`` on an output whose command bit is 0
cp_stuck_on_after_stop         ``stuck_on_detect`` while a latched flag already holds
                               ``stop_all``
cp_open_and_stuck_on           ``open_detect`` and ``stuck_on_detect`` on two outputs in one
                               cycle
cp_health_loss_drive_high      ``healthy_i`` low while a drive is high
cp_health_loss_before_rise     ``healthy_i`` low while an output runs with its drive low in
                               the cycle of its slot
cp_health_loss_before_fall     ``healthy_i`` low while an output runs with its drive high in
                               the cycle of its slot
cp_health_return               ``healthy_i`` high again while ``health_lost_o`` is high
cp_flit_after_stop             a flit taken while ``stop_all`` is high
cp_reset_while_running         ``rst_ni`` falls while a drive is high
cp_reset_with_fault            ``rst_ni`` falls while a sticky flag is set
cp_start_wait_max              a flit energizes an idle output in the cycle of its slot, so
                               it waits HP + 1 clocks
cp_start_wait_min              a flit energizes an idle output in the cycle before its slot,
                               so it rises 2 clocks later
cp_all_sources_toggle          every output and the master enable run in the same cycle
cp_stop_edge_off_slot          a high drive stops in a cycle that is not its slot's
cp_expiry_stop_running         ``expiry_stop`` while a drive is high
cp_restart_short_low           a drive rises less than HP after a stop edge (the stagger
                               watch counts it)
cp_slot_edges_adjacent         slot edges of two sources exactly SC apart (counted by the
                               stagger watch)
cp_master_readback_checked     the master enable's readback matches a high master enable in
                               its first checked cycle after the rise
cp_master_open_at_start        ``master_open_detect`` in cycle 1 + RB of the frame
cp_master_open_running         ``master_open_detect`` while a drive is high
cp_master_stuck_on_after_fall  ``master_stuck_on_detect`` in the first checked cycle after a
                               fall of the master enable
cp_master_stuck_on_low_half    ``master_stuck_on_detect`` later in a low half
cp_crossed_stuck_on            a stuck-on verdict on a crossed readback
cp_crossed_open_and_stuck_on   open on one crossed readback and stuck-on on the other in one
                               cycle (lag RB)
cp_crossed_open_first          an open verdict on a crossed readback with no global flag
                               latched and no stuck-on verdict
cp_shorted_stuck_on            a stuck-on verdict on a shorted readback
cp_short_to_master_stuck_on    a stuck-on verdict on an output readback shorted to the master
                               enable's
cp_sys_command_change          a solver flit changes the driver's command
cp_sys_trip_illegal            the solver trips on an illegal opcode while the master enable
                               runs
cp_sys_trip_watchdog           the solver trips on its watchdog while the master enable runs
cp_sys_stale                   the driver's command expires while the solver runs
cp_sys_reset_in_scan           ``rst_ni`` falls while a drive runs and a flit or a credit is
                               in flight
=============================  ===============================================================

Formal proofs
=============

``make formal`` runs ``tests/formal/glint_vital_driver.sby``: SymbiYosys in
prove mode (k-induction with yices), with every input free but reset in
the first cycle. The checker keeps its own model of the specification and
ties it to the observation nets by lemmas proved in every task. Groups:
``health`` (``healthy_i`` low stops every drive and the master enable the
next clock and holds them to reset), ``global`` (every flag sticky and set
by its own cause; a global fault stops everything), ``run`` (a drive
toggles only after a cycle in which it was commanded, fresh, healthy and
fault-free), ``frame`` (every half exactly HALF_PERIOD_CYCLES, slot edges
only on their slots and at least READBACK_CYCLES + 1 apart, start within
HALF_PERIOD_CYCLES + 1 clocks) and ``credit`` (credit conservation, a credit
exactly the cycle after a taken flit), at the default build and at a small
one (3 outputs, 16, 3, 64, 1), the frame also at two more; a cover task
reaches every antecedent. Not proved: the separation of stop edges (the
specification limits separation to slot edges), the wiring faults'
detection cycles (the unit bench's wiring tests check them), the
synchronizer beyond two ideal flops.

The same properties run as concurrent SVA bound into the unit bench: in its
build ``vital_default`` (file list ``tests/formal/glint_vital_driver_tb.f``),
on every unit test of that build, and in the build
``formal_sva_vital_small`` of ``tests/cases/formal_sva_vital.list``, which
also runs the sample of tests the twins were first run on at the default.

Mutants
=======

``make mutants`` runs the 30 deliberate one-line faults of
``tests/mutants/glint_vital_driver.tsv`` (15 control, 15 data, drawn once
with shuf over the driver's units and ``glint_sync``), each in its own copy,
against the test its row names.
