=============================================================
glint_event_recorder: timestamped input-change event recorder
=============================================================

.. contents::
   :local:
   :depth: 2

Overview
========

glint_event_recorder keeps the juridical record of an interlocking: every
change of a track or point status byte on the solver's input channel, with
the time it arrived, for a post-mortem after a fail-safe trip. It taps a
credit channel passively (valid, data and credit are all inputs; it drives
nothing on the channel), compares each flit with the last byte of its slot,
and writes one 64-bit event per change into a circular buffer of DEPTH
events in RAM. A freeze input (the solver's or the pair's ``fail_safe_o``)
records a FREEZE event and stops recording; a diagnostic host reads the
events out, oldest first, over APB3 at any time, before or after the freeze.

The block needs ``glint_event_pkg``, the RAM wrapper ``glint_ram``, the
shared APB adapter ``glint_apb_slave`` (*glint_apb_slave: shared APB3 slave
port*) and the assertion macros of ``glint_assert.svh``; none of the
solver's units. The channel protocol is the solver's (*glint-solver:
interlock logic solver*, section "Credit protocol"): at most one flit per
cycle, a flit being a cycle with ``ch_valid_i`` high.

Block diagram
-------------

::

   channel (tap)                 glint_event_recorder
                   +--------------------------------------------------------------+
   ch_valid_i ---->| u_slots    slot counter, shadow table (byte + valid per slot)|
   ch_data_i  ---->|            -> flit event: INITIAL / CHANGE, slot, old, new   |
   ch_credit_i --->| (unused)                                                     |
                   | u_time     tick prescaler, TIME counter -> wrap strobe       |
   freeze_i ------>| u_builder  freeze flag, event words, collision queue (4)     |
                   |            -> queue head = RAM write, dropped-event count    |
                   |                 |                                            |
                   |                 v                                            |
                   | u_buffer   write/read pointers, COUNT, full, overwrite,      |
                   |            LOST, head bypass, read snapshot                  |
                   |             | waddr, wdata, we       ^ rdata  | raddr        |
                   |             v                        |        v              |
                   | u_ram      glint_ram DEPTH x 64 (1 write, 1 read port)       |
                   |                                                              |
                   | u_regs     register map, IRQ enable / status / threshold,   |--> irq_o
                   |            irq flop; snapshot and pop strobes to u_buffer    |
                   |                 ^ req, write, addr, wdata / rdata, error     |
                   | u_apb      glint_apb_slave (ADDR_WIDTH 8)                    |
   APB3 ---------->|                                                              |--> PRDATA,
                   +--------------------------------------------------------------+    PREADY, PSLVERR

Ports and parameters
====================

=====================  ===  =====  ==================================================
port                   dir  width  meaning
=====================  ===  =====  ==================================================
``clk_i``              in   1      clock, the channel's clock
``rst_ni``             in   1      asynchronous reset, active low; deassertion synchronous
                                   to ``clk_i`` (the integrator's reset synchronizer)
``ch_valid_i``         in   1      the tapped channel's valid wire
``ch_data_i``          in   8      the tapped channel's data wire
``ch_credit_i``        in   1      the tapped channel's credit wire (not used; see
                                   Limitations)
``freeze_i``           in   1      freeze, synchronous to ``clk_i`` (a fail-safe flop)
``psel_i``             in   1      APB3 select
``penable_i``          in   1      APB3 enable
``pwrite_i``           in   1      APB3 write
``paddr_i``            in   8      APB3 byte address
``pwdata_i``           in   32     APB3 write data
``prdata_o``           out  32     APB3 read data
``pready_o``           out  1      APB3 ready
``pslverr_o``          out  1      APB3 error
``irq_o``              out  1      OR of IRQ_STATUS AND IRQ_ENABLE
=====================  ===  =====  ==================================================

Every output comes from a flop.

==================  ==========  ==================================  ==========================================
parameter           default     legal range                         meaning
==================  ==========  ==================================  ==========================================
``NUM_SLOTS``       16          1 to 64                             flits per scan frame (slots)
``TICK_CYCLES``     50          1 to 65,536                         clock cycles per TIME tick (50: 1 us at 50 MHz)
``DEPTH``           256         16, 32, 64, 128 or 256              events in the circular buffer
``TIME_BITS``       32          4 to 32                             width of the TIME counter (WRAP period)
==================  ==========  ==================================  ==========================================

Each range is checked at elaboration with ``GLINT_STATIC_RANGE``; DEPTH must
also be a power of two: a second range check of DEPTH, whose upper limit is
256 for a power of two and 0 otherwise, refuses 48 as "DEPTH = 48 is outside
its legal range 16..0". An illegal value stops the simulators, the linters
and Yosys with the range message. TIME_BITS below
32 exists so that a bench, or an integrator with a slow tick, can see WRAP
within a short run; the timestamp field stays 32 bits, zero-extended.

The buffer of DEPTH x 64 bits is in flops for DEPTH 16, 32 and 64 (1,024 to
4,096 bits) and in two ``sram_1rw1r_32_256_8_sky130`` macros for DEPTH 128
and 256 (see RAM wrapper).

Cycle numbering
===============

Cycle t is the clock period that ends with the t-th rising edge after reset
release; the first cycle with ``rst_ni`` high is cycle 0. An input seen in
cycle t is sampled at the edge that ends cycle t ("the end of t"). A value
"in cycle t" is the value a flop holds during cycle t. The *cause cycle* of
an event is the cycle in which its input or condition holds.

Slots
=====

Flit n (n = 0, 1, 2, ..., counted from reset) belongs to slot
``n mod NUM_SLOTS``: the first flit after reset is slot 0, and the slot
counter steps by one with each flit, wrapping after NUM_SLOTS - 1. Cycles
without a flit do not count. The shadow table holds, per slot, the byte of
the slot's last flit and a valid bit (0 after reset).

A flit in cycle t, in slot s, with byte b:

- shadow not valid: an INITIAL event (old byte 00h, new byte b);
- shadow valid with byte a, and a != b: a CHANGE event (old a, new b);
- shadow valid with byte b: no event.

In every case the shadow of slot s becomes b and valid at the end of t, even
if the event is later dropped (see Collision queue) and even after the
freeze (the shadow follows the channel; nothing is recorded after the
freeze).

Events
======

Four kinds. Each event is one 64-bit word; the timestamp is TIME in the
event's cause cycle.

==========  ====  ===================================  =========================================
kind        code  cause cycle                          slot, old, new
==========  ====  ===================================  =========================================
(none)      0     never stored; an empty read          all 0
INITIAL     1     a slot's first flit after reset      slot, 00h, the byte
CHANGE      2     a flit whose byte differs from its   slot, the shadow byte, the flit's byte
                  slot's shadow byte
WRAP        3     the first cycle in which TIME reads  0, 00h, 00h; timestamp 0
                  0 after TIME wrapped
FREEZE      4     the first cycle with ``freeze_i``    0, 00h, 00h
                  high after reset
==========  ====  ===================================  =========================================

Event word (64 bits; the host reads bits 31:0 as EVENT_LO and 63:32 as
EVENT_HI):

::

  bit   63    60 59  56 55      48 47      40 39      32 31                       0
        +-------+------+----------+----------+----------+--------------------------+
        | kind  | 0000 |   slot   | old byte | new byte |        timestamp         |
        +-------+------+----------+----------+----------+--------------------------+
  EVENT_HI [31:28] kind, [27:24] 0, [23:16] slot (0 to 63), [15:8] old, [7:0] new
  EVENT_LO [31:0] timestamp (TIME zero-extended from TIME_BITS to 32 bits)

Bits 59:56 are 0 and bits 55:54 are 0 in every event. FREEZE is recorded
once: only the first freeze cycle after reset causes it.

Time
====

A prescaler counts cycles 0 to TICK_CYCLES - 1 and steps the TIME counter
when it is at TICK_CYCLES - 1; both start at 0 after reset and never stop
(the freeze stops recording, not time). TIME is TIME_BITS wide and wraps:

::

  TIME(c) = floor(c / TICK_CYCLES) mod 2^TIME_BITS        for cycle c

With TICK_CYCLES 1, TIME(c) = c mod 2^TIME_BITS. The cycle in which TIME
goes from 2^TIME_BITS - 1 to 0 is the cause cycle of a WRAP event (its
timestamp is 0); TIME at 0 after reset is no wrap. A WRAP is recorded only
before the freeze. The host rebuilds extended time by counting WRAP events
(and reading TIME, whose value has no side effect).

::

  TICK_CYCLES 2, TIME_BITS 4
  cycle   0  1  2  3  ...  30  31  32  33  34
  TIME    0  0  1  1  ...  15  15  0   0   1
  WRAP                              ^ cause cycle 32, timestamp 0

Order within a cycle
====================

Up to three events can have the same cause cycle: a WRAP, a flit event
(INITIAL or CHANGE) and the FREEZE. They enter the collision queue in this
order: **WRAP, then the flit event, then FREEZE**. A WRAP comes first because
the flit of its cycle is stamped in the new TIME epoch; FREEZE comes last
because a flit that arrives with the freeze is recorded (it is before the
trip) and nothing after it is. From the cycle after the freeze cycle on, no
event is caused.

Collision queue
===============

Every event goes through a queue of QUEUE_DEPTH = 4 entries on its way to
the buffer; the queue's head is written into the buffer every cycle the
queue is not empty (the buffer never refuses a write). So the buffer takes
one event per clock, sustained, and a cycle with two or three causes is
absorbed by the queue and drained in the following cycles without a flit
event.

Let Q(t) be the entries in cycle t and out(t) = 1 if Q(t) > 0. In cycle t
the head leaves (written at the end of t) and the cycle's candidates, in
the order above, are accepted one by one:

- a WRAP or flit event is accepted if, with it, the entries left after the
  head leaves would be at most QUEUE_DEPTH - 1 = 3:
  ``Q(t) - out(t) + (accepted so far in t) + 1 <= 3``;
  otherwise it is **dropped and counted in LOST**;
- the FREEZE is always accepted: one entry is kept free for it, and after it
  nothing else enters.

``Q(t+1) = Q(t) - out(t) + accepted(t)``. A queue overflow needs WRAPs
faster than the gaps in the flit stream drain them (more than one event per
clock for a long stretch); with TIME_BITS 32 a WRAP comes once in 2^32
ticks. Example, TICK_CYCLES 1, TIME_BITS 4, a CHANGE every cycle: each WRAP
(every 16 cycles) adds one entry (Q goes 1, 2, 3); the third WRAP finds
Q(t) - out(t) = 2, takes its WRAP and drops that cycle's CHANGE (LOST + 1),
and so does every later WRAP while the CHANGEs go on. Dropped events leave no
gap the host can see except LOST.

The exact write cycle: an event accepted in cycle t with k entries ahead of
it in cycle t+1 (those left in the queue plus the ones accepted before it in
t) is written into the buffer at the end of cycle t + 1 + k. With an empty
queue a flit event of cycle t is written at the end of t+1, counts in
STATUS.COUNT from cycle t+2, and is readable (as the oldest event, if the
buffer held nothing) from cycle t+2.

Circular buffer
===============

DEPTH entries in ``glint_ram``, a write pointer W, a read pointer R (the
oldest event) and COUNT (0 to DEPTH). At each edge, with w = 1 if an event
is written and p = 1 if the host pops (see Readout):

- the event is written at W, and W steps by one (modulo DEPTH);
- if COUNT = DEPTH, w = 1 and p = 0 (**overwrite**): the oldest event is
  overwritten, R steps by one, COUNT stays DEPTH, LOST + 1;
- otherwise COUNT becomes COUNT + w - p, and R steps by one if p = 1.

So R steps when p = 1 or on an overwrite; a write and a pop at the same
edge on a full buffer is no overwrite and loses nothing (COUNT stays DEPTH).
FULL is COUNT = DEPTH. LOST is a 16-bit count of the events overwritten
and the events dropped by the queue, saturating at FFFFh (it can step by up
to two at one edge: one overwrite and one drop).

Freeze
======

In the freeze cycle f (the first cycle after reset with ``freeze_i`` high)
the FREEZE event, stamped TIME(f), is the last candidate accepted. From
cycle f+1 on STATUS.FROZEN reads 1, no event is caused, and the queue drains
the events accepted up to f (the FREEZE last) into the buffer; after the
FREEZE event is written no further write happens until reset. Readout
works as before; ``freeze_i`` falling changes nothing (sticky until reset).
The buffer then holds the last events up to and with the FREEZE: DEPTH - 1
events before the trip and the FREEZE, unless it held fewer.

Readout
=======

The host reads events oldest first, in the order their causes occurred
(cycle, then the order within a cycle). One event is two reads: **EVENT_LO
first, then EVENT_HI**.

- A read of EVENT_LO in setup cycle t returns the timestamp of the oldest
  event in cycle t (0 if COUNT is 0) and takes a *snapshot*: the oldest
  event's upper word (or the empty word 0 if COUNT is 0) is held for the
  next EVENT_HI read. A second EVENT_LO read replaces the snapshot.
- A read of EVENT_HI in setup cycle u returns the snapshot's upper word and
  clears the snapshot. It **pops** (p = 1 at the end of u) if the snapshot
  holds an event (kind not 0) that is still the oldest. Without a snapshot
  (no EVENT_LO since the last EVENT_HI or reset) EVENT_HI reads 0 and pops
  nothing.

The snapshot event stops being the oldest only by an overwrite (pops are
made by EVENT_HI reads, which end the snapshot): an overwrite at any edge
from the end of the EVENT_LO setup cycle t up to the edge before the end of
u marks the snapshot *stale*. The race cases:

==================================================  ===============================================
case                                                the host gets; the buffer
==================================================  ===============================================
no overwrite between EVENT_LO and EVENT_HI          the oldest event E0, whole; E0 popped
EVENT_HI in the cycle of a write on a full buffer   E0, whole (the **old** event); E0 popped, the
(the overwrite race)                                write takes E0's entry, no overwrite, no loss
an overwrite between EVENT_LO's and EVENT_HI's      E0, whole, from the snapshot; E0 was counted
edges (EVENT_LO's own edge included)                in LOST when overwritten; nothing popped: the
                                                    next EVENT_LO reads E1, the new oldest
EVENT_HI with no snapshot                           0; nothing popped
COUNT 0                                             EVENT_LO 0, EVENT_HI 0 (kind 0); nothing popped
==================================================  ===============================================

So a read pair never returns a torn event (its two words always come from
one event) and never the same event twice; after an overwrite race it may
return an event that LOST also counts.

Interrupt
=========

Three sticky bits in IRQ_STATUS, each set by a strobe in cycle t and
reading 1 from cycle t+1:

=====  ============  ==============================================================
bit    name          strobe in cycle t
=====  ============  ==============================================================
0      THRESHOLD     COUNT(t) > IRQ_THRESHOLD(t), and not so in cycle t-1 (not so
                     before cycle 0)
1      FULL          COUNT(t) = DEPTH, and COUNT(t-1) < DEPTH
2      FROZEN        t is the freeze cycle f
=====  ============  ==============================================================

A write of 1 to a bit clears it at the end of its setup cycle, unless its
strobe is high in that same cycle (the strobe wins). ``irq_o`` in cycle t+1
is the OR of IRQ_STATUS AND IRQ_ENABLE as they are in cycle t+1 (a flop
loaded with the next value of both). IRQ_ENABLE resets to 0, IRQ_THRESHOLD
to 0 (any pending event).

Register map
============

32-bit registers on word addresses; PADDR is a byte address. RO: a write
is refused with PSLVERR and changes nothing. An address outside the map, or
misaligned, answers PSLVERR (*glint_apb_slave*, section "Error cases").

======  ==============  ====  =====================================================
offset  name            kind  contents
======  ==============  ====  =====================================================
00h     ID              RO    45520100h: "ER", version 1.0
04h     CONFIG          RO    [8:0] DEPTH, [22:16] NUM_SLOTS, [29:24] TIME_BITS
08h     TICK            RO    [16:0] TICK_CYCLES
0Ch     STATUS          RO    [8:0] COUNT, [16] FULL, [17] FROZEN, [18] QUEUED
                              (the collision queue holds events not yet written)
10h     LOST            RO    [15:0] lost events, saturating
14h     TIME            RO    [TIME_BITS-1:0] TIME
18h     EVENT_LO        RO    the oldest event's bits 31:0; takes the snapshot
1Ch     EVENT_HI        RO    the snapshot's bits 63:32; pops (see Readout)
20h     IRQ_ENABLE      RW    [2:0] enables, bits as IRQ_STATUS; reset 0
24h     IRQ_STATUS      W1C   [0] THRESHOLD, [1] FULL, [2] FROZEN
28h     IRQ_THRESHOLD   RW    [8:0] threshold; reset 0
======  ==============  ====  =====================================================

Unused bits read 0; a write to them is ignored. A read returns the
register's value in its setup cycle. Only EVENT_LO and EVENT_HI reads have
a side effect, and only when they are not refused (a write to them is
refused). A refused access changes nothing.

RAM wrapper
===========

``glint_ram`` is the project's only RAM wrapper and the only place that
names a macro.

============  ===  ============  ===============================================
port          dir  width         meaning
============  ===  ============  ===============================================
``clk_i``     in   1             clock of both ports
``rst_ni``    in   1             reset of the assertions only; the array is not reset
``we_i``      in   1             write enable
``waddr_i``   in   AW            write address, AW = clog2(DEPTH)
``wdata_i``   in   WIDTH         write data
``re_i``      in   1             read enable
``raddr_i``   in   AW            read address
``rdata_o``   out  WIDTH         read data
============  ===  ============  ===============================================

Parameters WIDTH (1 to 64) and DEPTH (2 to 256, a power of two), checked at
elaboration.

- Write: ``wdata_i`` is stored at ``waddr_i`` at the end of a cycle with
  ``we_i`` high.
- Read: synchronous, one cycle of latency. With ``re_i`` high in cycle t,
  ``rdata_o`` in cycle t+1 is the word at ``raddr_i`` as the array holds it
  after the writes of earlier edges (up to the end of t-1). With ``re_i``
  low in cycle t, ``rdata_o`` in cycle t+1 is undefined.
- **Same address**: a read in cycle t of the address written at the end of
  t returns an undefined word in t+1 (the macro's two ports collide). The
  simulation model returns all-X there, which Verilator's random X
  assignment turns into random bits, so a design that used it would fail
  its tests. No design depends on it: the recorder reads that address in
  that cycle (its read port reads every cycle) but throws the word away
  (see Unit interfaces, glint_event_buffer).
- Simulation: a behavioral model (an array, a read register). In synthesis
  (``SYNTHESIS`` defined), a build of WIDTH x DEPTH up to 4,096 bits is the
  same array in flops; a larger one is ceil(WIDTH / 32) macros
  ``sram_1rw1r_32_256_8_sky130`` side by side (two for the recorder's 64
  bits), each 32 bits x 256 words, address bits above AW tied to 0: port 0
  (read-write) writes (``csb0`` = not ``we_i``, ``web0`` 0, ``wmask0`` all
  ones), port 1 (read-only) reads (``csb1`` = not ``re_i``), both on
  ``clk_i``. The macro registers its inputs at the rising edge and drives
  its read data after the falling edge (its Liberty gives ``dout1`` a
  falling-edge arc), so a flop at the next rising edge takes it: one cycle
  of latency, as the model, with half a period for the logic behind
  ``rdata_o``.

Reset
=====

``rst_ni`` resets every control flop: slot counter 0, every shadow valid
bit 0, prescaler and TIME 0, no wrap pending, not frozen, the queue empty,
W = R = 0, COUNT 0, LOST 0, no snapshot, IRQ_ENABLE, IRQ_STATUS and
IRQ_THRESHOLD 0, ``irq_o`` low, the APB outputs low. Data storage is not
reset (shadow bytes, queue entries, the RAM, the snapshot word, the
bypass word): none is read before it is written. A reset mid-burst loses
everything recorded; recording restarts from cycle 0 with INITIAL events.

Error cases
===========

========================================  ===============================================
case                                      result
========================================  ===============================================
buffer full, event written                oldest overwritten, LOST + 1 (unless a pop at
                                          the same edge)
collision queue full                      the flit event dropped, LOST + 1; WRAP and
                                          FREEZE never dropped
LOST at FFFFh                             stays at FFFFh
EVENT_HI without EVENT_LO                 0, no pop
EVENT_LO or EVENT_HI with COUNT 0         0, no pop
``freeze_i`` again, or falling            nothing (sticky until reset)
APB access outside the map, misaligned,   PSLVERR; nothing changes
or a write to an RO register
reset during an APB transfer              the transfer is lost; outputs low
========================================  ===============================================

Unit interfaces
===============

The split below is the design's; the bench sees only the top's ports and
the observation points.

glint_event_slots
  Inputs ``ch_valid_i``, ``ch_data_i``. Keeps the slot counter and the
  shadow table. Outputs, combinationally for the current cycle: ``flit``
  (a flit event is caused), its kind (INITIAL or CHANGE), slot, old and new
  byte.

glint_event_time
  Keeps the prescaler and TIME. Outputs TIME and ``wrap`` (high in a WRAP
  cause cycle; from a flop).

glint_event_builder
  Inputs the flit event, ``wrap``, TIME and ``freeze_i``. Keeps the frozen
  flag and the collision queue. Outputs the queue head with its valid bit
  (the buffer's write), the queue's occupancy, ``frozen``, the freeze
  strobe and the count of events dropped this cycle (0 or 1).

glint_event_buffer
  Inputs the write (head, valid), the dropped count, and the snapshot and
  pop-request strobes from the register file; the RAM's ``rdata``. Keeps W,
  R, COUNT, LOST, the snapshot (word, valid, stale) and the bypass register.
  The RAM reads the next R every cycle; when the write at an edge goes to
  that same address (a write into an empty buffer, or behind a pop that
  empties it) the read's word is thrown away and the oldest event comes
  from a copy of the written word for that cycle. Outputs the RAM's write
  and read ports, COUNT, FULL, LOST, EVENT_LO's value and EVENT_HI's value.

glint_ram
  As RAM wrapper above, WIDTH 64 and DEPTH DEPTH.

glint_event_regs
  Inputs the register-file side of ``glint_apb_slave``, the status values,
  the freeze strobe. Keeps IRQ_ENABLE, IRQ_STATUS, IRQ_THRESHOLD, the
  threshold and full history bits and the ``irq_o`` flop; decodes the map,
  gives ``rdata`` and ``error``, and the snapshot and pop-request strobes.

glint_apb_slave
  As *glint_apb_slave: shared APB3 slave port*, with ADDR_WIDTH 8.

glint_event_recorder
  Instances and wiring, and the parameter checks.

Observation points
==================

A bench may read, never drive, these nets of the top (for checks and cover
points; the APB registers remain the main way to check the state):

=========================  ==================================================
net                        meaning
=========================  ==================================================
``ram_we``                 an event is written into the buffer at the end of
                           this cycle
``ram_waddr``              its entry (W)
``ram_wdata``              the 64-bit event word
``queue_count``            Q, the collision queue's entries (0 to 4)
``event_count``            COUNT
``frozen``                 STATUS.FROZEN
``time_now``               TIME
=========================  ==================================================

Assertions
==========

In the modules, on the handshakes and invariants:

- COUNT within 0 to DEPTH; W - R = COUNT modulo DEPTH; FULL exactly when
  COUNT = DEPTH;
- R steps only on a pop or an overwrite, W only on a write; a pop never
  on an empty buffer;
- no write into the buffer after the FREEZE event has been written; no
  event accepted after the freeze cycle; FREEZE accepted at most once;
- the queue within 0 to 4 entries, and at most 3 that are not FREEZE;
- LOST never decreases, and steps (unless saturated) by the events dropped
  and overwritten;
- the prescaler within 0 to TICK_CYCLES - 1; TIME steps only when the
  prescaler is at TICK_CYCLES - 1;
- the slot counter within 0 to NUM_SLOTS - 1;
- the RAM wrapper: addresses within DEPTH, no X on a used control input;
- ``irq_o`` equals the OR of IRQ_STATUS AND IRQ_ENABLE in every cycle;
- the APB adapter's own (its specification, section "Error cases").

Timing
======

One clock at 50 MHz on sky130hd, slow and fast corners, every port
constrained, latest and earliest, with the solver's budgets (*glint-solver:
interlock logic solver*, section "Timing"). Channel, freeze and APB inputs
arrive up to 20 % of the period (4 ns) after the edge. Every output
(``prdata_o``, ``pready_o``, ``pslverr_o``, ``irq_o``) is a flop, valid 15 %
of the period (3 ns) after the edge, which meets the 20 % that the APB
master's or the interrupt receiver's input assumes. Paths from the inputs:
the shadow compare and the queue's accept logic (60 % of the period); the APB
decode to the pop, R's next value and the RAM's read address (60 %, less
the macro's setup). The RAM's write port is driven from flops (the queue
head, W). The macro's read data comes half a period after the rising edge
plus its access time (about 0.5 ns at SS); the head bypass mux and the
register read mux behind it take the rest of the period into the APB read
flop and the snapshot. ``rst_ni`` is released by the integrator's reset
synchronizer on ``clk_i``: its release is timed as an input launched by
that synchronizer's flop, with the same 20 %.

Every input's earliest arrival is 0: a partner's flop may change just after
the edge, and SDC would otherwise take the latest arrival as the earliest
too and credit the hold and removal checks with time the inputs do not
have. The partners time their own hold with an earliest arrival of 0, so an
output must only not change before the edge.

Targets
=======

================================================  ================================
figure                                            target
================================================  ================================
events written                                    one per clock, sustained
event written into the buffer (empty queue)       at the end of the cycle after its
                                                  cause
timestamps                                        exact: TIME of the cause cycle
APB read latency                                  2 clocks, setup and access
events read                                       one per two APB reads (four clocks)
================================================  ================================

Limitations
===========

- The credit wire is an input for a uniform tap only: the recorder records
  flits as the channel carries them, credited or not (the link monitor
  checks the protocol).
- With a sustained flit event every clock, a WRAP adds an event the queue
  can drain only in a gap; enough WRAPs without gaps overflow the queue and
  drop events (counted in LOST). At TIME_BITS 32 this takes 3 x 2^32 ticks.
- After an overwrite race a read pair can return an event that LOST also
  counts (see Readout); LOST counts events that left the buffer unread or
  were never stored, with that one exception.
- The host cannot read faster than one event per four clocks; a channel
  with more than one change per four clocks for longer than DEPTH events
  overwrites.
- TIME, not the cycle, stamps events: two events TICK_CYCLES apart or less
  may share a timestamp; their order is the buffer's.
- Slots are positional: a lost or extra flit on the channel shifts every
  later slot until reset.
