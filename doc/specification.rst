=====================================
glint-solver: interlock logic solver
=====================================

.. contents::
   :local:
   :depth: 2

Overview
========

glint-solver is a programmable interlock logic solver: an 8-bit accumulator
engine that runs the instruction table of the reference document (*Wimp51
Microprocessor* slides, section "Wimp51 Instructions"). It reads track and
point status bytes from a credit-based input channel, evaluates route-locking
equations with ANL, ORL and XRL, and sends signal-aspect bytes on a
credit-based output channel. A safety supervisor drives a sticky
``fail_safe_o``.

The reference machine spends three states (fetch, decode, execute) on every
instruction. glint-solver overlaps fetch with execute in two stages, so that a
one-byte instruction retires every clock. One clock domain, 50 MHz on
sky130hd.

Block diagram
-------------

::

                 +--------------------- glint_solver ----------------------+
  code_i ------->| glint_fetch_ctrl   F: fetch PC, fetch register,         |--> address_o
                 |                    early branch redirect                |--> psen_n_o
                 |                    X: decode, phase, stall, retire      |
                 |     | instr, imm, retire       ^ zero, branch target    |
                 |     v                          |                        |
                 | glint_datapath     R0..R6, ACC, C, Z, ALU, PC adder     |
                 |     ^ head data (R7 read)       | ACC (R7 write)        |
  in_valid_i --->| glint_in_port             glint_out_port                |--> out_valid_o
  in_data_i  --->| buffer, sender credits    credits in hand, output regs  |--> out_data_o
  in_credit_o <--|                                                         |<-- out_credit_i
                 |     | overflow                  | overflow, flit sent   |
                 |     v                           v                       |
                 | glint_supervisor   trip collection, watchdog,           |--> fail_safe_o
                 |                    sticky fail-safe flop, halt          |
                 +---------------------------------------------------------+

=================  ========================================================
unit               owns
=================  ========================================================
glint_fetch_ctrl   fetch PC, fetch register, phase, held opcode, run state,
                   decoder use, stall, retire, pop and push requests,
                   illegal-opcode detection
glint_datapath     R0-R6, ACC, C, Z, ALU, PC adder for branch targets
glint_in_port      IN_CREDITS x 8 buffer flops, occupancy, credits the sender
                   holds, ``in_credit_o``, input overflow detection
glint_out_port     credits in hand, ``out_valid_o`` and ``out_data_o`` flops,
                   credit overflow detection
glint_supervisor   trip collection, watchdog counter, sticky fail-safe flop,
                   halt
glint_solver       instances and wiring only, parameter checks
=================  ========================================================

The package ``glint_pkg`` holds the opcode constants, the decoded-instruction
struct ``decoded_instr_t``, the decoder function ``decode_opcode``, the enums
and the width helpers. ``glint_assert.svh`` holds the assertion macros. There
is no RAM: the register file and the input buffer are flops.

Ports and parameters
====================

Every output is driven straight from a flop. No path runs combinationally from
an input port to an output port.

==============  =====  =====  ===========  =====================================
port            dir    width  reset value  meaning
==============  =====  =====  ===========  =====================================
clk_i           in     1                   50 MHz clock
rst_ni          in     1                   asynchronous reset, active low;
                                           deassertion synchronous to clk_i
address_o       out    15     0            ``{7'b0, fetch PC}``
psen_n_o        out    1      1            low while the core fetches
code_i          in     8                   code byte at ``address_o``, valid
                                           within the cycle
in_valid_i      in     1                   an input flit is on ``in_data_i``
in_data_i       in     8                   input flit (track or point status)
in_credit_o     out    1      0            one pulse per flit consumed
out_valid_o     out    1      0            an output flit is on ``out_data_o``
out_data_o      out    8      0            output flit (signal aspect)
out_credit_i    in     1                   one pulse per credit returned
fail_safe_o     out    1      0            sticky; cleared only by reset
==============  =====  =====  ===========  =====================================

==============  =======  ===================  =================================
parameter       default  legal range          meaning
==============  =======  ===================  =================================
IN_CREDITS      4        1 to 16              input buffer depth and the
                                              sender's initial credits; any
                                              value in range, not only powers
                                              of two
OUT_CREDITS     4        1 to 16              credits in hand after reset
WDOG_CYCLES     4096     16 to 16,777,216     longest run of cycles without an
                                              output flit
==============  =======  ===================  =================================

glint_solver checks each range at elaboration (``GLINT_STATIC_ASSERT``); an
out-of-range value stops the simulator, the linters and Yosys.

Instruction set
===============

The command set is exactly the table of the reference document (*Wimp51
Microprocessor*, section "Wimp51 Instructions"). ``n`` is the register number
in the low three bits. C is the carry flag. Z means ACC is zero and always
equals ``ACC == 0``.

==================  ==========  =====  ======  =====================================
instruction         encoding    bytes  clocks  effect
==================  ==========  =====  ======  =====================================
MOV A,#D            74h, D      2      2       ACC <= D
ADDC A,#D           34h, D      2      2       {C, ACC} <= ACC + D + C
MOV Rn,A            F8h+n       1      1       Rn <= ACC (n = 7: push, see R7)
MOV A,Rn            E8h+n       1      1       ACC <= Rn
ADDC A,Rn           38h+n       1      1       {C, ACC} <= ACC + Rn + C
ORL A,Rn            48h+n       1      1       ACC <= ACC | Rn
ANL A,Rn            58h+n       1      1       ACC <= ACC & Rn
XRL A,Rn            68h+n       1      1       ACC <= ACC ^ Rn
SWAP A              C4h         1      1       ACC <= {ACC[3:0], ACC[7:4]}
CLR C               C3h         1      1       C <= 0
SETB C              D3h         1      1       C <= 1
SJMP rel            80h, rel    2      2       PC <= PC + rel + 2
JZ rel              60h, rel    2      2       PC <= PC + rel + 2 if Z, else PC + 2
==================  ==========  =====  ======  =====================================

- PC is the address of the opcode. ``rel`` is a two's-complement byte; the
  target ``PC + 2 + rel`` wraps at 8 bits, and so does sequential PC (after
  FFh comes 00h; a two-byte instruction at FFh takes its operand from 00h).
- Z follows every ACC write; an instruction that does not write ACC leaves Z
  as it is. Only ADDC writes C from the ALU; CLR C and SETB C set it; all
  others leave it.
- The 55 legal opcodes are 74h, 34h, C4h, C3h, D3h, 80h, 60h and the six
  ranges 38h-3Fh, 48h-4Fh, 58h-5Fh, 68h-6Fh, E8h-EFh, F8h-FFh. The other 201
  byte values are illegal as opcodes. An operand byte is never decoded, so any
  value is legal there.

R7: the channel port
--------------------

R0 to R6 are plain registers. R7 is not storage:

- MOV A,R7, ADDC A,R7, ORL A,R7, ANL A,R7 and XRL A,R7 read the head of the
  input buffer as their source and pop it. While the buffer is empty the
  instruction stalls.
- MOV R7,A pushes ACC as an output flit. While no credit is in hand it stalls.

Reset values
------------

ACC = 00h, C = 0, Z = 1, R0-R6 = 00h, PC = 00h. Fetch starts at 00h.

Pipeline
========

Two overlapping stages. **F** presents the fetch PC on ``address_o`` and
captures ``code_i`` into the fetch register at the end of the cycle. **X**
decodes the fetch register and executes. A one-byte instruction executes and
retires in its X cycle. A two-byte instruction spends an *opcode phase* (the
opcode is held, the operand is being fetched) and an *operand phase* (the
operand is in the fetch register; the instruction executes and retires).

Cycle numbering used below: cycle 0 is the first cycle that ends with a rising
edge of ``clk_i`` at which ``rst_ni`` is high; in cycle 0 every flop still
holds its reset value.

Reset release and first fetch
-----------------------------

::

  cycle         (rst)   0      1      2      3      4
  rst_ni        0       1      1      1      1      1
  psen_n_o      1       1      0      0      0      0
  address_o     00      00     00     01     02     03
  F             -       -      00     01     02     03
  X             -       -      -      I(00)  I(01)  I(02)
  retire        0       0      0      1      1      1     (one-byte program)

Cycle 0 is the start state: ``psen_n_o`` is still high and nothing is fetched.
The first instruction executes in cycle 2.

Back-to-back one-byte instructions
----------------------------------

::

  cycle         k      k+1    k+2    k+3
  F             a      a+1    a+2    a+3
  X             -      I(a)   I(a+1) I(a+2)
  retire        -      1      1      1

Two-byte instruction
--------------------

::

  cycle         k         k+1        k+2       k+3
  F             a         a+1 (D)    a+2       a+3
  X             -         op(a)      exec      I(a+2)
  phase         -         opcode     operand   opcode
  retire        -         0          1         1

Taken SJMP and taken JZ, not-taken JZ
-------------------------------------

In the opcode phase of SJMP or JZ the byte on ``code_i`` is ``rel``. The PC
adder computes ``T = a + 2 + rel`` from it, and if the branch is taken (SJMP,
or JZ with Z set) the fetch PC loads T at the end of that cycle. Z is current
in that cycle because the instruction before retired at the end of the
previous one. Nothing is fetched down the wrong path, so nothing is squashed.

::

  taken:
  cycle         k         k+1          k+2       k+3
  address_o     a         a+1          T         T+1
  X             -         op(a)        retire    I(T)
  retire        -         0            1         1

  not taken (JZ with Z clear):
  cycle         k         k+1          k+2       k+3
  address_o     a         a+1          a+2       a+3
  X             -         op(a)        retire    I(a+2)

Both take two clocks. The path from ``code_i`` is one 8-bit add and a 2:1 mux
into the fetch PC, inside the code-bus budget (see Timing).

Stalls and the freeze
---------------------

The stall condition is a function of flops only: the fetch register decoded in
the opcode phase, the input port's not-empty flag and the output port's
credit-available flag, both of which come from flops.

::

  stall = X valid and opcode phase and
          (  (instr.pop  and not in_not_empty)
          or (instr.push and not out_credit_avail) )

A stall freezes the whole pipeline: the fetch PC, fetch register, phase, held
opcode and instruction PC hold; ``address_o`` and ``psen_n_o`` hold and
``code_i`` is not sampled; no architectural register is written; no pop, no
push, no credit is returned for the stalled instruction. When the condition
clears the instruction executes in the next cycle as if it had never stalled.

Pop stalled on an empty buffer. A flit presented in cycle k is written into
the buffer at the end of cycle k and popped in cycle k+1. There is no bypass
from ``in_data_i`` to the ALU.

::

  cycle         k-1        k          k+1        k+2
  X             MOV A,R7   MOV A,R7   MOV A,R7   next
                (stall)    (stall)    (retire)
  in_valid_i    0          1          0          0
  in_not_empty  0          0          1          0
  pop           0          0          1          0
  in_credit_o   0          0          0          1

Push stalled on no credit. A credit pulsed in cycle t is usable from cycle
t+1; the flit shows on the output in the cycle after the push executes.

::

  cycle          t-1        t          t+1        t+2
  X              MOV R7,A   MOV R7,A   MOV R7,A   next
                 (stall)    (stall)    (retire)
  out_credit_i   0          1          0          0
  credits        0          0          1          0
  push           0          0          1          0
  out_valid_o    0          0          0          1

Credit protocol
===============

Both channels follow one rule: at most one flit per cycle, one credit per
pulse, and a credit pulsed in cycle t may be spent from cycle t+1 on, never in
cycle t. Flits are delivered and consumed in order with no drop while both
sides honor credits. Both partners of a channel are reset together.

Input channel
-------------

The sender starts with IN_CREDITS credits. The input port keeps the count of
credits the sender holds: IN_CREDITS at reset, minus one per flit received,
plus one per ``in_credit_o`` pulse.

- A flit (``in_valid_i`` high) while that count is non-zero is written into
  the buffer at the end of the cycle.
- A flit while that count is zero is an **input overflow** trip. The flit is
  not written.
- A pop frees the head slot at the end of its cycle; ``in_credit_o`` is a flop
  that pulses in the next cycle.
- At all times: occupancy + credits the sender holds + ``in_credit_o`` =
  IN_CREDITS.

::

  cycle         0    1    2    3    4
  in_valid_i    1    0    0    0    0
  occupancy     0    1    1    0    0
  pop           0    0    1    0    0
  in_credit_o   0    0    0    1    0
  sender holds  4    3    3    3    4      (IN_CREDITS = 4)

The earliest pop of the flit of cycle 0 is in cycle 1, the first cycle in
which it is in the buffer; the pop shown is in cycle 2.

Output channel
--------------

The output port starts with OUT_CREDITS credits in hand.

- A push needs a credit in hand in its cycle; it loads ``out_data_o`` with
  ACC and raises ``out_valid_o`` for exactly one cycle, the next one, and uses
  the credit.
- ``out_credit_i`` adds one credit at the end of its cycle.
- ``out_credit_i`` while OUT_CREDITS credits are already in hand is a
  **credit overflow** trip, whatever else happens in that cycle.

No output buffer is needed: the core pushes at most one flit per cycle.

Fail-safe state
===============

====================  ============  ===========================================
cause                 detected by   condition, in the cycle of detection
====================  ============  ===========================================
illegal opcode        fetch_ctrl    X valid, opcode phase, fetch register is
                                    not one of the 55 legal opcodes
input overflow        in_port       ``in_valid_i`` while the sender holds no
                                    credit
credit overflow       out_port      ``out_credit_i`` while OUT_CREDITS credits
                                    are in hand
watchdog              supervisor    the last WDOG_CYCLES cycles all had
                                    ``out_valid_o`` low
====================  ============  ===========================================

In the cycle a trip is detected (trip cycle):

- the instruction in X does not retire: no register, flag, pop or push;
- the fetch PC and fetch register do not load;
- the output flops do not load.

From the next cycle on ``fail_safe_o`` is high and stays high until
``rst_ni`` falls. The core is halted: ``psen_n_o`` high, nothing fetched,
nothing retired, no pop, no push, no ``in_credit_o`` pulse, and
``out_valid_o`` is low in every cycle in which ``fail_safe_o`` is high. The
input port keeps its credit accounting and the output port keeps counting
credits (so a later overflow is still seen), but the first trip wins: later
causes change nothing visible. When several causes trip in the same cycle the
recorded cause is the first in the table above.

::

  cycle          t-1       t (trip)   t+1       t+2
  trip           0         1          -         -
  halt           0         1          1         1
  fail_safe_o    0         0          1         1
  psen_n_o       0         0          1         1
  retire         1         0          0         0
  out_valid_o    -         (from t-1) 0         0

Watchdog
--------

The supervisor counts consecutive cycles with ``out_valid_o`` low. The count
is 0 in cycle 0 and in the cycle after each flit. It trips in the cycle in
which the count reaches WDOG_CYCLES, i.e. after WDOG_CYCLES consecutive cycles
without a flit:

- with no flit at all, the trip cycle is cycle WDOG_CYCLES and ``fail_safe_o``
  rises in cycle WDOG_CYCLES + 1;
- a flit in cycle WDOG_CYCLES - 1, the last permitted cycle, prevents it;
- after a flit in cycle f, the next flit must come by cycle f + WDOG_CYCLES,
  or the trip cycle is f + WDOG_CYCLES + 1.

The count does not run once ``fail_safe_o`` is high. A stall does not pause
it: a program that stops sending trips the watchdog, whatever the reason.

Reset
=====

``rst_ni`` asserts asynchronously. Its deassertion must be synchronous to
``clk_i``; the integrator provides the reset synchronizer, so no flit can be
lost in a window between the pin and the core. Every flop of control state,
every architectural register and every output flop is reset; only the input
buffer storage is not (it is never read before it is written). After reset:
fetch starts at 00h in cycle 1, ACC = 00h, C = 0, Z = 1, R0-R6 = 00h, the
sender holds IN_CREDITS credits, OUT_CREDITS credits are in hand, the
watchdog count is 0 and ``fail_safe_o`` is low. A flit presented while
``rst_ni`` is low is not received.

Timing
======

50 MHz (20 ns) on sky130hd at the slow (ss, 100 C, 1.60 V) and fast (ff,
-40 C, 1.95 V) corners, every port constrained (``constraints/glint_solver.sdc``).

============================  ==========================  =======================
port                          budget                      reason
============================  ==========================  =======================
code_i                        input delay 60 % (12 ns)    the asynchronous code
                                                          store needs most of the
                                                          cycle after address_o
in_valid_i, in_data_i,        input delay 20 % (4 ns)     partner's flop and wire
out_credit_i
all outputs                   output delay 20 % (4 ns)    partner's wire and setup
============================  ==========================  =======================

After ``code_i`` only the fetch register capture and the branch target path
(one 8-bit add, a 2:1 mux) remain: about 8 ns. Inputs of the channels feed the
trip logic and the halt gating of the write enables, within 16 ns. Long paths
found by synthesis are pipelined in the RTL, never fixed by relaxing the
clock.

Targets
=======

Measured in test, none counting channel waits (stall cycles).

===========================================  ===========  ============  ==========
figure                                       requirement  design point  measured by
===========================================  ===========  ============  ==========
one-byte instruction                         1 clock      1 clock       make test
two-byte instruction                         2 clocks     2 clocks      make test
taken SJMP / JZ                              <= 3 clocks  2 clocks      make test
not-taken JZ                                 2 clocks     2 clocks      make test
scan of 48 one-byte, 8 two-byte, 4 taken     <= 76        72 cycles     make test
branches
stalled pop resumes                          next clock   cycle k+1     make test
===========================================  ===========  ============  ==========

A scan's cycle count is the number of cycles between the retire strobes of the
first instruction of two consecutive passes, less the stall cycles between
them.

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
stall_o             out  1                 comb; X is stalled on R7
pop_o               out  1                 comb; retire of an R7 read
push_o              out  1                 comb; retire of MOV R7,A
illegal_opcode_o    out  1                 comb; illegal opcode in X, opcode
                                           phase, not halted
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
head_data_o       out  data_t  oldest flit (from flops)
overflow_o        out  1       comb; ``in_valid_i`` with no sender credit
================  ===  ======  ===========================================

Parameter IN_CREDITS. The buffer is a circular array of IN_CREDITS bytes with
read and write indices that wrap at IN_CREDITS (not at a power of two). A
write and a pop may happen in the same cycle.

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

Parameter OUT_CREDITS. ``out_valid_o`` loads ``push_i & ~halt_i``.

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

Parameter WDOG_CYCLES.

Observation points
==================

glint_solver names these internal nets, which the testbench's retire monitor
reads through ``bind``; they are not ports:

===========  =============  ================================================
net          type           meaning
===========  =============  ================================================
retire       1              an instruction retires at the end of this cycle
retire_pc    pc_t           its opcode address
stall        1              X is stalled on R7 this cycle
acc          data_t         ACC; after a retire edge, the retired result
carry        1              C, likewise
zero         1              Z, likewise
trip_cause   trip_cause_e   the supervisor's recorded cause
===========  =============  ================================================

In the cycle after a retire strobe, ``acc``, ``carry`` and ``zero`` hold the
values that the retired instruction left. The PC after an instruction is the
``retire_pc`` of the next retirement.
