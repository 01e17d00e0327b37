===============================================
glint_lockstep: two-channel lockstep comparator
===============================================

.. contents::
   :local:
   :depth: 2

Overview
========

glint_lockstep runs two glint_solver instances, the *primary* and the
*shadow*, on the same program and the same input stream, compares everything
they do, and lets an output flit leave only when both agree. The shadow runs
DELAY_CYCLES clocks behind the primary: a transient that hits both at once (a
supply dip, a clock glitch) finds them at different points of their work and
shows as a difference.

To the system the comparator shows the solver's own channel interface and
``fail_safe_o``, so a pair replaces a single solver without changes around
it. It adds a cause output and a self-test request with done, pass and the
index of a failing bit. Toward
the solvers it has one port group each. Each solver reads its own copy of the
program store; the comparator taps both code buses.

The block stands alone: it needs neither the solver's units nor ``glint_pkg``,
only ``glint_lockstep_pkg`` and the assertion macros of ``glint_assert.svh``.
It counts no credits and decodes no instruction; it compares bits.

D stands for DELAY_CYCLES throughout. The solver's own behaviour is that of
the solver's specification (*glint-solver: interlock logic solver*), which
this document cites by section.

Block diagram
-------------

The pair in its system. The marks (1) to (6) are the per-solver port groups
of Ports and parameters.

::

                                           the system
          in_valid_i, in_data_i    in_credit_o    out_valid_o, out_data_o    out_credit_i
                    |                   ^                    ^                     |
  +-----------------v-------------------|--------------------|---------------------v-------+
  |                                  glint_lockstep                                        |--> fail_safe_o
  |                                                                                        |--> cause_o
  |         primary port group                          shadow port group                  |<-- selftest_req_i
  |                                                                                        |--> selftest_done_o
  |                                                                                        |--> selftest_bit_o
  +-----+-------------^-------------^---------------------+-------------^-------------^----+--> selftest_pass_o
        |(1)          |(2)          |(3)                  |(4)          |(5)          |(6)
        v             |             |                     v             |             |
  +--------------------------+      |               +--------------------------+      |
  | glint_solver, primary    |      |               | glint_solver, shadow     |      |
  +--------------------------+      |               +--------------------------+      |
     address_o, |    ^ code_i       |                  address_o, |    ^ code_i       |
     psen_n_o   |    |              |                  psen_n_o   |    |              |
                +----|--------------+ tap                         +----|--------------+ tap
                |    +--------------+ tap                         |    +--------------+ tap
                v    |                                            v    |
  +--------------------------+                      +--------------------------+
  | program store, copy 1    |                      | program store, copy 2    |
  +--------------------------+                      +--------------------------+

Inside the comparator:

::

                                 +---------------------------+
  in_valid_i, in_data_i, ---+--->| u_in_delay                |--> shadow_in_valid_o, shadow_in_data_o,
  out_credit_i              |    |  stream delay line        |    shadow_out_credit_o          (4)
  rst_ni -------------+-----|--->|  shadow reset release     |--> shadow_rst_no                (4)
                      |     |    +---------------------------+
                      |     +-------------------------------------> primary_in_valid_o, primary_in_data_o,
                      |                                             primary_out_credit_o         (1)
                      +-------------------------------------------> primary_rst_no               (1)

                                 +---------------------------+  primary_delayed
  (2), (3)  primary_obs -------->| u_compare                 |-------------------------+
                                 |  primary delay line       |  flag_a, flag_b         |
  (5), (6)  shadow_obs  -------->|  u_lane_<group>_<lane>:   |----------------------+  |
                                 |  lanes A and B per group  |                      |  |
                                 +---------------------------+                      |  |
                                               ^                                    v  v
                                               | inject_mask_a, _b         +---------------------+
                                 +---------------------------+             | u_control           |--> out_valid_o
  selftest_req_i --------------->| u_selftest                |------------>|  lane select, trip, |--> out_data_o
  psen_n of primary_delayed ---->|  walking step, fetch      | inject_a, b,|  cause priority,    |--> fail_safe_o
  and of shadow_obs              |  wait, mask decode,       | check, step |  fail-safe flop,    |--> cause_o
  selftest_done_o, <-------------|  done, pass               |<------------|  cause and failing- |--> selftest_bit_o
  selftest_pass_o                +---------------------------+ trip,       |  bit registers,     |--> in_credit_o
                                                               fail_safe   |  release flops,     |
  primary_in_credit_i, primary_fail_safe_i (undelayed) ------------------->|  credit gate        |
                                                                           +---------------------+

========================  ====================================================
unit                      owns
========================  ====================================================
glint_lockstep_delay      a delay line of D flop stages of any width, each
                          stage reset to a given value; a wire at D = 0
glint_lockstep_in_delay   the delay line of the system's inputs to the shadow
                          (``u_stream_delay``) and the shadow reset release
                          chain
glint_lockstep_lane       one compare lane of one group: the XOR of each of
                          the group's bits with the lane's copy of the
                          shadow's, the injection XOR of each bit of that
                          copy, the fetch qualifier (code bus), the OR
                          reduction and the flag; kept as its own hierarchy
                          in synthesis
glint_lockstep_compare    the delay line of the primary's bundle
                          (``u_primary_delay``), the eight lane instances
                          (``u_lane_<group>_<lane>``), the eight flag nets
glint_lockstep_control    lane selection, trip collection and cause priority,
                          the fail-safe flop, the cause register, the
                          failing-bit register, the ``out_valid_o`` and
                          ``out_data_o`` flops, the ``in_credit_o`` gate
glint_lockstep_selftest   the sequencer (state, lane, bit index, fetch wait
                          count), its own "both fetch" decode, the injection
                          mask decode, the ``selftest_done_o`` and
                          ``selftest_pass_o`` flops
glint_lockstep            instances, bundle assembly, the feed-throughs, the
                          parameter check and the block's invariants only
========================  ====================================================

``glint_lockstep_pkg`` holds the parameter limits, the solver's reset output
values, the packed structs of the observation bundle (``ls_obs_t``) and of the
delayed input stream (``ls_in_stream_t``), the enums of groups, lanes, causes
and the self-test state, the bundle's bit positions, and small helpers that
fix the encodings. Storage is D x 46 flops of delay lines and 34 flops of
control (20 in the control unit, 14 in the sequencer): 126 flops at the
default, 34 at D = 0, 402 at D = 8. There is no RAM.

Ports and parameters
====================

An input's timing is its latest arrival after the rising edge of ``clk_i``;
its earliest is 0 for every input. An output's timing is the time by which
it is valid: "flop" marks an output that changes only just after a rising
edge, "wire" one that is an input passed through with no logic, and "gate"
the one output that is an AND of two flops, ``in_credit_o``. The inputs that
pass through arrive at 3 ns, and the wires and the gate are due at 4 ns, the
solvers' and the sender's input time (see Timing). Types come from
``glint_lockstep_pkg``.

System side: the solver's channel interface and ``fail_safe_o``, plus
diagnostics and the self-test.

==================  ===  ==========  ======  ===============  ===============================
port                dir  width       reset   timing           meaning
==================  ===  ==========  ======  ===============  ===============================
clk_i               in   1                   20 ns period     the only clock, also the
                                                              solvers'
rst_ni              in   1                   release at 3 ns  asynchronous reset, active low;
                                                              resets the comparator and, as
                                                              ``primary_rst_no``, the primary
in_valid_i          in   1                   valid at 3 ns    input flit for the pair
in_data_i           in   8                   valid at 3 ns    input flit data
in_credit_o         out  1           0       gate, 4 ns       ``primary_in_credit_i`` and not
                                                              ``fail_safe_o``
out_valid_o         out  1           0       flop, 3 ns       a released flit is on
                                                              ``out_data_o``
out_data_o          out  8           00h     flop, 3 ns       released flit; holds between
                                                              flits
out_credit_i        in   1                   valid at 3 ns    one pulse per credit returned
fail_safe_o         out  1           0       flop, 3 ns       sticky; cleared only by reset
cause_o             out  ls_cause_e  NONE    flop, 3 ns       first trip cause, held until
                                                              reset (see Cause register)
selftest_req_i      in   1                   valid at 4 ns    self-test request, sampled
                                                              every clock
selftest_done_o     out  1           0       flop, 3 ns       high while no self-test runs
selftest_pass_o     out  1           0       flop, 3 ns       the last self-test passed and
                                                              nothing has tripped since
selftest_bit_o      out  ls_bit_t    3Fh     flop, 3 ns       bundle bit of the self-test
                                                              step that failed, held until
                                                              reset; 3Fh if none (see
                                                              Self-test)
==================  ===  ==========  ======  ===============  ===============================

Primary port group. (1) goes to the primary, (2) comes from its channel
outputs, (3) taps its code bus, wired in parallel to the wires between the
solver and its store.

=====================  ===  =====  ==============  ==============  ===================================
port                   dir  width  reset           timing          meaning
=====================  ===  =====  ==============  ==============  ===================================
primary_rst_no         out  1      0               wire, 4 ns      \(1) ``rst_ni``: the primary's reset
primary_in_valid_o     out  1      = in_valid_i    wire, 4 ns      \(1) ``in_valid_i``, undelayed
primary_in_data_o      out  8      = in_data_i     wire, 4 ns      \(1) ``in_data_i``, undelayed
primary_out_credit_o   out  1      = out_credit_i  wire, 4 ns      \(1) ``out_credit_i``, undelayed
primary_in_credit_i    in   1                      valid at 3 ns   \(2) primary's ``in_credit_o``
primary_out_valid_i    in   1                      valid at 4 ns   \(2) primary's ``out_valid_o``
primary_out_data_i     in   8                      valid at 4 ns   \(2) primary's ``out_data_o``
primary_fail_safe_i    in   1                      valid at 4 ns   \(2) primary's ``fail_safe_o``
primary_address_i      in   15                     valid at 4 ns   \(3) primary's ``address_o``
primary_psen_n_i       in   1                      valid at 4 ns   \(3) primary's ``psen_n_o``
primary_code_i         in   8                      valid at 12 ns  \(3) the byte the primary's store
                                                                   drives on its ``code_i``
=====================  ===  =====  ==============  ==============  ===================================

Shadow port group: the same, with ``shadow_`` for ``primary_``, except (4):

=====================  ===  =====  =====  ==========================  =======================================
port                   dir  width  reset  timing                      meaning
=====================  ===  =====  =====  ==========================  =======================================
shadow_rst_no          out  1      0      flop (wire at D = 0), 4 ns  \(4) the shadow's reset: falls with
                                                                      ``rst_ni``, rises D clocks after it
shadow_in_valid_o      out  1      0      flop (wire at D = 0), 4 ns  \(4) ``in_valid_i`` of D cycles before
shadow_in_data_o       out  8      00h    flop (wire at D = 0), 4 ns  \(4) ``in_data_i`` of D cycles before
shadow_out_credit_o    out  1      0      flop (wire at D = 0), 4 ns  \(4) ``out_credit_i`` of D cycles before
shadow_in_credit_i     in   1             valid at 4 ns               \(5) shadow's ``in_credit_o``
shadow_out_valid_i     in   1             valid at 4 ns               \(5) shadow's ``out_valid_o``
shadow_out_data_i      in   8             valid at 4 ns               \(5) shadow's ``out_data_o``
shadow_fail_safe_i     in   1             valid at 4 ns               \(5) shadow's ``fail_safe_o``
shadow_address_i       in   15            valid at 4 ns               \(6) shadow's ``address_o``
shadow_psen_n_i        in   1             valid at 4 ns               \(6) shadow's ``psen_n_o``
shadow_code_i          in   8             valid at 12 ns              \(6) the byte the shadow's store drives
=====================  ===  =====  =====  ==========================  =======================================

The shadow's channel outputs go nowhere but the comparator: the system only
ever sees the primary's flits and credits, after comparison.

==============  =======  ===========  =============================================
parameter       default  legal range  meaning
==============  =======  ===========  =============================================
DELAY_CYCLES    2        0 .. 8       clocks the shadow runs behind the primary; 0
                                      is plain lockstep
==============  =======  ===========  =============================================

The range is checked at elaboration by ``GLINT_STATIC_RANGE`` in
glint_lockstep and again in each unit that takes the parameter, with the
limits ``LS_DELAY_CYCLES_MIN`` and ``LS_DELAY_CYCLES_MAX`` of the package. An
out-of-range value stops the simulator, the linters and Yosys::

  DELAY_CYCLES = 9 is outside its legal range 0..8

Every value in the range builds. The comparator has no credit parameter: the
solvers count credits, and it compares what they do. The solvers' own
parameters are the integrator's, equal for both.

Choices at the edges
--------------------

- ``primary_rst_no`` is ``rst_ni``, a wire: the primary is released with the
  comparator, so its cycle 0 is the comparator's; a port keeps the pair's
  resets in one block.
- The system's inputs reach the primary through wires: they must reach it
  undelayed, and the ports make the comparator the only block the system
  connects to.
- ``in_credit_o`` is the primary's credit gated by ``fail_safe_o``: undelayed,
  so that the sender's credit loop keeps its timing. It is an AND of two
  flops (the primary's credit flop and the fail-safe flop) with no input
  logic before it, and its reset value is the primary's, which ``rst_ni``
  resets too.
- No flit buffer and no credit count: the primary sends at most one flit per
  clock and each leaves exactly D + 1 clocks later.
- Two compare lanes per group: a lane under self-test always has a twin
  comparing real data, so no cycle is blind. The twins are separate
  instances that synthesis keeps apart (see Separate lanes), so that no gate
  is common to both.
- The code byte is compared only while both solvers fetch: the store drives
  no defined byte while ``psen_n`` is high. Address and ``psen_n`` are
  compared in every cycle.
- Output data is compared in every cycle: the solver's ``out_data_o`` is a
  flop that holds between flits, so a fault in it shows before the next
  flit.
- The primary's ``fail_safe_o`` is a trip source of its own, undelayed: a
  primary that fails safe is seen at once, not D clocks later.
- The shadow's ``fail_safe_o`` is watched by its compare group: on the
  aligned timeline the delayed primary's is 0 whenever the comparator has not
  already tripped, so that group flags the shadow's fail-safe in the cycle it
  rises.
- The solvers keep running after a trip: isolation is at the ports (no flit,
  no credit); stopping them would add paths into the solvers and change
  nothing the system can see.
- The self-test request is a level sampled every clock: that works for a
  pulse and for a held level; the fall of ``selftest_done_o`` acknowledges
  it, and nothing is queued while a self-test runs.
- The power-on self-test needs no request: the sequencer's reset state is
  its first step.
- The self-test proves the fetch qualifiers by waiting for a fetch, not by a
  step of their own: a qualifier can only be shown to open in a cycle in
  which both solvers fetch, and a running pair fetches in every cycle, so
  with the code byte walked last the wait costs nothing and the walk stays
  one step a bit.

Cycle numbering
===============

As in the solver's specification, section "Pipeline": cycle 0 is the first
cycle that ends with a rising edge of ``clk_i`` at which ``rst_ni`` is high;
in cycle 0 every flop still holds its reset value. Cycles are the comparator's,
which are the primary's. The shadow's cycle k is the comparator's cycle k + D.

In the diagrams each column is one cycle and a value changes at the rising
edge between two columns; ``x`` on a bus is a value that is not used. The
diagrams use D = 2 unless they say otherwise.

Reset and shadow reset release
==============================

``rst_ni`` asserts asynchronously: every flop of the comparator takes its
reset value as soon as ``rst_ni`` falls, and so do both solvers, since
``primary_rst_no`` is ``rst_ni`` and ``shadow_rst_no`` falls with it. The
deassertion of ``rst_ni`` is synchronous to ``clk_i``, made so by the
integrator's reset synchronizer, as for the solver (its specification,
section "Reset"). The block has no synchronizer of its own.

``shadow_rst_no`` comes from a chain of D flops that ``rst_ni`` clears
asynchronously; the first loads 1 at every edge and each passes it on. At the
edge that closes cycle c, ``shadow_rst_no`` is sampled high exactly when
``rst_ni`` has been sampled high at that edge and at the D edges before it;
it rises just after the edge that opens cycle D. The release therefore comes
from a flop on ``clk_i``, as the shadow's recovery and removal checks need.
At D = 0 ``shadow_rst_no`` is ``rst_ni``.

::

  cycle                      rst       0        1        2        3        4        5
  rst_ni                  _________/-----------------------------------------------------
  primary_rst_no          _________/-----------------------------------------------------
  shadow_rst_no           ___________________________/-----------------------------------
  primary's cycle         |  rst   |   0    |   1    |   2    |   3    |   4    |   5    |
  shadow's cycle          |  rst   |  rst   |  rst   |   0    |   1    |   2    |   3    |
  primary_psen_n_i        ------------------\____________________________________________
  shadow_psen_n_i         ------------------------------------\__________________________
  primary_delayed         | reset  | reset  | reset  | pri(0) | pri(1) | pri(2) | pri(3) |
  primary_delayed psen_n  ------------------------------------\__________________________
  shadow_obs              | reset  | reset  | reset  | sdw(0) | sdw(1) | sdw(2) | sdw(3) |

``pri(k)`` and ``sdw(k)`` are each solver's outputs in its own cycle k. Both
solvers show their reset values in their cycle 0 (the solver's
specification, section "Reset"), and the delay line resets to the same
values, so the comparison is exact in every cycle from cycle 0 on: there is
no window in which either side is not compared.

Every control flop of the comparator is reset, and so is every delay-line
flop, data included: the delay lines feed the comparison from cycle 0. A
reset in operation is legal at any time (mid-flit, mid-self-test, in
fail-safe): all three blocks restart together, flits in the delay lines are
dropped, and the power-on self-test runs again.

Delay lines
===========

Input stream to the shadow
--------------------------

``in_valid_i``, ``in_data_i`` and ``out_credit_i`` go to the primary through
wires and to the shadow through a D-stage delay line of type
``ls_in_stream_t``. The shadow sees the same flits and credits at the same
times relative to its own reset release.

::

  cycle                      k-1       k       k+1      k+2      k+3      k+4
  in_valid_i              _________/-----------------\__________________________
  in_data_i               |   x    |   F0   |   F1   |   x    |   x    |   x    |
  primary_in_valid_o      _________/-----------------\__________________________
  shadow_in_valid_o       ___________________________/-----------------\________
  shadow_in_data_o        |   x    |   x    |   x    |   F0   |   F1   |   x    |
  out_credit_i            __________________/--------\__________________________
  primary_out_credit_o    __________________/--------\__________________________
  shadow_out_credit_o     ____________________________________/--------\________

The stream stages reset to ``LS_IN_STREAM_RESET``: no flit, data 00h, no
credit. A flit presented while ``rst_ni`` is low reaches neither solver. A
flit presented in cycles 0 to D - 1, while the shadow is still in reset,
reaches the shadow in its own cycles 0 to D - 1, exactly as it reached the
primary.

The primary's bundle
--------------------

What the comparator sees of a solver in one cycle is its bundle,
``ls_obs_t``, 35 bits. The primary's bundle (``primary_obs``) goes through a
D-stage delay line; its output, ``primary_delayed``, is the primary's bundle
of D cycles before and meets the shadow's current bundle (``shadow_obs``) in
the compare lanes. The released flit is taken from the same
``primary_delayed`` bits that were compared.

The stages reset to ``LS_OBS_RESET``, which is the solver's output values in
reset and in its cycle 0:

=================  ==========  ===========  ========================================
field              bits        reset value  from
=================  ==========  ===========  ========================================
code_bus.code      [34:27]     00h          store byte; masked while ``psen_n`` is
                                            high, so the value only keeps the flops
                                            known
code_bus.psen_n    [26]        1            solver ``psen_n_o``
code_bus.address   [25:11]     0000h        solver ``address_o``
in_credit          [10]        0            solver ``in_credit_o``
out_channel.data   [9:2]       00h          solver ``out_data_o``
out_channel.valid  [1]         0            solver ``out_valid_o``
fail_safe          [0]         0            solver ``fail_safe_o``
=================  ==========  ===========  ========================================

At D = 0 both delay lines are wires: ``primary_delayed`` is ``primary_obs``,
the shadow gets the system's inputs directly, and the pair runs in plain
lockstep.

Compare groups
==============

Each group has a vector of the bundle's bits (its own bit 0 first) and two
identical lanes, A and B, each an instance of glint_lockstep_lane,
``u_compare.u_lane_<group>_<lane>``. A lane XORs the group's bits of
``primary_delayed`` with those of its own copy of ``shadow_obs`` and ORs the
result into its flag, ``flag_<group>_<lane>``: high when any compared bit
differs. The copy differs from ``shadow_obs`` only in the one bit the
self-test injects into that lane, if any (see Self-test). The group index is
the bit of the group vectors (``ls_group_vec_t``) that belongs to the group;
a group's bit k is bundle bit k plus the group's lowest bundle bit.

===================  =====  =====================  ===============================  ============
group                index  group bits             compared                         bundle bits
===================  =====  =====================  ===============================  ============
fail-safe (FS)       0      [0] fail_safe          every cycle                      [0]
code bus (CB)        1      [14:0] address,        every cycle                      [25:11]
                            [15] psen_n                                             [26]
                            [23:16] code byte      only while ``psen_n`` is 0 in    [34:27]
                                                   both ``primary_delayed`` and
                                                   ``shadow_obs``
input credit (IC)    2      [0] in_credit          every cycle                      [10]
output channel (OC)  3      [0] valid,             every cycle                      [1]
                            [8:1] data                                              [9:2]
===================  =====  =====================  ===============================  ============

- Code byte. The solver samples ``code_i`` only while it fetches, and the
  store drives no defined byte while ``psen_n`` is high (a store model drives
  random bytes then). While both fetch, both stores present the byte at the
  same address, also in stall cycles when the address holds. If only one
  side fetches, ``psen_n`` already differs.
- Address bits [14:8] are compared like the others; in a healthy solver they
  are zero.
- Output data is compared whether or not a flit is valid: it is a flop that
  holds between flits in both solvers.
- The lanes compute the same function of the same operands, except for their
  injection inputs. That alone does not keep them apart: a flat synthesis
  may rewrite each lane's XORs as the shared primary-xor-shadow of every bit
  followed by the injection, and share parts of the OR trees between the
  twins, and one stuck gate there blinds both.

Separate lanes
--------------

Each lane is its own glint_lockstep_lane instance, and synthesis keeps it as
its own hierarchy: the two lanes of a group share no gate, only their
operands (the ``primary_delayed`` flops and the shadow's inputs), whose
faults show as differences. Each lane has its own injection XOR and compare
XOR for each of its group's bits, its own OR tree and, in the code-bus
group, its own fetch qualifier (its decode of "both fetch"): 2 x 35
compared bits, each with XORs of its own. Only the injection masks come
from one decode in the sequencer (see Self-test).

============================  ===============================================
what keeps the lanes apart    how
============================  ===============================================
``keep_hierarchy`` attribute  on the glint_lockstep_lane module: Yosys's
                              flatten leaves each lane instance a cell of its
                              own, and no optimization crosses its boundary
SYNTH_KEEP_MODULES            the block's flow settings name the eight lane
                              modules as the slang frontend names them (the
                              module's name, ``$`` and the instance's path),
                              and the flow marks them to keep once more
============================  ===============================================

``make pnr BLOCK=glint_lockstep`` checks it: its synthesis stops with "No
such module" if one of the eight lane modules is missing or renamed. In its
netlists every lane's cells carry the lane's instance name, so a shared gate
would show. ``make elab`` reads the design flat, so its loop and driver
checks see through the lanes.

Release rule
============

A flit leaves only in the cycle after a comparison that matched, from a
flop:

::

  out_valid_o (cycle c + 1) = primary_delayed.out_channel.valid (cycle c)
                              and not trip (cycle c) and not fail_safe_o (cycle c)
  out_data_o  (cycle c + 1) = primary_delayed.out_channel.data (cycle c) if released,
                              else out_data_o (cycle c)

``trip`` is any trip source in cycle c, whatever group it is in (see Trips
and fail-safe). A primary flit on ``primary_out_valid_i`` in cycle t is
compared in cycle t + D and, if that comparison matched, leaves in cycle
t + D + 1.

::

  cycle                      t-1       t       t+1      t+2      t+3      t+4      t+5
  primary_out_valid_i     _________/-----------------\___________________________________
  primary_out_data_i      |  old   |   F0   |   F1   |   F1   |   F1   |   F1   |   F1   |
  primary_delayed valid   ___________________________/-----------------\_________________
  primary_delayed data    |  old   |  old   |  old   |   F0   |   F1   |   F1   |   F1   |
  shadow_out_valid_i      ___________________________/-----------------\_________________
  shadow_out_data_i       |  old   |  old   |  old   |   F0   |   F1   |   F1   |   F1   |
  trip                    _______________________________________________________________
  out_valid_o             ____________________________________/-----------------\________
  out_data_o              |  old   |  old   |  old   |  old   |   F0   |   F1   |   F1   |

- Every released flit leaves exactly D + 1 clocks after the primary sent it.
  Flits leave in the primary's order, one per clock at most, so the pair has
  the solver's throughput of one flit per clock; there is no buffer.
- No flit that was not compared can leave. ``out_valid_o`` is 0 in cycle 0,
  and in cycle 1 it carries the comparison of cycle 0, in which both sides
  hold their reset values (no flit). During a self-test the release is
  unchanged: every group keeps at least one lane on real data.
- ``out_data_o`` holds its value between flits and in fail-safe, like the
  solver's.

Credits, seen from the system
-----------------------------

``in_credit_o`` is the primary's ``in_credit_o``, undelayed, gated only by
``fail_safe_o``. The sender's credit loop keeps the solver's timing (the
solver's specification, section "Credit protocol").

``out_credit_i`` reaches the primary undelayed. The receiver sees each flit
D + 1 clocks later than from a single solver, so its credit comes back later,
never early: a credit is only returned for a flit received. The output round
trip grows by D + 1 clocks; a program that sends more than OUT_CREDITS flits
within one round trip meets a push stall sooner than a single solver would.
The shadow sees the same credits D clocks late, which is the same relative
timing.

Trips and fail-safe
===================

Trip sources
------------

=================================  ==========================================  ==============
source                             seen in cycle                               cause
=================================  ==========================================  ==============
``primary_fail_safe_i`` high       every cycle in which it is high,            PRI_FS
                                   undelayed
group g mismatches                 the cycle in which the differing values     MM_FS, MM_CB,
                                   meet: a difference in the shadow's signals  MM_IC, MM_OC
                                   in the cycle it shows, one in the
                                   primary's D cycles later
the lane under test fails to flag  its self-test step, in a cycle in which      ST_<g>_<lane>
                                   the step is checked
no fetch in a code-byte step       the 16th cycle of that step (see Fetch       ST_NF_<lane>
                                   wait)
=================================  ==========================================  ==============

``mismatch[g]`` is ``flag_a[g] or flag_b[g]``, except in a self-test step of
a bit of group g in one lane, in which it is the other lane's flag alone
(see Self-test).
``trip`` is the OR of all sources in the cycle. The first cycle with
``trip`` high while ``fail_safe_o`` is low is the *trip cycle* c:

- the flit compared in cycle c is not released, whatever group tripped;
- ``fail_safe_o`` is high from c + 1 until ``rst_ni`` falls, and
  ``cause_o`` holds the cause of cycle c from c + 1;
- from c + 1 on ``out_valid_o`` and ``in_credit_o`` are low;
- a self-test running in cycle c stops; from c + 1 the sequencer is idle,
  ``selftest_done_o`` is high and ``selftest_pass_o`` low.

Still visible in cycle c: a flit released from the comparison of cycle c - 1
(it matched), and an ``in_credit_o`` pulse of the primary, as in the solver's
own trip cycle (its specification, section "Fail-safe state").

Latency per group
-----------------

A single bit flipped in cycle c between a solver and the comparator (the
system bench's corruption):

====================================  ============  ==================  ======
flipped bit                           seen in       ``fail_safe_o``     cause
                                                    and ``cause_o``
                                                    from
====================================  ============  ==================  ======
shadow fail_safe (0 to 1)             c             c + 1               MM_FS
shadow address or psen_n              c             c + 1               MM_CB
shadow code byte, both fetching       c             c + 1               MM_CB
shadow code byte, one not fetching    never         no trip             none
shadow in_credit                      c             c + 1               MM_IC
shadow out valid or data              c             c + 1               MM_OC
primary fail_safe (0 to 1)            c             c + 1               PRI_FS
primary address or psen_n             c + D         c + D + 1           MM_CB
primary code byte, both fetching      c + D         c + D + 1           MM_CB
primary code byte, one not fetching   never         no trip             none
primary in_credit                     c + D         c + D + 1           MM_IC
primary out valid or data             c + D         c + D + 1           MM_OC
====================================  ============  ==================  ======

The row "primary in_credit" assumes that no flit is sent on the flipped
credit: a credit flipped from 0 to 1 reaches the sender undelayed through
``in_credit_o``, a flit sent on it overflows the primary, and the primary's
fail-safe is seen in the cycle after that flit; with the flit in c + 1, the
earliest, PRI_FS and MM_IC meet in c + 2 at D = 2, where PRI_FS wins by
priority, and at D >= 3 PRI_FS comes first.

"Fetching" is ``psen_n`` low in the compare cycle: for a primary bit, its
own ``psen_n`` in c (which reaches the comparison with it) and the shadow's
in c + D. The primary's fail-safe is seen undelayed, as a source of its own;
the same bit reaches the fail-safe group D cycles later, after the trip (at
D = 0 in the same cycle, where PRI_FS wins by priority).

From the mismatching cycle to ``fail_safe_o`` is one clock for every group,
on both sides and for either solver's fail-safe; the target allows two.
A primary difference waits D cycles in the delay line before it can be
compared: that is the time diversity, and no flit it touches leaves in the
meantime, since the flit would leave D + 1 clocks after the primary sent it,
one clock after the comparison that trips.

A difference in the shadow's signals
------------------------------------

Shadow ``out_data`` corrupted in cycle c while the flits F1 to F3 pass. F1
matched in c - 1 and leaves in c; F2 is compared in c against F2* and does
not leave; F3 does not leave because the comparator is failed safe. The
primary's credit pulse of cycle c still passes.

::

  cycle                      c-2      c-1       c       c+1      c+2
  primary_delayed valid   _________/--------------------------\________
  primary_delayed data    |   x    |   F1   |   F2   |   F3   |   F3   |
  shadow_out_valid_i      _________/--------------------------\________
  shadow_out_data_i       |   x    |   F1   |  F2*   |   F3   |   F3   |
  flag_a[OC], flag_b[OC]  __________________/--------\_________________
  trip                    __________________/--------\_________________
  fail_safe_o             ___________________________/-----------------
  cause_o                 |  NONE  |  NONE  |  NONE  | MM_OC  | MM_OC  |
  out_valid_o             __________________/--------\_________________
  out_data_o              |  old   |  old   |   F1   |   F1   |   F1   |
  primary_in_credit_i     __________________/-----------------\________
  in_credit_o             __________________/--------\_________________

A difference in the primary's signals
-------------------------------------

Primary ``out_data`` corrupted in cycle c, while the primary sends F. The
corrupted value F* is compared in c + D and never leaves.

::

  cycle                       c       c+1      c+2      c+3      c+4
  primary_out_valid_i     ---------\___________________________________
  primary_out_data_i      |   F*   |   F    |   F    |   F    |   F    |
  primary_delayed valid   __________________/--------\_________________
  primary_delayed data    |  old   |  old   |   F*   |   F    |   F    |
  shadow_out_valid_i      __________________/--------\_________________
  shadow_out_data_i       |  old   |  old   |   F    |   F    |   F    |
  trip                    __________________/--------\_________________
  fail_safe_o             ___________________________/-----------------
  cause_o                 |  NONE  |  NONE  |  NONE  | MM_OC  | MM_OC  |
  out_valid_o             _____________________________________________

A solver that fails safe
------------------------

The primary's trip cycle is c - 1, so its ``fail_safe_o`` and ``psen_n_o``
rise in c. The comparator sees ``primary_fail_safe_i`` in c, undelayed, and
fails safe in c + 1. The primary's last flit, sent in c - 1 and matched in
c + 1, is not released.

::

  cycle                      c-1       c       c+1      c+2      c+3
  primary_fail_safe_i     _________/-----------------------------------
  primary_psen_n_i        _________/-----------------------------------
  primary_out_valid_i     ---------\___________________________________
  primary_delayed valid   __________________/--------\_________________
  shadow_out_valid_i      __________________/--------\_________________
  trip                    _________/-----------------------------------
  fail_safe_o             __________________/--------------------------
  cause_o                 |  NONE  |  NONE  | PRI_FS | PRI_FS | PRI_FS |
  out_valid_o             _____________________________________________

When the shadow fails safe alone, its ``fail_safe_o``, ``psen_n_o`` and
credit change in the same cycle, against a delayed primary that is still
healthy: the fail-safe group and the code bus mismatch together, and the
cause is MM_FS by priority. When both fail safe (an input flit without a
credit, an excess credit from the receiver), the primary is seen first, D
cycles before the shadow, and the cause is PRI_FS.

What the system sees
--------------------

=====================================  ================================  =================================
output                                 trip cycle c                      from c + 1 until reset
=====================================  ================================  =================================
``fail_safe_o``                        0                                 1
``cause_o``                            NONE                              the cause of cycle c
``out_valid_o``                        the flit matched in c - 1, if     0
                                       any
``out_data_o``                         that flit                         held
``in_credit_o``                        the primary's pulse, if any       0
``selftest_done_o``                    unchanged                         1
``selftest_pass_o``                    unchanged                         0
``selftest_bit_o``                     3Fh                               the failing step's bundle bit if
                                                                         the cause is a self-test cause,
                                                                         else 3Fh
feed-throughs, ``shadow_*`` outputs    unchanged                         unchanged: the solvers run on
=====================================  ================================  =================================

The comparator does not stop the solvers. The sender receives no more
credits and stops; the primary, with no credits back from the receiver,
stalls until its own watchdog trips, which changes nothing visible.

Cause register
--------------

``cause_o`` (``ls_cause_e``, 4 bits) loads once, at the end of the trip
cycle, with the highest-priority source of that cycle, and holds until
reset. It is ``LS_CAUSE_NONE`` exactly while ``fail_safe_o`` is low. The
first trip wins: a source in a later cycle changes nothing visible.

=====  ================================  ========  ===========================================
value  ``ls_cause_e``                    short     meaning
=====  ================================  ========  ===========================================
0      LS_CAUSE_NONE                     NONE      no trip since reset
1      LS_CAUSE_PRIMARY_FAIL_SAFE        PRI_FS    ``primary_fail_safe_i`` high
2      LS_CAUSE_MISMATCH_FAIL_SAFE       MM_FS     fail-safe group differs: in practice the
                                                   shadow failed safe
3      LS_CAUSE_MISMATCH_CODE_BUS        MM_CB     code-bus group differs
4      LS_CAUSE_MISMATCH_IN_CREDIT       MM_IC     input-credit group differs
5      LS_CAUSE_MISMATCH_OUT_CHANNEL     MM_OC     output-channel group differs
6      LS_CAUSE_SELFTEST_FAIL_SAFE_A     ST_FS_A   self-test: lane A of the fail-safe group
                                                   did not flag the bit injected in a
                                                   checked step; ``selftest_bit_o`` names
                                                   the bit
7      LS_CAUSE_SELFTEST_FAIL_SAFE_B     ST_FS_B   likewise, lane B
8      LS_CAUSE_SELFTEST_CODE_BUS_A      ST_CB_A   code bus, lane A
9      LS_CAUSE_SELFTEST_CODE_BUS_B      ST_CB_B   code bus, lane B
10     LS_CAUSE_SELFTEST_IN_CREDIT_A     ST_IC_A   input credit, lane A
11     LS_CAUSE_SELFTEST_IN_CREDIT_B     ST_IC_B   input credit, lane B
12     LS_CAUSE_SELFTEST_OUT_CHANNEL_A   ST_OC_A   output channel, lane A
13     LS_CAUSE_SELFTEST_OUT_CHANNEL_B   ST_OC_B   output channel, lane B
14     LS_CAUSE_SELFTEST_NO_FETCH_A      ST_NF_A   self-test: a code-byte step of lane A
                                                   (code bus) met no cycle with both
                                                   solvers fetching within its bound;
                                                   ``selftest_bit_o`` names the bit
15     LS_CAUSE_SELFTEST_NO_FETCH_B      ST_NF_B   likewise, lane B
=====  ================================  ========  ===========================================

Every value of the 4 bits is a cause. When several sources are present in
the trip cycle, the lowest value wins. The order puts root causes first: a
solver that fails safe also raises ``psen_n`` and stops its credits, and the
primary's own trip is seen before anything it causes; a real difference
outranks a self-test failure, which it can mask in the lane under test (see
Self-test). At most one self-test cause can be present in a cycle: one step
runs at a time, and a step is either checked (ST_<g>_<L> possible) or waits
(ST_NF_<L> possible), never both.

Worked example: one store copy altered
--------------------------------------

One opcode byte at address a is made illegal in one store copy; the
instruction before a does not stall. f is the cycle in which the primary's
code bus first reads a. The primary fetches it in f, decodes it in f + 1 (its
trip cycle) and raises ``fail_safe_o`` in f + 2 (the solver's specification,
section "Fail-safe state"). The code-byte difference meets the comparison in
f + D.

Primary's copy altered:

=====  ===================  =======================  ==========  ======  ===================
D      code bytes differ    ``primary_fail_safe_i``  trip cycle  cause   ``fail_safe_o`` from
       in                   first high
=====  ===================  =======================  ==========  ======  ===================
0      f                    f + 2                    f           MM_CB   f + 1
1      f + 1                f + 2                    f + 1       MM_CB   f + 2
2      f + 2                f + 2                    f + 2       PRI_FS  f + 3
3..8   f + D                f + 2                    f + 2       PRI_FS  f + 3
=====  ===================  =======================  ==========  ======  ===================

Shadow's copy altered: the shadow reads a in f + D against the primary's
legal byte, so the trip cycle is f + D at every D, the cause MM_CB and
``fail_safe_o`` rises in f + D + 1. In both cases nothing leaves from
``fail_safe_o`` on; flits the primary sent before the fault and that were
still in the delay line are dropped with the rest.

Self-test
=========

At reset release and on request, the comparator proves that every compared
bit of every lane can flag a difference: it walks one injected difference
over the 35 bits of the bundle in lane A, then in lane B, one bit per step,
without tripping when every step flags and without a cycle in which any
group goes uncompared.

One step
--------

In the step of bundle bit i in lane L, lane L's copy of ``shadow_obs`` has
bit i flipped, and nothing else. Bit i belongs to group g (see the step
table). On a clean pair lane L must flag. In that cycle:

- ``mismatch[g]`` is the twin lane's flag alone, so a real difference in
  group g still trips, in the same cycle as without the self-test;
- ``selftest_fail[g]`` is high when lane L did not flag in a cycle in which
  the step is checked; it is a trip source with cause ST_<g>_<L>, and
  ``selftest_bit_o`` keeps i;
- the other groups compare with both lanes as always, and lane L's other
  bits compare real data.

A step on an address, ``psen_n``, credit, channel or fail-safe bit is
checked in its only cycle. A step on a code-byte bit is checked only in a
cycle in which both solvers fetch (see Fetch wait).

A difference that is real and falls on bit i cancels the injection in lane
L, which then does not flag; the twin flags it, and MM_<g> outranks
ST_<g>_<L>:

====================================  ============  ============  ======================
in the step of bit i in lane A        lane A        lane B        trip, cause
====================================  ============  ============  ======================
no real difference                    flags         quiet         none
real difference in g, another bit     flags         flags         yes, MM_<g>
real difference in g, bit i           quiet         flags         yes, MM_<g> (ST_<g>_A
                                                                  is present too)
real difference in another group h    flags         quiet         yes, MM_<h>
lane A blind on bit i, no difference  quiet         quiet         yes, ST_<g>_A, bit i
====================================  ============  ============  ======================

What a passing self-test proves, for each lane and each of its 35 bits: the
injection XOR and the compare XOR of that bit, that bit's input of the
lane's OR tree and the tree's path to the flag net, and that the control
unit sees the flag; in the code-bus lanes also that the lane's own fetch
qualifier opens the code byte while both solvers fetch. A stuck-at-0 on any
XOR output or OR-tree input, or on a fetch qualifier, fails the step of that
bit (the first code-byte step of that lane for a qualifier). What it does
not prove: the logic after the flags (lane select, trip OR, fail-safe flop,
release gate), which a passing self-test cannot exercise without tripping. A
fault that makes a lane flag (a stuck-at-1 on an XOR output, an OR-tree
node or the flag) is not latent: it trips at once with its group's cause. A
qualifier stuck at "fetch" blinds nothing: it lets the lane compare the
undefined bytes of a cycle without fetch, which can only trip.

Steps
-----

A self-test is 70 steps in this order. Step s injects into lane A for s <
35 and into lane B from s = 35 on, at bundle bit i = s mod 35 (the bit
positions of ``ls_obs_t``, see The primary's bundle):

======  ===========  ==============  ====================  ==========================  ===========
step s  bundle bit   group           field                 checked                     cause if
        i                                                                              quiet
======  ===========  ==============  ====================  ==========================  ===========
0       0            fail-safe       fail_safe             its cycle                   ST_FS_A
1       1            output channel  valid                 its cycle                   ST_OC_A
2..9    2..9         output channel  data[0..7]            its cycle                   ST_OC_A
10      10           input credit    in_credit             its cycle                   ST_IC_A
11..25  11..25       code bus        address[0..14]        its cycle                   ST_CB_A
26      26           code bus        psen_n                its cycle                   ST_CB_A
27..34  27..34       code bus        code[0..7]            first cycle with both       ST_CB_A;
                                                           fetching, within 16         ST_NF_A
35..69  0..34        as 0..34        as 0..34              as 0..34                    ST_<g>_B;
                                                                                       ST_NF_B
======  ===========  ==============  ====================  ==========================  ===========

Each group's bits are contiguous in the bundle, so the walk takes the groups
in bundle order: fail-safe, output channel, input credit, code bus, with the
code byte last. A lane's index of a bit in its group is i minus the group's
lowest bundle bit (fail-safe 0, output channel 1, input credit 10, code bus
11); the lanes' own nets are indexed that way (see Observation points).

The sequencer holds the step as a lane, a bundle bit index and a wait count,
all flops. The injection masks (``inject_mask_a``, ``inject_mask_b``,
``ls_obs_t``) are decoded from those flops alone: the one-hot bit i in the
mask of lane L, zeros in the other mask, and none at all while idle. The
group vectors ``inject_a`` and ``inject_b`` (``ls_group_vec_t``) name the
group of bit i in lane L's vector; they tell the control unit which lane
stands aside.

Fetch wait
----------

The code byte is compared only while both solvers fetch, so the eight
code-byte steps of a lane need a cycle in which ``psen_n`` is low in both
``primary_delayed`` and ``shadow_obs``; only such a cycle shows that the
lane's fetch qualifier opens. The sequencer decodes "both fetch" for itself,
from the same two ``psen_n`` bits (``selftest_check``), apart from the
lanes' own qualifiers.

- A code-byte step is checked in its first cycle with both fetching, and the
  next step follows. In each of its cycles without, it waits: the injection
  stays, the twin stands for the group, and the wait count rises.
- The bound is 16 cycles per code-byte step (``LS_SELFTEST_FETCH_WAIT``).
  If the 16th cycle of a step has no fetch either, the step fails in that
  cycle with ST_NF_<L> (no fetch), and ``selftest_bit_o`` keeps i. No step
  waits longer, so a self-test never hangs.
- A running solver fetches in every cycle (its ``psen_n_o`` is low from its
  cycle 1 until it fails safe, the solver's specification, sections "Reset
  release and first fetch" and "Fail-safe state"); from cycle D + 1 after reset both sides do. The code-byte steps
  come at steps 27 to 34 and 62 to 69, so on a running pair they never
  wait. If only one side fetches, ``psen_n`` differs and the twin trips
  MM_CB; a bound that runs out means that neither side fetched for 16
  cycles while nothing else tripped.

A code-byte step that waits two cycles (steps 27 and 28 in lane A):

::

  cycle                       w       w+1      w+2      w+3
  step s, bundle bit i    | 27, 27 | 27, 27 | 27, 27 | 28, 28 |
  wait count              |   0    |   1    |   2    |   0    |
  primary_delayed psen_n  ------------------\_________________
  shadow_obs psen_n       ------------------\_________________
  selftest_check          __________________/-----------------
  inject_mask_a           | bit 27 | bit 27 | bit 27 | bit 28 |
  flag_a[CB]              __________________/-----------------
  selftest_fail[CB]       ____________________________________

A bound that runs out in step 27 (neither fetches from cycle w on):

::

  cycle                       w      ...     w+14     w+15     w+16
  step s, bundle bit i    | 27, 27 | ...  | 27, 27 | 27, 27 |  idle  |
  wait count              |   0    | ...  |   14   |   15   |   0    |
  both psen_n             -------------------------------------------
  selftest_check          ___________________________________________
  fetch_timeout           _________________________/--------\________
  trip                    _________________________/--------\________
  fail_safe_o             __________________________________/--------
  cause_o                 |  NONE  | ...  |  NONE  |  NONE  |ST_NF_A |
  selftest_bit_o          |  3Fh   | ...  |  3Fh   |  3Fh   |   27   |
  selftest_done_o         __________________________________/--------
  selftest_pass_o         ___________________________________________

Length
------

================================  =====================================  ==============
case                              clocks from the first step to done     at 50 MHz
================================  =====================================  ==============
both sides fetch in every         70 (one per step, 35 per lane)         1.4 us
code-byte step (a running pair)
longest passing self-test         70 + 16 x 15 = 310 (every code-byte    6.2 us
                                  step checked in its 16th cycle)
================================  =====================================  ==============

The power-on self-test runs its steps in cycles 0 to 69 at every D: its
code-byte steps start in cycle 27, after both sides fetch (cycle D + 1 at
most 9). ``selftest_done_o`` and ``selftest_pass_o`` rise in cycle 70.

Requests, done and pass
-----------------------

- Reset puts the sequencer in step 0 (lane A, bit 0, wait count 0), so the
  power-on self-test runs with no request. ``selftest_done_o`` and
  ``selftest_pass_o`` are low in reset and while it runs.
- ``selftest_req_i`` is synchronous and sampled every clock. A request is
  *taken* in a cycle in which it is high, the sequencer is idle (that is,
  ``selftest_done_o`` is high), ``fail_safe_o`` is low and nothing trips.
  Step 0 is the next cycle, and ``selftest_done_o`` falls then, which
  acknowledges the request. A request in any other cycle (while a self-test
  runs, in a cycle that trips, or while failed safe) is ignored and not
  remembered; a level held high runs self-tests back to back, one idle
  cycle apart.
- After the last step (step 69 checked) without a trip, the sequencer is
  idle and ``selftest_done_o`` and ``selftest_pass_o`` are high from the
  next cycle.
- A trip, of any cause, in any cycle: from the next cycle the sequencer is
  idle, ``selftest_done_o`` high and ``selftest_pass_o`` low, until reset.
  So ``selftest_pass_o`` high means that the last self-test passed and
  nothing has tripped since. While failed safe there is no injection and no
  request is taken: a self-test cannot start, and nothing the comparator
  shows changes.
- ``selftest_bit_o`` (``ls_bit_t``, 6 bits) is 3Fh (``LS_BIT_NONE``) from
  reset; at the end of a trip cycle whose recorded cause is a self-test
  cause (ST_* or ST_NF_*) it loads the bundle bit i of the failing step, and
  it holds until reset. It is not 3Fh exactly while ``cause_o`` is a
  self-test cause.

Power-on self-test on a clean pair (the value of D does not matter;
``A/i`` is lane A, bundle bit i; group vectors in hex: FS = 1, CB = 2, IC =
4, OC = 8):

::

  cycle             rst    0     1     ..    10    11    ..    34    35    36    ..    69    70    71
  rst_ni           ______/-----------------------------------------------------------------------------
  step             | A/0 | A/0 | A/1 |  .. | A/10| A/11|  .. | A/34| B/0 | B/1 |  .. | B/34| idle| idle|
  inject_a         |  1  |  1  |  8  |  .. |  4  |  2  |  .. |  2  |  0  |  0  |  .. |  0  |  0  |  0  |
  inject_b         |  0  |  0  |  0  |  .. |  0  |  0  |  .. |  0  |  1  |  8  |  .. |  2  |  0  |  0  |
  flag_a           |  x  |  1  |  8  |  .. |  4  |  2  |  .. |  2  |  0  |  0  |  .. |  0  |  0  |  0  |
  flag_b           |  x  |  0  |  0  |  .. |  0  |  0  |  .. |  0  |  1  |  8  |  .. |  2  |  0  |  0  |
  mismatch         |  x  |  0  |  0  |  .. |  0  |  0  |  .. |  0  |  0  |  0  |  .. |  0  |  0  |  0  |
  selftest_done_o  ________________________________________________________________________/-----------
  selftest_pass_o  ________________________________________________________________________/-----------
  fail_safe_o      ____________________________________________________________________________________
  selftest_bit_o   | 3Fh | 3Fh | 3Fh |  .. | 3Fh | 3Fh |  .. | 3Fh | 3Fh | 3Fh |  .. | 3Fh | 3Fh | 3Fh |

A requested self-test: the request of cycle r is taken, the one of r + 1 is
ignored, the one of r + 71 is taken again.

::

  cycle                   r-1     r     r+1    r+2    r+3    ...    r+70   r+71   r+72
  selftest_req_i        _______/-------------\___________________________/------\______
  step                  | idle | idle | A/0  | A/1  | A/2  | ...  | B/34 | idle | A/0  |
  selftest_done_o       --------------\__________________________________/------\______
  selftest_pass_o       --------------\__________________________________/------\______

A failing step: lane B of the output channel is blind on out data[3] (the
bench forces ``u_compare.u_lane_out_channel_b.diff[4]`` to 0; bundle bit 5,
step 40). Its step is cycle s.

::

  cycle                      s-1       s       s+1      s+2
  step                    |  B/4   |  B/5   |  idle  |  idle  |
  inject_b[OC]            ------------------\_________________
  inject_mask_b           | bit 4  | bit 5  |  none  |  none  |
  flag_b[OC]              ---------\__________________________
  selftest_fail[OC]       _________/--------\_________________
  mismatch[OC]            ____________________________________
  trip                    _________/--------\_________________
  fail_safe_o             __________________/-----------------
  cause_o                 |  NONE  |  NONE  |ST_OC_B |ST_OC_B |
  selftest_bit_o          |  3Fh   |  3Fh   |   5    |   5    |
  selftest_done_o         __________________/-----------------
  selftest_pass_o         ____________________________________

Cycle model
===========

The comparator in one place, as the benches' model and the RTL compute it.
P is ``primary_delayed``, S is ``shadow_obs``, both ``ls_obs_t``; state
values are those of cycle c, and ``<=`` is the value from cycle c + 1.

::

  in reset (rst_ni low):
    shadow_rst_no = 0; delay lines hold their reset values; every flop at its
    reset value: the sequencer running at step 0 (lane A, bit 0, wait 0),
    selftest_bit_o = 3Fh

  in cycle c:
    P = primary_obs of cycle c - D          if c >= D, else LS_OBS_RESET
    shadow stream = system stream of c - D  if c >= D, else LS_IN_STREAM_RESET
    shadow_rst_no = (c >= D)
    running, lane, i, wait = the sequencer's step (flops)
    code_step     = running and i >= 27
    both_fetch    = P.psen_n = 0 and S.psen_n = 0
    check         = not code_step or both_fetch
    fetch_timeout = code_step and not both_fetch and wait = 15
    for lane L in A, B:
      inject_mask_L = bit i alone  if running and lane = L, else none  (ls_obs_t)
      inject_L      = group of i   if running and lane = L, else none  (ls_group_vec_t)
      S_L = S xor inject_mask_L
      flag_L[g] = OR of (P xor S_L) over the bits of group g; the code byte
                  counts only if P.psen_n = 0 and S_L.psen_n = 0
    for each group g:
      mismatch[g]      = (flag_a[g] and not inject_a[g])
                         or (flag_b[g] and not inject_b[g])
      selftest_fail[g] = check and ((inject_a[g] and not flag_a[g])
                                    or (inject_b[g] and not flag_b[g]))
    trip = primary_fail_safe_i or any mismatch or any selftest_fail
           or fetch_timeout
    in_credit_o = primary_in_credit_i and not fail_safe_o

  at the edge that closes cycle c:
    fail_safe_o  <= fail_safe_o or trip
    cause_o      <= cause_o                          if fail_safe_o
                    highest-priority source of c      if trip
                    LS_CAUSE_NONE                     otherwise
    selftest_bit_o <= selftest_bit_o                 if fail_safe_o
                      i                              if trip and that cause is
                                                     ST_<g>_<L> or ST_NF_<L>
                      3Fh                            otherwise
    out_valid_o  <= P.out_channel.valid and not trip and not fail_safe_o
    out_data_o   <= P.out_channel.data               if that release
                    out_data_o                        otherwise
    step         <= idle (lane A, bit 0, wait 0)     if trip or fail_safe_o
                    step 0, running                  if idle and selftest_req_i
                    idle                             if idle
                    the same step, wait + 1          if code_step and not both_fetch
                    idle                             if lane B and i = 34
                    lane B, bit 0, wait 0            if lane A and i = 34
                    the same lane, bit i + 1, wait 0 otherwise
    selftest_done_o <= (new step is idle)
    selftest_pass_o <= 0                             if trip or fail_safe_o
                       0                             if a request is taken
                       1                             if running, lane B, i = 34
                                                     and check
                       selftest_pass_o               otherwise

The feed-throughs are wires in every cycle, also in reset: ``primary_rst_no
= rst_ni``, ``primary_in_valid_o = in_valid_i``, ``primary_in_data_o =
in_data_i``, ``primary_out_credit_o = out_credit_i``.

Unit interfaces
===============

All units have ``clk_i`` and ``rst_ni``; types come from
``glint_lockstep_pkg``. "comb" marks an output that is combinational in its
unit; all others come from flops unless they are wires at D = 0. Each unit
that takes DELAY_CYCLES checks its range.

glint_lockstep_delay
--------------------

Parameters WIDTH (at least 1), DELAY_CYCLES (0 .. 8) and RESET_VALUE
(``logic [WIDTH-1:0]``).

==========  ===  ===============  ==============================================
port        dir  type             meaning
==========  ===  ===============  ==============================================
data_i      in   [WIDTH-1:0]      value entering the line
data_o      out  [WIDTH-1:0]      ``data_i`` of D cycles before; RESET_VALUE in
                                  reset and in cycles 0 to D - 1; ``data_i``
                                  itself (a wire) at D = 0
==========  ===  ===============  ==============================================

Owns D x WIDTH flops, each reset to RESET_VALUE. Instances:
``u_in_delay.u_stream_delay`` (10 bits, ``LS_IN_STREAM_RESET``) and
``u_compare.u_primary_delay`` (35 bits, ``LS_OBS_RESET``).

glint_lockstep_in_delay
-----------------------

Parameter DELAY_CYCLES.

===============  ===  ==============  ============================================
port             dir  type            meaning
===============  ===  ==============  ============================================
stream_i         in   ls_in_stream_t  ``in_valid_i``, ``in_data_i``,
                                      ``out_credit_i``
shadow_stream_o  out  ls_in_stream_t  ``stream_i`` of D cycles before
shadow_rst_no    out  1               the shadow's reset (see Reset and shadow
                                      reset release); ``rst_ni`` at D = 0
===============  ===  ==============  ============================================

Owns ``u_stream_delay`` and the D-flop release chain.

glint_lockstep_lane
-------------------

Parameter GROUP (``ls_group_e``). The width W of the operands follows from
it: 1 for the fail-safe and input-credit groups, 24 for the code bus, 9 for
the output channel. The unit is combinational; its ``clk_i`` and ``rst_ni``
serve its assertions only.

==========  ===  =======  ====================================================
port        dir  type     meaning
==========  ===  =======  ====================================================
primary_i   in   [W-1:0]  the group's bits of ``primary_delayed``, bit 0 first
shadow_i    in   [W-1:0]  the group's bits of ``shadow_obs``
inject_i    in   [W-1:0]  the group's bits of the lane's injection mask: at
                          most one bit set
flag_o      out  1        comb; a compared bit differs
==========  ===  =======  ====================================================

The lane's copy is ``shadow_copy = shadow_i xor inject_i``, one XOR a bit,
and ``diff = primary_i xor shadow_copy``, one XOR a bit; ``flag_o`` is the OR
of ``diff`` over the bits compared in this cycle. In the code-bus lane the
code byte counts only while ``psen_n`` is low in ``primary_i`` and in the
copy; that qualifier is the lane's own net ``g_code_bus.fetch``. The nets
``shadow_copy``, ``diff`` and ``g_code_bus.fetch`` keep their names (see
Observation points), and the flag reads ``diff`` and ``fetch`` only through
those nets. The module carries ``keep_hierarchy`` (see Separate lanes).
Instances: ``u_compare.u_lane_<group>_<lane>``, with ``<group>`` one of
``fail_safe``, ``code_bus``, ``in_credit``, ``out_channel`` and ``<lane>``
``a`` or ``b``.

glint_lockstep_compare
----------------------

Parameter DELAY_CYCLES.

==================  ===  ==============  ===========================================
port                dir  type            meaning
==================  ===  ==============  ===========================================
primary_i           in   ls_obs_t        ``primary_obs``, undelayed
shadow_i            in   ls_obs_t        ``shadow_obs``
inject_mask_a_i     in   ls_obs_t        the bit lane A's copy flips, if any
inject_mask_b_i     in   ls_obs_t        the bit lane B's copy flips, if any
primary_delayed_o   out  ls_obs_t        ``primary_i`` of D cycles before
flag_a_o            out  ls_group_vec_t  comb; lane A flags, bit g for group g
flag_b_o            out  ls_group_vec_t  comb; lane B flags
==================  ===  ==============  ===========================================

Owns ``u_primary_delay`` and the eight lane instances. Each lane takes its
group's fields of ``primary_delayed_o``, ``shadow_i`` and its lane's mask;
its ``flag_o`` drives its named net (``flag_fail_safe_a``,
``flag_fail_safe_b``, ``flag_code_bus_a``, ``flag_code_bus_b``,
``flag_in_credit_a``, ``flag_in_credit_b``, ``flag_out_channel_a``,
``flag_out_channel_b``), and that net is the only source of its bit of
``flag_a_o`` or ``flag_b_o``. Lane L's copies of the shadow operand together
are ``shadow_i xor inject_mask_<L>_i``.

glint_lockstep_control
----------------------

No parameter.

=====================  ===  ================  =========================================
port                   dir  type              meaning
=====================  ===  ================  =========================================
flag_a_i, flag_b_i     in   ls_group_vec_t    lane flags
inject_a_i             in   ls_group_vec_t    the group whose lane A is under test,
                                              if any
inject_b_i             in   ls_group_vec_t    likewise, lane B
check_i                in   1                 the step is checked in this cycle
fetch_timeout_i        in   1                 a code-byte step met its bound
step_bit_i             in   ls_bit_t          bundle bit of the step
primary_fail_safe_i    in   1                 primary's fail-safe, undelayed
primary_in_credit_i    in   1                 primary's input credit, undelayed
release_i              in   ls_out_channel_t  ``primary_delayed.out_channel``
trip_o                 out  1                 comb; any trip source this cycle
fail_safe_o            out  1                 sticky fail-safe flop
cause_o                out  ls_cause_e        cause register
selftest_bit_o         out  ls_bit_t          failing-bit register
out_valid_o            out  1                 release flop
out_data_o             out  ls_data_t         release data flop
in_credit_o            out  1                 ``primary_in_credit_i`` and not
                                              ``fail_safe_o``
=====================  ===  ================  =========================================

Owns the nets ``mismatch`` and ``selftest_fail`` (``ls_group_vec_t``), the
trip OR and the priority encoder, and the flops of ``fail_safe_o``,
``cause_o``, ``selftest_bit_o``, ``out_valid_o`` and ``out_data_o``. The
lane of a self-test cause follows from which of ``inject_a_i`` and
``inject_b_i`` is set, its group from the bit of ``selftest_fail`` (always
the code bus for ST_NF_<L>).

glint_lockstep_selftest
-----------------------

No parameter.

================  ===  ==============  ==============================================
port              dir  type            meaning
================  ===  ==============  ==============================================
req_i             in   1               ``selftest_req_i``
trip_i            in   1               from the control unit
fail_safe_i       in   1               from the control unit
primary_psen_n_i  in   1               ``primary_delayed.code_bus.psen_n``
shadow_psen_n_i   in   1               ``shadow_obs.code_bus.psen_n``
inject_a_o        out  ls_group_vec_t  comb, from flops; group of the step's bit
                                       if lane A is under test
inject_b_o        out  ls_group_vec_t  comb, from flops; likewise for lane B
inject_mask_a_o   out  ls_obs_t        comb, from flops; the step's bit, one-hot,
                                       if lane A is under test
inject_mask_b_o   out  ls_obs_t        comb, from flops; likewise for lane B
check_o           out  1               comb; the step is checked this cycle: not
                                       a code-byte step, or both fetch
fetch_timeout_o   out  1               comb; a code-byte step in its 16th cycle
                                       without a fetch
step_bit_o        out  ls_bit_t        the step's bundle bit (0 while idle)
done_o            out  1               ``selftest_done_o``
pass_o            out  1               ``selftest_pass_o``
================  ===  ==============  ==============================================

Owns the flops ``state_q`` (``ls_selftest_e``: LS_SELFTEST_IDLE or
LS_SELFTEST_RUN, reset RUN), ``lane_q`` (``ls_lane_e``, reset A), ``bit_q``
(``ls_bit_t``, reset 0), ``wait_q`` (``ls_wait_t``, 4 bits, reset 0) and the
done and pass flops: 14 flops. While idle, ``lane_q``, ``bit_q`` and
``wait_q`` are A, 0 and 0, so a taken request only changes the state.

glint_lockstep
--------------

Instances ``u_in_delay``, ``u_compare``, ``u_control`` and ``u_selftest``;
assembles ``primary_obs`` and ``shadow_obs`` from the port groups; drives the
feed-throughs; checks DELAY_CYCLES; holds the block's invariants. The path
from ``trip`` into the sequencer ends in its flops; ``check_o`` and
``fetch_timeout_o`` depend only on the sequencer's flops and the two
``psen_n`` bits, never on ``trip``, so there is no combinational loop.

Observation points
==================

Nets the benches read by hierarchical name or through ``bind``, relative to
the glint_lockstep instance. They are not ports. ``<group>`` is one of
``fail_safe``, ``code_bus``, ``in_credit``, ``out_channel``, ``<lane>`` is
``a`` or ``b``, and W is the group's width.

=====================================================  ===============  ============================================
net                                                    type             meaning
=====================================================  ===============  ============================================
``primary_obs``, ``shadow_obs``                        ls_obs_t         the bundles as they enter, this cycle
``primary_delayed``                                    ls_obs_t         the primary's bundle of D cycles before:
                                                                        the compared operand and the released flit
``inject_a``, ``inject_b``                             ls_group_vec_t   the group whose lane is under test, if any
``inject_mask_a``, ``inject_mask_b``                   ls_obs_t         the bit each lane's copy flips, if any
``flag_a``, ``flag_b``                                 ls_group_vec_t   lane flags
``trip``                                               1                any trip source this cycle (also after
                                                                        the trip; then it changes nothing)
``selftest_check``                                     1                the step is checked in this cycle
``fetch_timeout``                                      1                a code-byte step met its bound
``step_bit``                                           ls_bit_t         the step's bundle bit (0 while idle)
``u_control.mismatch``                                 ls_group_vec_t   groups that mismatch, after lane selection
``u_control.selftest_fail``                            ls_group_vec_t   the lane under test did not flag in a
                                                                        checked step
``u_selftest.state_q``                                 ls_selftest_e    IDLE or RUN
``u_selftest.lane_q``                                  ls_lane_e        the step's lane
``u_selftest.bit_q``                                   ls_bit_t         the step's bundle bit
``u_selftest.wait_q``                                  ls_wait_t        cycles the code-byte step has waited
``u_compare.flag_<group>_<lane>``                      1                the eight lane flags; force points
``u_compare.u_lane_<group>_<lane>.shadow_copy``        [W-1:0]          the compare XORs' shadow-side inputs,
                                                                        after the injection
``u_compare.u_lane_<group>_<lane>.diff``               [W-1:0]          the compare XORs' outputs, the OR tree's
                                                                        inputs, bit k for the group's bit k;
                                                                        force points
``u_compare.u_lane_code_bus_<lane>.g_code_bus.fetch``  1                the lane's fetch qualifier; force point
=====================================================  ===============  ============================================

Lane faults
-----------

A bench makes a lane fault by a hierarchical force and undoes it with
``release``:

=============================================================  ==========================  ==============================
force                                                          fault                       self-test fails in
=============================================================  ==========================  ==============================
``u_compare.u_lane_<group>_<lane>.diff[k] = 0``                XOR output or OR-tree       the step of that bit in that
                                                               input stuck at 0: the lane  lane, cause ST_<g>_<L>,
                                                               is blind on group bit k     ``selftest_bit_o`` = group's
                                                                                           lowest bundle bit + k
``u_compare.u_lane_code_bus_<lane>.g_code_bus.fetch = 0``      fetch qualifier stuck at    the lane's first code-byte
                                                               "no fetch": blind on the    step (step 27 or 62) in its
                                                               code byte                   first fetch cycle, ST_CB_<L>,
                                                                                           ``selftest_bit_o`` = 27
``u_compare.flag_<group>_<lane> = 0``                          the whole lane blind        the lane's first step in the
                                                                                           group, ST_<g>_<L>, the
                                                                                           group's lowest bundle bit
=============================================================  ==========================  ==============================

Each of these is latent: with no real difference the lanes still agree and
nothing trips until the self-test reaches the blind bit. While a force
holds, the test makes no real difference in that group, since
``a_lanes_agree`` and the lane's ``a_difference_flags`` would rightly fire;
the lane's other assertions hold under these forces. A force of a
``shadow_copy`` bit is not latent on a bit whose value changes: the lane
flags the first cycle in which the stuck value differs from the primary's.

The nets must keep their names, and no logic may read a lane's reduction
except through its flag net, nor its XOR outputs and qualifier except
through ``diff`` and ``fetch``.

Assertions
==========

Each module uses the macros of ``glint_assert.svh``. Checks written with
``GLINT_ASSERT`` are off while ``rst_ni`` is low; ``GLINT_ASSERT_RESET``
checks the reset values.

=============================  ========================  ==============================================
name                           module                    holds
=============================  ========================  ==============================================
a_delay_reset                  glint_lockstep_delay      in reset, ``data_o`` = RESET_VALUE (D >= 1)
a_delay_follows                glint_lockstep_delay      ``data_o`` = ``data_i`` of D edges before,
                                                         whenever ``rst_ni`` was high at each of them
a_shadow_reset_release         glint_lockstep_in_delay   ``shadow_rst_no`` is high at an edge exactly
                                                         when ``rst_ni`` is high at it and at the D
                                                         edges before
a_shadow_in_reset              glint_lockstep_in_delay   in reset, ``shadow_rst_no`` is low
a_inject_one_hot               glint_lockstep_lane       at most one bit of ``inject_i`` set
a_no_false_flag                glint_lockstep_lane       with equal operands and no injection, no flag
a_difference_flags             glint_lockstep_lane       with no injection, a difference on a bit
                                                         compared in this cycle flags (the code byte
                                                         while both operands' ``psen_n`` are low)
a_one_injection                glint_lockstep_compare    at most one bit set in ``inject_mask_a_i``
                                                         and ``inject_mask_b_i`` together
a_lanes_agree                  glint_lockstep_compare    in a group neither of whose lanes takes an
                                                         injection, the two flags are equal
a_no_release_after_trip        glint_lockstep_control    ``trip_o`` implies ``out_valid_o`` low in the
                                                         next cycle
a_no_release_in_fail_safe      glint_lockstep_control    never ``fail_safe_o`` and ``out_valid_o``
a_no_credit_in_fail_safe       glint_lockstep_control    never ``fail_safe_o`` and ``in_credit_o``
a_fail_safe_sticky             glint_lockstep_control    ``fail_safe_o`` stays high until reset
a_trip_sets_fail_safe          glint_lockstep_control    ``trip_o`` implies ``fail_safe_o`` in the next
                                                         cycle
a_cause_iff_fail_safe          glint_lockstep_control    ``cause_o`` is NONE exactly while
                                                         ``fail_safe_o`` is low
a_cause_stable                 glint_lockstep_control    ``cause_o`` holds while ``fail_safe_o`` is high
a_bit_iff_selftest_cause       glint_lockstep_control    ``selftest_bit_o`` is not 3Fh exactly while
                                                         ``cause_o`` is ST_* or ST_NF_*
a_bit_stable                   glint_lockstep_control    ``selftest_bit_o`` holds while ``fail_safe_o``
                                                         is high
a_bit_legal                    glint_lockstep_control    ``selftest_bit_o`` is 3Fh or at most 34
a_unchecked_no_fail            glint_lockstep_control    no ``selftest_fail`` while ``check_i`` is low
a_one_selftest_fail            glint_lockstep_control    at most one bit of ``selftest_fail``, and not
                                                         with ``fetch_timeout_i``
a_control_reset                glint_lockstep_control    in reset, every output at its reset value
a_done_iff_idle                glint_lockstep_selftest   ``done_o`` equals (state = IDLE)
a_pass_needs_done              glint_lockstep_selftest   ``pass_o`` implies ``done_o``
a_idle_after_trip              glint_lockstep_selftest   ``trip_i`` implies state IDLE in the next cycle
a_step_waits                   glint_lockstep_selftest   a running step that waits, with no trip and
                                                         no fail-safe, is followed by the same step
                                                         with the wait count one up
a_step_next_bit                glint_lockstep_selftest   a running step that does not wait, not on
                                                         bit 34, with no trip and no fail-safe, is
                                                         followed by the next bit of the same lane,
                                                         wait count 0
a_step_next_lane               glint_lockstep_selftest   likewise after lane A bit 34: lane B, bit 0
a_step_last                    glint_lockstep_selftest   likewise after lane B bit 34: idle, pass high
a_idle_step_zero               glint_lockstep_selftest   while idle, lane A, bit 0, wait count 0
a_bit_in_range                 glint_lockstep_selftest   ``bit_q`` at most 34
a_wait_code_only               glint_lockstep_selftest   a wait count above 0 only in a code-byte step
a_mask_one_hot                 glint_lockstep_selftest   while running, exactly one bit set in the two
                                                         masks together, bit ``bit_q`` of lane
                                                         ``lane_q``'s mask; none while idle
a_selftest_reset               glint_lockstep_selftest   in reset, step 0 running, done and pass low
a_primary_reset                glint_lockstep            ``primary_rst_no`` = ``rst_ni``
a_release_compared             glint_lockstep            ``out_valid_o`` implies, one cycle before, a
                                                         valid ``primary_delayed`` flit, no ``trip``
                                                         and no ``fail_safe_o``
a_release_data                 glint_lockstep            ``out_valid_o`` implies ``out_data_o`` =
                                                         ``primary_delayed`` data one cycle before
a_pass_healthy                 glint_lockstep            ``selftest_pass_o`` implies not
                                                         ``fail_safe_o`` and ``selftest_bit_o`` = 3Fh
=============================  ========================  ==============================================

Every property here has a one-expression form (with ``$past`` for the
next-cycle ones), so that the same properties can be proved.

Timing
======

50 MHz (20 ns) on sky130hd at the slow (ss, 100 C, 1.60 V) and the fast (ff,
-40 C, 1.95 V) corners, every port constrained, latest and earliest, with the
solver's budgets (its specification, section "Timing"): a flop's output is
valid at 15 %, a partner's input assumes 20 %, and the 5 % between goes to
the feed-throughs and the credit gate. ``constraints/glint_lockstep.sdc``
follows this table.

=================  ====================================  ============  ========  ===================================
group              ports                                 latest        earliest  reason
=================  ====================================  ============  ========  ===================================
code bytes         ``primary_code_i``,                   60 % (12 ns)  0         taps of the store's output, the
                   ``shadow_code_i``                                             solver's ``code_i``: the store's
                                                                                 access time follows the address
                                                                                 flop, and its byte follows the
                                                                                 address at once
code-bus taps      ``*_address_i``, ``*_psen_n_i``       20 % (4 ns)   0         taps of the solver's code-bus
                                                                                 flops
solver outputs     ``primary_out_valid_i``,              20 % (4 ns)   0         the solver's output flops and the
                   ``primary_out_data_i``,                                       wire; none passes to an output
                   ``primary_fail_safe_i``,
                   ``shadow_in_credit_i``,
                   ``shadow_out_valid_i``,
                   ``shadow_out_data_i``,
                   ``shadow_fail_safe_i``
self-test request  ``selftest_req_i``                    20 % (4 ns)   0         the partner's flop and the wire
chained inputs     ``primary_in_credit_i``,              15 % (3 ns)   0         a partner's flop, at its output
                   ``in_valid_i``, ``in_data_i``,                                time: each passes on to a solver
                   ``out_credit_i``, ``rst_ni``                                  or the sender, which expects it
                   (release)                                                     at 20 %; ``rst_ni`` comes from
                                                                                 the integrator's synchronizer
                                                                                 flop, and recovery and removal
                                                                                 are timed
feed-throughs and  ``in_credit_o``, ``primary_rst_no``,  20 % (4 ns)   0         the solvers' and the sender's
credit gate        ``primary_in_valid_o``,                                       input time
                   ``primary_in_data_o``,
                   ``primary_out_credit_o``,
                   ``shadow_rst_no``,
                   ``shadow_in_valid_o``,
                   ``shadow_in_data_o``,
                   ``shadow_out_credit_o``
other outputs      ``out_valid_o``, ``out_data_o``,      15 % (3 ns)   0         flops, like the solver's
                   ``fail_safe_o``, ``cause_o``,
                   ``selftest_done_o``,
                   ``selftest_pass_o``,
                   ``selftest_bit_o``
=================  ====================================  ============  ========  ===================================

``*`` is ``primary`` or ``shadow``. Both port groups get the same budgets
but for the input credit: the primary's passes on to ``in_credit_o``, the
shadow's is only compared. At D >= 1 the shadow's copies are flops, due at
the shadow's input time like the wires they are at D = 0.

Latest and earliest are as in the solver's specification: for an input its
arrival after the edge, for an output the time by which it is valid and the
time before which it must not change. Every input's earliest arrival is 0:
a partner's flop may change just after the edge, and a store's byte follows
its address at once. The solvers, the sender and the other partners time
their own hold with an earliest arrival of 0, so an output must only not
change before the edge.

The chain through the comparator must fit the cycle with the budgets of the
blocks on either side. A partner's flop is valid at its pin at 15 % and the
solver or the sender behind the comparator expects its input at 20 %, so a
feed-through or the credit gate gets the 1 ns between: the comparator's
port buffers and the wire or the AND. The wires from the partner and on to
the solver lie outside both budgets; the integrator keeps them short.

Paths, longest first:

- From ``shadow_code_i`` (and ``primary_code_i`` at D = 0), 8 ns: the
  injection XOR, the compare XOR and the code-byte qualifier, the 24-input
  OR of the lane, the lane select and the self-test check, the trip OR,
  then the D inputs of ``out_valid_o``, the fail-safe flop, the cause and
  failing-bit registers and the sequencer's flops. About a dozen gate
  levels; the priority encoder sits beside the trip OR, not after it, and
  so does the failing-bit register's load select (a self-test source and no
  real one), taken from the same sources. At D >= 1 ``primary_code_i`` only
  enters the first delay stage. Measured after a plain Yosys synthesis with
  the slow corner's cells and no wires, this path has 9 cell levels.
- The injection masks are decoded from the sequencer's flops alone (a 6-bit
  index to 35 one-hot bits, gated by the lane flop): they settle early in
  the cycle, beside the ``primary_delayed`` flops, and are off the input
  paths. The sequencer's "both fetch" decode takes the ``psen_n`` inputs
  (4 ns) and joins at the self-test check.
- From the other taps into flops, 16 ns, and from the chained inputs, 17 ns:
  the same logic, or the first stage of a delay line.
- Port to port, 1 ns: the credit gate (``primary_in_credit_i`` to
  ``in_credit_o``, one AND with the fail-safe flop) and the feed-throughs
  (``in_valid_i``, ``in_data_i`` and ``out_credit_i`` to the primary,
  ``rst_ni`` to ``primary_rst_no``, and at D = 0 to the shadow), from 15 %
  in to 20 % out. The asynchronous clear of the shadow's release chain
  (``rst_ni`` to ``shadow_rst_no`` through the chain's last flop at
  D >= 1) is timed the same way.

No false path or multicycle path is needed. A long path found by synthesis
is fixed in the RTL, never by relaxing the clock. ``make pnr BLOCK=glint_lockstep``
lays out the default build (D = 2), a small block: its flow settings set
the die area and keep the lanes' hierarchy (see Separate lanes).

Targets
=======

=================  ==================================  ==============  =================================
figure             target                              design point    measured by
=================  ==================================  ==============  =================================
release latency    D + 1 clocks after the primary's    D + 1           system: clean_route_scan,
                   ``out_valid_o``, every flit                         release_burst; unit:
                                                                       release_latency
throughput         one flit per clock                  one per clock   system: release_burst; unit:
                                                                       release_latency
mismatch latency   at most 2 clocks from the           1 clock         unit: mismatch_each_bit;
                   mismatching cycle to                                system: corrupt_each_bit
                   ``fail_safe_o``, every group
solver fail-safe   at most 2 clocks from a solver's    1 clock         unit: fail_safe_sources;
                   ``fail_safe_o`` to the pair's                       system: primary_only_trip,
                                                                       common_input_fault
clean pair         route scans never trip and never    no trip, no     system: clean_route_scan
                   lose or reorder a flit              loss
self-test          passes on a clean pair; trips,      70 clocks, one  unit and system:
                   naming group, lane and bit, on a    per compared    selftest_* tests
                   blind compared bit of either lane   bit per lane,
                   or a blind fetch qualifier; hides   on a running
                   no real mismatch; never hangs       pair; at most
                                                       310 with fetch
                                                       waits
self-test length   70 clocks on a running pair (35     70              unit and system:
                   bits x 2 lanes), at most 310                        selftest_reset,
                   with fetch waits                                    selftest_request
=================  ==================================  ==============  =================================

Each test prints its measured figures. The README gives the figures measured
on the current design.
