=====================================
glint-solver: interlock logic solver
=====================================

.. contents::
   :local:
   :depth: 2

Overview
========

glint-solver is a programmable interlock logic solver: an 8-bit accumulator
engine that runs the instruction table of the *Wimp51 Microprocessor* slide
set (section "Wimp51 Instructions"). It reads track and point status bytes
from a credit-based input channel, evaluates route-locking equations with ANL,
ORL and XRL, and sends signal-aspect bytes on a credit-based output channel. A
safety supervisor drives a sticky ``fail_safe_o``.

The reference machine spends three states (fetch, decode, execute) on every
instruction (same slide set, section "Wimp51 control unit"). glint-solver
overlaps fetch with execute in two stages, so that a one-byte instruction
retires every clock. One clock domain, 50 MHz on sky130hd.

Block diagram
-------------

::

                                code_i                                    address_o, psen_n_o
                                   |                                              ^
                 +-----------------|---------------- glint_solver ----------------|-----------------+
                 |                 |                                              |                 |
                 |  +--------------v----------------------------------------------|--------------+  |
                 |  | glint_fetch_ctrl                                                           |  |
                 |  |   F  fetch PC, fetch register, early branch redirect                       |  |
                 |  |   X  decode, opcode / operand phase, R7 stall, retire                      |  |
                 |  +----------------------------------------------------------------------------+  |
                 |      |       ^              |         ^               |       ^        |   ^     |
                 |      |(1)    |(2)           |(3)      |(4)            |(5)    |(6)     |(7)|(8)  |
                 |      v       |              v         |               v       |        v   |     |
                 |  +----------------+    +--------------------+     +-----------------+            |
  in_valid_i  ---|->| glint_in_port  |(9) | glint_datapath     |(10) | glint_out_port  |------------|--> out_valid_o
  in_data_i   ---|->| buffer,        |--->| R0-R6, ACC, C, Z,  |---->| credits in      |------------|--> out_data_o
  in_credit_o <--|--| sender         |    | ALU, PC adder      |     | hand, output    |<-----------|--- out_credit_i
                 |  | credits        |    |                    |     | flops           |            |
                 |  +----------------+    +--------------------+     +-----------------+            |
                 |          |(11)                                         |(12)   ^(8)    |(7)^(8)  |
                 |          v                                             v       |       v   |     |
                 |  +----------------------------------------------------------------------------+  |
                 |  | glint_supervisor                                                           |  |
                 |  |   trip collection, watchdog, sticky fail-safe flop, halt                   |  |
                 |  +----------------------------------------------------------------------------+  |
                 |                                       |                                          |
                 +---------------------------------------|------------------------------------------+
                                                         |
                                                         v
                                                    fail_safe_o

Nets (7) and (8) are drawn as stubs; they pass behind the output channel wires.

==================  ====================================================
unit                owns
==================  ====================================================
glint_fetch_ctrl    fetch PC, fetch register and its address, phase, held
                    opcode and its address, run state, stall, retire,
                    pop and push requests, illegal-opcode detection
glint_datapath      R0-R6, ACC, C, Z, ALU, branch-target adder
glint_in_port       IN_CREDITS x 8 buffer flops, read and write indices,
                    occupancy, credits the sender holds, ``in_credit_o``,
                    input-overflow detection
glint_out_port      credits in hand, ``out_valid_o`` and ``out_data_o``
                    flops, credit-overflow detection
glint_supervisor    trip collection and priority, watchdog counter,
                    sticky fail-safe flop, trip cause, halt
glint_solver        instances, wiring and the parameter checks only
==================  ====================================================

======  ======================================  ==========  ====================
net     signals                                 from        to
======  ======================================  ==========  ====================
\(1)    ``pop`` (an R7 read retires)            fetch_ctrl  in_port
\(2)    ``in_not_empty`` (flop)                 in_port     fetch_ctrl
\(3)    ``instr``, ``imm``, ``retire``,         fetch_ctrl  datapath
        ``pc_base``, ``rel`` (= ``code_i``)
\(4)    ``zero`` (flop), ``branch_target``      datapath    fetch_ctrl
\(5)    ``push`` (MOV R7,A retires)             fetch_ctrl  out_port
\(6)    ``out_credit_avail`` (flop)             out_port    fetch_ctrl
\(7)    ``illegal_opcode``                      fetch_ctrl  supervisor
\(8)    ``halt`` (trip now, or fail-safe)       supervisor  fetch_ctrl, out_port
\(9)    ``in_head_data`` (flops)                in_port     datapath
\(10)   ``acc`` (flop)                          datapath    out_port
\(11)   ``in_overflow``                         in_port     supervisor
\(12)   ``out_overflow``, ``flit_sent``         out_port    supervisor
======  ======================================  ==========  ====================

The package ``glint_pkg`` holds the opcode constants, the decoded-instruction
struct ``decoded_instr_t``, the decoder function ``decode_opcode``, the enums,
the legal parameter ranges and the width helpers. ``glint_assert.svh`` holds
the assertion macros. There is no RAM: the register file (56 bits) and the
input buffer (IN_CREDITS x 8 bits) are flops.

Ports and parameters
====================

Exactly the ports of the requirements. Every output is driven straight from a
flop (the upper seven bits of ``address_o`` are constant zero). No path runs
combinationally from an input port to an output port. An input's timing is
its latest arrival after the rising edge of ``clk_i`` (the input delay of the
constraints); its earliest is 0 for every input. An output marked "flop"
changes only just after a rising edge and is valid 3 ns (15 %) after it,
1 ns before the 4 ns that a partner's input assumes (see Timing).

==============  ===  =====  =====  ===============  ===============================
port            dir  width  reset  timing           meaning
==============  ===  =====  =====  ===============  ===============================
clk_i           in   1             20 ns period     the only clock
rst_ni          in   1             release at 4 ns  asynchronous reset, active low
address_o       out  15     0000h  flop, 3 ns       ``{7'b0, fetch PC}``
psen_n_o        out  1      1      flop, 3 ns       low while the core fetches
code_i          in   8             valid at 12 ns   code byte at ``address_o``
                                                    from the asynchronous store
in_valid_i      in   1             valid at 4 ns    an input flit is on
                                                    ``in_data_i``
in_data_i       in   8             valid at 4 ns    input flit (track or point
                                                    status)
in_credit_o     out  1      0      flop, 3 ns       one pulse per flit consumed
out_valid_o     out  1      0      flop, 3 ns       an output flit is on
                                                    ``out_data_o``
out_data_o      out  8      00h    flop, 3 ns       output flit (signal aspect);
                                                    holds between flits
out_credit_i    in   1             valid at 4 ns    one pulse per credit returned
fail_safe_o     out  1      0      flop, 3 ns       sticky; cleared only by reset
==============  ===  =====  =====  ===============  ===============================

==============  =======  =================  =====================================
parameter       default  legal range        meaning
==============  =======  =================  =====================================
IN_CREDITS      4        1 .. 16            input buffer depth and the sender's
                                            credits after reset; any value in
                                            range, not only a power of two
OUT_CREDITS     4        1 .. 16            credits in hand after reset
WDOG_CYCLES     4096     16 .. 16,777,216   longest run of cycles without an
                                            output flit (see Watchdog)
==============  =======  =================  =====================================

Each range is checked at elaboration by ``GLINT_STATIC_RANGE`` in
glint_solver, and again in each unit that takes the parameter. The limits come
from ``glint_pkg``. An out-of-range value stops the simulator, the linters
and Yosys with ``$fatal``, for example::

  IN_CREDITS = 17 is outside its legal range 1..16

``make elab`` builds the default, IN_CREDITS = 3 with OUT_CREDITS = 2, and the
smallest legal build, and checks that IN_CREDITS = 0 and 17 are refused with
this message.

Instruction set
===============

The command set is exactly the instruction table of the *Wimp51
Microprocessor* slide set, section "Wimp51 Instructions": 13 instructions.
``n`` is the register number in the low three bits of the opcode. Clocks
are counted without channel waits.

===========  ========  =====  ======  ==================  =========  =======  ======================
instruction  encoding  bytes  clocks  ACC                 C          Z        next PC
===========  ========  =====  ======  ==================  =========  =======  ======================
MOV A,#D     74h, D    2      2       D                   kept       ACC = 0  PC + 2
ADDC A,#D    34h, D    2      2       ACC + D + C         carry out  ACC = 0  PC + 2
MOV Rn,A     F8h+n     1      1       kept; Rn <= ACC     kept       kept     PC + 1
MOV A,Rn     E8h+n     1      1       Rn                  kept       ACC = 0  PC + 1
ADDC A,Rn    38h+n     1      1       ACC + Rn + C        carry out  ACC = 0  PC + 1
ORL A,Rn     48h+n     1      1       ACC | Rn            kept       ACC = 0  PC + 1
ANL A,Rn     58h+n     1      1       ACC & Rn            kept       ACC = 0  PC + 1
XRL A,Rn     68h+n     1      1       ACC ^ Rn            kept       ACC = 0  PC + 1
SWAP A       C4h       1      1       ACC[3:0], ACC[7:4]  kept       ACC = 0  PC + 1
CLR C        C3h       1      1       kept                0          kept     PC + 1
SETB C       D3h       1      1       kept                1          kept     PC + 1
SJMP rel     80h, rel  2      2       kept                kept       kept     PC + 2 + rel
JZ rel       60h, rel  2      2       kept                kept       kept     PC + 2 + rel if Z,
                                                                              else PC + 2
===========  ========  =====  ======  ==================  =========  =======  ======================

- PC is the address of the opcode. ``rel`` is a two's-complement byte; the
  target PC + 2 + rel wraps at 8 bits, and so does the sequential PC (after
  FFh comes 00h; a two-byte instruction at FFh takes its operand from 00h).
- ADDC: ``{C, ACC} <= ACC + source + C``; ACC is the low 8 bits of the sum,
  C its ninth bit. FFh + 01h + C = 1 gives ACC = 01h, C = 1, Z = 0.
- Z is "ACC is zero": every instruction that writes ACC writes Z from the new
  value, and Z equals ``ACC == 0`` at all times. MOV Rn,A writes the old ACC
  into Rn and leaves the flags.
- Only ADDC writes C from the ALU; CLR C and SETB C set it; all others leave
  it.

R7: the channel port
--------------------

R0 to R6 are plain registers. R7 is not storage:

===================  ======================================  ===========================
opcodes              effect                                  stalls while
===================  ======================================  ===========================
EFh 3Fh 4Fh 5Fh 6Fh  MOV, ADDC, ORL, ANL, XRL A,R7: the      the input buffer is empty
                     source is the head of the input
                     buffer, popped when the instruction
                     retires
FFh                  MOV R7,A: ACC leaves as an output       no output credit is in hand
                     flit; no register is written
===================  ======================================  ===========================

Reading R7 never returns a value written by MOV R7,A: the two directions are
separate channels.

Opcode map
----------

The 55 legal opcodes are 74h, 34h, C4h, C3h, D3h, 80h, 60h and the six ranges
38h-3Fh, 48h-4Fh, 58h-5Fh, 68h-6Fh, E8h-EFh, F8h-FFh. The other 201 byte
values are illegal as opcodes and trip the fail-safe (see Fail-safe state). An
operand byte (``D`` or ``rel``) is never decoded, so any value is legal there.

::

        x0 x1 x2 x3 x4 x5 x6 x7 x8 x9 xA xB xC xD xE xF
    0_  .. .. .. .. .. .. .. .. .. .. .. .. .. .. .. ..
    1_  .. .. .. .. .. .. .. .. .. .. .. .. .. .. .. ..
    2_  .. .. .. .. .. .. .. .. .. .. .. .. .. .. .. ..
    3_  .. .. .. .. AI .. .. .. An An An An An An An An
    4_  .. .. .. .. .. .. .. .. On On On On On On On On
    5_  .. .. .. .. .. .. .. .. Nn Nn Nn Nn Nn Nn Nn Nn
    6_  JZ .. .. .. .. .. .. .. Xn Xn Xn Xn Xn Xn Xn Xn
    7_  .. .. .. .. MI .. .. .. .. .. .. .. .. .. .. ..
    8_  SJ .. .. .. .. .. .. .. .. .. .. .. .. .. .. ..
    9_  .. .. .. .. .. .. .. .. .. .. .. .. .. .. .. ..
    A_  .. .. .. .. .. .. .. .. .. .. .. .. .. .. .. ..
    B_  .. .. .. .. .. .. .. .. .. .. .. .. .. .. .. ..
    C_  .. .. .. CC SW .. .. .. .. .. .. .. .. .. .. ..
    D_  .. .. .. SC .. .. .. .. .. .. .. .. .. .. .. ..
    E_  .. .. .. .. .. .. .. .. Mn Mn Mn Mn Mn Mn Mn Mn
    F_  .. .. .. .. .. .. .. .. Wn Wn Wn Wn Wn Wn Wn Wn

  MI MOV A,#D   AI ADDC A,#D  Wn MOV Rn,A   Mn MOV A,Rn   An ADDC A,Rn
  On ORL A,Rn   Nn ANL A,Rn   Xn XRL A,Rn   SW SWAP A     CC CLR C
  SC SETB C     SJ SJMP rel   JZ JZ rel     .. illegal

Pipeline
========

Two overlapping stages. **F** presents the fetch PC on ``address_o`` and
captures ``code_i`` into the fetch register at the end of the cycle. **X**
decodes the fetch register and executes. A one-byte instruction executes and
retires in its X cycle. A two-byte instruction spends an *opcode phase* (the
opcode is held, the operand is being fetched) and an *operand phase* (the
operand is in the fetch register; the instruction executes and retires). Only
opcode bytes reach the decoder.

Cycle numbering: cycle 0 is the first cycle that ends with a rising edge of
``clk_i`` at which ``rst_ni`` is high; in cycle 0 every flop still holds its
reset value. In the diagrams each column is one cycle, and a value changes at
the rising edge between two columns. I(b) is the byte at address b, a is the
address of the instruction shown, and ``x`` on a bus is a value that is not
used. A one-byte instruction after the one shown is assumed.

Reset release and first fetch
-----------------------------

::

  cycle             rst       0        1        2        3        4
  rst_ni        _________/---------------------------------------------
  run state     | START  | START  |  RUN   |  RUN   |  RUN   |  RUN   |
  psen_n_o      ------------------\____________________________________
  address_o     |   00   |   00   |   00   |   01   |   02   |   03   |
  code_i        |   x    |   x    | I(00)  | I(01)  | I(02)  | I(03)  |
  X             |  idle  |  idle  |  idle  | I(00)  | I(01)  | I(02)  |
  retire        ___________________________/---------------------------
  retire_pc     |        |        |        |   00   |   01   |   02   |

Cycle 0 is the start state: ``psen_n_o`` is still high and nothing is
fetched. The byte at 00h is fetched in cycle 1 and executes in cycle 2; the
first retire strobe is in cycle 2 (in cycle 3 for a two-byte first
instruction).

Back-to-back one-byte instructions
----------------------------------

::

  cycle              k       k+1      k+2      k+3
  address_o     |  a+1   |  a+2   |  a+3   |  a+4   |
  code_i        | I(a+1) | I(a+2) | I(a+3) | I(a+4) |
  X             |  I(a)  | I(a+1) | I(a+2) | I(a+3) |
  retire        -------------------------------------
  retire_pc     |   a    |  a+1   |  a+2   |  a+3   |

Two-byte instruction
--------------------

MOV A,#D at address a; ADDC A,#D is the same.

::

  cycle              k       k+1      k+2      k+3
  address_o     |   a    |  a+1   |  a+2   |  a+3   |
  code_i        |  74h   |   D    | I(a+2) | I(a+3) |
  fetch reg     | I(a-1) |  74h   |   D    | I(a+2) |
  phase         | opcode | opcode |operand | opcode |
  retire        ---------\________/------------------
  retire_pc     |  a-1   |        |   a    |  a+2   |

Taken SJMP
----------

In the opcode phase of SJMP or JZ the byte on ``code_i`` is ``rel``. The
datapath adds it to the opcode address, ``T = a + 2 + rel`` (8-bit wrap), and
if the branch is taken the fetch PC loads T at the end of that cycle. The
decision reads flops only (fetch register, phase, Z); ``code_i`` reaches the
fetch PC only through the adder. Nothing is fetched down the wrong path, so
nothing is squashed and no wrong-path byte is ever decoded.

::

  cycle              k       k+1      k+2      k+3
  address_o     |   a    |  a+1   |   T    |  T+1   |
  code_i        |  80h   |  rel   |  I(T)  | I(T+1) |
  fetch reg     | I(a-1) |  80h   |  rel   |  I(T)  |
  phase         | opcode | opcode |operand | opcode |
  taken         _________/--------\__________________
  retire        ---------\________/------------------
  retire_pc     |  a-1   |        |   a    |   T    |

Taken JZ
--------

Z is current in the opcode phase because the instruction before retired at
the end of the previous cycle.

::

  cycle              k       k+1      k+2      k+3
  address_o     |   a    |  a+1   |   T    |  T+1   |
  code_i        |  60h   |  rel   |  I(T)  | I(T+1) |
  fetch reg     | I(a-1) |  60h   |  rel   |  I(T)  |
  phase         | opcode | opcode |operand | opcode |
  Z             -------------------------------------
  taken         _________/--------\__________________
  retire        ---------\________/------------------
  retire_pc     |  a-1   |        |   a    |   T    |

Not-taken JZ
------------

::

  cycle              k       k+1      k+2      k+3
  address_o     |   a    |  a+1   |  a+2   |  a+3   |
  code_i        |  60h   |  rel   | I(a+2) | I(a+3) |
  fetch reg     | I(a-1) |  60h   |  rel   | I(a+2) |
  phase         | opcode | opcode |operand | opcode |
  Z             _____________________________________
  taken         _____________________________________
  retire        ---------\________/------------------
  retire_pc     |  a-1   |        |   a    |  a+2   |

All three take two clocks, one less than the requirement allows for a taken
branch. The path from ``code_i`` is one 8-bit add and a 2:1 mux into the fetch
PC, inside the code-bus budget (see Timing).

Stalls and the freeze
---------------------

The stall condition is a function of flops only: the fetch register decoded
in the opcode phase, the input port's not-empty flag and the output port's
credit-available flag, both of which come from flops.

::

  stall = X valid and opcode phase and
          (  (instr.pop  and not in_not_empty)
          or (instr.push and not out_credit_avail) )

Only the one-byte R7 instructions stall, so only the opcode phase can. A
stall freezes the whole pipeline: the fetch PC, fetch register, phase, held
opcode and instruction PC hold; ``address_o`` and ``psen_n_o`` hold and
``code_i`` is not sampled; no architectural register is written; no pop, no
push, and no credit is returned for the stalled instruction. When the
condition clears, the instruction executes in the next cycle as if it had
never stalled.

Pop stalled on an empty buffer: MOV A,R7 at address a, flit F presented in
cycle k. It is written into the buffer at the end of cycle k and popped in
cycle k+1; there is no bypass from ``in_data_i`` to the ALU.

::

  cycle             k-2      k-1       k       k+1      k+2
  address_o     |  a+1   |  a+1   |  a+1   |  a+1   |  a+2   |
  X             |MOV A,R7|MOV A,R7|MOV A,R7|MOV A,R7| I(a+1) |
  in_valid_i    __________________/--------\__________________
  in_data_i     |        |        |   F    |        |        |
  not_empty     ___________________________/--------\_________
  stall         ---------------------------\__________________
  retire        ___________________________/------------------
  pop           ___________________________/--------\_________
  ACC           |  old   |  old   |  old   |  old   |   F    |
  in_credit_o   ____________________________________/---------

Push stalled on no credit: MOV R7,A at address a, credit pulsed in cycle t.
The credit counts from cycle t+1; the flit shows in the cycle after the push
executes.

::

  cycle             t-2      t-1       t       t+1      t+2
  address_o     |  a+1   |  a+1   |  a+1   |  a+1   |  a+2   |
  X             |MOV R7,A|MOV R7,A|MOV R7,A|MOV R7,A| I(a+1) |
  out_credit_i  __________________/--------\__________________
  credits       |   0    |   0    |   0    |   1    |   0    |
  stall         ---------------------------\__________________
  retire        ___________________________/------------------
  push          ___________________________/--------\_________
  out_valid_o   ____________________________________/---------
  out_data_o    |  old   |  old   |  old   |  old   |  ACC   |

Credit protocol
===============

Both channels follow one rule: at most one flit per cycle, one credit per
pulse, and a credit pulsed in cycle t may be spent from cycle t+1 on, never in
cycle t. Flits are delivered and consumed in order, with no drop while both
sides honor credits. Both partners of a channel are reset together with the
core (see Reset).

Input channel
-------------

The input port keeps S, the count of credits the sender holds: IN_CREDITS at
reset, minus one per flit received, plus one at the end of each cycle in which
``in_credit_o`` is high.

- A flit (``in_valid_i`` high) while S > 0 is written at the tail of the
  buffer at the end of the cycle.
- A flit while S = 0 is an **input overflow**: a trip in that cycle. The flit
  is not written. This includes a flit in the very cycle of the
  ``in_credit_o`` pulse that returns the sender's only credit.
- A pop frees the head slot at the end of its cycle; ``in_credit_o`` is a
  flop and pulses in the next cycle, exactly once per pop. A write and a pop
  in the same cycle are allowed; the pop takes the old head.
- Occupancy invariant, in every cycle (an assertion in glint_in_port)::

    occupancy + S + in_credit_o = IN_CREDITS

  so a flit sent with a credit always finds a free slot.
- The head data is defined only while the buffer is not empty. While it is
  empty the head is a slot that was never written (unknown after reset) or
  was already consumed; it is never read then, because an R7 read stalls.

IN_CREDITS = 1: a flit in cycle j, popped in j+1, its credit returned in j+2,
the next flit in j+3 at the earliest. A flit in j+2 would be an input
overflow.

::

  cycle              j       j+1      j+2      j+3      j+4
  in_valid_i    ---------\_________________/--------\_________
  occupancy     |   0    |   1    |   0    |   0    |   1    |
  pop           _________/--------\___________________________
  in_credit_o   __________________/--------\__________________
  sender holds  |   1    |   0    |   0    |   1    |   0    |

Output channel
--------------

The output port keeps K, the credits in hand: OUT_CREDITS at reset, minus one
per push, plus one at the end of each cycle in which ``out_credit_i`` is high.

- A push needs K > 0 in its cycle (else the instruction stalls). It loads
  ``out_data_o`` with ACC and raises ``out_valid_o`` for exactly one cycle,
  the next one. ``out_data_o`` holds its value between flits.
- ``out_credit_i`` while K = OUT_CREDITS is a **credit overflow**: a trip in
  that cycle, whatever else happens in it (a push in the same cycle is not
  accepted, since the trip halts it).
- After a credit overflow K saturates at OUT_CREDITS: further pulses leave it
  there (the trip has already happened). K also keeps counting returned
  credits after any other trip, so a later overflow is still seen, but it
  changes nothing visible.
- Seen from outside: K + flits sent whose credit has not come back =
  OUT_CREDITS, while the receiver honors credits. The port asserts
  K <= OUT_CREDITS.

No output buffer is needed: the core pushes at most one flit per cycle.

OUT_CREDITS = 1: a push in cycle j, its flit in j+1, the receiver's credit in
j+2, usable in j+3. A pulse in cycle j (K = 1 = OUT_CREDITS before the push
spends it) would be a credit overflow.

::

  cycle              j       j+1      j+2      j+3      j+4
  push          ---------\_________________/--------\_________
  credits       |   1    |   0    |   0    |   1    |   0    |
  out_valid_o   _________/--------\_________________/---------
  out_credit_i  __________________/--------\__________________

Fail-safe state
===============

Four causes, each detected in one cycle, the *trip cycle*:

================  ============================  ==========  ==================================
cause             ``trip_cause``                unit        trip cycle
================  ============================  ==========  ==================================
illegal opcode    ``TRIP_ILLEGAL_OPCODE``       fetch_ctrl  the cycle in which a byte that is
                                                            not one of the 55 legal opcodes is
                                                            in X in the opcode phase: the
                                                            cycle after it was fetched
input overflow    ``TRIP_IN_OVERFLOW``          in_port     the cycle in which ``in_valid_i``
                                                            is high while S = 0
credit overflow   ``TRIP_OUT_CREDIT_OVERFLOW``  out_port    the cycle in which
                                                            ``out_credit_i`` is high while
                                                            K = OUT_CREDITS
watchdog          ``TRIP_WATCHDOG``             supervisor  cycle WDOG_CYCLES with no output
                                                            flit since reset; cycle
                                                            f + WDOG_CYCLES + 1 after the last
                                                            flit in cycle f (see Watchdog)
================  ============================  ==========  ==================================

In the trip cycle t the supervisor's ``halt`` is already high
(combinationally), so:

- the instruction in X does not retire: no ACC, C, Z or Rn write, no pop, no
  push;
- the fetch PC, fetch register and phase do not load; ``code_i`` is not
  captured;
- the output flops do not load.

Still visible in cycle t: a flit on ``out_valid_o`` from a push retired in
cycle t-1 (it had its credit), and an ``in_credit_o`` pulse for a pop in cycle
t-1. The input port still writes a flit that has a credit.

From cycle t+1 on, until ``rst_ni`` falls: ``fail_safe_o`` is high, the core
is halted (``psen_n_o`` high, ``address_o`` held, nothing fetched, nothing
retired, no pop, no push), ``in_credit_o`` and ``out_valid_o`` are low,
``out_data_o`` holds, ``trip_cause`` holds and the watchdog stops counting.
The input port keeps accepting flits that have a credit, so the sender's
credits run out; the output port keeps counting returned credits.

::

  cycle             t-1       t       t+1      t+2
  cause         |  none  |  yes   |ignored |ignored |
  halt          _________/---------------------------
  fail_safe_o   __________________/------------------
  psen_n_o      __________________/------------------
  retire        ---------\___________________________
  out_valid_o   |        |push t-1|   0    |   0    |
  in_credit_o   |        |pop t-1 |   0    |   0    |
  trip_cause    |  NONE  |  NONE  | cause  | cause  |

The first trip wins. When several causes are present in the same cycle, the
halt is the same and ``trip_cause`` records the first in this order: illegal
opcode, input overflow, credit overflow, watchdog. A cause in a later cycle
changes nothing visible.

Watchdog
--------

The supervisor counts quiet cycles. The count is 0 in cycle 0 and in the
cycle after each output flit (``out_valid_o`` high), and grows by one in
every other cycle. The supervisor trips in the cycle in which the count
equals WDOG_CYCLES (W below); a flit in that cycle is too late.

=========================  ===================  ===============  ========================
situation                  last permitted flit  trip cycle       ``fail_safe_o`` rises
=========================  ===================  ===============  ========================
no flit since reset        cycle W - 1          cycle W          cycle W + 1
last flit in cycle f       cycle f + W          cycle f + W + 1  cycle f + W + 2
=========================  ===================  ===============  ========================

::

  cycle              f       f+1      f+2      ...      f+W     f+W+1    f+W+2
  out_valid_o   ---------\______________________________________________________
  count         |        |   0    |   1    |  ...   |  W-1   |   W    |   W    |
  cause         |        |        |        |        |        |watchdog|        |
  fail_safe_o   ______________________________________________________/---------

A stall does not pause the count: a program that stops sending trips the
watchdog, whatever the reason. The count stops once ``fail_safe_o`` is high.

Reset
=====

``rst_ni`` asserts asynchronously: every reset flop takes its reset value as
soon as ``rst_ni`` falls, without a clock. Its deassertion must be synchronous
to ``clk_i``; the integrator provides the reset synchronizer. The block has no
internal synchronizer, so no flit can be lost in a window between the pin and
the core. The release is timed like an input (see Timing).

Every flop of control state, every architectural register and every output
flop is reset. The input buffer storage is the only state that is not: it is
never read before it is written.

================================  ============================================
state                             value during and after reset
================================  ============================================
ACC, C, Z                         00h, 0, 1
R0-R6                             00h
fetch PC, ``address_o``           00h, 0000h
fetch register, valid             00h, invalid (X idle in cycles 0 and 1)
phase, held opcode and PC         opcode phase, 00h, 00h
run state, ``psen_n_o``           START, 1
input buffer storage              not reset
occupancy, indices                0, 0
S (sender's credits)              IN_CREDITS
``in_credit_o``                   0
K (credits in hand)               OUT_CREDITS
``out_valid_o``, ``out_data_o``   0, 00h
watchdog count                    0
``fail_safe_o``, trip cause       0, TRIP_NONE
================================  ============================================

Both partners of each channel reset together with the core. A flit presented
while ``rst_ni`` is low is not received; the sender, reset too, gets its
IN_CREDITS credits back and forgets flits in flight; the receiver forgets any
flit and any credit it owed. A reset is legal at any time, also mid-stall with
flits in flight: after release the core starts at 00h as in the first
diagram.

Timing
======

50 MHz (20 ns) on sky130hd at the slow (ss, 100 C, 1.60 V) and the fast (ff,
-40 C, 1.95 V) corners. Every port is constrained
(``constraints/glint_solver.sdc``).

=============================================  ============  ========  ======================================
port                                           latest        earliest  reason
=============================================  ============  ========  ======================================
``code_i``                                     60 % (12 ns)  0         the asynchronous store's byte: its
                                                                       access time and wires lie between
                                                                       ``address_o`` (15 %) and the capture
                                                                       of ``code_i``, 45 % (9 ns); the byte
                                                                       starts to change as soon as
                                                                       ``address_o`` does, just after the
                                                                       edge that captures ``code_i``
``in_valid_i``, ``in_data_i``,                 20 % (4 ns)   0         the partner's flop (15 %) and one
``out_credit_i``                                                       wire or gate; the flop may change
                                                                       just after the edge
``rst_ni`` (release)                           20 % (4 ns)   0         launched by the integrator's
                                                                       synchronizer flop; timed for
                                                                       recovery and removal
``address_o``, ``psen_n_o``                    15 % (3 ns)   0         flops; they start the store's access
                                                                       time
all other outputs                              15 % (3 ns)   0         flops; a partner's input assumes
                                                                       20 %, and the 5 % between is the room
                                                                       for one wire or gate
=============================================  ============  ========  ======================================

For an input, latest and earliest are its arrival after the rising edge
(``set_input_delay -max`` and ``-min``). For an output, latest is the time
by which it is valid (an output delay of 85 %, 17 ns, left for the partner)
and earliest the time before which it must not change (output delay 0): the
partner times its own hold with an earliest arrival of 0, so an output must
only not change before the edge.

Every input's earliest arrival is stated, since SDC otherwise takes the
latest as the earliest too, and the hold and removal checks at the ports
would credit the inputs with 4 to 12 ns they do not have. A partner's flop
may change just after the edge. The store's byte follows its address at
once: the earliest arrival of ``code_i`` is the address flop's minimum
clock-to-output plus the store's output hold, taken as 0 since the store
states no figure.

The output time of 15 % makes the budgets of a chain of blocks add up within
the cycle: a flop's output at 15 % and the partner's input at 20 % leave 5 %
(1 ns) for one wire or gate between two blocks. The lockstep comparator's
feed-throughs and credit gate and the signature checker's code-bus mux and
feed-through sit in such chains, and their specifications (section "Timing")
split the budgets. On the code bus a store wired straight to the solver gets
45 % (9 ns) for its access time and wires; behind the signature checker it
gets 30 % (6 ns).

After ``code_i`` only two paths remain, in about 8 ns: the capture into the
fetch register, and the branch target (one 8-bit add of ``rel`` to the
already biased opcode address, then a 2:1 mux into the fetch PC). The decode,
the stall and the branch decision read flops only. The channel inputs feed
the trip logic and, through ``halt``, the write enables; they have 16 ns. Long
paths found by synthesis are pipelined in the RTL, never fixed by relaxing
the clock.

The budgets assume the following drive and load (``set_driving_cell`` and
``set_load`` in the constraints):

==========================  ===========================  ======================================
ports                       assumption                   reason
==========================  ===========================  ======================================
every input but ``clk_i``   driven by                    stands for the partner's or the
                            ``sky130_fd_sc_hd__buf_2``   store's output stage: a real
                                                         transition, not an ideal edge
``clk_i``                   no driving cell              driven by the integrator's clock
                                                         tree; the clock is propagated from
                                                         the pin
every output                load 0.05 pF                 the wire to the partner and a few
                                                         gate inputs there
==========================  ===========================  ======================================

Targets
=======

The requirements' figures beside the design point, each measured in test,
none counting channel waits. The README gives the figures measured on the
current design.

====================  ===========================  ============  ================================
figure                requirement                  design point  measured by
====================  ===========================  ============  ================================
one-byte instruction  1 clock                      1 clock       ``make test``: instr_timing
two-byte instruction  2 clocks                     2 clocks      ``make test``: instr_timing
taken SJMP / JZ       at most 3 clocks             2 clocks      ``make test``: instr_timing
not-taken JZ          2 clocks (two-byte)          2 clocks      ``make test``: instr_timing
scan, 48 / 8 / 4      at most 76 cycles (1.52 µs)  72 cycles     ``make test``: perf_scan
                                                   (1.44 µs)
stalled pop resumes   on the clock after the flit  cycle k+1     ``make test``: stall_pop_resume,
                                                                 pop_stall_credit_return
====================  ===========================  ============  ================================

The scan is 48 one-byte instructions, 8 two-byte instructions and 4 taken
branches: 48 + 16 + 8 = 72 clocks at the design point. Its cycle count is the
number of cycles between the retire strobes of the first instruction of two
consecutive passes, less the stall cycles between them, counted only while
the core runs (see Observation points).

Unit interfaces
===============

All units have ``clk_i`` and ``rst_ni``. Types come from ``glint_pkg``.
"comb" marks an output that is combinational in its unit; all others come
from flops.

glint_fetch_ctrl
----------------

==================  ===  ================  ======================================
port                dir  type              meaning
==================  ===  ================  ======================================
address_o           out  [14:0]            ``{7'b0, fetch PC}``
psen_n_o            out  1                 high in CTRL_START and CTRL_HALT
code_i              in   data_t            code byte
zero_i              in   1                 Z flag (flop in the datapath)
branch_target_i     in   pc_t              from the datapath PC adder
pc_base_o           out  pc_t              comb; address of the opcode in X
rel_o               out  data_t            comb; ``code_i``, the rel byte in a
                                           branch's opcode phase
in_not_empty_i      in   1                 input buffer holds a flit
out_credit_avail_i  in   1                 at least one output credit in hand
halt_i              in   1                 from the supervisor: trip this cycle
                                           or fail-safe
instr_o             out  decoded_instr_t   comb; decode of the instruction in X
                                           (held opcode in the operand phase)
imm_o               out  data_t            fetch register: the operand byte in
                                           the operand phase
retire_o            out  1                 comb; the instruction in X retires
                                           at the end of this cycle
retire_pc_o         out  pc_t              comb; its opcode address
stall_o             out  1                 comb; X is stalled on R7 (the stall
                                           formula, not gated by the run state)
pop_o               out  1                 comb; retire of an R7 read
push_o              out  1                 comb; retire of MOV R7,A
illegal_opcode_o    out  1                 comb; illegal opcode in X, opcode
                                           phase, CTRL_RUN; not gated by
                                           ``halt_i``, which it feeds
==================  ===  ================  ======================================

Run state ``ctrl_state_e``: CTRL_START after reset, CTRL_RUN from cycle 1,
CTRL_HALT from the cycle after ``halt_i`` is first seen (and on to reset).
``psen_n_o`` is low exactly in CTRL_RUN. The fetch register carries a valid
flag, clear after reset, so that X is idle in cycle 1.

- Fetch enable: CTRL_RUN, not stalled, not ``halt_i``. On it the fetch
  register loads ``code_i``, its address register loads the fetch PC, and the
  fetch PC loads ``branch_target_i`` if a branch is taken in its opcode phase,
  else fetch PC + 1.
- Retire: X valid, CTRL_RUN, not ``halt_i``, and either a legal one-byte
  opcode that is not stalled, or the operand phase.
- ``instr_o``, ``imm_o``, ``pop_o``, ``push_o`` drive the datapath and the
  ports; ``pop_o = retire_o & instr_o.pop``, ``push_o = retire_o &
  instr_o.push``.

glint_datapath
--------------

================  ===  ================  ========================================
port              dir  type              meaning
================  ===  ================  ========================================
retire_i          in   1                 execute ``instr_i`` at the end of cycle
instr_i           in   decoded_instr_t   decoded instruction in X
imm_i             in   data_t            immediate operand
pop_data_i        in   data_t            input buffer head (source for R7)
pc_base_i         in   pc_t              opcode address of a branch
rel_i             in   data_t            rel byte
branch_target_o   out  pc_t              comb; ``pc_base_i + 2 + rel_i`` mod 256
acc_o             out  data_t            ACC
carry_o           out  1                 C
zero_o            out  1                 Z, equal to ``acc_o == 0`` always
================  ===  ================  ========================================

Source operand: ``imm_i`` for SRC_IMM, else R[``reg_idx``] for 0..6, else
``pop_data_i``. Writes happen only when ``retire_i`` is high: ACC (and Z) when
``alu_op != ALU_NONE``, C per ``carry_op``, R[``reg_idx``] when ``reg_we``.

glint_in_port
-------------

================  ===  ======  ===========================================
port              dir  type    meaning
================  ===  ======  ===========================================
in_valid_i        in   1       channel
in_data_i         in   data_t  channel
in_credit_o       out  1       channel; pulses the cycle after a pop
pop_i             in   1       consume the head (only while not empty)
not_empty_o       out  1       occupancy non-zero (from flops)
head_data_o       out  data_t  oldest flit (from flops); undefined while
                               the buffer is empty
overflow_o        out  1       comb; ``in_valid_i`` with no sender credit
================  ===  ======  ===========================================

Parameter IN_CREDITS. The buffer is a circular array of IN_CREDITS bytes with
read and write indices that wrap at IN_CREDITS (not at a power of two). A
write and a pop may happen in the same cycle. Writes depend on ``in_valid_i``
and S only, not on ``halt``. The storage is not reset.

glint_out_port
--------------

==================  ===  ======  ===========================================
port                dir  type    meaning
==================  ===  ======  ===========================================
push_i              in   1       send ``push_data_i`` (only with a credit)
push_data_i         in   data_t  ACC
halt_i              in   1       from the supervisor; blocks the output flops
out_valid_o         out  1       channel
out_data_o          out  data_t  channel; holds its value between flits
out_credit_i        in   1       channel
credit_avail_o      out  1       credits in hand non-zero (from flops)
flit_sent_o         out  1       equals ``out_valid_o``, for the watchdog
overflow_o          out  1       comb; ``out_credit_i`` with OUT_CREDITS in
                                 hand
==================  ===  ======  ===========================================

Parameter OUT_CREDITS. ``out_valid_o`` loads ``push_i & ~halt_i``, and only
such an accepted push spends a credit: a push held off by ``halt_i`` leaves
the count alone. The credit count saturates at OUT_CREDITS; a credit pulse in
the cycle of an accepted push is counted (the push spends one, the pulse adds
one).

glint_supervisor
----------------

==================  ===  ============  ======================================
port                dir  type          meaning
==================  ===  ============  ======================================
illegal_opcode_i    in   1             trip source
in_overflow_i       in   1             trip source
out_overflow_i      in   1             trip source
flit_sent_i         in   1             ``out_valid_o``; restarts the watchdog
halt_o              out  1             comb; any trip this cycle or fail-safe
fail_safe_o         out  1             sticky flop
trip_cause_o        out  trip_cause_e  first cause, TRIP_NONE until a trip
==================  ===  ============  ======================================

Parameter WDOG_CYCLES. The count is ``count_width(WDOG_CYCLES)`` bits wide (25
at the top of the range) and holds at WDOG_CYCLES.

Observation points
==================

glint_solver names these internal nets, which the testbench's retire monitor
reads through ``bind``; they are not ports:

===========  =============  ================================================
net          type           meaning
===========  =============  ================================================
retire       1              an instruction retires at the end of this cycle
retire_pc    pc_t           its opcode address
stall        1              X is stalled on R7 this cycle (the stall formula)
acc          data_t         ACC; after a retire edge, the retired result
carry        1              C, likewise
zero         1              Z, likewise
trip_cause   trip_cause_e   the supervisor's recorded cause; TRIP_NONE until
                            the cycle after the trip cycle
===========  =============  ================================================

In the cycle after a retire strobe, ``acc``, ``carry`` and ``zero`` hold the
values that the retired instruction left. The PC after an instruction is the
``retire_pc`` of the next retirement.

``stall`` follows the stall formula and is not gated by the run state: if the
core halts while an R7 instruction is stalled, ``stall`` stays high until the
formula clears (the ports keep accepting flits and credits after a trip, so a
flit or a credit can end it), although nothing retires, pops or pushes then. A
measurement that subtracts stall cycles, such as the scan count, must count
only cycles in which the core runs (``fail_safe_o`` low).
