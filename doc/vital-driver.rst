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
- its own readback has always agreed with its drive, no output has read back
  stuck-on, and the sender has honored its credits.

A separate dynamic output, the master enable, feeds the field's power
cut-off. It stops on any fault that the output drives cannot cure by
themselves going low.

The block is usable without the solver: it imports nothing from the solver's
package and needs none of its units. One clock domain, ``clk_i``, 50 MHz on
sky130hd; ``readback_i`` is the only asynchronous input.

Block diagram
-------------

::

                   +--------------------------------- glint_vital_driver ---------------------------------+
                   |                                                                                      |
    cmd_valid_i ---|-->+------------------------+  (1)          +------------------------+                |
    cmd_data_i  ---|-->| glint_vital_cmd_rx     |-------------->| glint_vital_fault_ctrl |<---------------|--- healthy_i
    cmd_credit_o <-|---| sender credits S,      |               |                        |----------------|--> stale_o
                   |   | command register       |               | sticky flags,          |----------------|--> protocol_fault_o
                   |   +------------------------+               | global stop,           |----------------|--> health_lost_o
                   |        | (2)        ^ (3)                  | run enables            |----------------|--> open_fault_o
                   |        v            |                      |                        |----------------|--> stuck_on_fault_o
                   |   +------------------------+  (3)          |                        |                |
                   |   | glint_vital_fresh_     |-------------->|                        |                |
                   |   | timer                  |               +------------------------+                |
                   |   +------------------------+                   | (4)            ^ (6)                |
                   |                                                v                |                    |
                   |                              +----------------------+   +-----------------------+    |
                   |                              | glint_vital_toggle   |   | glint_vital_          |    |
                   |                              | one per output, one  |-->| readback_check        |    |
                   |                              | for the master       |(5)| one per output        |    |
                   |                              +----------------------+   +-----------------------+    |
                   |                                  |            |                 ^ (7)                |
                   |   +------------------------+     |            |                 |                    |
    readback_i  ---|-->| glint_sync             |-----|------------|-----------------+                    |
                   |   | 2 flops per output     |     |            |                                      |
                   |   +------------------------+     |            |                                      |
                   +----------------------------------|------------|--------------------------------------+
                                                      v            v
                                                   drive_o    master_enable_o

==========================  ====================================================
unit                        owns
==========================  ====================================================
glint_vital_cmd_rx          the count S of credits the sender holds,
                            ``cmd_credit_o``, the command register, the
                            protocol-violation detection
glint_vital_fresh_timer     the freshness count and its expiry
glint_vital_toggle          one drive flop and its half-period phase counter;
                            NUM_OUTPUTS instances for the drives and one for
                            the master enable
glint_vital_readback_check  per output: the previous drive level, the settle
                            count of the readback window, the verdict
glint_vital_fault_ctrl      every sticky flag, the global stop, the run
                            enable of each output
glint_sync                  the readback synchronizer: NUM_OUTPUTS chains of
                            two flops
glint_vital_driver          instances, wiring and the parameter checks only
==========================  ====================================================

======  ===============================================  ===============  =====================
net     signals                                          from             to
======  ===============================================  ===============  =====================
\(1)    ``cmd``, ``protocol_violation``                  cmd_rx           fault_ctrl
\(2)    ``flit_taken``                                   cmd_rx           fresh_timer
\(3)    ``expired``                                      fresh_timer      cmd_rx, fault_ctrl
\(4)    ``run[n]``; ``stop_all`` (inverted: the          fault_ctrl       toggles
        master toggle's run)
\(5)    ``drive_o[n]`` (flop)                            toggle n         readback_check n
\(6)    ``open_detect[n]``, ``stuck_on_detect[n]``       readback_check   fault_ctrl
\(7)    ``readback_sync[n]`` (flop)                      glint_sync       readback_check n
======  ===============================================  ===============  =====================

The package ``glint_vital_pkg`` holds the parameter limits, the command byte
type ``cmd_byte_t``, the readback verdict enum ``readback_verdict_e``, the
off level and the width helpers ``vital_count_width`` and
``vital_index_width``. The assertion macros come from ``glint_assert.svh``,
which the solver uses too. There is no RAM and no storage without reset:
every flop of the block is reset.

Ports and parameters
====================

Every output is driven straight from a flop; no path runs combinationally
from an input port to an output port. "Off" is the low level everywhere: a
stopped drive, a stopped master enable and every output in reset are low.
Timing is as in the solver's specification, section "Ports and parameters":
an input's figure is its latest arrival after the rising edge of ``clk_i``;
an output marked "flop" changes just after a rising edge.

==================  ===  ===========  =====  ================  =====================================
port                dir  width        reset  timing            meaning
==================  ===  ===========  =====  ================  =====================================
clk_i               in   1                   20 ns period      the only clock
rst_ni              in   1                   release at 4 ns   asynchronous reset, active low
cmd_valid_i         in   1                   valid at 4 ns     a command flit is on ``cmd_data_i``
cmd_data_i          in   8                   valid at 4 ns     command byte: bit n energizes
                                                               output n
cmd_credit_o        out  1            0      flop              one pulse per flit taken, in the
                                                               cycle after it
healthy_i           in   1                   valid at 4 ns     high while the sender has not failed
                                                               safe (the solver's ``fail_safe_o``
                                                               inverted); same clock
readback_i          in   NUM_OUTPUTS         asynchronous      readback of each output from the
                                                               field
drive_o             out  NUM_OUTPUTS  0      flop              dynamic drive of each output
master_enable_o     out  1            0      flop              dynamic enable of the field's power
                                                               cut-off
stale_o             out  1            0      flop              sticky: the command once expired
open_fault_o        out  NUM_OUTPUTS  0      flop              sticky, per output: open circuit or
                                                               stuck-off
stuck_on_fault_o    out  NUM_OUTPUTS  0      flop              sticky, per output: stuck-on
protocol_fault_o    out  1            0      flop              sticky: a flit with no sender credit
health_lost_o       out  1            0      flop              sticky: ``healthy_i`` seen low
==================  ===  ===========  =====  ================  =====================================

Bit n of every per-output port belongs to output n, for n = 0 to
NUM_OUTPUTS - 1. The sticky outputs are cleared only by reset.

==================  =======  ========================  ==========================================
parameter           default  legal range               why this range
==================  =======  ========================  ==========================================
NUM_OUTPUTS         8        1 .. 8                    one command bit per output in the byte
HALF_PERIOD_CYCLES  250      4 .. 65,536               toggle half period in clocks (250: 100 kHz
                                                       at 50 MHz); at least one checked cycle
                                                       after the shortest window, and a 16-bit
                                                       phase counter (381 Hz) at the top
READBACK_CYCLES     8        3 .. HALF_PERIOD_CYCLES   readback window in clocks, counted at the
                             - 1                       synchronizer output (see Readback check):
                                                       a perfect field needs 3; the window closes
                                                       inside the half period
REFRESH_CYCLES      8192     16 .. 16,777,216          longest gap between command flits (see
                                                       Freshness); the solver's watchdog range
SENDER_CREDITS      4        1 .. 16                   the sender's OUT_CREDITS, in the solver's
                                                       range
==================  =======  ========================  ==========================================

The limits are named constants of ``glint_vital_pkg`` (the upper limit of
READBACK_CYCLES is HALF_PERIOD_CYCLES - 1). glint_vital_driver checks each
range at elaboration with ``GLINT_STATIC_RANGE``, HALF_PERIOD_CYCLES before
READBACK_CYCLES, and each unit checks again the parameters it takes. An
out-of-range value stops the simulator, the linters and Yosys, for example::

  READBACK_CYCLES = 250 is outside its legal range 3..249

Cycle numbering
===============

As in the solver's specification, section "Pipeline": cycle 0 is the first
cycle that ends with a rising edge of ``clk_i`` at which ``rst_ni`` is high;
in cycle 0 every flop still holds its reset value. In the diagrams each
column is one cycle and a value changes at the edge between two columns.
"Low from cycle c" means low in cycle c and in every later cycle until reset.
An asynchronous ``readback_i`` is drawn changing at the start of the cycle in
whose closing edge the first synchronizer stage captures it.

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
- In a cycle with ``expired`` high and no flit taken, the command register
  clears at the end of the cycle. A taken flit always loads the command
  register, also in a cycle with ``expired`` high: it is the fresh command.
- ``stale_o`` rises in the cycle after the expiry cycle and stays high until
  reset. The master enable does not stop on an expiry.

=========================  ===================  ============  ==============  ==================
situation                  last permitted flit  expiry cycle  ``stale_o``     drives off from
                                                              rises
=========================  ===================  ============  ==============  ==================
no flit since reset        cycle R - 1          cycle R       cycle R + 1     (nothing to turn
                                                                              off)
last flit in cycle f       cycle f + R          f + R + 1     f + R + 2       f + R + 3
=========================  ===================  ============  ==============  ==================

There is a grace of R cycles from reset to the first command; before it the
command register is zero anyway, but ``stale_o`` rises if the sender says
nothing at all. A flit in the expiry cycle itself is late: it is taken and
applied, so the outputs follow it without a gap, but ``stale_o`` rises all
the same. The next taken flit after an expiry turns its outputs back on like
any command (see Toggle generator); ``stale_o`` stays high.

The clear acts through the command register like a flit of 00h, so the drives
go off two clocks after the expiry cycle, on the same path as a command.

Last flit in cycle f, next flit in cycle g, after the expiry (R as
REFRESH_CYCLES, output 0 running and high throughout):

::

  cycle                  f     f+1    f+2    ...    f+R   f+R+1  f+R+2  f+R+3   ...     g     g+1    g+2
  cmd_valid_i         -------\_______________________________________________________/------\______________
  fresh_count         |      |  0   |  1   | ...  | R-1  |  R   |  R   |  R   | ...  |  R   |  0   |  1   |
  expired             ___________________________________/----------------------------------\______________
  cmd                 |  01  |  01  |  01  | ...  |  01  |  01  |  00  |  00  | ...  |  00  |  01  |  01  |
  stale_o             __________________________________________/------------------------------------------
  drive_o[0]          -------------------------------------------------\___________________________/-------

Toggle generator and phase
==========================

Each output has its own toggle generator (glint_vital_toggle): a drive flop
and a phase counter that counts 0 to HALF_PERIOD_CYCLES - 1 (HP). Outputs do
not share a phase. With one shared counter, a newly energized output would
either wait up to HP cycles for the shared edge, missing the two-clock target,
or start with a short first half, breaking the exact half period and risking
a readback fault on a half shorter than the window.

Output n **runs** in a cycle when its ``run[n]`` is high (see Stops and
faults)::

  run[n] = cmd[n] and not stop_all and not open_detect[n] and not open_fault_o[n]

Next state of one toggle generator, at the end of every cycle:

=====  ===================  ==================  ===================
run    ``phase_count``      drive next          ``phase_count`` next
=====  ===================  ==================  ===================
0      any                  0                   HP - 1
1      HP - 1               inverted            0
1      below HP - 1         unchanged           ``phase_count`` + 1
=====  ===================  ==================  ===================

A stopped or idle output waits with its counter at HP - 1 and its drive low,
as in the last cycle of a low half. So:

- **Start.** A flit in cycle k that sets bit n of an idle output loads the
  command register at the end of k; in k+1 the output runs with the counter
  at HP - 1, and its drive is high in k+2. Its phase starts there: high in
  k+2 .. k+HP+1, low in k+HP+2 .. k+2HP+1, and so on, every half exactly HP
  cycles.
- **Stop.** A flit in cycle k that clears bit n: the output does not run in
  k+1 and its drive is low from k+2 on, wherever it was in its phase. A high
  half is cut short; the readback window of that falling edge applies.
- **Re-command.** A flit that keeps bit n set changes nothing for output n:
  the command register bit stays high, the output keeps its phase, its drive
  sees no edge. A refresh of the same byte is invisible on the drives.
- **Restart.** An output that stopped and runs again starts a new phase from
  its own first rise.

Outputs energized by the same flit toggle in phase; others each have the
phase of their own start.

Output 0 energized by the flit in k and re-commanded by the flit in k+3,
which also energizes output 1; the flit in k+9 de-energizes output 0. HP = 4:

::

  cycle                 k    k+1   k+2   k+3   k+4   k+5   k+6   k+7   k+8   k+9   k+10  k+11  k+12  k+13
  cmd_valid_i         ------\___________/-----\_____________________________/-----\________________________
  cmd_data_i          |  01 |     |     |  03 |     |     |     |     |     |  02 |     |     |     |     |
  cmd                 |  00 |  01 |  01 |  01 |  03 |  03 |  03 |  03 |  03 |  03 |  02 |  02 |  02 |  02 |
  phase_count[0]      |  3  |  3  |  0  |  1  |  2  |  3  |  0  |  1  |  2  |  3  |  0  |  3  |  3  |  3  |
  drive_o[0]          ____________/-----------------------\_______________________/-----\__________________
  phase_count[1]      |  3  |  3  |  3  |  3  |  3  |  0  |  1  |  2  |  3  |  0  |  1  |  2  |  3  |  0  |
  drive_o[1]          ______________________________/-----------------------\_______________________/------

Master enable
-------------

The master enable is one more glint_vital_toggle with the same
HALF_PERIOD_CYCLES and run = not ``stop_all``. Its phase starts at reset
release: in cycle 0 it runs with its counter at HP - 1, so
``master_enable_o`` is high in cycles 1 .. HP, low in HP+1 .. 2HP, and so on.
Every cause of ``stop_all`` is sticky, so once it stops it stays low until
reset. It has no readback of its own in this block. HP = 4:

::

  cycle                rst    0     1     2     3     4     5     6     7     8     9     10
  rst_ni              ______/------------------------------------------------------------------
  healthy_i           -------------------------------------------------------------------------
  master count        |  3  |  3  |  0  |  1  |  2  |  3  |  0  |  1  |  2  |  3  |  0  |  1  |
  master_enable_o     ____________/-----------------------\_______________________/------------

Readback check
==============

``readback_i[n]`` is the field's view of output n: high while the circuit
sees its drive high. It is asynchronous and enters through glint_sync, two
flops per output reset to 0, giving ``readback_sync[n]``. Each bit is
checked on its own, so no coherency between bits is needed. ``healthy_i`` and
the channel do not pass through a synchronizer: they come from the solver's
flops on ``clk_i``, and two more stages would break the one-clock stop.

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
verdict ``RB_STUCK_ON``; both are combinational. Every output is checked in
every cycle, whatever its command or stop state: an off output must read back
low. A mismatch is classified by the drive level alone, so the two kinds
cannot occur together on one output.

For an edge in cycle e, the readback's **lag** is the number of cycles from
e to the first cycle in which ``readback_sync[n]`` shows the new level. The
first checked cycle after the edge is e + RB, so the edge passes if the lag
is at most RB and the readback stays at the new level until the next edge,
and faults in cycle e + RB if the lag is RB + 1 or more. Since RB < HP, the
window always closes before the next toggle edge; only a stop or a new
command can cut it short, and their edge starts a new window.

A ``readback_i`` change that the first stage captures at the end of cycle c
shows on ``readback_sync`` in c + 2. A field whose readback changes L cycles
after the drive (within cycle e + L) thus gives a lag of L + 2, or L + 3 when
the change falls so close to the clock edge that the first stage resolves it
one cycle late (synchronizer jitter). Every edge of such a field passes when
L + 3 <= RB: at the default RB = 8, a field latency of up to 5 clocks
(100 ns).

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

=====================  ===========================  =========================  =========================
field fault            seen as                      latches                    stops (from the cycle
                                                                               after the detection)
=====================  ===========================  =========================  =========================
open circuit           ``RB_OPEN`` in a checked     ``open_fault_o[n]``        ``drive_o[n]``, until
                       cycle of a high half                                    reset; other outputs and
                                                                               the master enable go on
stuck-off              the same                     the same                   the same
stuck-on               ``RB_STUCK_ON`` in any       ``stuck_on_fault_o[n]``    every drive and the
                       checked cycle                                           master enable, until
                                                                               reset
=====================  ===========================  =========================  =========================

An open circuit can be cured by its own drive going low: the circuit is then
de-energized whatever its wiring. A stuck-on circuit is energized from
somewhere else and no drive can de-energize it; only the power cut-off can,
so the master enable stops, and with it every drive. An open circuit that
appears in a low half is seen in the first checked cycle after the next
rising edge; one that appears in a high half, in the first checked cycle in
which the synchronized readback is low.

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

Stops and faults
================

Every cause below is detected in one cycle d, combinationally, and acts at
the end of it: in cycle d+1 its flag is high and what it stops is already
low. The expiry alone acts one clock later, through the command register.
The global stop is::

  stop_all = not healthy_i or protocol_violation or (stuck_on_detect != 0)
             or health_lost_o or protocol_fault_o or (stuck_on_fault_o != 0)

It is the master enable's stop and part of every output's stop. Each of its
causes also latches a flag, so ``stop_all`` stays high from d on until
reset.

====================  =================================  ========================  ===========================
cause                 detected in cycle d when           flag, from d+1            low from d+1, until reset
====================  =================================  ========================  ===========================
health lost           ``healthy_i`` is low               ``health_lost_o``         every drive, master enable
protocol violation    ``cmd_valid_i`` with S = 0         ``protocol_fault_o``      every drive, master enable
stuck-on, output n    ``RB_STUCK_ON`` on output n        ``stuck_on_fault_o[n]``   every drive, master enable
open, output n        ``RB_OPEN`` on output n            ``open_fault_o[n]``       ``drive_o[n]``
expiry                ``expired``, no flit taken         ``stale_o`` (from the     nothing directly: the
                                                         first expiry cycle)       command clears, drives low
                                                                                   from d+2 until a command
====================  =================================  ========================  ===========================

Several causes in one cycle all latch their flags; there is no priority,
since each flag is its own. A stop does not touch the command register, the
freshness count or the receiver: commands keep arriving and are recorded
(see Command channel), and the readback checks keep running, so a stuck-on
readback after a stop still sets its flag.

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
each phase counter (outputs,       HALF_PERIOD_CYCLES - 1
master enable)
``drive_o``, ``master_enable_o``   0, 0
synchronizer stages                0
previous drive (per output)        0
``settle_count``                   READBACK_CYCLES
every sticky flag                  0
=================================  ==============================================

So in cycle 0 nothing runs but the master enable, which is high from cycle 1
(see Master enable). A field that reads back high at reset release shows on
``readback_sync`` in cycle 2 and stops the master enable from cycle 3.

Timing
======

50 MHz (20 ns) on sky130hd at the slow (ss, 100 C, 1.60 V) and the fast (ff,
-40 C, 1.95 V) corners, every port constrained
(``constraints/glint_vital_driver.sdc``), with the solver's budgets for the
synchronous ports.

==================================  ========================  ========================================
port                                budget                    reason
==================================  ========================  ========================================
``cmd_valid_i``, ``cmd_data_i``,    input delay 20 % (4 ns)   launched by the sender's flops on
``healthy_i``                                                 ``clk_i`` (``out_valid_o``,
                                                              ``out_data_o``, ``fail_safe_o`` through
                                                              the integrator's inverter) and the wire
``rst_ni`` (release)                input delay 20 % (4 ns)   launched by the integrator's reset
                                                              synchronizer; timed for recovery and
                                                              removal
``readback_i``                      no hold check; the wire   asynchronous to ``clk_i``: any arrival
                                    to the first              is legal, metastability is resolved by
                                    synchronizer stage at     the second stage, not by timing, and
                                    most one period, with no  each bit is checked alone, so no skew
                                    clock relation            bound between bits is needed; the
                                                              bound only keeps a long route from
                                                              going unnoticed
all outputs                         output delay 20 % (4 ns)  the wire to the partner or the field
                                                              interface and its setup; every output
                                                              is a flop
==================================  ========================  ========================================

The longest internal paths start at ``cmd_valid_i`` and ``healthy_i``: the S
compare or the health term, ``stop_all``, ``run[n]`` and the toggle's
next-state mux into the drive flop, within the 16 ns left after the input
delay. The counters are at most 25 bits (the freshness count at the top of
its range) with one increment each. Long paths found by synthesis are
pipelined in the RTL, never fixed by relaxing the clock.

Targets
=======

Each measured in test, to the cycle. The README gives the measured figures.

======================================  ====================  ================================  =======================
figure                                  target                design point                      measured by
======================================  ====================  ================================  =======================
command flit to drive change            at most 2 clocks      2 clocks: flit in k, drive        cmd_latency,
                                                              high (energized) or low           phase_keep
                                                              (de-energized) from k+2
``healthy_i`` low to every drive and    at most 1 clock       1 clock: low in h, stopped        health_loss_phase,
the master enable stopped                                     from h+1                          sys_trip_illegal,
                                                                                                sys_trip_watchdog
credit returned                         the clock after       ``cmd_credit_o`` in k+1 for the   credit_return
                                        every flit            flit in k
flits accepted                          one every clock       every clock with                  credit_return
                                                              SENDER_CREDITS >= 2
toggle half period                      exactly               exactly HALF_PERIOD_CYCLES        half_period
                                        HALF_PERIOD_CYCLES
readback window                         READBACK_CYCLES       lag RB passes, RB + 1 faults      readback_window_edge
fault to stop                           (none given)          1 clock                           open_circuit,
                                                                                                stuck_on_idle,
                                                                                                protocol_fault
======================================  ====================  ================================  =======================

Unit interfaces
===============

All units have ``clk_i`` and ``rst_ni`` and import ``glint_vital_pkg``
(glint_sync imports nothing). "comb" marks an output that is combinational in
its unit; all others come from flops. Widths: ``CREDIT_W`` =
``vital_count_width(SENDER_CREDITS)``, ``FRESH_W`` =
``vital_count_width(REFRESH_CYCLES)``, ``PHASE_W`` =
``vital_index_width(HALF_PERIOD_CYCLES)``, ``SETTLE_W`` =
``vital_count_width(READBACK_CYCLES)``.

glint_sync
----------

The project's only synchronizer. Parameters WIDTH (1 .. 64, default 1) and
STAGES (2 .. 4, default 2), range-checked at elaboration against limits
declared in the module itself, so that any block can use it without a
package. Each bit is its own plain chain of STAGES flops, reset to 0;
``sync_o`` is the last stage. A comment in the file says that an integrator
maps it to the library's synchronizer cell. The driver instantiates it with
WIDTH = NUM_OUTPUTS and STAGES = ``SYNC_STAGES`` (2).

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

glint_vital_toggle
------------------

Parameter HALF_PERIOD_CYCLES. NUM_OUTPUTS instances ``g_output[n].u_toggle``
and one ``u_master_toggle``.

==============  ===  ===============  =====================================================
port            dir  type             meaning
==============  ===  ===============  =====================================================
run_i           in   1                run this cycle (next-state table of Toggle generator)
drive_o         out  1                the drive flop
phase_count_o   out  [PHASE_W-1:0]    the phase counter
==============  ===  ===============  =====================================================

glint_vital_readback_check
--------------------------

Parameter READBACK_CYCLES; its range check uses READBACK_CYCLES_MIN and
HALF_PERIOD_CYCLES_MAX - 1, the top checks the real upper limit. NUM_OUTPUTS
instances ``g_output[n].u_readback_check``. It keeps the previous drive level
and an age flop (RB in reset); ``settle_count_o`` is 0 when ``drive_i``
differs from the previous level, else the age, and the age loads
``settle_count_o`` + 1, held at RB.

================  ===  ======================  ==================================================
port              dir  type                    meaning
================  ===  ======================  ==================================================
drive_i           in   1                       the output's ``drive_o`` flop
readback_i        in   1                       ``readback_sync[n]``
settle_count_o    out  [SETTLE_W-1:0]          comb; see Window
verdict_o         out  ``readback_verdict_e``  comb; see Window
================  ===  ======================  ==================================================

glint_vital_fault_ctrl
----------------------

Parameter NUM_OUTPUTS. Owns every sticky flag; the flags are the block's
status outputs.

====================  ===  =================  ========================================================
port                  dir  type               meaning
====================  ===  =================  ========================================================
healthy_i             in   1                  block input
protocol_violation_i  in   1                  from cmd_rx
expired_i             in   1                  from fresh_timer; sets ``stale_o``
cmd_i                 in   [NUM_OUTPUTS-1:0]  command register
open_detect_i         in   [NUM_OUTPUTS-1:0]  verdicts ``RB_OPEN``
stuck_on_detect_i     in   [NUM_OUTPUTS-1:0]  verdicts ``RB_STUCK_ON``
stop_all_o            out  1                  comb; see Stops and faults
run_o                 out  [NUM_OUTPUTS-1:0]  comb; see Toggle generator
stale_o               out  1                  sticky flag
protocol_fault_o      out  1                  sticky flag
health_lost_o         out  1                  sticky flag
open_fault_o          out  [NUM_OUTPUTS-1:0]  sticky flags
stuck_on_fault_o      out  [NUM_OUTPUTS-1:0]  sticky flags
====================  ===  =================  ========================================================

glint_vital_driver
------------------

Instances and wiring, the five range checks, the observation nets, the
top-level assertions. The master toggle's ``run_i`` is ``!stop_all``; the
top decodes each verdict into ``open_detect[n]`` and ``stuck_on_detect[n]``.

Observation points
==================

glint_vital_driver names these internal nets, which the benches read by
hierarchical reference or ``bind``; they are not ports. The indices of the
packed arrays are the output numbers.

======================  =================================  =============================================
net                     type                               meaning
======================  =================================  =============================================
``cmd``                 [NUM_OUTPUTS-1:0]                  command register
``sender_credits``      [CREDIT_W-1:0]                     S
``flit_taken``          1                                  a flit is taken this cycle
``protocol_violation``  1                                  a flit finds S = 0 this cycle
``fresh_count``         [FRESH_W-1:0]                      freshness count
``expired``             1                                  ``fresh_count`` = REFRESH_CYCLES
``readback_sync``       [NUM_OUTPUTS-1:0]                  synchronizer outputs
``settle_count``        [NUM_OUTPUTS-1:0][SETTLE_W-1:0]    per output
``open_detect``         [NUM_OUTPUTS-1:0]                  verdict ``RB_OPEN`` this cycle
``stuck_on_detect``     [NUM_OUTPUTS-1:0]                  verdict ``RB_STUCK_ON`` this cycle
``phase_count``         [NUM_OUTPUTS-1:0][PHASE_W-1:0]     per output
``master_phase_count``  [PHASE_W-1:0]                      the master enable's counter
``run``                 [NUM_OUTPUTS-1:0]                  the outputs that run this cycle
``stop_all``            1                                  the global stop
======================  =================================  =============================================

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
glint_vital_toggle          not ``run_i`` gives a low drive in the next cycle; the drive
                            changes only at the counter's last value or on a stop; counter
                            below HALF_PERIOD_CYCLES; reset values
glint_vital_readback_check  ``RB_SETTLING`` exactly while ``settle_count_o`` < RB;
                            ``settle_count_o`` <= RB
glint_vital_fault_ctrl      every flag sticky until reset; any latched global flag gives
                            ``stop_all_o``; ``run_o[n]`` only with ``cmd_i[n]``, never with
                            ``open_fault_o[n]`` or ``stop_all_o``
glint_sync                  reset values
glint_vital_driver          no toggle while ``healthy_i`` is low: a cycle with ``healthy_i``
                            low is followed by all drives and the master enable low; after
                            ``health_lost_o``, ``protocol_fault_o`` or any
                            ``stuck_on_fault_o`` every drive and the master enable are low
                            until reset; ``drive_o[n]`` low while ``open_fault_o[n]``; no
                            credit returned without a flit taken; the outputs at their reset
                            values in reset
==========================  ==================================================================

Limitations
===========

- Outputs energized by the same flit toggle in phase, so a readback crossed
  between two of them is not seen. A crossing between outputs with different
  commands or phases is seen, as stuck-on or open.
- The master enable has no readback here; a cut-off that stays energized is
  for the field's own supervision.
- A readback glitch that lies wholly inside a window is not seen.
- With SENDER_CREDITS >= 2 no protocol fault is possible (see Protocol
  fault).
- The window assumes that the synchronizer resolves within its two stages,
  with at most one cycle of jitter.

Test plan
=========

Approach
--------

As in the solver's test plan, section "Approach": module-based SystemVerilog
on Verilator (``--binary --timing --assert``), self-checking tests, expected
values from the reference model or from an expectation written in the test
from this specification, never from the design. Every test has a cycle
watchdog, runs from random initial state, prints its seed and its measured
figures and ends with ``TEST PASSED`` or ``TEST FAILED``; ``+TEST=<name>``
and ``+SEED=<n>`` select the test and the seed.

Environment
-----------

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
                                    ``cmd_data_i``, ``healthy_i`` and ``readback_i`` as sampled
                                    at the clock edge, keeps its own two-stage synchronizer, and
                                    predicts every output and every observation net of the next
                                    cycle; reset returns it to the reset table
``glint_vital_field_model``         the field circuits: per output, ``readback_i`` follows
(``common/``)                       ``drive_o`` with a latency of L whole cycles, changing at a
                                    fixed point inside the cycle (30 % of the period after the
                                    edge), so that the lag is exactly L + 2; with jitter on, each
                                    change is delayed by one more cycle at random on the run's
                                    seed (lag L + 3). Faults per output from a chosen cycle:
                                    open circuit (readback low from that cycle, also in the
                                    middle of a high half), stuck-off (the circuit no longer
                                    switches on: low from its next rising edge), missing pulse
                                    (one high half not read back, healthy again after), stuck-on
                                    (readback high from that cycle), crossed (readback follows
                                    another output's drive) and late edge (one chosen edge with a
                                    chosen lag). Resets with the driver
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
-----------------

The list format is the solver's test plan's, section "Regression lists". The
unit bench's parameters are the driver's; the system bench takes IN_CREDITS,
OUT_CREDITS and WDOG_CYCLES for the solver and NUM_OUTPUTS,
HALF_PERIOD_CYCLES, READBACK_CYCLES and REFRESH_CYCLES for the driver.

=================  =====================  ============================================================
list               build                  parameters
=================  =====================  ============================================================
``vital_unit``     vital_default          NUM_OUTPUTS 8, HALF_PERIOD_CYCLES 250, READBACK_CYCLES 8,
                                          REFRESH_CYCLES 8192, SENDER_CREDITS 4 (the defaults)
``vital_unit``     vital_n1               1, 250, 8, 8192, 4
``vital_unit``     vital_short            8, 4, 3, 16, 2: the shortest half period, window and
                                          refresh
``vital_unit``     vital_n3_sc1           3, 16, 6, 64, 1: protocol faults possible, upper command
                                          bits present
``vital_unit``     vital_wide             2, 65536, 65535, 262144, 16: the widest phase and settle
                                          counters, a 19-bit freshness count
``vital_system``   vsys_default           solver IN_CREDITS 4, OUT_CREDITS 4, WDOG_CYCLES 4096;
                                          driver 8, 250, 8, 8192
``vital_system``   vsys_short             solver 4, 2, 4096; driver 1, 8, 4, 256
=================  =====================  ============================================================

Runs: every unit test on vital_default at seeds 1, 2 and 3 (random at 1 to
6); on vital_n1, vital_short and vital_n3_sc1 at seeds 1 and 2; on vital_wide
reset_values, half_period, readback_window_edge and freshness_expiry at seed
1. Every system test on vsys_default and vsys_short at seeds 1 to 3, except
sys_stale, which runs on vsys_short only (on vsys_default the solver's
watchdog, 4096, trips before an expiry at 8192 could come).

``make elab`` reads glint_vital_driver at the defaults, at the smallest legal
build (NUM_OUTPUTS 1, HALF_PERIOD_CYCLES 4, READBACK_CYCLES 3,
REFRESH_CYCLES 16, SENDER_CREDITS 1) and at the largest (8, 65536, 65535,
16777216, 16), and checks that NUM_OUTPUTS = 0 and 9, READBACK_CYCLES = 2 and
READBACK_CYCLES = 250 at the default half period are refused with the range
message.

Unit tests
----------

``tb_glint_vital_driver``, every test against the model in every cycle.

=======================  ================================================================
test                     what it shows
=======================  ================================================================
reset_values             every port and observation net at its reset value while
                         ``rst_ni`` is low and in cycle 0; the master enable high from
                         cycle 1; with no flit, ``stale_o`` rises in cycle
                         REFRESH_CYCLES + 1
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
cmd_latency              every output, started from every phase of the others: a flit in
                         k energizes with the drive high in k+2, de-energizes with it low
                         from k+2, also when it cuts a high half short; every value of
                         the unused bits ``cmd_data_i[7:NUM_OUTPUTS]`` has no effect;
                         prints the latency
phase_keep               a flit that keeps a running output's bit (same byte, or other
                         bits changed) leaves its phase count and drive untouched; each
                         newly energized output starts its own phase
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
                         a full period of an output (each phase count, both levels, the
                         last cycle before a rise and before a fall, the cycle before a
                         new output's first rise, the cycle of a flit): every drive and
                         the master enable low from the next cycle and until reset, also
                         after ``healthy_i`` returns; ``health_lost_o``; prints the
                         latency
freshness_expiry         expiry from reset in cycle REFRESH_CYCLES; after a flit in f in
                         cycle f + REFRESH_CYCLES + 1; a flit in the last permitted cycle
                         prevents it; a flit in the expiry cycle is applied and
                         ``stale_o`` rises anyway; drives low from f + REFRESH_CYCLES +
                         3; the master enable goes on
freshness_recovery       after an expiry the next flit energizes in k+2 with a new phase;
                         ``stale_o`` stays high until reset; a second expiry behaves the
                         same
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
                         cycles, health loss and resets, in phases, against the model
=======================  ================================================================

System tests
------------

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
                         cycles, the master enable goes on, the next push energizes
                         again
sys_reset_in_operation   reset of solver, driver, sender and field at random cycles with
                         flits and credits in flight: everything restarts, S back to
                         SENDER_CREDITS, no fault after release
=======================  ================================================================

Cover points
------------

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
cp_health_loss_before_rise     ``healthy_i`` low while an output runs with its drive low and
                               its phase count at HALF_PERIOD_CYCLES - 1
cp_health_loss_before_fall     ``healthy_i`` low while an output runs with its drive high and
                               its phase count at HALF_PERIOD_CYCLES - 1
cp_health_return               ``healthy_i`` high again while ``health_lost_o`` is high
cp_flit_after_stop             a flit taken while ``stop_all`` is high
cp_reset_while_running         ``rst_ni`` falls while a drive is high
cp_reset_with_fault            ``rst_ni`` falls while a sticky flag is set
cp_sys_command_change          a solver flit changes the driver's command
cp_sys_trip_illegal            the solver trips on an illegal opcode while the master enable
                               runs
cp_sys_trip_watchdog           the solver trips on its watchdog while the master enable runs
cp_sys_stale                   the driver's command expires while the solver runs
cp_sys_reset_in_scan           ``rst_ni`` falls while a drive runs and a flit or a credit is
                               in flight
=============================  ===============================================================
