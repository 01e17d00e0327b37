===============================
glint_event_recorder: test plan
===============================

.. contents::
   :local:
   :depth: 1

Tests of the timestamped input-change event recorder, written from its
specification, *glint_event_recorder: timestamped input-change event
recorder*, and from *glint_apb_slave: shared APB3 slave port*; "the
specification" below is the first.

Approach
========

As in the solver's test plan, section "Approach": module-based SystemVerilog
on Verilator (``--binary --timing --assert``), self-checking tests, expected
values from the bench's own model or from an expectation written in the
test from the specification, never from the design. Every test has a cycle
watchdog (the shared checker's cycle limit and ``run_cycle_watchdog``), runs
from random initial state (``--x-initial unique``,
``+verilator+rand+reset+2``), prints its seed and its measured figures and
ends with ``TEST PASSED`` or ``TEST FAILED``; ``+TEST=<name>`` and
``+SEED=<n>`` select the test and the seed, ``+TRACE`` prints one line per
cycle.

Two expectations stand behind every verdict:

- **the cycle model** (``glint_event_model``), written from the
  specification's sections Slots, Events, Time, Order within a cycle,
  Collision queue, Circular buffer, Freeze, Readout, Interrupt, Register map
  and Reset. Given the recorder's inputs at each clock edge (channel valid
  and data, ``freeze_i``, the APB pins) it predicts, for every cycle,
  ``prdata_o``, ``pready_o``, ``pslverr_o`` and ``irq_o`` and the
  observation nets ``ram_we``, ``ram_waddr``, ``ram_wdata``,
  ``queue_count``, ``event_count``, ``frozen`` and ``time_now``. So every
  word the host reads (events, STATUS, LOST, TIME, IRQ_STATUS and the rest)
  is compared in the cycle it is returned, and every event word in the
  cycle it is written;
- **expectations in the tests**: typed-in register values (ID 45520100h,
  CONFIG and TICK from the parameters), PSLVERR per address from the
  register map, the exact timestamp of every event written and of every
  event read (TIME of its cause cycle by the specification's formula
  floor(c / TICK_CYCLES) mod 2^TIME_BITS, from the bench's own cycle count,
  not from the model's prescaler), FULL and the LOST figure after a burst
  into an unread buffer (writes - DEPTH + drops), one FREEZE last in the
  readout, no event after the freeze, slot 0's INITIAL first after a reset,
  extended time (rebuilt from WRAP events) never going back in a readout
  with nothing lost, a directed race or stale read counted where the test
  aimed at it, and the APB read latency of every read.

Environment
===========

``tests/glint_event_recorder/`` holds the block's benches; each folder's
``tb.f`` starts with ``-f rtl/glint_event_recorder.f`` (the system bench's
with ``-f rtl/glint_solver.f`` before it).

===================================  ============================================================
piece                                what it does
===================================  ============================================================
``glint_event_model_pkg``            the cycle model above, the specification's encodings,
(``common/``)                        register offsets and figures typed in, and the timestamp
                                     formula
``glint_event_checker``              the monitor of both benches: steps the model at each edge
(``common/``)                        on the recorder's inputs, compares every output and
                                     observation net in the middle of every cycle (outputs low
                                     in reset), checks every timestamp, counts the figures and
                                     holds the shared ``cp_`` cover points
sender BFM (``tests/common``)        the tapped channel's valid and data, random gaps; the unit
                                     bench returns each credit one cycle after its flit, so a
                                     flit can come on every clock
APB master BFM (``tests/common``)    the host: one transfer per call, its own protocol checks
                                     (PREADY only in an access cycle, PSLVERR with PREADY,
                                     PRDATA known) and the setup and ready edges for the
                                     latency figure
``tb_glint_event_recorder``          the unit bench: recorder, sender, APB master, checker; the
(``unit/``)                          bench's own byte generator with its per-slot last byte
                                     (change percent per test); a host process issuing read
                                     pairs, lone EVENT_HI and EVENT_LO reads and status reads
                                     while the channel runs; one APB user at a time
``tb_glint_event_system``            the system bench: a real glint_solver (IN_CREDITS 4,
(``system/``)                        OUT_CREDITS 4, WDOG_CYCLES 4096) with the code-store model
                                     and the receiver BFM; the sender BFM on its input channel,
                                     which the recorder taps (credit wire included);
                                     ``freeze_i`` is the solver's ``fail_safe_o``
===================================  ============================================================

The system bench's scan program pops a track, a point and a request byte and
pushes a command; the point byte C3h sends it to an illegal opcode (the trip
of ``sys_trip_illegal``), and a feed that stops lets the watchdog trip.

Regression lists
================

In the format of the solver's test plan, section "Regression lists".

=========================  ===============  =======================================================
list                       build            parameters
=========================  ===============  =======================================================
``event_recorder_unit``    er_default       NUM_SLOTS 16, TICK_CYCLES 50, DEPTH 256, TIME_BITS 32
                                            (the defaults; macro-mapped in synthesis)
``event_recorder_unit``    er_min           1, 1, 16, 4: every parameter at its minimum
                                            (flop-mapped), a WRAP every 16 cycles
``event_recorder_unit``    er_flops         7, 3, 64, 6: the largest flop-mapped DEPTH, odd
                                            slots, WRAP every 192 cycles
``event_recorder_unit``    er_macro         64, 2, 128, 5: the smallest macro-mapped DEPTH,
                                            the most slots
``event_recorder_unit``    er_max           64, 65,536, 256, 32: the slowest tick
``event_recorder_system``  ersys_default    NUM_SLOTS 3 (the scan frame), 50, 256, 32
``event_recorder_system``  ersys_small      3, 1, 16, 8: the buffer overwritten before the
                                            trip, WRAPs in the run
=========================  ===============  =======================================================

In simulation ``glint_ram`` is the behavioral model at every DEPTH; the
flop-mapped and the macro-mapped builds differ only in synthesis (the
specification, section "RAM wrapper").

Runs: the eleven common unit tests at seeds 1 and 2 on er_default, er_min,
er_flops and er_macro; ``wrap`` at seeds 1 and 2 on the three builds with a
short WRAP period; ``collide`` on er_min (seeds 1 and 2), er_flops and er_macro;
``lost_saturate`` on er_min; ``slow_tick`` on er_flops
and er_max; ``per_clock``, ``registers`` and ``random`` on er_max. System
tests at seeds as listed.

Unit tests
==========

``tb_glint_event_recorder``, every test against the model in every cycle.

=================  ====================================================================
test               what it shows
=================  ====================================================================
registers          ID, CONFIG, TICK typed in; reset values of STATUS, LOST and the IRQ
                   registers (where no WRAP comes first); unused bits of IRQ_ENABLE and
                   IRQ_THRESHOLD read 0; TIME read at random points; EVENT_HI without
                   a snapshot and a read pair on an empty buffer read 0
bad_apb            60 random misaligned, unmapped and read-only accesses, reads and
                   writes, on a frozen buffer holding events: PSLVERR as the register
                   map says, PRDATA 0, COUNT unchanged; a write to EVENT_LO or
                   EVENT_HI and a misaligned EVENT_LO take no snapshot
few_changes        8 x DEPTH + 200 flits, 8 % changes, gaps 0 to 4, the host reading
                   at once; then drained; extended time order
many_changes       the same with 90 % changes and gaps 0 or 1 (overwrites)
per_clock          3 x DEPTH + NUM_SLOTS flits, one per clock, each a change: a write
                   on every clock of the burst (events per clock printed), FULL, LOST
                   = writes - DEPTH + drops; then frozen and read back to back:
                   DEPTH events
overwrite          a full buffer overwritten with the host reading, then per_clock
                   over two buffer lengths
race               a full buffer; 8 read pairs with EVENT_HI in the cycle of a write
                   (the overwrite race: the old event whole, popped, COUNT stays
                   DEPTH), 8 with a write between EVENT_LO and EVENT_HI (stale:
                   the old event whole, nothing popped, the next pair reads the new
                   oldest), 8 at random offsets; each aimed case counted
freeze             freeze mid-burst, freeze_i falling and rising again, flits after:
                   FROZEN, one FREEZE read and last, nothing recorded after
reset              12 resets at random points of bursts, freezes and APB transfers,
                   held 1 to 4 cycles; then slot 0's INITIAL first
irq                each interrupt bit alone enabled: IRQ_STATUS and ``irq_o``, W1C;
                   the THRESHOLD strobe timed to a W1C of its own cycle (the strobe
                   wins); random writes of the three registers during a stream
wrap               changes on every clock over four WRAP periods (drops at
                   TICK_CYCLES 1, LOST), then gaps; WRAP events read
collide            changes on every clock; the freeze timed to a WRAP cause cycle
                   (WRAP, CHANGE and FREEZE in one cycle: three entries after it),
                   then after a reset to a queue of three (four entries: the FREEZE
                   takes the entry kept for it); each aimed case checked on
                   ``queue_count``
lost_saturate      65,535 + DEPTH + 200 changes unread: LOST reads FFFFh
slow_tick          flits over three ticks of TICK_CYCLES: TIME and the stamps exact
random             8 rounds: random gaps, change percent, bursts, freezes and resets,
                   the host reading at random
=================  ====================================================================

Every test ends by draining the buffer and printing its figures: events
written and read, exact timestamps, overwrites, drops, races and stale reads,
and the APB read latency range.

System tests
============

``tb_glint_event_system``.

=====================  ===================================================================
test                   what it shows
=====================  ===================================================================
sys_trip_illegal       500 to 3,000 cycles of scans with 20 % changes, the host reading
                       now and then; the trip byte, the illegal opcode, ``fail_safe_o``;
                       the post-mortem: FROZEN, every event read out against the model,
                       one FREEZE last, stamped with TIME of the cycle ``fail_safe_o``
                       rose, the trip byte's CHANGE among the events
sys_trip_watchdog      the feed stops, the watchdog trips after WDOG_CYCLES; the
                       post-mortem as above
sys_overwrite_trip     90 % changes for some 24 x DEPTH cycles before the trip: the buffer
                       holds the last DEPTH - 1 events and the FREEZE
sys_reset_after_trip   three boots, each tripped (the second by the watchdog) and read
                       out; the reset restarts recording
=====================  ===================================================================

Targets
=======

The specification's targets, measured and printed by the tests named:

=========================================  ====================  ==============================
figure                                     target                measured by
=========================================  ====================  ==============================
events written                             one per clock,        ``per_clock``: writes per clock
                                           sustained             over the burst, longest run
event written into the buffer              end of the cycle      the model's per-cycle compare
                                           after its cause       of ``ram_we`` (every test)
timestamps                                 exact                 every test: each event written
                                                                 and read against the formula
APB read latency                           2 clocks              every read of every test
events read                                one per four clocks   ``per_clock``'s back-to-back
                                                                 readout (with a STATUS read
                                                                 per event: six clocks)
=========================================  ====================  ==============================

Cover points
============

Each name is the label of a ``cover property``: the ``cp_`` points of the
shared checker and the unit bench, the ``cp_ers_`` points of the system
bench.

=========================  ==================================================================
cover point                event
=========================  ==================================================================
cp_initial_written         an INITIAL event written into the buffer
cp_change_written          a CHANGE event written
cp_wrap_written            a WRAP event written
cp_freeze_written          a FREEZE event written
cp_write_run_2_depth       writes on 2 x DEPTH clocks in a row
cp_full                    COUNT = DEPTH
cp_overwrite               an overwrite of the oldest event
cp_pop_race                a pop at the edge of a write on a full buffer
cp_stale_read              EVENT_HI returns a snapshot made stale by an overwrite
cp_pop_on_full             a pop from a full buffer without a write
cp_hi_empty                EVENT_HI without a snapshot or after an empty EVENT_LO
cp_lo_empty                EVENT_LO with COUNT 0
cp_queue_drop              an event dropped by the collision queue
cp_two_causes              two events caused in one cycle
cp_three_causes            WRAP, flit event and FREEZE in one cycle
cp_wrap_with_flit          a WRAP accepted with another event of its cycle
cp_queue_four              four entries in the collision queue
cp_freeze_with_flit        the freeze cycle carries a flit
cp_freeze_again            ``freeze_i`` rises again after the freeze
cp_lost_saturated          LOST reaches FFFFh
cp_pslverr_misaligned      a misaligned access
cp_pslverr_unmapped        an access above the register map
cp_pslverr_ro_write        a write to a read-only register
cp_w1c_strobe_wins         a W1C of IRQ_STATUS in the cycle of its bit's strobe
cp_irq_threshold           ``irq_o`` from THRESHOLD alone enabled
cp_irq_full                ``irq_o`` from FULL alone enabled
cp_irq_frozen              ``irq_o`` from FROZEN alone enabled
cp_read_initial            the host reads an INITIAL event
cp_read_change             the host reads a CHANGE event
cp_read_wrap               the host reads a WRAP event
cp_read_freeze             the host reads the FREEZE event
cp_reset_in_burst          ``rst_ni`` falls with a flit or a write in flight
cp_reset_in_transfer       ``rst_ni`` falls during an APB transfer
cp_ers_trip_illegal        ``fail_safe_o`` rises with cause illegal opcode
cp_ers_trip_watchdog       ``fail_safe_o`` rises with cause watchdog
cp_ers_freeze_recorded     the FREEZE written after the solver's trip
cp_ers_post_mortem         a post-mortem read out and checked
=========================  ==================================================================

Coverage
========

``make coverage`` counts the block's lines and branches over both benches'
runs; ``tests/coverage/exclusions_glint_event_recorder.txt`` lists what is
excluded, each line with its reason. A bench's own runs are checked with
``check_coverage.py <folder> --blocks glint_event_recorder --docs
doc/event-recorder-test-plan.rst`` on a regression of the two lists built
with line, expression and user coverage.

Weaknesses
==========

- The model and the design were written from one specification; a passage
  both read the same wrong way is not found. The typed-in expectations
  above are the second opinion where the specification gives a figure.
- The comparison is on the top's ports and the specification's observation
  nets; an internal state the host cannot see (the bypass register, the
  snapshot's stale flag) is checked only through the words it produces.
- In simulation both DEPTH mappings run the same behavioral ``glint_ram``;
  the macro's own timing and its same-address collision are not simulated
  (no gate-level or macro model run here).
- ``cp_`` points are on the bench's model flags, sampled at the next edge;
  they say a case happened, the per-cycle compare says it was right.
- The system bench records only the solver's input channel; the trip
  causes run are the illegal opcode and the watchdog.
- The 65,536 tick is reached for three ticks only; a WRAP at that tick
  (2^32 ticks) is not run, the WRAP logic is run at TIME_BITS 4 to 8.
