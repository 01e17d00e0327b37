==============================================
glint_vital_driver: pulsed vital-output driver
==============================================

.. contents::
   :local:
   :depth: 2

Overview
========

glint_vital_driver drives NUM_OUTPUTS vital outputs (signal lamps, point
relays) as dynamic signals. The field circuit behind each output is energized
only while its drive toggles; a drive held at either level de-energizes it, so
a driver that stops, for whatever reason, leaves the field safe. The driver
toggles an output only while:

- its command bit is set by a fresh command from a credit channel (the
  solver's output channel, or a lockstep pair's);
- ``healthy_i`` is high and has been high since reset;
- its own readback has always agreed with its drive, no output and not the
  master enable has read back wrong in a way its own drive cannot cure, and
  the sender has honored its credits.

A separate dynamic output, the master enable, feeds the field's power
cut-off. It stops on any fault that the output drives cannot cure by
themselves going low. It has a readback of its own and is checked like an
output, since nothing else can cut the field's power when it fails.

Every output and the master enable toggle on a slot of their own in one
shared half-period frame, so no two of them ever change within
READBACK_CYCLES of each other. A readback that follows another output's drive,
through a crossed or shorted field wire, then disagrees with its own drive
in a checked cycle and is flagged (see Wiring faults).

The block is usable without the solver: it imports nothing from the solver's
package and needs none of its units. One clock domain, ``clk_i``, 50 MHz on
sky130hd; ``readback_i`` and ``master_readback_i`` are the only asynchronous
inputs.

Block diagram
-------------

::

                   +--------------------------------- glint_vital_driver ---------------------------------+
                   |                                                                                      |
    cmd_valid_i ---|-->+------------------------+  (1)          +------------------------+                |
    cmd_data_i  ---|-->| glint_vital_cmd_rx     |-------------->| glint_vital_fault_ctrl |<---------------|--- healthy_i
    cmd_credit_o <-|---| sender credits S,      |               |                        |----------------|--> stale_o
                   |   | command register       |               | sticky flags,          |----------------|--> protocol_fault_o
                   |   +------------------------+               | global stop, expiry    |----------------|--> health_lost_o
                   |        | (2)        ^ (3)                  | stop, run enables      |----------------|--> open_fault_o
                   |        v            |                      |                        |----------------|--> stuck_on_fault_o
                   |   +------------------------+  (3)          |                        |----------------|--> master_open_fault_o
                   |   | glint_vital_fresh_     |-------------->|                        |----------------|--> master_stuck_on_fault_o
                   |   | timer                  |               +------------------------+                |
                   |   +------------------------+                   | (4)            ^ (6)                |
                   |                                                v                |                    |
                   |   +------------------------+  (8)  +----------------------+   +-----------------------+
                   |   | glint_vital_frame      |------>| glint_vital_toggle   |   | glint_vital_          |
                   |   | frame counter, slots   |       | one per output, one  |-->| readback_check        |
                   |   +------------------------+       | for the master       |(5)| one per output, one   |
                   |                                    +----------------------+   | for the master        |
                   |                                        |            |         +-----------------------+
                   |   +------------------------+           |            |                 ^ (7)          |
    readback_i  ---|-->| glint_sync             |-----------|------------|-----------------+              |
    master_    ----|-->| 2 flops per readback   |           |            |                                |
    readback_i     |   +------------------------+           |            |                                |
                   +----------------------------------------|------------|--------------------------------+
                                                            v            v
                                                         drive_o    master_enable_o

==========================  ====================================================
unit                        owns
==========================  ====================================================
glint_vital_cmd_rx          the count S of credits the sender holds,
                            ``cmd_credit_o``, the command register, the
                            protocol-violation detection
glint_vital_fresh_timer     the freshness count and its expiry
glint_vital_frame           the shared frame counter and the slot strobes of
                            every output and the master enable
glint_vital_toggle          one drive flop; NUM_OUTPUTS instances for the
                            drives and one for the master enable
glint_vital_readback_check  per readback: the previous drive level, the settle
                            count of the readback window, the verdict;
                            NUM_OUTPUTS instances and one for the master enable
glint_vital_fault_ctrl      every sticky flag, the global stop, the expiry
                            stop, the run enable of each output
glint_sync                  the readback synchronizer: NUM_OUTPUTS + 1 chains
                            of two flops
glint_vital_driver          instances, wiring and the parameter checks only
==========================  ====================================================

======  ===============================================  ===============  =====================
net     signals                                          from             to
======  ===============================================  ===============  =====================
\(1)    ``cmd``, ``flit_taken``, ``protocol_violation``  cmd_rx           fault_ctrl
\(2)    ``flit_taken``                                   cmd_rx           fresh_timer
\(3)    ``expired``                                      fresh_timer      cmd_rx, fault_ctrl
\(4)    ``run[n]``; ``stop_all`` (inverted: the          fault_ctrl       toggles
        master toggle's run)
\(5)    ``drive_o[n]``, ``master_enable_o`` (flops)      toggles          readback_checks
\(6)    ``open_detect[n]``, ``stuck_on_detect[n]``,      readback_checks  fault_ctrl
        ``master_open_detect``,
        ``master_stuck_on_detect``
\(7)    ``readback_sync[n]``, ``master_readback_sync``   glint_sync       readback_checks
        (flops)
\(8)    ``slot[n]``, ``master_slot``                     frame            toggles
======  ===============================================  ===============  =====================

The package ``glint_vital_pkg`` holds the parameter limits, the command byte
type ``cmd_byte_t``, the readback verdict enum ``readback_verdict_e``, the
off level, the width helpers ``vital_count_width`` and
``vital_index_width``, and the frame helpers ``vital_frame_min`` (the
shortest half period of a build) and ``vital_slot_cycles`` (the slot
spacing). The assertion macros come from ``glint_assert.svh``, which the
solver uses too. There is no RAM and no storage without reset: every flop of
the block is reset.

Ports and parameters
====================

Every output is driven straight from a flop; no path runs combinationally
from an input port to an output port. "Off" is the low level everywhere: a
stopped drive, a stopped master enable and every output in reset are low.
Timing is as in the solver's specification, section "Ports and parameters":
an input's figure is its latest arrival after the rising edge of ``clk_i``,
and its earliest is 0 for every synchronous input; an output marked "flop"
changes just after a rising edge and is valid 3 ns (15 %) after it.

=======================  ===  ===========  =====  ================  =====================================
port                     dir  width        reset  timing            meaning
=======================  ===  ===========  =====  ================  =====================================
clk_i                    in   1                   20 ns period      the only clock
rst_ni                   in   1                   release at 4 ns   asynchronous reset, active low
cmd_valid_i              in   1                   valid at 4 ns     a command flit is on ``cmd_data_i``
cmd_data_i               in   8                   valid at 4 ns     command byte: bit n energizes
                                                                    output n
cmd_credit_o             out  1            0      flop, 3 ns        one pulse per flit taken, in the
                                                                    cycle after it
healthy_i                in   1                   valid at 4 ns     high while the sender has not failed
                                                                    safe (the solver's ``fail_safe_o``
                                                                    inverted); same clock
readback_i               in   NUM_OUTPUTS         asynchronous      readback of each output from the
                                                                    field
master_readback_i        in   1                   asynchronous      readback of the field's power
                                                                    cut-off: high while it is energized
drive_o                  out  NUM_OUTPUTS  0      flop, 3 ns        dynamic drive of each output
master_enable_o          out  1            0      flop, 3 ns        dynamic enable of the field's power
                                                                    cut-off
stale_o                  out  1            0      flop, 3 ns        sticky: the command once expired
open_fault_o             out  NUM_OUTPUTS  0      flop, 3 ns        sticky, per output: open circuit or
                                                                    stuck-off
stuck_on_fault_o         out  NUM_OUTPUTS  0      flop, 3 ns        sticky, per output: stuck-on
master_open_fault_o      out  1            0      flop, 3 ns        sticky: the master enable's readback
                                                                    stayed low while it was high (open
                                                                    or stuck-off cut-off)
master_stuck_on_fault_o  out  1            0      flop, 3 ns        sticky: the master enable's readback
                                                                    was high while it was low
protocol_fault_o         out  1            0      flop, 3 ns        sticky: a flit with no sender credit
health_lost_o            out  1            0      flop, 3 ns        sticky: ``healthy_i`` seen low
=======================  ===  ===========  =====  ================  =====================================

Bit n of every per-output port belongs to output n, for n = 0 to
NUM_OUTPUTS - 1. The sticky outputs are cleared only by reset.
``master_readback_i``, ``master_open_fault_o`` and
``master_stuck_on_fault_o`` are new in release 1.0; the other ports are
unchanged.

==================  =======  ===========================  =======================================
parameter           default  legal range                  why this range
==================  =======  ===========================  =======================================
NUM_OUTPUTS         8        1 .. 8                       one command bit per output in the byte
READBACK_CYCLES     8        3 .. 32,767                  readback window in clocks, counted at
                                                          the synchronizer output (see Readback
                                                          check): a perfect field needs 3; the
                                                          top is the widest window that a frame
                                                          of two slots fits in the longest half
                                                          period
HALF_PERIOD_CYCLES  250      (NUM_OUTPUTS + 1) x          toggle half period in clocks (250:
                             (READBACK_CYCLES + 1)        100 kHz at 50 MHz); the frame must hold
                             .. 65,536                    a slot of READBACK_CYCLES + 1 clocks
                                                          for each output and the master enable
                                                          (see Slot frame); a 16-bit frame counter
                                                          (381 Hz) at the top
REFRESH_CYCLES      8192     16 .. 16,777,216             longest gap between command flits (see
                                                          Freshness); the solver's watchdog range
SENDER_CREDITS      4        1 .. 16                      the sender's OUT_CREDITS, in the
                                                          solver's range
==================  =======  ===========================  =======================================

The fixed limits are named constants of ``glint_vital_pkg``; the lower limit
of HALF_PERIOD_CYCLES is ``vital_frame_min(NUM_OUTPUTS, READBACK_CYCLES)``,
at least 8 (``HALF_PERIOD_CYCLES_MIN``, one output with the shortest
window). glint_vital_driver checks each range at elaboration with
``GLINT_STATIC_RANGE``, in the order NUM_OUTPUTS, READBACK_CYCLES,
HALF_PERIOD_CYCLES, REFRESH_CYCLES, SENDER_CREDITS, and each unit checks again
the parameters it takes. An out-of-range value stops the simulator, the
linters and Yosys, for example, at the default NUM_OUTPUTS and
READBACK_CYCLES::

  HALF_PERIOD_CYCLES = 80 is outside its legal range 81..65536

At the defaults the frame needs 9 x 9 = 81 of the 250 clocks. The legal
builds at the corners of the ranges:

==========================  ===========  ===================  ================  ==============
build                       NUM_OUTPUTS  HALF_PERIOD_CYCLES   READBACK_CYCLES   slot spacing
==========================  ===========  ===================  ================  ==============
default                     8            250                  8                 27
smallest                    1            8                    3                 4
most outputs, longest half  8            65,536               7,280             7,281
widest window               1            65,536               32,767            32,768
==========================  ===========  ===================  ================  ==============

Builds refused since release 1.0
--------------------------------

Before the slot frame the only relation between the two was
READBACK_CYCLES < HALF_PERIOD_CYCLES. These builds were legal then and are
refused now, each because its frame of NUM_OUTPUTS + 1 slots of
READBACK_CYCLES + 1 clocks does not fit in its half period (and the last
two also because their window is over 32,767):

===========  ===================  ================  ======================  ===========================
NUM_OUTPUTS  HALF_PERIOD_CYCLES   READBACK_CYCLES   frame needs             refused with
===========  ===================  ================  ======================  ===========================
1            4                    3                 2 x 4 = 8               HALF_PERIOD_CYCLES
1            8                    4                 2 x 5 = 10              HALF_PERIOD_CYCLES
3            16                   6                 4 x 7 = 28              HALF_PERIOD_CYCLES
8            4                    3                 9 x 4 = 36              HALF_PERIOD_CYCLES
2            65,536               65,535            3 x 65,536 = 196,608    READBACK_CYCLES
8            65,536               65,535            9 x 65,536 = 589,824    READBACK_CYCLES
===========  ===================  ================  ======================  ===========================

The message names the first parameter whose check fails, so the builds with
a window over 32,767 are refused on READBACK_CYCLES before the half period
is compared.

Cycle numbering
===============

As in the solver's specification, section "Pipeline": cycle 0 is the first
cycle that ends with a rising edge of ``clk_i`` at which ``rst_ni`` is high;
in cycle 0 every flop still holds its reset value. In the diagrams each
column is one cycle and a value changes at the edge between two columns.
"Low from cycle c" means low in cycle c and in every later cycle until reset.
An asynchronous readback is drawn changing at the start of the cycle in
whose closing edge the first synchronizer stage captures it. An **edge** of
a drive in cycle e means that cycle e is the first cycle with the new level.

Command channel
===============

The driver is the receiver of a credit channel and follows the solver's
specification, section "Credit protocol": at most one flit per cycle, one
credit per pulse, and a credit pulsed in cycle t may be spent by the sender
from cycle t+1 on, never in cycle t. The sender starts with SENDER_CREDITS
credits; the driver and its sender are reset together.

The receiver keeps S, the credits the sender holds:

- S is SENDER_CREDITS in reset, minus one at the end of each cycle in which a
  flit is taken, plus one at the end of each cycle in which ``cmd_credit_o``
  is high.
- A flit (``cmd_valid_i`` high) in a cycle with S > 0 is **taken**:
  ``cmd_data_i`` loads the command register at the end of the cycle, and
  ``cmd_credit_o`` is high in the next cycle. ``cmd_credit_o`` is a flop and
  is high in no other cycle.
- A flit in a cycle with S = 0 is a **protocol violation**, also in the very
  cycle of the pulse that returns the sender's only credit. It is not taken:
  no command load, no credit, no restart of the freshness count. It sets
  ``protocol_fault_o`` and stops every drive and the master enable (see
  Stops and faults).
- The receiver behaves the same in every state of the block. After any fault
  or stop it still takes every flit that has a credit, loads it into the
  command register, restarts the freshness count and returns the credit the
  next cycle. A driver that stopped returning credits would stall the
  solver's ``MOV R7,A`` until its watchdog tripped, so a field fault would
  show up as a solver fault and hide its cause; the driver's own flags
  report it instead, and its drives stay off whatever the commands say.
- Bits ``cmd_data_i[7:NUM_OUTPUTS]`` are ignored: not stored, no effect, no
  fault. The byte format is the same for every NUM_OUTPUTS, so one program
  serves boards of any size, and a command for an output that is not there
  can only leave a circuit de-energized, which is the safe side.

Because every credit comes back the clock after its flit, S and the pulse
always add up::

  S + cmd_credit_o = SENDER_CREDITS          (in every cycle; an assertion)

So S is SENDER_CREDITS or one less. The receiver takes a flit in every cycle
in which the sender has one to send: with SENDER_CREDITS >= 2 that is every
clock, with SENDER_CREDITS = 1 every other clock, since the sender may not
spend the returned credit in the cycle of its pulse.

Flits in cycles k, k+1, k+2 and k+4, SENDER_CREDITS = 4:

::

  cycle                  k     k+1    k+2    k+3    k+4    k+5    k+6
  cmd_valid_i         ---------------------\______/------\______________
  cmd_data_i          |  81  |  03  |  07  |      |  00  |      |      |
  flit taken          ---------------------\______/------\______________
  cmd_credit_o        _______/--------------------\______/------\_______
  sender credits S    |  4   |  3   |  3   |  3   |  4   |  3   |  4   |
  cmd                 |  00  |  81  |  03  |  07  |  07  |  00  |  00  |

Protocol fault
--------------

With S never below SENDER_CREDITS - 1, a sender that sends at most one flit
per clock can find S = 0 only when SENDER_CREDITS = 1: a flit in the cycle of
the credit pulse for the flit before. With SENDER_CREDITS >= 2 a protocol
fault cannot happen, whatever the sender believes it holds; the check stays,
and the unit bench shows both facts.

SENDER_CREDITS = 1, output 0 running and high: the flit in j is taken, the
flit in j+1 finds S = 0. It is dropped, and from j+2 on ``protocol_fault_o``
is high and every drive and the master enable are low until reset. The flit
in j+3 has a credit again and is taken and credited as usual.

::

  cycle                 j-1     j     j+1    j+2    j+3    j+4    j+5
  cmd_valid_i         _______/-------------\______/------\______________
  sender credits S    |  1   |  1   |  0   |  1   |  1   |  0   |  1   |
  flit taken          _______/------\_____________/------\______________
  protocol violation  ______________/------\____________________________
  cmd_credit_o        ______________/------\_____________/------\_______
  protocol_fault_o    _____________________/----------------------------
  drive_o[0]          ---------------------\____________________________
  master_enable_o     ---------------------\____________________________

Freshness
=========

The command must be refreshed: the next flit must be taken within
REFRESH_CYCLES (R) cycles of the last one. The freshness timer counts quiet
cycles, exactly like the solver's watchdog (solver specification, section
"Watchdog"):

- ``fresh_count`` is 0 in cycle 0 and in the cycle after each taken flit,
  grows by one in every other cycle and holds at R.
- ``expired`` is high in every cycle in which ``fresh_count`` = R. The first
  such cycle is the **expiry cycle**.
- In a cycle with ``expired`` high and no flit taken, ``expiry_stop`` is
  high: no output runs in that cycle (see Toggle generator), so every drive
  is low from the next cycle, and the command register clears at the end of
  the cycle. A taken flit always loads the command register, also in a cycle
  with ``expired`` high: it is the fresh command, and there is no expiry
  stop in its cycle.
- ``stale_o`` rises in the cycle after the expiry cycle and stays high until
  reset. The master enable does not stop on an expiry.

=========================  ===================  ============  ==============  ==================
situation                  last permitted flit  expiry cycle  ``stale_o``     drives off from
                                                              rises
=========================  ===================  ============  ==============  ==================
no flit since reset        cycle R - 1          cycle R       cycle R + 1     (nothing to turn
                                                                              off)
last flit in cycle f       cycle f + R          f + R + 1     f + R + 2       f + R + 2
=========================  ===================  ============  ==============  ==================

There is a grace of R cycles from reset to the first command; before it the
command register is zero anyway, but ``stale_o`` rises if the sender says
nothing at all. A flit in the expiry cycle itself is late: it is taken and
applied, so the outputs follow it without a gap, but ``stale_o`` rises all
the same. The next taken flit after an expiry turns its outputs back on like
any command, each on its next slot (see Toggle generator); ``stale_o`` stays
high.

The expiry stops the drives one clock after the expiry cycle, like every
other stop (see Stops and faults); the cleared command register keeps them
off from then on.

Last flit in cycle f, next flit in cycle g, after the expiry (R as
REFRESH_CYCLES, output 0 running and high in the cycles drawn before the
expiry; its next rise after g is on its next slot, after the cycles drawn):

::

  cycle                  f     f+1    f+2    ...    f+R   f+R+1  f+R+2  f+R+3   ...     g     g+1    g+2
  cmd_valid_i         -------\_______________________________________________________/------\_____________
  fresh_count         |      |  0   |  1   | ...  | R-1  |  R   |  R   |  R   | ...  |  R   |  0   |  1   |
  expired             ___________________________________/----------------------------------\_____________
  expiry_stop         ___________________________________/---------------------------\____________________
  cmd                 |  01  |  01  |  01  | ...  |  01  |  01  |  00  |  00  | ...  |  00  |  01  |  01  |
  stale_o             __________________________________________/-----------------------------------------
  drive_o[0]          ------------------------------------------\_________________________________________

Slot frame
==========

Two outputs that toggle in the same cycle cannot tell their readbacks
apart: a field wire crossed or shorted between them reads back exactly what
each drive expects. So the edges are spread in time: all outputs and the
master enable share one frame of HALF_PERIOD_CYCLES (HP) clocks, and each of
them changes its drive only on its own slot of that frame.

Frame counter
-------------

glint_vital_frame holds the one ``frame_count``, which counts 0 .. HP - 1 and
wraps. It is 0 in cycle 0 and steps in every cycle; nothing stops or
restarts it, so in every cycle c::

  frame_count = c mod HP

The frame has NUM_OUTPUTS + 1 slots, SC clocks apart::

  SC = vital_slot_cycles(HP, NUM_OUTPUTS) = floor(HP / (NUM_OUTPUTS + 1))

==============  ========================  ================  ==========================
source          slot position P           strobe            its slot edges fall in the
                                                            cycles c with c mod HP =
==============  ========================  ================  ==========================
master enable   P_M = 0                   ``master_slot``   1
output n        P_n = (n + 1) x SC        ``slot[n]``       P_n + 1
==============  ========================  ================  ==========================

A strobe is high in exactly the cycles in which ``frame_count`` equals its
position; at most one strobe is high in any cycle. At the defaults SC = 27:
the master enable at 0, outputs 0 to 7 at 27, 54, 81, 108, 135, 162, 189
and 216, and 34 clocks from output 7's slot to the master enable's next.

Separation
----------

Neighbouring slots are SC clocks apart, and the last output's slot is
HP - NUM_OUTPUTS x SC >= SC clocks before the master enable's next one. The
elaboration rule HP >= (NUM_OUTPUTS + 1) x (READBACK_CYCLES + 1) is exactly
SC >= READBACK_CYCLES + 1. So two slot edges of different sources are always
at least READBACK_CYCLES + 1 cycles apart: the readback window of every slot
edge (see Window) closes before any other source's next slot edge. A
readback that follows another source's drive thus shows that source's edge
at least one cycle before its own drive moves, in a cycle its own check
compares; that is what lets it disagree with its own drive (see Wiring
faults).

Toggle generator
================

Each output has a toggle generator (glint_vital_toggle): one drive flop,
toggled on its slot strobe while it runs. Output n **runs** in a cycle when
its ``run[n]`` is high (see Stops and faults)::

  run[n] = cmd[n] and not stop_all and not expiry_stop
           and not open_detect[n] and not open_fault_o[n]

Next state of one toggle generator, at the end of every cycle:

=====  ==========  ===================
run    slot        drive next
=====  ==========  ===================
0      any         0
1      1           inverted
1      0           unchanged
=====  ==========  ===================

So a drive changes in only two ways. A **slot edge** follows a cycle in
which the output runs and its strobe is high; it rises or falls, and every
rise is one. A **stop edge** follows a cycle in which a high drive does not
run; it always falls, in whatever cycle the stop comes (see Stops and
faults). The separation above holds between slot edges; stop edges keep
their one-clock timing and fall where the stop puts them.

- **Half period.** A running output toggles on every strobe of its slot,
  HP cycles apart, so every half of a running output is exactly HP cycles,
  the first high half included.
- **Start.** A flit in cycle k that sets bit n of an output that does not
  run loads the command register at the end of k; from k+1 the output runs
  and waits with its drive low for its slot. Its drive is high from cycle::

    k + 2 + ((P_n - k - 1) mod HP)

  that is 2 to HP + 1 clocks after the flit: 2 when ``frame_count`` is P_n in
  k+1, HP + 1 when it is P_n + 1. At the defaults, at most 251 clocks
  (5.02 us). The output's phase starts there: high for HP cycles, low for
  HP, and so on.
- **Stop.** A flit in cycle k that clears bit n: the output does not run in
  k+1 and its drive is low from k+2 on, wherever it was in its phase (a stop
  edge if it was high). A high half is cut short; the readback window of
  that falling edge applies.
- **Re-command.** A flit that keeps bit n set changes nothing for output n:
  the command register bit stays high, the output keeps its phase, its drive
  sees no edge. A refresh of the same byte is invisible on the drives.
- **Restart.** An output that stopped and runs again starts on its next slot
  by the start rule. The low time between its stop edge and the new rise can
  be shorter than HP (one cycle at least, when the sender clears the bit and
  sets it again in the next flit and the slot comes at once).

Outputs energized by the same flit start each on its own slot, in the order
of their slots after the flit; outputs energized by different flits do the
same. Either way no two of them change in the same cycle.

Flit 03h in cycle 2 on a build with NUM_OUTPUTS = 2, HP = 12 and
READBACK_CYCLES = 3 (SC = 4, the tightest frame): output 0 rises in
2 + 2 + ((4 - 3) mod 12) = 5, output 1 in 2 + 2 + ((8 - 3) mod 12) = 9; the
master enable's edges are in 1 and 13. Every half is 12 cycles, and the
edges in 1, 5, 9, 13, 17 and 21 are 4 apart.

::

  cycle                0  1  2  3  4  5  6  7  8  9  10 11 12 13 14 15 16 17 18 19 20 21 22 23
  cmd_valid_i         ______/--\______________________________________________________________
  cmd                 |00|00|00|03|03|03|03|03|03|03|03|03|03|03|03|03|03|03|03|03|03|03|03|03|
  frame_count         | 0| 1| 2| 3| 4| 5| 6| 7| 8| 9|10|11| 0| 1| 2| 3| 4| 5| 6| 7| 8| 9|10|11|
  master_slot         ---\________________________________/--\________________________________
  slot[0]             ____________/--\________________________________/--\____________________
  slot[1]             ________________________/--\________________________________/--\________
  master_enable_o     ___/-----------------------------------\________________________________
  drive_o[0]          _______________/-----------------------------------\____________________
  drive_o[1]          ___________________________/-----------------------------------\________

Master enable
-------------

The master enable is one more glint_vital_toggle, on the master slot, with
run = not ``stop_all``. ``frame_count`` is 0 in cycle 0, so unless
``healthy_i`` is low in cycle 0 the master enable rises in cycle 1:
``master_enable_o`` is high in cycles 1 .. HP, low in HP+1 .. 2HP, and so
on, every half exactly HP. Every cause of ``stop_all`` is sticky, so once it
stops it stays low until reset. Its readback ``master_readback_i`` is
checked like an output's (see Readback check); a fault on it is a global
fault. HP = 8 (the smallest build):

::

  cycle               rst  0   1   2   3   4   5   6   7   8   9   10  11  12  13  14  15  16  17  18
  rst_ni              ____/---------------------------------------------------------------------------
  healthy_i           --------------------------------------------------------------------------------
  frame_count         | 0 | 0 | 1 | 2 | 3 | 4 | 5 | 6 | 7 | 0 | 1 | 2 | 3 | 4 | 5 | 6 | 7 | 0 | 1 | 2 |
  master_slot         --------\___________________________/---\___________________________/---\_______
  master_enable_o     ________/-------------------------------\_______________________________/-------

Readback check
==============

``readback_i[n]`` is the field's view of output n: high while the circuit
sees its drive high. ``master_readback_i`` is the same for the power
cut-off: high while it is energized. Both are asynchronous and enter through
one glint_sync of NUM_OUTPUTS + 1 bits (bit NUM_OUTPUTS is the master
enable's), two flops per bit reset to 0, giving ``readback_sync[n]`` and
``master_readback_sync``. Each bit is checked on its own, so no coherency
between bits is needed. ``healthy_i`` and the channel do not pass through a
synchronizer: they come from the solver's flops on ``clk_i``, and two more
stages would break the one-clock stop.

There are NUM_OUTPUTS + 1 readback checks (glint_vital_readback_check), one
per output and one for the master enable; all work alike. Below, "drive"
stands for ``drive_o[n]`` or ``master_enable_o``, and the master enable's
nets are ``master_settle_count``, ``master_open_detect`` and
``master_stuck_on_detect``.

Window
------

The readback must follow every edge of the drive within READBACK_CYCLES (RB)
clocks, counted at the synchronizer output: the synchronizer's two cycles are
part of the window. For each output:

- ``settle_count[n]`` is 0 in every cycle in which ``drive_o[n]`` differs
  from its value in the cycle before, and otherwise grows by one, holding at
  RB. It is RB in reset (the drive before cycle 0 counts as low).
- While ``settle_count[n]`` < RB the readback is in transit and is not
  compared: verdict ``RB_SETTLING``.
- In every cycle with ``settle_count[n]`` = RB, a **checked cycle**,
  ``readback_sync[n]`` must equal ``drive_o[n]``:

  ========  ===================  =================  ===================================
  drive_o   readback_sync        verdict            meaning
  ========  ===================  =================  ===================================
  either    equal to the drive   ``RB_MATCH``       the circuit follows its drive
  1         0                    ``RB_OPEN``        open circuit or stuck-off: the
                                                    readback stays low while the
                                                    output toggles
  0         1                    ``RB_STUCK_ON``    stuck-on: the readback is high
                                                    while the drive is low, whether
                                                    the output is idle, stopped or in
                                                    a low half
  ========  ===================  =================  ===================================

``open_detect[n]`` is the verdict ``RB_OPEN`` and ``stuck_on_detect[n]`` the
verdict ``RB_STUCK_ON``; both are combinational. Every readback is checked in
every cycle, whatever its command or stop state: an off output and a stopped
master enable must read back low. A mismatch is classified by the drive
level alone, so the two kinds cannot occur together on one readback.

For an edge in cycle e, the readback's **lag** is the number of cycles from
e to the first cycle in which ``readback_sync[n]`` shows the new level. The
first checked cycle after the edge is e + RB, so the edge passes if the lag
is at most RB and the readback stays at the new level until the next edge,
and faults in cycle e + RB if the lag is RB + 1 or more. Since RB < SC <= HP,
the window always closes before the output's next slot edge and before any
other source's; only a stop or a new command can cut it short, and their
edge starts a new window.

A readback change that the first stage captures at the end of cycle c shows
on ``readback_sync`` in c + 2. A field whose readback changes L cycles after
the drive (within cycle e + L) thus gives a lag of L + 2, or L + 3 when the
change falls so close to the clock edge that the first stage resolves it one
cycle late (synchronizer jitter). Every edge of such a field passes when
L + 3 <= RB: at the default RB = 8, a field latency of up to 5 clocks
(100 ns). A healthy field's lag D thus lies in 2 .. RB.

Rising edge in cycle e, RB = 4: a lag of 4 passes, the readback arriving in
the first checked cycle.

::

  cycle                 e-1     e     e+1    e+2    e+3    e+4    e+5    e+6
  drive_o[n]          _______/-------------------------------------------------
  readback_i[n]       _____________________/-----------------------------------
  readback_sync[n]    ___________________________________/---------------------
  settle_count[n]     |  4   |  0   |  1   |  2   |  3   |  4   |  4   |  4   |
  open_detect[n]      _________________________________________________________

The same edge with a lag of 5: ``RB_OPEN`` in e+4, the output latched off
from e+5. Its falling drive opens a new window, in which the late readback
may still come and go.

::

  cycle                 e-1     e     e+1    e+2    e+3    e+4    e+5    e+6
  drive_o[n]          _______/----------------------------------\______________
  readback_i[n]       ____________________________/----------------------------
  readback_sync[n]    __________________________________________/--------------
  settle_count[n]     |  4   |  0   |  1   |  2   |  3   |  4   |  0   |  1   |
  open_detect[n]      ___________________________________/------\______________
  open_fault_o[n]     __________________________________________/--------------

Falling edge in cycle f with a lag of 5: ``RB_STUCK_ON`` in f+4.

::

  cycle                 f-1     f     f+1    f+2    f+3    f+4    f+5    f+6
  drive_o[n]          -------\_________________________________________________
  readback_i[n]       ----------------------------\____________________________
  readback_sync[n]    ------------------------------------------\______________
  settle_count[n]     |  4   |  0   |  1   |  2   |  3   |  4   |  4   |  4   |
  stuck_on_detect[n]  ___________________________________/------\______________
  stuck_on_fault_o[n] __________________________________________/--------------

Fault kinds
-----------

The driver has one readback bit per output and cannot tell an open circuit
from a stuck-off output stage; both show a readback that stays low while the
drive toggles, and both get the same treatment. There is no debounce and no
retry: one missing readback pulse is a fault.

========================  ===============================  ============================  =========================
field fault               seen as                          latches                       stops (from the cycle
                                                                                         after the detection)
========================  ===============================  ============================  =========================
open circuit              ``RB_OPEN`` in a checked         ``open_fault_o[n]``           ``drive_o[n]``, until
                          cycle of a high half                                           reset; other outputs and
                                                                                         the master enable go on
stuck-off                 the same                         the same                      the same
stuck-on                  ``RB_STUCK_ON`` in any           ``stuck_on_fault_o[n]``       every drive and the
                          checked cycle                                                  master enable, until
                                                                                         reset
master enable open or     ``master_open_detect``: its      ``master_open_fault_o``       every drive and the
stuck-off                 ``RB_OPEN``                                                    master enable, until
                                                                                         reset
master enable stuck-on    ``master_stuck_on_detect``: its  ``master_stuck_on_fault_o``   every drive and the
                          ``RB_STUCK_ON``                                                master enable, until
                                                                                         reset
========================  ===============================  ============================  =========================

An open circuit can be cured by its own drive going low: the circuit is then
de-energized whatever its wiring. A stuck-on circuit is energized from
somewhere else and no drive can de-energize it; only the power cut-off can,
so the master enable stops, and with it every drive. A fault of the cut-off
itself leaves nothing that can cut the field's power (stuck-on), or leaves a
cut-off that can no longer be shown to switch (open, or its readback wire
broken), so both are global too. An open circuit that appears in a low half
is seen in the first checked cycle after the next rising edge; one that
appears in a high half, in the first checked cycle in which the synchronized
readback is low.

Stuck-on on an idle output n, while output m runs: ``readback_i[n]`` rises
and reaches ``readback_sync[n]`` in s; from s+1 on ``stuck_on_fault_o[n]``
is high and every drive and the master enable are low.

::

  cycle                 s-3    s-2    s-1     s     s+1    s+2    s+3
  drive_o[n]          __________________________________________________
  readback_i[n]       _______/------------------------------------------
  readback_sync[n]    _____________________/----------------------------
  settle_count[n]     |  4   |  4   |  4   |  4   |  4   |  4   |  4   |
  stuck_on_detect[n]  _____________________/----------------------------
  stuck_on_fault_o[n] ____________________________/---------------------
  drive_o[m]          ----------------------------\_____________________
  master_enable_o     ----------------------------\_____________________

Master enable open from reset (RB = 3): the master enable rises in cycle 1,
its first checked cycle is 1 + RB = 4, and from 5 on
``master_open_fault_o`` is high and every drive and the master enable are
low.

::

  cycle                    0      1      2      3      4      5      6      7
  master_enable_o       _______/---------------------------\____________________
  master_readback_i     ________________________________________________________
  master_settle_count   |  3   |  0   |  1   |  2   |  3   |  0   |  1   |  2   |
  master_open_detect    ____________________________/------\____________________
  master_open_fault_o   ___________________________________/--------------------

Wiring faults
=============

A field wire crossed or shorted between two readbacks makes a readback
follow another drive than its own. Because no two slot edges fall within RB
cycles of each other, the drive it follows has just changed while its own
has not, so it disagrees with its own drive in a checked cycle and gets the
ordinary verdict of that readback: ``RB_STUCK_ON`` if its own drive is low,
``RB_OPEN`` if it is high. The fault is flagged on the output whose readback
disagrees, and stops what that verdict stops (see Fault kinds).

The field faults, as the readbacks see them (A and B two outputs):

======================================  ===============================================================
wiring fault                            readbacks
======================================  ===============================================================
A and B crossed                         ``readback_i[A]`` follows circuit B, ``readback_i[B]`` circuit A
A and B shorted                         both show "A or B": an energized circuit pulls both lines high
A's readback shorted to the master      ``readback_i[A]`` and ``master_readback_i`` both show "A or the
enable's                                cut-off"
master enable open                      ``master_readback_i`` low
master enable stuck-on                  ``master_readback_i`` high
======================================  ===============================================================

Each circuit follows its drive with a healthy lag D of 2 .. RB (see Window).

Faults present before the commands
----------------------------------

For a fault present from reset, or from before the first command to A or B:
of the two outputs A and B, **X** is the one whose drive rises first and
**Y** the other; x is the cycle of X's first rise, given by the start rule
(see Toggle generator), and D the lag with which that rise reaches the other
readback. When both are energized by one flit in cycle k, X is the one whose
slot comes first after the flit (the smaller (P - k - 1) mod HP); when they
are energized apart, by two flits in either order, X is again the one that
rises first, normally the one commanded first; when only one of them is
commanded, X is that one and Y stays idle. In every case Y is still low,
with its window closed, from x until at least x + RB, since its own slot
edge is at least RB + 1 cycles away.

========================  =================================  =================================  ========================
fault                     detected                           flags                              stops
========================  =================================  =================================  ========================
A and B crossed           ``stuck_on_detect[Y]`` in x + D    ``stuck_on_fault_o[Y]`` from       every drive and the
                          (Y low, its readback shows X's     x + D + 1; if D = RB also          master enable from
                          rise); if D = RB also              ``open_fault_o[X]`` from           x + D + 1, until reset
                          ``open_detect[X]`` in x + RB (X    x + RB + 1
                          high, its readback shows Y, low)
A and B shorted           ``stuck_on_detect[Y]`` in x + D    ``stuck_on_fault_o[Y]`` from       the same
                                                             x + D + 1; nothing on X (its
                                                             readback is X or Y = X)
A shorted to the master   ``stuck_on_detect[A]`` in 1 + D:   ``stuck_on_fault_o[A]`` from       every drive and the
enable                    the master enable's first rise     2 + D; nothing on the master       master enable from
                          (cycle 1) reaches A's readback     enable                             2 + D, until reset
                          while A is low, whatever the
                          commands
master enable open        ``master_open_detect`` in 1 + RB   ``master_open_fault_o`` from       the same, from 2 + RB
                                                             2 + RB
master enable stuck-on    ``master_stuck_on_detect`` in      ``master_stuck_on_fault_o`` from   the same, from
                          HP + 1 + RB, the first checked     HP + 2 + RB                        HP + 2 + RB
                          cycle after the master enable's
                          first fall in HP + 1
========================  =================================  =================================  ========================

Without a rise of A or B the crossing and the short are not seen: neither
circuit is energized, so both readbacks are rightly low. In the crossed case
with D < RB, the global stop in x + D already drops X's drive in x + D + 1,
before its first checked cycle, so X gets no flag; with D = RB, X's first
checked cycle is the detection cycle and both flags latch. An output A
crossed with the master enable's readback, instead of shorted to it, is found
like a crossed pair with the master enable as X (x = 1): ``stuck_on_fault_o[A]``
from 2 + D, and with D = RB also ``master_open_fault_o`` from 2 + RB.

Crossed outputs 0 and 1, flit 03h in cycle 2 on the build of the frame
diagram (HP = 12, RB = 3, SC = 4), field latency 0 (D = 2): output 0 is X and
rises in 5; its circuit reaches ``readback_sync[1]`` in 7 while output 1 is
still waiting for its slot in 8, so from 8 ``stuck_on_fault_o[1]`` is high
and every drive and the master enable are low. Output 1 never rises.

::

  cycle                    3      4      5      6      7      8      9      10     11
  frame_count           |  3   |  4   |  5   |  6   |  7   |  8   |  9   |  10  |  11  |
  drive_o[0]            ______________/--------------------\___________________________
  readback_i[1]         ______________/--------------------\___________________________
  readback_sync[1]      ____________________________/--------------------\_____________
  drive_o[1]            _______________________________________________________________
  settle_count[1]       |  3   |  3   |  3   |  3   |  3   |  3   |  3   |  3   |  3   |
  stuck_on_detect[1]    ____________________________/--------------------\_____________
  stuck_on_fault_o[1]   ___________________________________/---------------------------
  settle_count[0]       |  3   |  3   |  0   |  1   |  2   |  0   |  1   |  2   |  3   |
  open_detect[0]        _______________________________________________________________
  master_enable_o       -----------------------------------\___________________________

Output n shorted to the master enable from reset, latency 0 (D = 2): the
master enable's first rise in cycle 1 shows on ``readback_sync[n]`` in 3,
and from 4 everything is low.

::

  cycle                   rst     0      1      2      3      4      5      6
  rst_ni                _______/------------------------------------------------
  master_enable_o       ______________/--------------------\____________________
  readback_i[n]         ______________/--------------------\____________________
  master_readback_i     ______________/--------------------\____________________
  readback_sync[n]      ____________________________/--------------------\______
  drive_o[n]            ________________________________________________________
  stuck_on_detect[n]    ____________________________/--------------------\______
  stuck_on_fault_o[n]   ___________________________________/--------------------

Faults that appear while outputs run
------------------------------------

A wiring fault that appears later is flagged in the first checked cycle in
which one of the readbacks involved differs from its own drive, with that
readback's ordinary verdict. Which readback that is, and which verdict,
depends on where in the frame the fault appears:

- a short only adds high levels, so it is always seen as stuck-on, on the
  output (or the master enable) that is low while the other is high: a
  global fault;
- a crossing is seen as stuck-on on the one that is low while the other is
  high, or as open on the one that is high while the other is low; an open
  verdict latches only that output off, and its falling drive then shows on
  the other readback like any of its edges.

If at least one of the two runs, the two drives differ within one half
period, and the disagreeing readback is checked at most RB cycles after the
next slot edge of either; so the first detection comes at most HP + RB
cycles after the fault appears, and its flag one cycle later. Which flags
follow after the first depends on the field's lags; the cycle model of the
driver predicts them from the readbacks.

Stops and faults
================

Every cause below is detected in one cycle d, combinationally, and acts at
the end of it: in cycle d+1 its flag is high and what it stops is already
low. The global stop is::

  stop_all = not healthy_i or protocol_violation or (stuck_on_detect != 0)
             or master_open_detect or master_stuck_on_detect
             or health_lost_o or protocol_fault_o or (stuck_on_fault_o != 0)
             or master_open_fault_o or master_stuck_on_fault_o

It is the master enable's stop and part of every output's stop. Each of its
causes also latches a flag, so ``stop_all`` stays high from d on until
reset. The expiry stop stops the outputs but not the master enable::

  expiry_stop = expired and not flit_taken

====================  ==================================  ============================  ===========================
cause                 detected in cycle d when            flag, from d+1                low from d+1
====================  ==================================  ============================  ===========================
health lost           ``healthy_i`` is low                ``health_lost_o``             every drive, master enable,
                                                                                        until reset
protocol violation    ``cmd_valid_i`` with S = 0          ``protocol_fault_o``          the same
stuck-on, output n    ``RB_STUCK_ON`` on output n         ``stuck_on_fault_o[n]``       the same
master enable open    ``RB_OPEN`` on the master enable    ``master_open_fault_o``       the same
master enable         ``RB_STUCK_ON`` on the master       ``master_stuck_on_fault_o``   the same
stuck-on              enable
open, output n        ``RB_OPEN`` on output n             ``open_fault_o[n]``           ``drive_o[n]``, until reset
expiry                ``expired``, no flit taken          ``stale_o`` (from the         every drive (not the master
                                                          first expiry cycle)           enable); the command
                                                                                        clears, so until a command
                                                                                        sets its bit again
====================  ==================================  ============================  ===========================

Several causes in one cycle all latch their flags; there is no priority,
since each flag is its own. A stop does not touch the command register
(except the expiry's clear), the freshness count, the frame counter or the
receiver: commands keep arriving and are recorded (see Command channel), and
the readback checks keep running, so a stuck-on readback after a stop still
sets its flag. A flit that clears a command bit is not a stop but a command:
its output is low two clocks after the flit (see Toggle generator).

Health
------

``healthy_i`` is sampled on ``clk_i`` like any synchronous input. Low in cycle
h, also for a single cycle: every drive and the master enable are low from
h+1 until reset, whatever ``healthy_i`` does afterwards. The drive that was
due to toggle at the end of h does not toggle. Flits keep being taken and
credited. A stop in h where a drive was high gives a falling edge in h+1 and
a readback window like any other edge.

::

  cycle                 h-1     h     h+1    h+2    h+3    h+4    h+5
  healthy_i           -------\______/-----------------------------------
  cmd_valid_i         _____________________/------\_____________________
  cmd_credit_o        ____________________________/------\______________
  drive_o[0]          --------------\___________________________________
  drive_o[1]          --------------\___________________________________
  master_enable_o     --------------\___________________________________
  health_lost_o       ______________/-----------------------------------

At system level the sender is a solver and ``healthy_i`` its inverted
``fail_safe_o``. A trip in cycle t raises ``fail_safe_o`` in t+1 (solver
specification, section "Fail-safe state"), and the drives are low from t+2:

::

  cycle                 t-1     t     t+1    t+2    t+3    t+4
  solver trip         |      |cause |      |      |      |      |
  fail_safe_o         ______________/----------------------------
  healthy_i           --------------\____________________________
  drive_o             ---------------------\_____________________
  master_enable_o     ---------------------\_____________________
  health_lost_o       _____________________/---------------------

Reset
=====

``rst_ni`` asserts asynchronously: every flop takes its reset value as soon
as ``rst_ni`` falls, so the drives and the master enable go low without a
clock. Its deassertion must be synchronous to ``clk_i``; the integrator's
reset synchronizer provides it, as for the solver. The driver, its sender and
the field interface are reset together. A flit presented while ``rst_ni`` is
low is not taken; the sender, reset too, gets its SENDER_CREDITS credits back
and forgets flits in flight, and a credit pulse owed is not sent. A driver
reset alone would leave the sender short of that credit; it is not a
supported use.

Every flop of the block is reset; there is no state without reset.

=================================  ==============================================
state                              value during and after reset
=================================  ==============================================
S (sender's credits)               SENDER_CREDITS
``cmd_credit_o``                   0
command register ``cmd``           0
``fresh_count``                    0
``frame_count``                    0
``drive_o``, ``master_enable_o``   0, 0
synchronizer stages (NUM_OUTPUTS   0
+ 1 chains)
previous drive (each readback      0
check, the master enable's too)
``settle_count``,                  READBACK_CYCLES
``master_settle_count``
every sticky flag                  0
=================================  ==============================================

So in cycle 0 nothing runs but the master enable, which is high from cycle 1
(see Master enable). An output's field that reads back high at reset release
shows on ``readback_sync`` in cycle 2 and stops the master enable from cycle
3. A master readback that is high at reset release agrees with the master
enable's first high half and is seen after its first fall:
``master_stuck_on_fault_o`` from HP + 2 + RB (see Wiring faults).

Timing
======

50 MHz (20 ns) on sky130hd at the slow (ss, 100 C, 1.60 V) and the fast (ff,
-40 C, 1.95 V) corners, every port constrained
(``constraints/glint_vital_driver.sdc``), with the solver's budgets for the
synchronous ports.

=================================  ================  ========  ========================================
port                               latest            earliest  reason
=================================  ================  ========  ========================================
``cmd_valid_i``, ``cmd_data_i``    20 % (4 ns)       0         launched by the sender's ``out_valid_o``
                                                               and ``out_data_o`` flops on ``clk_i``
                                                               (15 %) and the wire
``healthy_i``                      20 % (4 ns)       0         the sender's ``fail_safe_o`` flop
                                                               (15 %) and the integrator's inverter in
                                                               the 5 % between
``rst_ni`` (release)               20 % (4 ns)       0         launched by the integrator's reset
                                                               synchronizer; timed for recovery and
                                                               removal
``readback_i``,                    no clock          no hold   asynchronous to ``clk_i``: any arrival
``master_readback_i``              relation; the     check     is legal, metastability is resolved by
                                   wire to the                 the second stage, not by timing, and
                                   first                       each bit is checked alone, so no skew
                                   synchronizer                bound between bits is needed; the
                                   stage at most               bound only keeps a long route from
                                   one period                  going unnoticed
``cmd_credit_o``                   15 % (3 ns)       0         a flop; it may feed the lockstep
                                                               comparator's ``out_credit_i``, which
                                                               passes it on as a wire and so expects
                                                               it at 15 %
all other outputs                  15 % (3 ns)       0         flops; the wire to the partner or the
                                                               field interface, whose input assumes
                                                               20 %
=================================  ================  ========  ========================================

For a synchronous input, latest and earliest are its arrival after the
edge; for an output, the time by which it is valid and the time before
which it must not change. A partner's flop may change just after the edge,
so every synchronous input's earliest arrival is 0; the partners time their
own hold with an earliest arrival of 0, so an output must only not change
before the edge. A readback's exception is the one in the constraints: its
input delay of 0 only gives the path a start, its hold check is removed, and
a bound of one period replaces its setup check.

The longest internal paths start at ``cmd_valid_i`` and ``healthy_i``: the S
compare or the health term, ``stop_all`` or ``expiry_stop``, ``run[n]`` and
the toggle's next-state mux into the drive flop, within the 16 ns left after
the input delay. The slot strobes are constant compares of the frame counter
flop and reach the same mux in parallel, early. The counters are at most 25
bits (the freshness count at the top of its range) with one increment each;
the frame counter is at most 16 bits. Long paths found by synthesis are
pipelined in the RTL, never fixed by relaxing the clock.

Targets
=======

Each measured in test, to the cycle; the test plan names the test that
measures each, and the README gives the measured figures.

======================================  =======================  ===========================================
figure                                  target                   design point
======================================  =======================  ===========================================
command flit to first edge (start)      at most                  flit in k, drive high from
                                        HALF_PERIOD_CYCLES + 2   k + 2 + ((P_n - k - 1) mod HP): 2 to HP + 1
                                        clocks                   clocks, at most 251 at the default
command flit to drive off (a cleared    at most 2 clocks         2 clocks: flit in k, drive low from k+2
command bit)
``healthy_i`` low to every drive and    at most 1 clock          1 clock: low in h, stopped from h+1
the master enable stopped
global fault (protocol, stuck-on,       at most 1 clock          1 clock: detected in d, stopped from d+1
either master enable fault), expiry
and open fault to their stop
credit returned                         the clock after          ``cmd_credit_o`` in k+1 for the flit in k
                                        every flit
flits accepted                          one every clock          every clock with SENDER_CREDITS >= 2
toggle half period                      exactly                  exactly HP, every half of a running
                                        HALF_PERIOD_CYCLES       output and of the master enable
slot edges of two different sources     at least                 SC = floor(HP / (NUM_OUTPUTS + 1)) apart
                                        READBACK_CYCLES + 1      or more: 27 at the default
                                        cycles apart
readback window                         READBACK_CYCLES          lag RB passes, RB + 1 faults
wiring faults: crossed, shorted,        the cycles of the        as there
shorted to the master enable, master    Wiring faults table
enable open and stuck-on
======================================  =======================  ===========================================

Unit interfaces
===============

All units have ``clk_i`` and ``rst_ni`` and import ``glint_vital_pkg``
(glint_sync imports nothing). "comb" marks an output that is combinational in
its unit; all others come from flops. Widths: ``CREDIT_W`` =
``vital_count_width(SENDER_CREDITS)``, ``FRESH_W`` =
``vital_count_width(REFRESH_CYCLES)``, ``FRAME_W`` =
``vital_index_width(HALF_PERIOD_CYCLES)``, ``SETTLE_W`` =
``vital_count_width(READBACK_CYCLES)``.

glint_sync
----------

The project's only synchronizer. Parameters WIDTH (1 .. 64, default 1) and
STAGES (2 .. 4, default 2), range-checked at elaboration against limits
declared in the module itself, so that any block can use it without a
package. Each bit is its own plain chain of STAGES flops, reset to 0;
``sync_o`` is the last stage. A comment in the file says that an integrator
maps it to the library's synchronizer cell. The driver instantiates it once,
``u_readback_sync``, with WIDTH = NUM_OUTPUTS + 1 (``async_i`` =
{``master_readback_i``, ``readback_i``}) and STAGES = ``SYNC_STAGES`` (2).

============  ===  ===========  ===================================================
port          dir  type         meaning
============  ===  ===========  ===================================================
async_i       in   [WIDTH-1:0]  asynchronous inputs
sync_o        out  [WIDTH-1:0]  the last stage of each chain
============  ===  ===========  ===================================================

glint_vital_cmd_rx
------------------

Parameters NUM_OUTPUTS, SENDER_CREDITS.

====================  ===  =================  ===================================================
port                  dir  type               meaning
====================  ===  =================  ===================================================
cmd_valid_i           in   1                  channel
cmd_data_i            in   ``cmd_byte_t``     channel; bits 7 .. NUM_OUTPUTS unused
cmd_credit_o          out  1                  channel; ``flit_taken_o`` of the cycle before
expired_i             in   1                  clears the command unless a flit is taken
cmd_o                 out  [NUM_OUTPUTS-1:0]  command register
flit_taken_o          out  1                  comb; ``cmd_valid_i`` and S != 0
protocol_violation_o  out  1                  comb; ``cmd_valid_i`` and S = 0
sender_credits_o      out  [CREDIT_W-1:0]     S
====================  ===  =================  ===================================================

glint_vital_fresh_timer
-----------------------

Parameter REFRESH_CYCLES.

==============  ===  ===============  =====================================================
port            dir  type             meaning
==============  ===  ===============  =====================================================
flit_taken_i    in   1                restarts the count
expired_o       out  1                ``fresh_count_o`` = REFRESH_CYCLES (a compare of the
                                      count flop only)
fresh_count_o   out  [FRESH_W-1:0]    the count
==============  ===  ===============  =====================================================

glint_vital_frame
-----------------

Parameters NUM_OUTPUTS, HALF_PERIOD_CYCLES; its range check of
HALF_PERIOD_CYCLES uses (NUM_OUTPUTS + 1) x (READBACK_CYCLES_MIN + 1), the
shortest frame of its outputs, since it does not see the window; the top
checks the build's real lower limit. One instance ``u_frame``.

==============  ===  =================  =====================================================
port            dir  type               meaning
==============  ===  =================  =====================================================
frame_count_o   out  [FRAME_W-1:0]      the frame counter: 0 in reset, then c mod HP
slot_o          out  [NUM_OUTPUTS-1:0]  comb; bit n high when ``frame_count_o`` = P_n
master_slot_o   out  1                  comb; high when ``frame_count_o`` = 0
==============  ===  =================  =====================================================

glint_vital_toggle
------------------

No parameters. NUM_OUTPUTS instances ``g_output[n].u_toggle`` and one
``u_master_toggle``.

==============  ===  ===============  =====================================================
port            dir  type             meaning
==============  ===  ===============  =====================================================
run_i           in   1                run this cycle (next-state table of Toggle generator)
slot_i          in   1                its slot strobe
drive_o         out  1                the drive flop
==============  ===  ===============  =====================================================

glint_vital_readback_check
--------------------------

Parameter READBACK_CYCLES, range READBACK_CYCLES_MIN .. READBACK_CYCLES_MAX;
the top checks the frame rule. NUM_OUTPUTS instances
``g_output[n].u_readback_check`` and one ``u_master_readback_check``. It
keeps the previous drive level and an age flop (RB in reset);
``settle_count_o`` is 0 when ``drive_i`` differs from the previous level,
else the age, and the age loads ``settle_count_o`` + 1, held at RB.

================  ===  ======================  ==================================================
port              dir  type                    meaning
================  ===  ======================  ==================================================
drive_i           in   1                       the drive flop (``drive_o[n]`` or
                                               ``master_enable_o``)
readback_i        in   1                       its synchronized readback
settle_count_o    out  [SETTLE_W-1:0]          comb; see Window
verdict_o         out  ``readback_verdict_e``  comb; see Window
================  ===  ======================  ==================================================

glint_vital_fault_ctrl
----------------------

Parameter NUM_OUTPUTS. Owns every sticky flag; the flags are the block's
status outputs.

========================  ===  =================  ========================================================
port                      dir  type               meaning
========================  ===  =================  ========================================================
healthy_i                 in   1                  block input
protocol_violation_i      in   1                  from cmd_rx
flit_taken_i              in   1                  from cmd_rx; a taken flit lifts the expiry stop
expired_i                 in   1                  from fresh_timer; sets ``stale_o``
cmd_i                     in   [NUM_OUTPUTS-1:0]  command register
open_detect_i             in   [NUM_OUTPUTS-1:0]  verdicts ``RB_OPEN``
stuck_on_detect_i         in   [NUM_OUTPUTS-1:0]  verdicts ``RB_STUCK_ON``
master_open_detect_i      in   1                  the master enable's verdict ``RB_OPEN``
master_stuck_on_detect_i  in   1                  the master enable's verdict ``RB_STUCK_ON``
stop_all_o                out  1                  comb; see Stops and faults
expiry_stop_o             out  1                  comb; see Stops and faults
run_o                     out  [NUM_OUTPUTS-1:0]  comb; see Toggle generator
stale_o                   out  1                  sticky flag
protocol_fault_o          out  1                  sticky flag
health_lost_o             out  1                  sticky flag
open_fault_o              out  [NUM_OUTPUTS-1:0]  sticky flags
stuck_on_fault_o          out  [NUM_OUTPUTS-1:0]  sticky flags
master_open_fault_o       out  1                  sticky flag
master_stuck_on_fault_o   out  1                  sticky flag
========================  ===  =================  ========================================================

glint_vital_driver
------------------

Instances and wiring, the five range checks, the observation nets, the
top-level assertions. The master toggle's ``run_i`` is ``!stop_all``; the
top decodes each verdict into ``open_detect[n]`` and ``stuck_on_detect[n]``
(``master_open_detect`` and ``master_stuck_on_detect`` for the master
enable).

Observation points
==================

glint_vital_driver names these internal nets, which the benches read by
hierarchical reference or ``bind``; they are not ports. The indices of the
packed arrays are the output numbers. ``phase_count`` and
``master_phase_count`` are gone with the per-output phase counters;
``frame_count``, the strobes, ``expiry_stop``, ``master_run`` and the
master enable's readback nets are new.

==========================  =================================  =============================================
net                         type                               meaning
==========================  =================================  =============================================
``cmd``                     [NUM_OUTPUTS-1:0]                  command register
``sender_credits``          [CREDIT_W-1:0]                     S
``flit_taken``              1                                  a flit is taken this cycle
``protocol_violation``      1                                  a flit finds S = 0 this cycle
``fresh_count``             [FRESH_W-1:0]                      freshness count
``expired``                 1                                  ``fresh_count`` = REFRESH_CYCLES
``expiry_stop``             1                                  ``expired`` and no flit taken
``frame_count``             [FRAME_W-1:0]                      the frame counter
``slot``                    [NUM_OUTPUTS-1:0]                  slot strobe of each output
``master_slot``             1                                  the master enable's slot strobe
``readback_sync``           [NUM_OUTPUTS-1:0]                  synchronizer outputs of the outputs
``master_readback_sync``    1                                  synchronizer output of the master enable
``settle_count``            [NUM_OUTPUTS-1:0][SETTLE_W-1:0]    per output
``master_settle_count``     [SETTLE_W-1:0]                     the master enable's
``open_detect``             [NUM_OUTPUTS-1:0]                  verdict ``RB_OPEN`` this cycle
``stuck_on_detect``         [NUM_OUTPUTS-1:0]                  verdict ``RB_STUCK_ON`` this cycle
``master_open_detect``      1                                  the master enable's ``RB_OPEN``
``master_stuck_on_detect``  1                                  the master enable's ``RB_STUCK_ON``
``run``                     [NUM_OUTPUTS-1:0]                  the outputs that run this cycle
``master_run``              1                                  the master enable runs (not ``stop_all``)
``stop_all``                1                                  the global stop
==========================  =================================  =============================================

Assertions
==========

Each module carries its own checks with the ``GLINT_ASSERT`` and
``GLINT_ASSERT_RESET`` macros, among them:

==========================  ==================================================================
module                      properties
==========================  ==================================================================
glint_vital_cmd_rx          ``cmd_credit_o`` high exactly in the cycle after a taken flit, so
                            no credit without a flit taken; S + ``cmd_credit_o`` =
                            SENDER_CREDITS; no flit taken with S = 0; the command changes only
                            after a taken flit or an expired cycle; reset values
glint_vital_fresh_timer     count <= REFRESH_CYCLES; 0 after a taken flit; reset value
glint_vital_frame           counter below HP; it steps by one and wraps from HP - 1 to 0;
                            each strobe high exactly at its position; at most one strobe per
                            cycle; reset value
glint_vital_toggle          not ``run_i`` gives a low drive in the next cycle; a running drive
                            changes exactly after its strobe; reset value
glint_vital_readback_check  ``RB_SETTLING`` exactly while ``settle_count_o`` < RB;
                            ``settle_count_o`` <= RB; an edge restarts the window
glint_vital_fault_ctrl      every flag sticky until reset; each cause latches its flag; any
                            latched global flag gives ``stop_all_o``; ``run_o[n]`` only with
                            ``cmd_i[n]``, never with ``open_fault_o[n]``, ``open_detect_i[n]``,
                            ``stop_all_o`` or ``expiry_stop_o``
glint_sync                  reset values; the chain shifts
glint_vital_driver          no toggle while ``healthy_i`` is low: a cycle with ``healthy_i``
                            low is followed by all drives and the master enable low; after
                            any global fault flag every drive and the master enable are low
                            until reset; ``drive_o[n]`` low while ``open_fault_o[n]``; an
                            expiry stop is followed by every drive low; a drive rises only
                            after its strobe; no credit returned without a flit taken; the
                            outputs at their reset values in reset
==========================  ==================================================================

Limitations
===========

- The stagger costs start latency: an output starts on its next slot, up to
  HP + 1 clocks after its command (251 at the default), where a shared-phase
  design started in 2.
- Stop edges are not on slots: a stop, an expiry or a cleared command bit
  drops a drive in whatever cycle it comes, so the separation holds between
  slot edges only. The windows still apply to every edge.
- A crossing or short between two outputs that are both off is not seen
  until one of them rises; nothing is energized meanwhile. A crossing that
  appears while the outputs run may be seen as open on one output first,
  which latches only that output off, before the other is flagged.
- A master readback stuck high from reset release is seen only after the
  master enable's first fall, HP + 1 + RB cycles after reset.
- A restart right after a stop can give a low time shorter than HP, down to
  one cycle, and such a low time has no checked cycle. A sender that clears an
  output's bit and sets it again just before each of its falling slot edges
  keeps it from ever being checked low, so a stuck-on readback on it is seen
  only once the command stays off (RB cycles after that fall); while the
  command is on the circuit is meant to be energized anyway.
- A readback glitch that lies wholly inside a window is not seen.
- With SENDER_CREDITS >= 2 no protocol fault is possible (see Protocol
  fault).
- The window assumes that the synchronizer resolves within its two stages,
  with at most one cycle of jitter.
