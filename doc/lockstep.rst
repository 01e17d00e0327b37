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
it. It adds a cause output and a self-test request with done and pass. Toward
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
                                               | inject_a, inject_b        +---------------------+
                                 +---------------------------+             | u_control           |--> out_valid_o
  selftest_req_i --------------->| u_selftest                |------------>|  lane select, trip, |--> out_data_o
                                 |  sequencer, done, pass    | inject_a, b |  cause priority,    |--> fail_safe_o
  selftest_done_o, <-------------|                           |<------------|  fail-safe flop,    |--> cause_o
  selftest_pass_o                +---------------------------+ trip,       |  cause register,    |--> in_credit_o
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
glint_lockstep_lane       one compare lane of one group: the XOR of the
                          group's bits with the lane's copy of the shadow's,
                          the injection into that copy, the OR reduction and
                          the flag; kept as its own hierarchy in synthesis
glint_lockstep_compare    the delay line of the primary's bundle
                          (``u_primary_delay``), the eight lane instances
                          (``u_lane_<group>_<lane>``), the eight flag nets
glint_lockstep_control    lane selection, trip collection and cause priority,
                          the fail-safe flop, the cause register, the
                          ``out_valid_o`` and ``out_data_o`` flops, the
                          ``in_credit_o`` gate
glint_lockstep_selftest   the sequencer state, the injection decode, the
                          ``selftest_done_o`` and ``selftest_pass_o`` flops
glint_lockstep            instances, bundle assembly, the feed-throughs, the
                          parameter check and the block's invariants only
========================  ====================================================

``glint_lockstep_pkg`` holds the parameter limits, the solver's reset output
values, the packed structs of the observation bundle (``ls_obs_t``) and of the
delayed input stream (``ls_in_stream_t``), the enums of groups, lanes, causes
and self-test steps, and small helpers that fix the encodings. Storage is
D x 46 flops of delay lines and 20 flops of control: 112 flops at the
default, 20 at D = 0, 388 at D = 8. There is no RAM.

Ports and parameters
====================

An input's timing is its latest arrival after the rising edge of ``clk_i``;
"flop" marks an output that changes only just after a rising edge, "wire" one
that is an input passed through with no logic, and "gate" the one output that
is an AND of two flops, ``in_credit_o`` (see Timing). Types come from
``glint_lockstep_pkg``.

System side: the solver's channel interface and ``fail_safe_o``, plus
diagnostics and the self-test.

==================  ===  ==========  ======  ===============  ===============================
port                dir  width       reset   timing           meaning
==================  ===  ==========  ======  ===============  ===============================
clk_i               in   1                   20 ns period     the only clock, also the
                                                              solvers'
rst_ni              in   1                   release at 4 ns  asynchronous reset, active low;
                                                              resets the comparator and, as
                                                              ``primary_rst_no``, the primary
in_valid_i          in   1                   valid at 4 ns    input flit for the pair
in_data_i           in   8                   valid at 4 ns    input flit data
in_credit_o         out  1           0       gate             ``primary_in_credit_i`` and not
                                                              ``fail_safe_o``
out_valid_o         out  1           0       flop             a released flit is on
                                                              ``out_data_o``
out_data_o          out  8           00h     flop             released flit; holds between
                                                              flits
out_credit_i        in   1                   valid at 4 ns    one pulse per credit returned
fail_safe_o         out  1           0       flop             sticky; cleared only by reset
cause_o             out  ls_cause_e  NONE    flop             first trip cause, held until
                                                              reset (see Cause register)
selftest_req_i      in   1                   valid at 4 ns    self-test request, sampled
                                                              every clock
selftest_done_o     out  1           0       flop             high while no self-test runs
selftest_pass_o     out  1           0       flop             the last self-test passed and
                                                              nothing has tripped since
==================  ===  ==========  ======  ===============  ===============================

Primary port group. (1) goes to the primary, (2) comes from its channel
outputs, (3) taps its code bus, wired in parallel to the wires between the
solver and its store.

=====================  ===  =====  ==============  ==============  ===================================
port                   dir  width  reset           timing          meaning
=====================  ===  =====  ==============  ==============  ===================================
primary_rst_no         out  1      0               wire            \(1) ``rst_ni``: the primary's reset
primary_in_valid_o     out  1      = in_valid_i    wire            \(1) ``in_valid_i``, undelayed
primary_in_data_o      out  8      = in_data_i     wire            \(1) ``in_data_i``, undelayed
primary_out_credit_o   out  1      = out_credit_i  wire            \(1) ``out_credit_i``, undelayed
primary_in_credit_i    in   1                      valid at 4 ns   \(2) primary's ``in_credit_o``
primary_out_valid_i    in   1                      valid at 4 ns   \(2) primary's ``out_valid_o``
primary_out_data_i     in   8                      valid at 4 ns   \(2) primary's ``out_data_o``
primary_fail_safe_i    in   1                      valid at 4 ns   \(2) primary's ``fail_safe_o``
primary_address_i      in   15                     valid at 4 ns   \(3) primary's ``address_o``
primary_psen_n_i       in   1                      valid at 4 ns   \(3) primary's ``psen_n_o``
primary_code_i         in   8                      valid at 12 ns  \(3) the byte the primary's store
                                                                   drives on its ``code_i``
=====================  ===  =====  ==============  ==============  ===================================

Shadow port group: the same, with ``shadow_`` for ``primary_``, except (4):

=====================  ===  =====  =====  ====================  =======================================
port                   dir  width  reset  timing                meaning
=====================  ===  =====  =====  ====================  =======================================
shadow_rst_no          out  1      0      flop; wire at D = 0   \(4) the shadow's reset: falls with
                                                                ``rst_ni``, rises D clocks after it
shadow_in_valid_o      out  1      0      flop; wire at D = 0   \(4) ``in_valid_i`` of D cycles before
shadow_in_data_o       out  8      00h    flop; wire at D = 0   \(4) ``in_data_i`` of D cycles before
shadow_out_credit_o    out  1      0      flop; wire at D = 0   \(4) ``out_credit_i`` of D cycles before
shadow_in_credit_i     in   1             valid at 4 ns         \(5) shadow's ``in_credit_o``
shadow_out_valid_i     in   1             valid at 4 ns         \(5) shadow's ``out_valid_o``
shadow_out_data_i      in   8             valid at 4 ns         \(5) shadow's ``out_data_o``
shadow_fail_safe_i     in   1             valid at 4 ns         \(5) shadow's ``fail_safe_o``
shadow_address_i       in   15            valid at 4 ns         \(6) shadow's ``address_o``
shadow_psen_n_i        in   1             valid at 4 ns         \(6) shadow's ``psen_n_o``
shadow_code_i          in   8             valid at 12 ns        \(6) the byte the shadow's store drives
=====================  ===  =====  =====  ====================  =======================================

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
differs. The copy differs from ``shadow_obs`` only while the self-test
injects into that lane (see Self-test). The group index is the bit of the
group vectors (``ls_group_vec_t``) that belongs to the group.

===================  =====  =====================  ===============================  ==============
group                index  group bits             compared                         injected bit
===================  =====  =====================  ===============================  ==============
fail-safe (FS)       0      [0] fail_safe          every cycle                      fail_safe
code bus (CB)        1      [14:0] address,        every cycle                      address[0]
                            [15] psen_n
                            [23:16] code byte      only while ``psen_n`` is 0 in
                                                   both ``primary_delayed`` and
                                                   ``shadow_obs``
input credit (IC)    2      [0] in_credit          every cycle                      in_credit
output channel (OC)  3      [0] valid,             every cycle                      valid
                            [8:1] data
===================  =====  =====================  ===============================  ==============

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
  shares the XOR of every bit but the injected one, and parts of the OR
  trees, between the twins, and one stuck gate there blinds both.

Separate lanes
--------------

Each lane is its own glint_lockstep_lane instance, and synthesis keeps it as
its own hierarchy: the two lanes of a group share no gate, only their
operands (the ``primary_delayed`` flops and the shadow's inputs), whose
faults show as differences. Each lane has its own XOR for each of its
group's bits, its own OR tree and, in the code-bus group, its own decode of
"both fetch": 2 x 35 compared bits, each with an XOR of its own.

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
the lane under test fails to flag  its self-test step                          ST_<g>_<lane>
=================================  ==========================================  ==============

``mismatch[g]`` is ``flag_a[g] or flag_b[g]``, except in the self-test step
of one of them, in which it is the other lane's flag alone (see Self-test).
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
                                                   did not flag its injection
7      LS_CAUSE_SELFTEST_FAIL_SAFE_B     ST_FS_B   likewise, lane B
8      LS_CAUSE_SELFTEST_CODE_BUS_A      ST_CB_A   code bus, lane A
9      LS_CAUSE_SELFTEST_CODE_BUS_B      ST_CB_B   code bus, lane B
10     LS_CAUSE_SELFTEST_IN_CREDIT_A     ST_IC_A   input credit, lane A
11     LS_CAUSE_SELFTEST_IN_CREDIT_B     ST_IC_B   input credit, lane B
12     LS_CAUSE_SELFTEST_OUT_CHANNEL_A   ST_OC_A   output channel, lane A
13     LS_CAUSE_SELFTEST_OUT_CHANNEL_B   ST_OC_B   output channel, lane B
=====  ================================  ========  ===========================================

Values 14 and 15 are never recorded. When several sources are present in the
trip cycle, the lowest value wins. The order puts root causes first: a
solver that fails safe also raises ``psen_n`` and stops its credits, and the
primary's own trip is seen before anything it causes; a real difference
outranks a self-test failure, which it can mask in the lane under test (see
Self-test). At most one self-test cause can be present in a cycle.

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

At reset release and on request, the comparator proves that each of its
eight lanes can flag a difference, one lane per cycle, without tripping when
all flag and without a cycle in which any group goes uncompared.

One step
--------

In the step of lane L of group g, lane L's copy of ``shadow_obs`` has bit 0
of group g flipped (the injected bit of the group table: ``fail_safe``,
``address[0]``, ``in_credit`` or out ``valid``, each compared in every cycle).
On a clean pair that lane must flag. In that cycle:

- ``mismatch[g]`` is the other lane's flag alone, so a real difference in
  group g still trips, in the same cycle as without the self-test;
- ``selftest_fail[g]`` is high when lane L did not flag; it is a trip source
  with cause ST_<g>_<L>;
- the other groups compare with both lanes as always.

A difference that is real and falls on the injected bit cancels the
injection in lane L, which then does not flag; the other lane flags it, and
MM_<g> outranks ST_<g>_<L>:

===================================  ============  ============  ======================
in the step of lane A of group g     lane A        lane B        trip, cause
===================================  ============  ============  ======================
no real difference                   flags         quiet         none
real difference in g, another bit    flags         flags         yes, MM_<g>
real difference in g, bit 0          quiet         flags         yes, MM_<g> (ST_<g>_A
                                                                 is present too)
real difference in another group h   flags         quiet         yes, MM_<h>
lane A stuck quiet, no difference    quiet         quiet         yes, ST_<g>_A
===================================  ============  ============  ======================

What it proves: for each lane, that the XOR of the group's bit 0 with the
injection, its path through the lane's OR reduction and the lane's flag net
work, and that the control unit sees the flag. What it does not prove: the
XORs of the group's other bits (and the code-bus lane's fetch decode); each
lane has its own, in an instance that synthesis keeps apart from its twin
(see Separate lanes), so that a blind bit needs a fault in each lane; and
the logic after the flags (lane select, trip OR, fail-safe flop, release
gate), which a passing self-test cannot exercise without tripping. A lane
stuck flagging is not latent: it trips at once with its group's cause.

Steps
-----

=========================  =====  ==============  ====  ============  =================
``ls_selftest_e``          value  group           lane  flipped bit   cause if quiet
=========================  =====  ==============  ====  ============  =================
LS_SELFTEST_IDLE           0      none                  none
LS_SELFTEST_FAIL_SAFE_A    1      fail-safe       A     fail_safe     ST_FS_A
LS_SELFTEST_FAIL_SAFE_B    2      fail-safe       B     fail_safe     ST_FS_B
LS_SELFTEST_CODE_BUS_A     3      code bus        A     address[0]    ST_CB_A
LS_SELFTEST_CODE_BUS_B     4      code bus        B     address[0]    ST_CB_B
LS_SELFTEST_IN_CREDIT_A    5      input credit    A     in_credit     ST_IC_A
LS_SELFTEST_IN_CREDIT_B    6      input credit    B     in_credit     ST_IC_B
LS_SELFTEST_OUT_CHANNEL_A  7      output channel  A     valid         ST_OC_A
LS_SELFTEST_OUT_CHANNEL_B  8      output channel  B     valid         ST_OC_B
=========================  =====  ==============  ====  ============  =================

A self-test is the eight steps in this order, one per cycle. ``inject_a``
and ``inject_b`` (``ls_group_vec_t``) are decoded from the state: at most one
bit of the two is set, none when idle.

Requests, done and pass
-----------------------

- Reset puts the sequencer in its first step, so the power-on self-test runs
  in cycles 0 to 7 with no request. ``selftest_done_o`` and
  ``selftest_pass_o`` are low in reset and in those cycles.
- ``selftest_req_i`` is synchronous and sampled every clock. A request is
  *taken* in a cycle in which it is high, the sequencer is idle (that is,
  ``selftest_done_o`` is high), ``fail_safe_o`` is low and nothing trips.
  The first step is the next cycle, and ``selftest_done_o`` falls then,
  which acknowledges the request. A request in any other cycle is ignored
  and not remembered; a level held high runs self-tests back to back, one
  idle cycle apart.
- After the last step without a trip, the sequencer is idle and
  ``selftest_done_o`` and ``selftest_pass_o`` are high from the next cycle.
- A trip, of any cause, in any cycle: from the next cycle the sequencer is
  idle, ``selftest_done_o`` high and ``selftest_pass_o`` low, until reset.
  So ``selftest_pass_o`` high means that the last self-test passed and
  nothing has tripped since.

Power-on self-test on a clean pair (group vectors in hex: FS = 1, CB = 2,
IC = 4, OC = 8; the value of D does not matter):

::

  cycle                     rst     0      1      2      3      4      5      6      7      8      9
  rst_ni                  _______/---------------------------------------------------------------------
  selftest state          | FS_A | FS_A | FS_B | CB_A | CB_B | IC_A | IC_B | OC_A | OC_B | IDLE | IDLE |
  inject_a                |  1   |  1   |  0   |  2   |  0   |  4   |  0   |  8   |  0   |  0   |  0   |
  inject_b                |  0   |  0   |  1   |  0   |  2   |  0   |  4   |  0   |  8   |  0   |  0   |
  flag_a                  |  x   |  1   |  0   |  2   |  0   |  4   |  0   |  8   |  0   |  0   |  0   |
  flag_b                  |  x   |  0   |  1   |  0   |  2   |  0   |  4   |  0   |  8   |  0   |  0   |
  mismatch                |  x   |  0   |  0   |  0   |  0   |  0   |  0   |  0   |  0   |  0   |  0   |
  selftest_done_o         _______________________________________________________________/-------------
  selftest_pass_o         _______________________________________________________________/-------------
  fail_safe_o             _____________________________________________________________________________

A requested self-test: the request of cycle r is taken, the one of r + 1 is
ignored, the one of r + 9 is taken again.

::

  cycle                     r-1     r     r+1    r+2    r+3    ...    r+8    r+9    r+10
  selftest_req_i          _______/-------------\_____________ ...   _______/------\______
  selftest state          | IDLE | IDLE | FS_A | FS_B | CB_A | ...  | OC_B | IDLE | FS_A |
  selftest_done_o         --------------\____________________ ...   _______/------\______
  selftest_pass_o         --------------\____________________ ...   _______/------\______

A failing step: lane B of the input-credit group is stuck quiet (the bench
forces ``flag_in_credit_b`` to 0). Its step is cycle s.

::

  cycle                      s-1       s       s+1      s+2
  selftest state          |  IC_A  |  IC_B  |  IDLE  |  IDLE  |
  inject_b[IC]            _________/--------\_________________
  flag_b[IC] (forced 0)   ____________________________________
  selftest_fail[IC]       _________/--------\_________________
  mismatch[IC]            ____________________________________
  trip                    _________/--------\_________________
  fail_safe_o             __________________/-----------------
  cause_o                 |  NONE  |  NONE  |ST_IC_B |ST_IC_B |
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
    reset value; selftest state = LS_SELFTEST_FAIL_SAFE_A

  in cycle c:
    P = primary_obs of cycle c - D          if c >= D, else LS_OBS_RESET
    shadow stream = system stream of c - D  if c >= D, else LS_IN_STREAM_RESET
    shadow_rst_no = (c >= D)
    inject_a, inject_b = decode of the selftest state
    for lane L in A, B:
      S_L = S with bit 0 of every group in inject_L flipped
      flag_L[g] = OR of (P xor S_L) over the bits of group g; the code byte
                  counts only if P.psen_n = 0 and S.psen_n = 0
    for each group g:
      mismatch[g]      = flag_b[g]              if inject_a[g]
                         flag_a[g]              if inject_b[g]
                         flag_a[g] or flag_b[g] otherwise
      selftest_fail[g] = (inject_a[g] and not flag_a[g])
                         or (inject_b[g] and not flag_b[g])
    trip = primary_fail_safe_i or any mismatch or any selftest_fail
    in_credit_o = primary_in_credit_i and not fail_safe_o

  at the edge that closes cycle c:
    fail_safe_o  <= fail_safe_o or trip
    cause_o      <= cause_o                          if fail_safe_o
                    highest-priority source of c      if trip
                    LS_CAUSE_NONE                     otherwise
    out_valid_o  <= P.out_channel.valid and not trip and not fail_safe_o
    out_data_o   <= P.out_channel.data               if that release
                    out_data_o                        otherwise
    state        <= IDLE                             if trip or fail_safe_o
                    FAIL_SAFE_A                       if IDLE and selftest_req_i
                    IDLE                              if IDLE
                    the next step (IDLE after OUT_CHANNEL_B) otherwise
    selftest_done_o <= (new state = IDLE)
    selftest_pass_o <= 0                             if trip or fail_safe_o
                       0                             if a request is taken
                       1                             if state = OUT_CHANNEL_B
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
inject_i    in   1        flip bit 0 of the lane's copy of ``shadow_i``
flag_o      out  1        comb; a compared bit differs
==========  ===  =======  ====================================================

The lane's copy is ``shadow_i`` with bit 0 flipped while ``inject_i`` is
high, which is ``ls_inject_mask`` restricted to the group. In the code-bus
lane the code byte counts only while ``psen_n`` is low in ``primary_i`` and
in the copy, decoded in the lane. The module carries ``keep_hierarchy`` (see
Separate lanes). Instances: ``u_compare.u_lane_<group>_<lane>``, with
``<group>`` one of ``fail_safe``, ``code_bus``, ``in_credit``,
``out_channel`` and ``<lane>`` ``a`` or ``b``.

glint_lockstep_compare
----------------------

Parameter DELAY_CYCLES.

==================  ===  ==============  ===========================================
port                dir  type            meaning
==================  ===  ==============  ===========================================
primary_i           in   ls_obs_t        ``primary_obs``, undelayed
shadow_i            in   ls_obs_t        ``shadow_obs``
inject_a_i          in   ls_group_vec_t  groups whose lane A takes the injection
inject_b_i          in   ls_group_vec_t  groups whose lane B takes the injection
primary_delayed_o   out  ls_obs_t        ``primary_i`` of D cycles before
flag_a_o            out  ls_group_vec_t  comb; lane A flags, bit g for group g
flag_b_o            out  ls_group_vec_t  comb; lane B flags
==================  ===  ==============  ===========================================

Owns ``u_primary_delay`` and the eight lane instances. Each lane takes its
group's fields of ``primary_delayed_o`` and ``shadow_i`` and its group's bit
of ``inject_a_i`` or ``inject_b_i``; its ``flag_o`` drives its named net
(``flag_fail_safe_a``, ``flag_fail_safe_b``, ``flag_code_bus_a``,
``flag_code_bus_b``, ``flag_in_credit_a``, ``flag_in_credit_b``,
``flag_out_channel_a``, ``flag_out_channel_b``), and that net is the only
source of its bit of ``flag_a_o`` or ``flag_b_o``. Lane L's copies of the
shadow operand together are ``shadow_i xor ls_inject_mask(inject_<L>_i)``.

glint_lockstep_control
----------------------

No parameter.

=====================  ===  ================  =========================================
port                   dir  type              meaning
=====================  ===  ================  =========================================
flag_a_i, flag_b_i     in   ls_group_vec_t    lane flags
inject_a_i             in   ls_group_vec_t    the lane A under test, if any
inject_b_i             in   ls_group_vec_t    the lane B under test, if any
primary_fail_safe_i    in   1                 primary's fail-safe, undelayed
primary_in_credit_i    in   1                 primary's input credit, undelayed
release_i              in   ls_out_channel_t  ``primary_delayed.out_channel``
trip_o                 out  1                 comb; any trip source this cycle
fail_safe_o            out  1                 sticky fail-safe flop
cause_o                out  ls_cause_e        cause register
out_valid_o            out  1                 release flop
out_data_o             out  ls_data_t         release data flop
in_credit_o            out  1                 ``primary_in_credit_i`` and not
                                              ``fail_safe_o``
=====================  ===  ================  =========================================

Owns the nets ``mismatch`` and ``selftest_fail`` (``ls_group_vec_t``), the
trip OR and the priority encoder, and the flops of ``fail_safe_o``,
``cause_o``, ``out_valid_o`` and ``out_data_o``. The self-test cause follows
from which bit of ``inject_a_i`` or ``inject_b_i`` is set.

glint_lockstep_selftest
-----------------------

No parameter.

================  ===  ==============  ==============================================
port              dir  type            meaning
================  ===  ==============  ==============================================
req_i             in   1               ``selftest_req_i``
trip_i            in   1               from the control unit
fail_safe_i       in   1               from the control unit
inject_a_o        out  ls_group_vec_t  comb; decode of the state
                                       (``ls_selftest_inject``)
inject_b_o        out  ls_group_vec_t  comb; likewise for lane B
done_o            out  1               ``selftest_done_o``
pass_o            out  1               ``selftest_pass_o``
================  ===  ==============  ==============================================

Owns the state register ``state_q`` (``ls_selftest_e``, reset
``LS_SELFTEST_FAIL_SAFE_A``) and the done and pass flops.

glint_lockstep
--------------

Instances ``u_in_delay``, ``u_compare``, ``u_control`` and ``u_selftest``;
assembles ``primary_obs`` and ``shadow_obs`` from the port groups; drives the
feed-throughs; checks DELAY_CYCLES; holds the block's invariants. The path
from ``trip`` into the sequencer ends in its state flop, so there is no
combinational loop.

Observation points
==================

Nets the benches read by hierarchical name or through ``bind``, relative to
the glint_lockstep instance. They are not ports.

===================================  ===============  ============================================
net                                  type             meaning
===================================  ===============  ============================================
``primary_obs``, ``shadow_obs``      ls_obs_t         the bundles as they enter, this cycle
``primary_delayed``                  ls_obs_t         the primary's bundle of D cycles before:
                                                      the compared operand and the released flit
``inject_a``, ``inject_b``           ls_group_vec_t   the lane under test, if any
``flag_a``, ``flag_b``               ls_group_vec_t   lane flags
``trip``                             1                any trip source this cycle (also after
                                                      the trip; then it changes nothing)
``u_control.mismatch``               ls_group_vec_t   groups that mismatch, after lane selection
``u_control.selftest_fail``          ls_group_vec_t   the lane under test did not flag
``u_selftest.state_q``               ls_selftest_e    sequencer state
``u_compare.flag_<group>_<lane>``    1                the eight lane flags; the force points
===================================  ===============  ============================================

A bench reaches a lane by a hierarchical force on its flag net, for example
``force dut.u_compare.flag_code_bus_a = 1'b0;``, and undoes it with
``release``. Forcing the net to 0 makes the lane blind, a latent fault that
only the self-test can find. The nets must keep their names, and no logic
may read a lane's reduction except through its flag net. A lane's own
assertions read its result inside the lane, so a force blinds the lane for
the control unit without firing them.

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
a_equal_operands               glint_lockstep_lane       with equal operands, the lane flags exactly
                                                         while it injects
a_other_bit_flags              glint_lockstep_lane       a difference on a bit compared in this cycle,
                                                         other than bit 0, flags, whatever the
                                                         injection
a_one_injection                glint_lockstep_compare    at most one bit set in ``inject_a_i`` and
                                                         ``inject_b_i`` together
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
a_control_reset                glint_lockstep_control    in reset, every output at its reset value
a_done_iff_idle                glint_lockstep_selftest   ``done_o`` equals (state = IDLE)
a_pass_needs_done              glint_lockstep_selftest   ``pass_o`` implies ``done_o``
a_idle_after_trip              glint_lockstep_selftest   ``trip_i`` implies state IDLE in the next cycle
a_steps_in_order               glint_lockstep_selftest   a step with no trip and no fail-safe is
                                                         followed by the next step
a_no_injection_idle            glint_lockstep_selftest   no injection while idle
a_selftest_reset               glint_lockstep_selftest   in reset, the first step, done and pass low
a_primary_reset                glint_lockstep            ``primary_rst_no`` = ``rst_ni``
a_release_compared             glint_lockstep            ``out_valid_o`` implies, one cycle before, a
                                                         valid ``primary_delayed`` flit, no ``trip``
                                                         and no ``fail_safe_o``
a_release_data                 glint_lockstep            ``out_valid_o`` implies ``out_data_o`` =
                                                         ``primary_delayed`` data one cycle before
a_pass_healthy                 glint_lockstep            ``selftest_pass_o`` implies not
                                                         ``fail_safe_o``
=============================  ========================  ==============================================

Every property here has a one-expression form (with ``$past`` for the
next-cycle ones), so that the same properties can be proved.

Timing
======

50 MHz (20 ns) on sky130hd at the slow (ss, 100 C, 1.60 V) and the fast (ff,
-40 C, 1.95 V) corners, every port constrained, with the solver's budgets
(its specification, section "Timing"). ``constraints/glint_lockstep.sdc``
follows this table.

===============  ==================================  ========================  ====================================
inputs           ports                               budget                    reason
===============  ==================================  ========================  ====================================
code bytes       ``primary_code_i``,                 input delay 60 % (12 ns)  taps of the store's output, the
                 ``shadow_code_i``                                             solver's ``code_i``: the store's
                                                                               access time follows the address
                                                                               flop
code-bus taps    ``*_address_i``, ``*_psen_n_i``     input delay 20 % (4 ns)   taps of the solver's code-bus
                                                                               flops
solver outputs   ``*_in_credit_i``,                  input delay 20 % (4 ns)   the solver's output flops and the
                 ``*_out_valid_i``,                                            wire
                 ``*_out_data_i``,
                 ``*_fail_safe_i``
system inputs    ``in_valid_i``, ``in_data_i``,      input delay 20 % (4 ns)   the partners' flops and the wire
                 ``out_credit_i``,
                 ``selftest_req_i``
reset            ``rst_ni`` (release)                input delay 20 % (4 ns)   launched by the integrator's
                                                                               synchronizer flop; recovery and
                                                                               removal are timed
outputs          every output                        output delay 20 % (4 ns)  the wire to the partner and its
                                                                               setup
===============  ==================================  ========================  ====================================

``*`` is ``primary`` or ``shadow``: both port groups get the same budgets.

Paths, longest first:

- From ``shadow_code_i`` (and ``primary_code_i`` at D = 0), 8 ns: XOR and the
  code-byte mask, the 24-input OR of the lane, the lane select, the trip OR,
  then the D inputs of ``out_valid_o``, the fail-safe flop, the cause
  register and the sequencer's state, done and pass flops. About a dozen
  gate levels; the priority encoder sits beside the trip OR, not after it.
  At D >= 1 ``primary_code_i`` only enters the first delay stage.
- From the other taps and the channel inputs, 16 ns: the same logic.
- Port to port: the feed-throughs (``in_valid_i``, ``in_data_i`` and
  ``out_credit_i`` to the primary, ``rst_ni`` to ``primary_rst_no``, and at
  D = 0 to the shadow) and the credit gate (``primary_in_credit_i`` to
  ``in_credit_o``) get 12 ns between the two 20 % budgets for a wire or one
  gate. The asynchronous clear of the release chain (``rst_ni`` to
  ``shadow_rst_no``) is timed the same way.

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
self-test          passes on a clean pair, trips on a  8 cycles, one   unit and system:
                   blind lane, hides no real mismatch  per lane        selftest_* tests
=================  ==================================  ==============  =================================

Each test prints its measured figures. The README gives the figures measured
on the current design.

Test plan
=========

Approach
--------

As in the solver's test plan (*glint-solver: test plan*), section
"Approach": module-based SystemVerilog on Verilator (``--binary --timing
--assert``), no UVM and no imitation of it; every test self-checking, with
expected values from a model or from an expectation written in the test from
this specification, never from the design; a cycle watchdog in every test;
random initial state (``--x-initial unique``, ``+verilator+rand+reset+2``
with the run's seed); ``+TEST=<name>`` and ``+SEED=<n>``; the seed and the
measured figures printed; ``TEST PASSED`` or ``TEST FAILED`` at the end.

Two benches, both in ``tests/glint_lockstep/``. The comparator's model and tests
are written from this document, not from the RTL and not from
``glint_lockstep_pkg``'s helpers (the package's types may connect the
ports).

Environment
-----------

=================  ================================================================
piece              what it does
=================  ================================================================
model              ``glint_lockstep_model``, a class in
                   ``tests/glint_lockstep/glint_lockstep_model_pkg.sv``: the cycle model
                   of Cycle model, fed every cycle with ``rst_ni``, the system
                   inputs, both bundles and the request; it predicts every output
                   of the next cycle, and ``trip``, ``mismatch`` and the self-test
                   state. Both benches use it.
harness            ``glint_lockstep_harness`` in ``tests/glint_lockstep/``: the
                   comparator with its clock, its reset and the bench monitor,
                   and the nets of Observation points; both benches use it. A
                   bench drives the system inputs, the request and the two
                   bundles as the comparator sees them. It also holds the checks
                   both benches share: the trip cycle, ``fail_safe_o`` cycle and
                   cause, the latency table and measures, and the lane forces.
unit bench         ``tb_glint_lockstep`` in ``tests/glint_lockstep/unit/``: the
                   comparator alone. The bench plays both solvers: a random
                   solver-like primary bundle each cycle (``psen_n`` mostly low,
                   ``out_data`` held between flits, random code bytes while
                   ``psen_n`` is high, fail-safe only when a test raises it); the
                   shadow's bundle is the primary's of D cycles before, or reset
                   values while ``shadow_rst_no`` is low. A difference is an XOR
                   mask on either side in a chosen cycle. Every output, the
                   feed-throughs included, is compared with the model in every
                   cycle.
system bench       ``tb_glint_lockstep_system`` in ``tests/glint_lockstep/system/``: two
                   glint_solver instances (``u_primary``, ``u_shadow``) at
                   IN_CREDITS 4, OUT_CREDITS 4 and WDOG_CYCLES 4096; two
                   ``glint_code_store`` instances loaded with one image from the
                   ``glint_program`` emitter; the common sender and receiver BFMs
                   of ``tests/common/`` on the comparator's system ports; the
                   comparator between them.
corruption         system bench: an ``ls_obs_t`` XOR mask per side between each
                   solver (and its store's code byte) and the comparator's inputs,
                   zero except in the chosen cycle; the solver itself keeps seeing
                   its true ``code_i``.
flit prediction    system bench: ``glint_ref_model`` of ``tests/common/``, fed with
                   the sender's flits, predicts the flit stream; a scoreboard
                   checks every released flit in order, and that each leaves
                   D + 1 clocks after the same flit on ``primary_out_valid_i``.
cycle prediction   system bench: ``glint_lockstep_model``, fed with the bundles as
                   the comparator sees them (after corruption), predicts
                   ``fail_safe_o``, ``cause_o``, the release cycles and the
                   self-test outputs.
lane force         ``force`` on ``u_compare.flag_<group>_<lane>`` (see Observation
                   points). While a force holds, the test makes no real difference
                   in that group, since ``a_lanes_agree`` would rightly fire.
protocol checks    the BFMs' own checks, and SVA in the bench: no ``out_valid_o``
                   or ``in_credit_o`` while ``fail_safe_o``, ``fail_safe_o`` never
                   falls without reset, outputs at their reset values in reset.
=================  ================================================================

Regression lists
----------------

In the format of the solver's test plan, section "Regression lists".

==========================  ============================  =======================================
list                        bench                         builds (parameters)
==========================  ============================  =======================================
``lockstep_unit.list``      tb_glint_lockstep             lockstep_unit_d0, _d1, _d2, _d8
                                                          (DELAY_CYCLES 0, 1, 2, 8)
``lockstep_system.list``    tb_glint_lockstep_system      lockstep_system_d0, _d2, _d8
                                                          (DELAY_CYCLES 0, 2, 8; solvers at
                                                          IN_CREDITS 4, OUT_CREDITS 4,
                                                          WDOG_CYCLES 4096)
==========================  ============================  =======================================

The unit bench's file list ``tests/glint_lockstep/unit/tb.f`` starts with
``-f rtl/glint_lockstep.f``; the system bench's ``tests/glint_lockstep/system/tb.f``
with ``-f rtl/glint_solver.f`` and ``-f rtl/glint_lockstep.f``. Every unit
test runs at seeds 1, 2 and 3 on every unit build, ``random`` also at 4 to 6.
Every system test runs at seeds 1 and 2 on every system build,
``clean_route_scan`` and ``reset_in_operation`` also at 3 and 4.

``make elab`` builds glint_lockstep at every DELAY_CYCLES from 0 to 8 with
the checks of the solver's (no latch, no loop, no undriven or multiply driven
net) and checks that DELAY_CYCLES = 9 is refused with the message of Ports
and parameters. ``make lint`` lints the block and both benches at every
build of the lists.

Unit bench tests
----------------

``tb_glint_lockstep``, all builds.

======================  ==========================================================
test                    what it shows
======================  ==========================================================
reset_values            every output at its reset value in reset and in cycle 0;
                        the feed-throughs follow their inputs also in reset
shadow_reset            ``shadow_rst_no`` rises at the start of cycle D and falls
                        with ``rst_ni`` without a clock; reset pulses of 1 to
                        D + 2 cycles
pass_through            ``primary_*`` feed-throughs in the same cycle;
                        ``in_credit_o`` equals ``primary_in_credit_i`` while
                        healthy
input_delay             the shadow stream is the system's of D cycles before;
                        reset values in cycles 0 to D - 1; flits presented in
                        reset reach neither side
release_latency         random primary flits, back to back and apart: each leaves
                        D + 1 clocks later with its data, one per clock;
                        ``out_data_o`` holds between flits
mismatch_each_bit       each of the 35 bundle bits on each side flipped in a
                        random cycle: trip cycle, cause and ``fail_safe_o`` cycle
                        of the latency table; the flit compared in the trip cycle
                        and every later one not released
code_byte_masked        code-byte differences while ``psen_n`` is high on one or
                        both sides do not trip; a ``psen_n`` difference trips as
                        MM_CB
fail_safe_sources       ``primary_fail_safe_i`` trips in the cycle it is high
                        (PRI_FS), also at D = 0 together with the fail-safe
                        group; ``shadow_fail_safe_i`` alone trips as MM_FS; both
                        together as PRI_FS
cause_priority          every combination of the six kinds of source (PRI_FS and
                        the four groups, and a self-test failure) in one trip
                        cycle records the lowest value
first_trip_wins         sources after the trip cycle change nothing visible;
                        ``fail_safe_o`` and ``cause_o`` hold until reset;
                        ``out_valid_o`` and ``in_credit_o`` low, ``out_data_o``
                        held
selftest_reset          the power-on steps in cycles 0 to 7 (``state_q``,
                        ``inject_a``, ``inject_b``), done and pass in cycle 8, no
                        trip; flits released during the steps with latency D + 1
selftest_request        a request taken only when idle, healthy and not tripping;
                        ignored while running and in fail-safe; a held request
                        runs self-tests back to back; a request in a trip cycle
                        is not taken
selftest_stuck_lane     each of the eight flag nets forced to 0, from reset and
                        before a request: the self-test trips in that lane's step
                        with its ST cause, ``fail_safe_o`` the next cycle, done
                        high and pass low
selftest_real_mismatch  in every step, a difference in the group under test (on
                        the injected bit and on another bit, both sides) and in
                        another group: the mismatch's cause and cycle, as without
                        the self-test
selftest_abort          a trip of each kind during a step: idle from the next
                        cycle, done high, pass low, no further injection
reset_in_operation      ``rst_ni`` at random cycles: mid-flit, with flits in the
                        delay line, mid-self-test and in fail-safe; the model
                        restarts, the power-on self-test runs again
random                  random bundles, differences, requests and resets in
                        phases, against the model every cycle
======================  ==========================================================

System bench tests
------------------

``tb_glint_lockstep_system``, all builds. A "route scan" is the solver's
route-locking scan of its test plan (pop track and point bytes, ANL, ORL, XRL,
push aspects, SJMP back).

======================  ==========================================================
test                    what it shows
======================  ==========================================================
clean_route_scan        300 route scans with random input bytes, sender gaps and
                        credit holds on the seed: never trips; every released
                        flit equals the model's, in order, none missing at the
                        end, each D + 1 clocks after the primary's; the
                        power-on self-test passed in cycle 8; prints the
                        latency seen
release_burst           OUT_CREDITS back-to-back MOV R7,A with every credit in
                        hand: released in consecutive cycles, D + 1 after the
                        primary's
corrupt_each_bit        for each side and each of the 35 bits, one segment after
                        a reset: a route scan runs, then the bit is flipped for
                        one cycle (a code-byte bit in a cycle in which that side
                        fetches; a data bit while that side's flit is valid; the
                        fail-safe bit from 0 to 1): trip cycle, cause and
                        ``fail_safe_o`` cycle of the latency table; no released
                        flit carries a corrupted value and none leaves after the
                        trip cycle
primary_only_trip       an illegal opcode (A5h) in the primary's store copy, at
                        an address the scan reaches after a non-R7 instruction:
                        cause and ``fail_safe_o`` cycle of the worked example;
                        no flit after
shadow_only_trip        the same in the shadow's copy: MM_CB, ``fail_safe_o`` in
                        f + D + 1
common_input_fault      the sender sends a flit without a credit, and in another
                        segment the receiver returns an excess credit: both
                        solvers trip, the cause is PRI_FS, ``fail_safe_o`` the
                        cycle after the primary's
selftest_on_request     requests at random cycles during busy scans, some while a
                        self-test runs: each taken one passes, ignored ones are
                        ignored, and no flit is lost, reordered or delayed
selftest_stuck_lane     each of the eight flags forced to 0: the power-on
                        self-test trips in that lane's step with its ST cause;
                        again with the force applied mid-scan and a request
selftest_real_mismatch  a corruption in the step of the group under test, on the
                        injected bit and on another bit, on either side: the
                        group's MM cause in the cycle of the latency table
reset_in_operation      ``rst_ni`` at random cycles, mid-scan, mid-self-test,
                        with flits in the delay line and in fail-safe after a
                        corruption: the pair, the BFMs and the model restart,
                        the power-on self-test passes, the released stream
                        matches the model after every reset
======================  ==========================================================

Cover points
------------

Each name is the label of a ``cover property`` in the unit bench; the system
bench declares the same label for those it reaches. "Trip" is a trip cycle.

==========================================  ==========================================
cover point                                 event
==========================================  ==========================================
cp_lockstep_release_back_to_back            ``out_valid_o`` high in two consecutive
                                            cycles
cp_lockstep_release_in_selftest             a flit released in a cycle in which a
                                            self-test step runs
cp_lockstep_flit_in_shadow_reset            ``in_valid_i`` high while ``rst_ni`` is
                                            high and ``shadow_rst_no`` low
cp_lockstep_trip_primary_fail_safe          trip with cause PRI_FS
cp_lockstep_trip_mismatch_fail_safe         trip with cause MM_FS
cp_lockstep_trip_mismatch_code_bus          trip with cause MM_CB
cp_lockstep_trip_mismatch_in_credit         trip with cause MM_IC
cp_lockstep_trip_mismatch_out_channel       trip with cause MM_OC
cp_lockstep_trip_selftest_fail_safe_a       trip with cause ST_FS_A
cp_lockstep_trip_selftest_fail_safe_b       trip with cause ST_FS_B
cp_lockstep_trip_selftest_code_bus_a        trip with cause ST_CB_A
cp_lockstep_trip_selftest_code_bus_b        trip with cause ST_CB_B
cp_lockstep_trip_selftest_in_credit_a       trip with cause ST_IC_A
cp_lockstep_trip_selftest_in_credit_b       trip with cause ST_IC_B
cp_lockstep_trip_selftest_out_channel_a     trip with cause ST_OC_A
cp_lockstep_trip_selftest_out_channel_b     trip with cause ST_OC_B
cp_lockstep_trip_blocks_flit                trip while ``primary_delayed`` carries a
                                            valid flit
cp_lockstep_trip_with_in_credit             trip while ``in_credit_o`` is high
cp_lockstep_trip_sources_same_cycle         two or more sources in the trip cycle
cp_lockstep_trip_in_selftest                trip of a cause other than a self-test
                                            one during a self-test step
cp_lockstep_code_byte_masked                code bytes differ while a ``psen_n`` is
                                            high, and nothing trips
cp_lockstep_mismatch_on_injected_bit        real difference on the injected bit of
                                            the lane under test, in its step
cp_lockstep_selftest_pass_at_reset          ``selftest_pass_o`` rises in cycle 8
cp_lockstep_selftest_pass_on_request        ``selftest_pass_o`` rises after a taken
                                            request
cp_lockstep_selftest_request_ignored        ``selftest_req_i`` high during a step
cp_lockstep_selftest_back_to_back           a request taken in the first idle cycle
                                            after a self-test
cp_lockstep_selftest_request_in_fail_safe   ``selftest_req_i`` high while
                                            ``fail_safe_o`` is high
cp_lockstep_reset_in_selftest               ``rst_ni`` falls during a step
cp_lockstep_reset_in_fail_safe              ``rst_ni`` falls while ``fail_safe_o``
                                            is high
cp_lockstep_reset_flit_in_delay             ``rst_ni`` falls while a primary flit is
                                            in the delay line, sent and not yet
                                            released
==========================================  ==========================================
