===============================================
glint_link_monitor: credit-channel link monitor
===============================================

.. contents::
   :local:
   :depth: 2

Overview
========

glint_link_monitor is a passive watchdog on one credit channel of the
system: the solver's input or output channel, the lockstep pair's, or the
vital driver's command channel. It watches the three wires of the channel
(valid, data, credit), keeps its own model of the sender's credits, and
checks the protocol, the frame sequence and the timing. Each check has a
sticky flag and a saturating counter; the first error since the last clear
is captured with its kind, cycle, flit number and byte. A diagnostic host
reads everything over APB3; ``alarm_o`` is the OR of the flags the host has
enabled.

The monitor drives nothing on the channel: all three channel wires are
inputs. Nothing it does, and nothing the host writes, can change the
channel.

The channel protocol is the solver's (*glint-solver: interlock logic
solver*, section "Credit protocol"): one flit per cycle at most, one credit
per pulse, a credit pulsed in cycle t usable by the sender from cycle t+1 on.
The sender starts with CREDITS credits.

The block needs ``glint_link_pkg``, the shared APB adapter
``glint_apb_slave`` (*glint_apb_slave: shared APB3 slave port*) and the
assertion macros of ``glint_assert.svh``; none of the solver's units.

Block diagram
-------------

::

   channel (tap)                 glint_link_monitor
                   +-----------------------------------------------------------+
   ch_valid_i ---->| u_credit     credits held, outstanding queue (stamps),    |
   ch_data_i  ---->|              no-credit, credit-overflow, credit-timeout   |
   ch_credit_i --->| u_sequence   frame position, expected sequence number,    |
                   |              sequence error                               |
                   | u_flit_timer idle-with-credit timer, flit timeout         |
                   |        | error strobes (5), flit, header, credit strobes  |
                   |        v                                                  |
                   | u_counters   cycle counter, flit/frame/credit counters,   |
                   |              error counters, first-error capture          |
                   |        |                                                  |
                   |        v                                                  |
                   | u_regs       flags (W1C), mask, clear, register map,      |--> alarm_o
                   |              alarm flop                                   |
                   |        ^ req, write, addr, wdata / rdata, error           |
                   | u_apb        glint_apb_slave                              |
   APB3 ---------->|                                                           |--> PRDATA,
                   +-----------------------------------------------------------+    PREADY, PSLVERR

Ports and parameters
====================

=====================  ===  =====  ==================================================
port                   dir  width  meaning
=====================  ===  =====  ==================================================
``clk_i``              in   1      clock, the channel's clock
``rst_ni``             in   1      asynchronous reset, active low; deassertion synchronous
                                   to ``clk_i`` (the integrator's reset synchronizer)
``ch_valid_i``         in   1      the channel's valid wire (sender to receiver)
``ch_data_i``          in   8      the channel's data wire
``ch_credit_i``        in   1      the channel's credit wire (receiver to sender)
``psel_i``             in   1      APB3 select
``penable_i``          in   1      APB3 enable
``pwrite_i``           in   1      APB3 write
``paddr_i``            in   8      APB3 byte address
``pwdata_i``           in   32     APB3 write data
``prdata_o``           out  32     APB3 read data
``pready_o``           out  1      APB3 ready
``pslverr_o``          out  1      APB3 error
``alarm_o``            out  1      OR of the flags enabled in MASK
=====================  ===  =====  ==================================================

Every output comes from a flop.

==========================  ==========  ======================  ==========================================
parameter                   default     legal range             meaning
==========================  ==========  ======================  ==========================================
``CREDITS``                 4           1 to 16                 the sender's initial credits
``FRAME_FLITS``             8           1 to 64                 flits per frame
``SEQ_BITS``                4           1 to 8                  width of the frame sequence number
``FLIT_TIMEOUT_CYCLES``     4,096       16 to 16,777,216        longest wait of a sender that holds a credit
``CREDIT_TIMEOUT_CYCLES``   4,096       16 to 16,777,216        longest wait of a flit for its credit
==========================  ==========  ======================  ==========================================

Each range is checked at elaboration with ``GLINT_STATIC_RANGE``: an
out-of-range value stops the simulators, the linters and Yosys with the
range message. The APB adapter is built with ``ADDR_WIDTH`` 8.

Cycle numbering
===============

Cycle t is the clock period that ends with the t-th rising edge after reset
release; the first cycle with ``rst_ni`` high is cycle 0. An input seen in
cycle t is sampled at the edge that ends cycle t. The *cause cycle* of an
error is the cycle in which its condition holds on the inputs and the
monitor's state; its flag, counter, capture and ``alarm_o`` show in cycle
t+1, the cycle after the cause.

The cycle counter CYCLE reads t in cycle t: it is 0 in cycle 0 and counts
every clock, wrapping at 2^32.

Checks
======

Let H(t) be the credits the sender holds in cycle t, in the monitor's model:
H(0) = CREDITS, and from cycle to cycle

::

  H(t+1) = H(t) - taken(t) + returned(t)
  taken(t)    = ch_valid_i(t) and H(t) > 0          (a flit spends a credit)
  returned(t) = ch_credit_i(t) and H(t) < CREDITS   (a credit comes back)

so H stays within 0 to CREDITS whatever the channel does. The
*outstanding* flits are the CREDITS - H(t) flits whose credits have not come
back, oldest first; a returned credit belongs to the oldest.

=====  =================  ==============================================================
bit    check              cause in cycle t
=====  =================  ==============================================================
0      NO_CREDIT          ``ch_valid_i`` while H(t) = 0: a flit sent with no credit held
                          (a credit returned in the same cycle does not count: it is
                          usable only from t+1)
1      CREDIT_OVERFLOW    ``ch_credit_i`` while H(t) = CREDITS: a credit returned beyond
                          CREDITS (a flit in the same cycle does not count: its credit can
                          come back at t+1 at the earliest)
2      SEQUENCE           a frame's first flit whose sequence number is not the previous
                          frame's plus one (see Sequence)
3      FLIT_TIMEOUT       the FLIT_TIMEOUT_CYCLES-th cycle in a row in which the sender
                          holds a credit (H > 0) and sends nothing (see Flit timeout)
4      CREDIT_TIMEOUT     an outstanding flit sent in cycle s reaches t = s +
                          CREDIT_TIMEOUT_CYCLES without its credit coming back in cycles
                          s+1 to t (see Credit timeout)
=====  =================  ==============================================================

The bit is the check's position in FLAGS, MASK and the capture's kind set;
the kind code of a check is its bit number. A flit with no credit is not
added to the outstanding flits (there is no room); an overflowing credit
takes no flit off.

Sequence
--------

Every flit on the wire counts toward the frame, with or without a credit:
the frame position P starts at 0 after reset and steps by one with each
flit, modulo FRAME_FLITS. A flit with P = 0 is a frame's first flit (a
*header*); its sequence number is ``ch_data_i[SEQ_BITS-1:0]``.

- The first header after reset sets the expected number to its own plus one
  (modulo 2^SEQ_BITS); it is never an error.
- Every later header is an error if its number differs from the expected
  one. Either way the expected number becomes the received number plus one:
  the monitor resynchronizes on the received value, so one break counts once
  and the frames after it are checked against the new numbering.

With FRAME_FLITS = 1 every flit is a header.

::

  FRAME_FLITS 4, SEQ_BITS 4; headers underlined (^)
  flit       0   1   2   3   4   5   6   7   8   9  10  11  12
  P          0   1   2   3   0   1   2   3   0   1   2   3   0
  data[3:0]  5   x   x   x   6   x   x   x   9   x   x   x   A
             ^               ^               ^               ^
  expected   -               6               7               A
  SEQUENCE   no (sets 6)     no              yes (resync: A) no

Flit timeout
------------

A cycle is *idle with credit* when H(t) > 0 and ``ch_valid_i`` is low. A
flit, or a cycle with H(t) = 0, ends a stretch of such cycles. The
FLIT_TIMEOUT_CYCLES-th idle-with-credit cycle of a stretch is the cause
cycle; the stretch then counts no further error, however long it lasts: the
check re-arms only when the stretch ends. After reset H = CREDITS, so a
sender that never starts trips the check in cycle FLIT_TIMEOUT_CYCLES - 1,
flagged in cycle FLIT_TIMEOUT_CYCLES.

::

  FLIT_TIMEOUT_CYCLES = N; sender holds credits, last flit in cycle a-1
  cycle           a-1   a    a+1  ...  a+N-2  a+N-1  a+N
  ch_valid_i      1     0    0    ...  0      0      0
  idle cycles     -     1    2    ...  N-1    N      (N+1, no new error)
  FLIT_TIMEOUT    .     .    .    ...  .      cause  flag set
  a flit in cycle a+N-1 instead: no error (the stretch had N-1 idle cycles)

Credit timeout
--------------

Each outstanding flit has its own deadline: sent in cycle s, it times out
in cycle s + CREDIT_TIMEOUT_CYCLES if no credit has taken it off by then.
Since credits return in order, only the oldest flit can lose its deadline
to a late credit, but every flit is timed: a flit behind a late one times
out on its own deadline, in its own cycle (two flits never share a cycle,
so two credit timeouts never do). A credit that comes back in cycle
s + CREDIT_TIMEOUT_CYCLES itself is in time.

::

  CREDIT_TIMEOUT_CYCLES = N; flits in cycles s and s+2, no credit back
  cycle           s   s+1  s+2  ...  s+N    s+N+1  s+N+2  s+N+3
  ch_valid_i      1   0    1    ...  0      0      0      0
  CREDIT_TIMEOUT  .   .    .    ...  cause  flag   cause  count 2
                                     (flit s)      (flit s+2)

Implementation note for the designer and the model alike: the outstanding
flits form a queue of CREDITS entries holding each flit's send stamp from a
free-running counter of W = clog2(CREDIT_TIMEOUT_CYCLES + 1) bits; an
expiry pointer marks the oldest flit not yet timed out, and only that
entry's age (stamp difference modulo 2^W) is compared with
CREDIT_TIMEOUT_CYCLES, every cycle. Its age never exceeds
CREDIT_TIMEOUT_CYCLES, so the modulo difference is exact.

Same-cycle errors
-----------------

Several checks can cause in the same cycle (a header with no credit and a
wrong number; a credit overflow beside a flit; a flit timeout and a credit
timeout). Each sets its own flag and counts in its own counter. The capture
records them all in its kind set and names the lowest bit as the kind: the
priority is NO_CREDIT, CREDIT_OVERFLOW, SEQUENCE, FLIT_TIMEOUT,
CREDIT_TIMEOUT.

Counters and capture
====================

All counters are 16 bits, start at 0 after reset and saturate at FFFFh,
never wrap:

- FLIT_COUNT: every flit on the wire (``ch_valid_i``), with or without credit;
- FRAME_COUNT: every header;
- CREDIT_COUNT: every credit pulse, overflowing ones too;
- one error counter per check, counting its cause cycles.

The *flit number* is a separate free-running 16-bit count of the flits since
reset that wraps and is never cleared: the number of flits seen before the
current cycle. FLIT_COUNT and the flit number agree until the first clear or
saturation.

First-error capture: in the first cause cycle after reset or after a capture
clear, the capture loads, for cycle t:

- the kind (lowest bit of the kind set) and the kind set;
- the stamp: CYCLE in cycle t;
- the flit number in cycle t (for a flit in t: that flit's number);
- the byte: ``ch_data_i`` if ``ch_valid_i`` is high in t, else 00h;
- and its valid bit.

It then holds until the host clears it. Later errors change only flags and
counters. A capture clear with no error in its cycle returns every field to
its reset value: CAPTURE_INFO, CAPTURE_CYCLE and CAPTURE_FLIT read 0 until
the next error.

Clears and their races
----------------------

The host clears with W1C writes: a 1 written to a FLAGS bit clears that flag;
a write to CLEAR with bit 0 set clears every counter of the list above (the
flit, frame and credit counters and the five error counters), with bit 1 set
clears the capture. CYCLE and the flit number are never cleared: they are
the time base of the capture and of the credit timeout's stamps. A new event wins over a clear in the same cycle, so that no
error is ever lost:

==================================  ===========================================
same cycle                          result in the next cycle
==================================  ===========================================
flag cleared, its check causes      flag set
counters cleared, a counted event   that counter 1, the others 0
capture cleared, an error causes    capture holds the new error
==================================  ===========================================

The write acts at the end of its APB setup cycle (*glint_apb_slave*,
section "Transfer"); the event that races it is an event of that cycle.

alarm_o
-------

``alarm_o`` in cycle t+1 is the OR of FLAGS AND MASK as they are in cycle
t+1; it comes from a flop loaded with the next value of both, so it rises in
the cycle after the cause, together with the flag, and falls in the cycle
after the clear or mask write that removes its last enabled flag. MASK
resets to all five bits set: every check raises the alarm until the host
masks it.

Register map
============

32-bit registers on word addresses; PADDR is a byte address. RO: a write
is refused with PSLVERR and changes nothing. An address outside the map,
or misaligned, answers PSLVERR (*glint_apb_slave*, section "Error cases").

======  ==================  ====  =====================================================
offset  name                kind  contents
======  ==================  ====  =====================================================
00h     ID                  RO    4C4D0100h: "LM", version 1.0
04h     CONFIG              RO    [4:0] CREDITS (16 reads as 10h), [11:8] SEQ_BITS,
                                  [22:16] FRAME_FLITS
08h     FLAGS               W1C   [4:0] the sticky flags, bits as in Checks
0Ch     MASK                RW    [4:0] alarm enables; reset 1Fh
10h     CLEAR               W1    [0] clear all counters, [1] clear the capture; reads 0
14h     CREDIT_MODEL        RO    [4:0] H, the credits the sender holds;
                                  [12:8] outstanding flits, CREDITS - H
18h     FLIT_COUNT          RO    [15:0]
1Ch     FRAME_COUNT         RO    [15:0]
20h     CREDIT_COUNT        RO    [15:0]
24h     ERR_NO_CREDIT       RO    [15:0] counter of bit 0
28h     ERR_OVERFLOW        RO    [15:0] counter of bit 1
2Ch     ERR_SEQUENCE        RO    [15:0] counter of bit 2
30h     ERR_FLIT_TIMEOUT    RO    [15:0] counter of bit 3
34h     ERR_CREDIT_TIMEOUT  RO    [15:0] counter of bit 4
38h     CAPTURE_INFO        RO    [31] valid, [20:16] kind set, [10:8] kind, [7:0] byte
3Ch     CAPTURE_CYCLE       RO    [31:0] the stamp
40h     CAPTURE_FLIT        RO    [15:0] the flit number
44h     CYCLE               RO    [31:0] the cycle counter
======  ==================  ====  =====================================================

Unused bits read 0, and a write to them is ignored. A read returns the
register's value in the setup cycle of the transfer (the value at the end of
that cycle's edge is not yet in). A read has no side effect.

Reset
=====

``rst_ni`` resets every flop of the block: H = CREDITS, no outstanding
flit, frame position 0, no header seen, timers idle, every counter,
flag and the capture 0 (invalid), MASK 1Fh, CYCLE 0, ``alarm_o`` low, the
APB outputs low. The outstanding queue's stamp storage is the only state
left unreset: no entry is read unless it is outstanding. The monitor and the
channel it watches reset together; a monitor reset while the channel runs
restarts the model from CREDITS and will flag what follows as the model then
sees it.

Error cases
===========

========================================  ===============================================
case                                      result
========================================  ===============================================
any check                                 flag, counter, capture if first, alarm if masked in
flit with no credit                       NO_CREDIT; the flit still counts (flit, frame
                                          position, header); H stays 0
credit beyond CREDITS                     CREDIT_OVERFLOW; counted in CREDIT_COUNT; H stays
                                          CREDITS
counter at FFFFh                          stays at FFFFh
APB access outside the map, misaligned,   PSLVERR; nothing changes
or a write to an RO register
reset during an APB transfer              the transfer is lost; outputs low
========================================  ===============================================

Unit interfaces
===============

The split below is the design's; the bench sees only the top's ports and
the observation points.

glint_link_credit
  Inputs ``ch_valid_i``, ``ch_credit_i``, and the cycle. Keeps H, the
  outstanding queue with its stamps and expiry pointer. Outputs H and the
  outstanding count, strobes ``no_credit``, ``overflow``,
  ``credit_timeout``, and ``holds_credit`` (H > 0) for the flit timer.

glint_link_sequence
  Inputs ``ch_valid_i``, ``ch_data_i``. Keeps the frame position, the
  header-seen bit and the expected number. Outputs strobes ``header`` and
  ``sequence_error``.

glint_link_flit_timer
  Inputs ``ch_valid_i`` and ``holds_credit``. Keeps the idle count and the
  fired bit. Outputs the strobe ``flit_timeout``.

glint_link_counters
  Inputs the flit, header and credit strobes, the five error strobes,
  ``ch_valid_i``/``ch_data_i`` for the capture, the clear strobes. Keeps
  CYCLE, the flit number, the counters and the capture.

glint_link_regs
  Inputs the register-file side of ``glint_apb_slave`` and the error
  strobes. Keeps FLAGS, MASK and the ``alarm_o`` flop; decodes the map,
  gives ``rdata`` and ``error``, and the clear strobes to the counters.

glint_apb_slave
  As *glint_apb_slave: shared APB3 slave port*, with ADDR_WIDTH 8.

glint_link_monitor
  Instances and wiring, and the parameter checks.

Observation points
==================

A bench may read, never drive, these nets of the top (for checks and cover
points; the APB registers remain the main way to check the state):
``u_credit.credits_q`` (H), ``error_strobes`` (the five cause strobes of the
current cycle, bits as in Checks), and ``u_counters.cycle_q`` (CYCLE).

Assertions
==========

In the modules, on the handshakes and invariants:

- H within 0 to CREDITS; outstanding count + H = CREDITS;
- the expiry pointer never passes the queue's tail, and the age of the entry
  it marks never exceeds CREDIT_TIMEOUT_CYCLES;
- a counter never decreases except by a clear, and never wraps;
- a flag falls only in the cycle after a W1C write of its bit with no cause;
- ``alarm_o`` equals the OR of FLAGS AND MASK in every cycle;
- the capture changes only in its first cause cycle after a clear or reset,
  or on a clear;
- the APB adapter's own (its specification, section "Error cases").

Timing
======

One clock at 50 MHz on sky130hd, slow and fast corners, every port
constrained, latest and earliest, with the solver's budgets (*glint-solver:
interlock logic solver*, section "Timing"). Channel and APB inputs arrive
up to 20 % of the period (4 ns) after the edge, and the paths from them have
60 % of the period: the H update, the queue's compare (one W-bit subtract
and compare), the sequence compare, and the register read mux of 18 words,
each one stage with no add chained after another. ``rst_ni`` is released by
the integrator's reset synchronizer on ``clk_i``: its release is timed
(recovery and removal at every flop) as an input launched by that
synchronizer's flop, with the same 20 %. Every output (``prdata_o``,
``pready_o``, ``pslverr_o``, ``alarm_o``) is a flop, valid 15 % of the
period (3 ns) after the edge, which meets the 20 % that the APB master's
or the alarm receiver's input assumes.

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
every check flags                                 in the cycle after its cause
flits monitored                                   one per clock, none missed
timeouts                                          at their exact cycle (above)
APB read latency                                  2 clocks, setup and access
================================================  ================================

Limitations
===========

- The monitor cannot tell a slow receiver from a lost credit: both are a
  credit timeout.
- The flit number and CYCLE wrap (16 and 32 bits); the capture's stamp is
  exact within one wrap of CYCLE.
- The monitor checks one channel; a second channel needs a second instance.
- Resynchronization counts a renumbering (a skipped or repeated number) once,
  but a single corrupted number twice: the corrupted header, and the next
  header, which is checked against the corrupted number plus one.
