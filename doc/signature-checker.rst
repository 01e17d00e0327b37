===================================================================
glint_signature_checker: boot-time program-store signature checker
===================================================================

.. contents::
   :local:
   :depth: 2

Overview
========

glint_signature_checker proves at boot that the program store holds the
program it should, before the solver runs a single instruction from it. It
sits between the solver's code bus and the program store and owns the
solver's reset:

- after ``rst_ni`` rises it holds the solver in reset and runs a known-answer
  test of its CRC-32 engine on the check string "123456789";
- it reads the store itself, one byte per clock, bytes 0 to STORE_BYTES - 1,
  and folds each byte into the CRC-32;
- it compares the result with ``expected_signature_i``, a strap or fuse
  value;
- on a match it hands the code bus to the solver and releases the solver's
  reset; on a mismatch, or a failed known-answer test, it raises a sticky
  ``fail_safe_o`` with its cause and keeps the solver in reset until
  ``rst_ni``.

The signature is the CRC-32 of Ethernet and zlib, so an integrator computes
the expected value with any CRC-32 tool. The block stands alone: it needs
neither the solver's units nor ``glint_pkg``, only ``glint_signature_pkg``
and the assertion macros of ``glint_assert.svh``. One clock domain,
``clk_i``, 50 MHz on sky130hd.

The solver's own behaviour is that of the solver's specification
(*glint-solver: interlock logic solver*), which this document cites by
section.

Block diagram
-------------

The checker in its system:

::

                         expected_signature_i (strap or fuse)
                                       |
                                       v
   rst_ni -------->+---------------------------------------------+--> done_o, pass_o,
                   |           glint_signature_checker           |--> fail_safe_o, cause_o,
                   |                                             |--> signature_o
                   +---------------------------------------------+
                     |(a)     |(b)      ^(c)              |(d)   ^(e)
                     v        v         |                 v      |
                   +----------------------+          +------------------+
                   | glint_solver         |          | program store    |
                   |                      |          | asynchronous,    |
                   |                      |          | 256 bytes        |
                   +----------------------+          +------------------+

=====  ==========================================  ==========================================
mark   checker ports                               the partner's
=====  ==========================================  ==========================================
\(a)   ``solver_rst_no``                           the solver's ``rst_ni``
\(b)   ``solver_code_o``                           the solver's ``code_i``
\(c)   ``solver_address_i``, ``solver_psen_n_i``   the solver's ``address_o``, ``psen_n_o``
\(d)   ``store_address_o``, ``store_psen_n_o``     the store's address and read strobe
\(e)   ``store_code_i``                            the store's code byte
=====  ==========================================  ==========================================

Inside the checker:

::

                              +------------------------+
                              | u_kat_source           |
                              |  index flop (0..8),    |
                              |  "123456789"           |
                              +------------------------+
                                 (1) |         ^ (2)
                                     v         |
  store_code_i ----+------------>[ byte mux ]  |             +------------------------+
                   |                 | (3)     |             | u_status               |--> done_o
                   |                 v         |       (6)   |  done, pass, fail-safe,|--> pass_o
                   |   +------------------------+  +-------->|  cause, signature      |--> fail_safe_o
                   |   | u_crc32                |  |         |  flops                 |--> cause_o
                   |   |  CRC register crc_q,   |--+-------->|                        |--> signature_o
                   |   |  8 bit steps unrolled  |  | (4)     +------------------------+
                   |   +------------------------+  |               ^ (7)
                   |                 ^ (5)         v               |
                   |   +--------------------------------------------------+
  expected_ -------|-->| u_sequencer                                      |--> solver_rst_no
  signature_i      |   |  state, read address flop, psen_n flop, release  |
                   |   |  flop, known-answer and signature compares       |
                   |   +--------------------------------------------------+
                   |           (8) |  check bus          (7) | verdict PASS
                   |               v                         v
  solver_address_i-|-------->+--------------------------------------+
  solver_psen_n_i -|-------->| u_bus_mux                            |--> store_address_o
                   |         |  select flop, 2:1 mux per bit        |--> store_psen_n_o
                   |         +--------------------------------------+
                   +-------------------------------------------------------> solver_code_o

============================  ====================================================
unit                          owns
============================  ====================================================
glint_signature_crc32         the CRC register ``crc_q`` and the byte step: eight
                              bit steps of the reflected polynomial, unrolled in
                              one cycle
glint_signature_kat_source    the known-answer index flop and the check string
                              "123456789" (named constants of the package)
glint_signature_sequencer     the sequence state, the store read address and
                              ``psen_n`` flops, the release flop that drives
                              ``solver_rst_no``, the known-answer and signature
                              compares, the verdict
glint_signature_bus_mux       the select flop and the 2:1 mux of address and
                              ``psen_n`` toward the store
glint_signature_status        ``done_o``, ``pass_o``, ``fail_safe_o``,
                              ``cause_o`` and ``signature_o`` flops
glint_signature_checker       instances, the engine's byte mux, the code-byte
                              feed-through, the parameter check, the top-level
                              assertions
============================  ====================================================

======  ===================================================  ==============  ==================
net     signals                                              from            to
======  ===================================================  ==============  ==================
\(1)    ``kat_byte``, ``kat_last``                           kat_source      byte mux,
                                                                             sequencer
\(2)    ``kat_advance``                                      sequencer       kat_source
\(3)    ``engine_byte``                                      byte mux        crc32
\(4)    ``crc_value`` (the register ``crc_q``)               crc32           sequencer, status
\(5)    ``engine_init``, ``engine_step``, ``kat_select``     sequencer       crc32, byte mux
\(6)    ``crc_value``                                        crc32           status
\(7)    ``verdict``                                          sequencer       status, bus_mux
\(8)    ``check_bus`` (address and ``psen_n`` flops)         sequencer       bus_mux
======  ===================================================  ==============  ==================

The package ``glint_signature_pkg`` holds the parameter limits, the widths
and types (``code_byte_t``, ``crc_t``, ``code_address_t``), the code-bus
struct ``code_request_t``, the enums ``seq_state_e``, ``verdict_e`` and
``signature_cause_e``, the CRC-32 constants and the check string with its
expected result. It holds no CRC function: the one implementation of the
step is the engine's, and the benches have their own. There is no RAM and no
state without reset.

Ports and parameters
====================

Timing is as in the solver's specification, section "Ports and parameters":
an input's figure is its latest arrival after the rising edge of ``clk_i``,
and its earliest is 0 for every input; an output marked "flop" changes just
after a rising edge and is valid 3 ns (15 %) after it. Every output comes
from a flop except the two code-bus paths the checker sits in: the store's
address and ``psen_n`` (a 2:1 mux whose select is a flop) and the code byte to
the solver (a wire); see Code bus and Timing. No other path runs
combinationally from an input port to an output port.

====================  ===  =====  ========  =================  ======================================
port                  dir  width  reset     timing             meaning
====================  ===  =====  ========  =================  ======================================
clk_i                 in   1                20 ns period       the only clock
rst_ni                in   1                release at 4 ns    asynchronous reset, active low; each
                                                               release starts the whole check
expected_signature_i  in   32               valid at 4 ns;     CRC-32 the store must have (strap or
                                            stable while       fuse value); read only in the compare
                                            ``rst_ni`` high    cycle
solver_address_i      in   15               valid at 3 ns      the solver's ``address_o`` (a flop)
solver_psen_n_i       in   1                valid at 3 ns      the solver's ``psen_n_o`` (a flop)
solver_code_o         out  8      (wire)    wire from          the solver's ``code_i``: the store's
                                            ``store_code_i``   byte, always; out by 12 ns
solver_rst_no         out  1      0         flop, 3 ns         the solver's ``rst_ni``: low until a
                                                               pass, then high until ``rst_ni`` falls
store_address_o       out  15     0000h     mux, select flop;  the store's address: the checker's
                                            out by 5 ns        read address flop until a pass, the
                                                               solver's ``address_o`` after it
store_psen_n_o        out  1      1         mux, select flop;  the store's read strobe, low to read:
                                            out by 5 ns        the checker's flop until a pass, the
                                                               solver's ``psen_n_o`` after it
store_code_i          in   8                valid at 11 ns     the byte at ``store_address_o`` from
                                                               the asynchronous store
done_o                out  1      0         flop, 3 ns         the check has ended (pass or fail);
                                                               until reset
pass_o                out  1      0         flop, 3 ns         the check passed; until reset
fail_safe_o           out  1      0         flop, 3 ns         sticky: the check failed; until reset
cause_o               out  2      00        flop, 3 ns         ``signature_cause_e``: why it failed
                                                               (see Causes); sticky
signature_o           out  32     00000000  flop, 3 ns         the value the verdict was taken on:
                                                               the store's CRC-32, or the engine's
                                                               known-answer result after that failed
====================  ===  =====  ========  =================  ======================================

``store_address_o`` and ``solver_address_i`` have the solver's width: a
15-bit code address whose upper seven bits are zero (the solver's
specification, section "Ports and parameters"). The checker's own read
address is 8 bits, zero-extended.

===========  =======  ===========  ========================================================
parameter    default  legal range  why this range
===========  =======  ===========  ========================================================
STORE_BYTES  256      1 .. 256     bytes 0 to STORE_BYTES - 1 are signed; the solver's PC
                                   is 8 bits, so its store has at most 256 bytes; a
                                   program of fewer bytes is signed without the unused top
===========  =======  ===========  ========================================================

The limits are named constants of ``glint_signature_pkg``.
glint_signature_checker checks the range at elaboration with
``GLINT_STATIC_RANGE``, and so does the sequencer, the only unit that takes
the parameter. An out-of-range value stops the simulator, the linters and
Yosys, for example::

  STORE_BYTES = 257 is outside its legal range 1..256

``make elab`` builds the default, STORE_BYTES = 1 and STORE_BYTES = 77, and
checks that 0 and 257 are refused with this message.

Signature
=========

CRC-32 as Ethernet and zlib compute it (the CRC catalogue's CRC-32/ISO-HDLC):

=====================  ===========================================
width                  32
polynomial             04C11DB7h, reflected: EDB88320h
input and output       reflected (bit 0 of each byte first)
initial value          FFFFFFFFh
final XOR              FFFFFFFFh
check ("123456789")    CBF43926h
=====================  ===========================================

over the store bytes 0 to STORE_BYTES - 1 in address order. Bytes at and
above STORE_BYTES are never read and do not count. So the expected value of
an integrator's program image of STORE_BYTES bytes is what zlib's
``crc32()`` or Python's ``zlib.crc32`` returns for that image.

CRC register
------------

The engine's register ``crc_q`` holds the running value in the form zlib
returns it, final XOR applied: after bytes b0 .. bk it holds CRC-32(b0 ..
bk), and after an init it holds CRC-32 of nothing, 00000000h. So the final
XOR costs nothing, ``signature_o`` and the compares read the register as it
is, and the reset value is 0. The CRC state of the textbook algorithm, s, is
the register inverted, and one byte step is::

  s  = ~crc_q ^ {24'b0, byte}
  repeat 8 times:  s = (s >> 1) ^ (s[0] ? EDB88320h : 0)
  crc_q <= ~s                       (at the end of the cycle)

The eight bit steps are unrolled into one cycle: each register bit's next
value is an XOR of register and byte bits, a few XOR levels deep. One byte
per clock.

Sequence
========

Cycle numbering as in the solver's specification, section "Pipeline": cycle
0 is the first cycle that ends with a rising edge of ``clk_i`` at which
``rst_ni`` is high; in cycle 0 every flop still holds its reset value. Each
column is one cycle; a value changes at the edge between two columns. N is
STORE_BYTES, S(a) the store's byte at address a, K(j) and C(j) the CRC-32 of
the first j bytes of the check string and of the store.

==============  =========================  ======================================
cycles          state                      what happens
==============  =========================  ======================================
0 .. 8          ``SEQ_KAT``                the engine folds the check string
                                           "123456789", one byte per clock,
                                           from the known-answer source; the
                                           store is not read
9               ``SEQ_KAT_CHECK``          the register must be CBF43926h;
                                           if so the engine is initialized for
                                           the store, else the check fails
                                           (cause KAT)
10 .. 9 + N     ``SEQ_READ``               store read: address a = c - 10 from
                                           the address flop, ``psen_n`` low
                                           from its flop; S(a) enters the CRC
                                           register at the end of the cycle
10 + N          ``SEQ_COMPARE``            ``psen_n`` high; the register,
                                           C(N), must equal
                                           ``expected_signature_i``
11 + N on       ``SEQ_PASS``               on a match: the solver's reset is
                                           released and the store's bus is
                                           the solver's, until ``rst_ni``
                                           falls
11 + N on       ``SEQ_FAIL``               on a mismatch: ``fail_safe_o``; the
(10 after a                                solver stays in reset, the store
KAT failure)                               sees ``psen_n`` high, until
                                           ``rst_ni`` falls
==============  =========================  ======================================

Next state, at the end of every cycle:

=================  ===========================================  =================  ================
state              condition                                    next state         verdict
=================  ===========================================  =================  ================
``SEQ_KAT``        known-answer index below 8                   ``SEQ_KAT``        none
``SEQ_KAT``        known-answer index 8 (the last byte)         ``SEQ_KAT_CHECK``  none
``SEQ_KAT_CHECK``  ``crc_q`` = CBF43926h                        ``SEQ_READ``       none
``SEQ_KAT_CHECK``  ``crc_q`` /= CBF43926h                       ``SEQ_FAIL``       ``VERDICT_KAT``
``SEQ_READ``       read address below N - 1                     ``SEQ_READ``       none
``SEQ_READ``       read address N - 1 (the last byte)           ``SEQ_COMPARE``    none
``SEQ_COMPARE``    ``crc_q`` = ``expected_signature_i``         ``SEQ_PASS``       ``VERDICT_PASS``
``SEQ_COMPARE``    ``crc_q`` /= ``expected_signature_i``        ``SEQ_FAIL``       ``VERDICT_MISMATCH``
``SEQ_PASS``       always                                       ``SEQ_PASS``       none
``SEQ_FAIL``       always                                       ``SEQ_FAIL``       none
=================  ===========================================  =================  ================

The verdict is combinational in its cycle and acts at the end of it: from
the next cycle the status flops show it and, on a pass, the release flop and
the select flop are high. ``SEQ_PASS`` and ``SEQ_FAIL`` leave only by reset.
The state flops keep the package's encoding through synthesis; the two
encodings that are no state (6 and 7) are unreachable from reset, and should
an upset put the flops there, the next state is ``SEQ_FAIL`` with
``VERDICT_MISMATCH``.

Whole boot sequence, pass
-------------------------

From ``rst_ni`` rising to the solver's first fetch, at any N. The solver's
``address_o`` and ``psen_n_o`` hold their reset values (0000h, high) while
its reset is low; its own cycle 0 is the checker's cycle 11 + N. Hex values
without h; ``x`` is a value that is not used.

::

    cycle             rst     0      1      ..     8      9      10     11     ..    9+N    10+N   11+N   12+N   13+N
    rst_ni          _______/------------------------------------------------------------------------------------------
    state           | KAT  | KAT  | KAT  |  ..  | KAT  | KCK  |  RD  |  RD  |  ..  |  RD  | CMP  | PASS | PASS | PASS |
    kat index       |  0   |  0   |  1   |  ..  |  8   |  8   |  8   |  8   |  ..  |  8   |  8   |  8   |  8   |  8   |
    engine byte     |  x   | '1'  | '2'  |  ..  | '9'  |  x   | S(0) | S(1) |  ..  |S(N-1)|  x   |  x   |  x   |  x   |
    crc_q           |  0   |  0   |  K1  |  ..  |  K8  |  K9  |  0   | C(1) |  ..  |C(N-1)| C(N) | C(N) | C(N) | C(N) |
    store_psen_n_o  ------------------------------------------\___________________________/-------------\_____________
    store_address_o |  0   |  0   |  0   |  ..  |  0   |  0   |  0   |  1   |  ..  | N-1  | N-1  |  0   |  0   |  1   |
    store_code_i    |  x   |  x   |  x   |  ..  |  x   |  x   | S(0) | S(1) |  ..  |S(N-1)|  x   |  x   | S(0) | S(1) |
    verdict         |      |      |      |      |      |      |      |      |      |      | PASS |      |      |      |
    bus select      _____________________________________________________________________________/--------------------
    solver_rst_no   _____________________________________________________________________________/--------------------
    done_o, pass_o  _____________________________________________________________________________/--------------------
    signature_o     |  0   |  0   |  0   |  ..  |  0   |  0   |  0   |  0   |  ..  |  0   |  0   | C(N) | C(N) | C(N) |
    solver cycle    |      |      |      |      |      |      |      |      |      |      |      |  0   |  1   |  2   |

KCK is ``SEQ_KAT_CHECK``, RD ``SEQ_READ``, CMP ``SEQ_COMPARE``. In cycle 9
the register holds K9 = CBF43926h and the engine is initialized, so in cycle
10 it is 0 again. From cycle 11 + N the store's bus is the solver's: its
``psen_n_o`` is high in its cycle 0 and low from its cycle 1, when it fetches
address 0 (the solver's specification, section "Reset release and first
fetch").

At the default N = 256: ``SEQ_READ`` in cycles 10 .. 265 (addresses 00h ..
FFh), ``SEQ_COMPARE`` in 266, and ``solver_rst_no``, ``done_o`` and
``pass_o`` high from cycle 267:

::

    cycle             rst     0      1      ..     8      9      10     11     ..    265    266    267    268    269
    rst_ni          _______/------------------------------------------------------------------------------------------
    state           | KAT  | KAT  | KAT  |  ..  | KAT  | KCK  |  RD  |  RD  |  ..  |  RD  | CMP  | PASS | PASS | PASS |
    crc_q           |  0   |  0   |  K1  |  ..  |  K8  |  K9  |  0   | C(1) |  ..  |C(255)|C(256)|C(256)|C(256)|C(256)|
    store_psen_n_o  ------------------------------------------\___________________________/-------------\_____________
    store_address_o |  0   |  0   |  0   |  ..  |  0   |  0   |  00  |  01  |  ..  |  FF  |  FF  |  00  |  00  |  01  |
    store_code_i    |  x   |  x   |  x   |  ..  |  x   |  x   |S(00) |S(01) |  ..  |S(FF) |  x   |  x   |S(00) |S(01) |
    verdict         |      |      |      |      |      |      |      |      |      |      | PASS |      |      |      |
    solver_rst_no   _____________________________________________________________________________/--------------------
    done_o, pass_o  _____________________________________________________________________________/--------------------
    solver cycle    |      |      |      |      |      |      |      |      |      |      |      |  0   |  1   |  2   |

At N = 1: ``SEQ_READ`` in cycle 10 only, ``SEQ_COMPARE`` in 11, release in
12.

The register during the known-answer test (hex, each the CRC-32 of the
bytes folded so far):

=====  ======  =========  ======================================
cycle  byte    ``crc_q``  after the edge at the end of the cycle
=====  ======  =========  ======================================
0      '1' 31  00000000   83DCEFB7 (K1)
1      '2' 32  83DCEFB7   4F5344CD (K2)
2      '3' 33  4F5344CD   884863D2 (K3)
3      '4' 34  884863D2   9BE3E0A3 (K4)
4      '5' 35  9BE3E0A3   CBF53A1C (K5)
5      '6' 36  CBF53A1C   0972D361 (K6)
6      '7' 37  0972D361   5003699F (K7)
7      '8' 38  5003699F   9AE0DAAF (K8)
8      '9' 39  9AE0DAAF   CBF43926 (K9)
=====  ======  =========  ======================================

Release cycle
-------------

``rst_ni`` is released by the integrator's synchronizer just after a rising
edge of ``clk_i``; the next rising edge ends cycle 0. The release flop rises
at the edge that ends cycle 10 + N, the (11 + N)-th rising edge after
``rst_ni`` rises, so:

=====================================  ==================  =============================
figure                                 any STORE_BYTES N   default N = 256
=====================================  ==================  =============================
``solver_rst_no`` high from cycle      11 + N              267
clocks from ``rst_ni`` rising to       11 + N              267 (target: at most
``solver_rst_no`` rising                                   256 + 16 = 272)
``done_o`` with ``pass_o`` from cycle  11 + N              267
solver's first fetch (its cycle 1)     12 + N              268
=====================================  ==================  =============================

The figure is exact: nothing in the sequence waits on an input. 11 clocks
are the overhead: 9 known-answer bytes, the known-answer check, the compare.

Known-answer test
=================

Before reading the store the engine folds the nine ASCII bytes "123456789"
(31h .. 39h) of the CRC catalogue's check string, which the known-answer
source presents one per clock from its index flop (0 to 8, held at 8). In
cycle 9 the register must be CBF43926h. If it is not, the engine is broken:
the verdict is ``VERDICT_KAT``, the store is never read (``store_psen_n_o``
stays high from reset to reset), the engine is not initialized again, and
from cycle 10:

::

    cycle              7      8      9      10     11     12
    state           | KAT  | KAT  | KCK  | FAIL | FAIL | FAIL |
    crc_q           | K7'  | K8'  | K9'  | K9'  | K9'  | K9'  |
    verdict         |      |      | KAT  |      |      |      |
    store_psen_n_o  ------------------------------------------
    done_o          _____________________/--------------------
    fail_safe_o     _____________________/--------------------
    cause_o         |  00  |  00  |  00  |  01  |  01  |  01  |
    signature_o     |  0   |  0   |  0   | K9'  | K9'  | K9'  |
    solver_rst_no   __________________________________________

The test exercises the step logic and every register bit with the values of
the table above. Its one blind spot is a fact of the check string: bit 29
is 0 in every one of the ten register values (00000000h and K1 .. K9), so a
register bit 29 stuck at 0 passes the known-answer test. Each of the other
63 single stuck-at faults of the register (every bit at 1, every bit but 29
at 0) fails it. A bit 29 stuck at 0 still corrupts the store's CRC-32 unless
the store's own running values all have bit 29 at 0, so such an engine
fails the check with the cause MISMATCH instead (see Limitations).

Store read
==========

In ``SEQ_READ`` the sequencer's address flop presents a = 0, 1, ... N - 1
on ``store_address_o`` (zero-extended to 15 bits) and its ``psen_n`` flop is
low; the select flop is low, so both reach the store through the mux. The
store is asynchronous: S(a) is on ``store_code_i`` within the cycle, and the
edge at the end of the cycle folds it into ``crc_q``. There is no capture
flop between the store and the engine: the byte goes through the byte mux
and the eight bit steps straight into the register (see Timing).

The address counts up by one each read cycle and holds at N - 1 after the
last read. ``store_psen_n_o`` is low in exactly the N read cycles, from
cycle 10 to 9 + N, and in no other cycle before a pass. Bytes at addresses N
and above are never read, whatever they hold.

Compare, pass and fail
======================

In ``SEQ_COMPARE`` (cycle 10 + N) the register holds C(N), the CRC-32 of the
store, and ``psen_n`` is high. All 32 bits are compared with
``expected_signature_i`` (read in this cycle only):

- **pass** (equal): ``VERDICT_PASS``. At the end of the cycle the release
  flop, the select flop, ``done_o`` and ``pass_o`` go high and
  ``signature_o`` loads C(N). From cycle 11 + N the solver is out of reset
  and owns the store's bus; the select flop is static from then on, until
  ``rst_ni`` falls.
- **fail** (different): ``VERDICT_MISMATCH``. At the end of the cycle
  ``done_o`` and ``fail_safe_o`` go high, ``cause_o`` loads MISMATCH and
  ``signature_o`` loads C(N). The solver stays in reset, the store sees the
  checker's address (N - 1) and ``psen_n`` high, until ``rst_ni``.

::

    cycle             9+N    10+N   11+N   12+N
    state           |  RD  | CMP  | FAIL | FAIL |
    crc_q           |C(N-1)| C(N) | C(N) | C(N) |
    verdict         |      | MIS  |      |      |
    store_psen_n_o  _______/--------------------
    done_o          ______________/-------------
    fail_safe_o     ______________/-------------
    cause_o         |  00  |  00  |  10  |  10  |
    signature_o     |  0   |  0   | C(N) | C(N) |
    solver_rst_no   ____________________________

Causes
------

=======  ======================  ==========================================  ===============
cause_o  name                    meaning                                     fail_safe_o
=======  ======================  ==========================================  ===============
00       ``SIG_CAUSE_NONE``      no failure: checking, or passed             0
01       ``SIG_CAUSE_KAT``       the known-answer test gave a value other    1, from cycle
                                 than CBF43926h; the store was not read      10
10       ``SIG_CAUSE_MISMATCH``  the store's CRC-32 differs from             1, from cycle
                                 ``expected_signature_i``                    11 + N
11       (unused)                never driven (an assertion)
=======  ======================  ==========================================  ===============

A check has one verdict, so there is no priority: ``fail_safe_o`` and
``cause_o`` are set once and hold until reset.

Status outputs
--------------

=================================  ======  ======  ===========  =========  ==================
situation                          done_o  pass_o  fail_safe_o  cause_o    signature_o
=================================  ======  ======  ===========  =========  ==================
in reset, and checking             0       0       0            NONE       00000000h
after a pass                       1       1       0            NONE       C(N)
after a known-answer failure       1       0       1            KAT        the engine's K9
after a mismatch                   1       0       1            MISMATCH   C(N)
=================================  ======  ======  ===========  =========  ==================

``done_o`` = ``pass_o`` or ``fail_safe_o`` in every cycle, and ``pass_o``
and ``fail_safe_o`` are never both high.

Code bus
========

What the solver and the store see:

=======================  ===================  =========================  ===================================
phase                    solver's ``rst_ni``  solver's ``code_i``        store's address, ``psen_n``
                         (``solver_rst_no``)  (``solver_code_o``)
=======================  ===================  =========================  ===================================
``rst_ni`` low           low                  ``store_code_i``           0000h, high (reset values)
known-answer test        low                  ``store_code_i``           0000h, high
(cycles 0 .. 9)
store read               low                  ``store_code_i`` = S(a)    a = c - 10, low
(cycles 10 .. 9 + N)
compare (10 + N)         low                  ``store_code_i``           N - 1, high
after a pass             high                 ``store_code_i``: the      the solver's ``address_o``,
(11 + N on)                                   byte at the solver's       ``psen_n_o``
                                              address
after a known-answer     low                  ``store_code_i``           0000h, high
failure (10 on)
after a mismatch         low                  ``store_code_i``           N - 1, high
(11 + N on)
=======================  ===================  =========================  ===================================

So the solver never sees a released reset and the store never sees the
solver's address or ``psen_n`` before a pass, and after a fail never until
``rst_ni``. The code byte reaches the solver as a plain wire in every phase:
while its reset is low the solver's fetch register is held at its reset
value and the byte has no effect, and after a pass it is exactly the
solver's own code bus.

After a pass the checker adds one 2:1 mux to the address and ``psen_n``
path of the solver and nothing else: no flop, no wait state, so the solver
runs at full speed with its own cycle timing. The select is a flop set once
by the pass verdict and cleared only by ``rst_ni``; the release flop is set
by the same verdict at the same edge, so the solver leaves reset in the
cycle its bus reaches the store.

At the hand-over edge both ``psen_n`` inputs of the mux are high (the
checker's in the compare cycle, the solver's in reset and in its cycle 0), so
``store_psen_n_o`` stays high while the address changes from N - 1 to
0000h; see Limitations for the cell's own hazard.

Reset
=====

``rst_ni`` asserts asynchronously: every flop of the block takes its reset
value as soon as ``rst_ni`` falls, without a clock. So the solver's reset
asserts at once (``solver_rst_no`` low), the select flop returns the store's
bus to the checker with ``psen_n`` high, and the status outputs clear. Its
deassertion must be synchronous to ``clk_i``; the integrator's reset
synchronizer provides it, as for the solver. ``solver_rst_no`` rises from a
flop on ``clk_i``, so it is a synchronous release for the solver, which
needs no synchronizer of its own.

Every flop of the block is reset; there is no state without reset.

================================  ============================================
state                             value during and after reset
================================  ============================================
sequence state                    ``SEQ_KAT``
known-answer index                0
CRC register ``crc_q``            00000000h (CRC-32 of nothing; the textbook
                                  state FFFFFFFFh)
read address, ``psen_n`` flop     00h, 1
release flop (``solver_rst_no``)  0
select flop                       0 (the checker's bus)
``done_o``, ``pass_o``            0, 0
``fail_safe_o``, ``cause_o``      0, ``SIG_CAUSE_NONE``
``signature_o``                   00000000h
================================  ============================================

A reset in the middle of the check, in any state, discards it: after the
release the check restarts from the known-answer test in cycle 0 exactly as
in the first diagram, and the release cycle counts from the new release. A
reset after a pass puts the solver back in reset at once and checks the
store again before releasing it. A reset is the only way out of
``SEQ_FAIL``.

Reset in cycle r of the store read (10 <= r <= 9 + N), released again so
that the new cycle 0 follows; ``crc_q`` and the address restart from 0:

::

    cycle              r-1       r      reset      0        1        2
    rst_ni          --------------\____________/--------------------------
    state           |   RD   | RD>KAT |  KAT   |  KAT   |  KAT   |  KAT   |
    store_psen_n_o  ______________/---------------------------------------
    store_address_o |  a-1   |  a>0   |   0    |   0    |   0    |   0    |
    crc_q           | C(a-1) | C(a)>0 |   0    |   0    |   K1   |   K2   |
    solver_rst_no   ______________________________________________________

(``rst_ni`` falls inside cycle r: ``store_psen_n_o`` rises with it, without
waiting for the clock.)

Error cases
===========

==================================  =============================================================
case                                behaviour
==================================  =============================================================
engine broken (known answer wrong)  ``fail_safe_o``, cause KAT, from cycle 10; store never read;
                                    solver in reset until ``rst_ni``
store content differs from the      ``fail_safe_o``, cause MISMATCH, from cycle 11 + N; solver in
expected signature (corrupted       reset until ``rst_ni``. CRC-32 finds every error of one to
byte, wrong program, wrong strap)   three bits and every burst of up to 32 bits in a store of up
                                    to 256 bytes; other errors go unseen with probability 2^-32
store returns X or Z in a read      simulation: an assertion fails; hardware: whatever value the
cycle                               byte has counts, normally a mismatch
``expected_signature_i`` changes    only the compare cycle's value counts; an assertion flags a
while ``rst_ni`` is high            change from cycle 1 on
``rst_ni`` falls mid-check          the check restarts from the known-answer test (see Reset)
``rst_ni`` pulse that spans no      the flops reset asynchronously and the check restarts, but
rising edge of ``clk_i``            the clocked assertions (the RTL's and the benches') do not
                                    see the reset; a reset must be low at one rising edge at
                                    least, as the integrator's synchronizer gives it
bytes at and above STORE_BYTES      not read, no effect
hold anything
==================================  =============================================================

Unit interfaces
===============

All units have ``clk_i`` and ``rst_ni`` and import ``glint_signature_pkg``.
"comb" marks an output that is combinational in its unit; all others come
from flops. ``KAT_INDEX_W`` is 4 and ``READ_ADDR_W`` 8 (package constants).

glint_signature_pkg
-------------------

=======================  ================================================================
name                     value
=======================  ================================================================
``STORE_BYTES_MIN``,     1, 256
``STORE_BYTES_MAX``
``CODE_ADDR_W``,         15 (the solver's code address), 8 (the read address), 4 (the
``READ_ADDR_W``,         known-answer index)
``KAT_INDEX_W``
``CODE_BYTE_W``,         8, 32
``CRC_W``
``code_byte_t``,         ``logic [7:0]``, ``logic [31:0]``, ``logic [CODE_ADDR_W-1:0]``,
``crc_t``,               ``logic [READ_ADDR_W-1:0]``
``code_address_t``,
``read_address_t``
``code_request_t``       packed struct ``{code_address_t address; logic psen_n;}``,
                         address in the upper bits
``CRC_POLY``             EDB88320h (reflected)
``CRC_INIT``,            FFFFFFFFh, FFFFFFFFh: the textbook initial value and final XOR
``CRC_XOR_OUT``
``CRC_EMPTY``            ``CRC_INIT ^ CRC_XOR_OUT`` = 00000000h, the register's reset
                         and init value
``KAT_LENGTH``           9
``KAT_CHAR_1`` ..         31h .. 39h, the ASCII digits
``KAT_CHAR_9``
``KAT_STRING``           the check string "123456789" (``KAT_CHAR_1`` .. ``KAT_CHAR_9``),
                         byte j at index j
``KAT_RESULT``           CBF43926h
``seq_state_e``          ``logic [2:0]``: ``SEQ_KAT`` 0, ``SEQ_KAT_CHECK`` 1,
                         ``SEQ_READ`` 2, ``SEQ_COMPARE`` 3, ``SEQ_PASS`` 4,
                         ``SEQ_FAIL`` 5
``verdict_e``            ``logic [1:0]``: ``VERDICT_NONE`` 0, ``VERDICT_PASS`` 1,
                         ``VERDICT_KAT`` 2, ``VERDICT_MISMATCH`` 3
``signature_cause_e``    ``logic [1:0]``: ``SIG_CAUSE_NONE`` 0, ``SIG_CAUSE_KAT`` 1,
                         ``SIG_CAUSE_MISMATCH`` 2 (3 unused)
=======================  ================================================================

glint_signature_crc32
---------------------

No parameters. Owns ``crc_q``. At the end of a cycle: ``init_i`` loads
``CRC_EMPTY`` (00000000h); else ``step_i`` loads the byte step of ``crc_q``
and ``byte_i``; else ``crc_q`` holds. The sequencer never raises both.

==========  ===  ===============  ================================================
port        dir  type             meaning
==========  ===  ===============  ================================================
init_i      in   1                start a new CRC-32
step_i      in   1                fold ``byte_i`` in
byte_i      in   ``code_byte_t``  the byte of this cycle
crc_o       out  ``crc_t``        ``crc_q``: the CRC-32 of the bytes folded since
                                  the last init or reset, final XOR applied
==========  ===  ===============  ================================================

glint_signature_kat_source
--------------------------

No parameters. Owns the index flop (0 .. ``KAT_LENGTH`` - 1, reset 0). At
the end of a cycle with ``advance_i`` the index grows by one, and holds at
``KAT_LENGTH`` - 1.

============  ===  =====================  ============================================
port          dir  type                   meaning
============  ===  =====================  ============================================
advance_i     in   1                      step to the next byte
kat_byte_o    out  ``code_byte_t``        comb; ``KAT_STRING`` byte at the index
kat_last_o    out  1                      comb; the index is ``KAT_LENGTH`` - 1
kat_index_o   out  [KAT_INDEX_W-1:0]      the index flop
============  ===  =====================  ============================================

glint_signature_sequencer
-------------------------

Parameter STORE_BYTES. Owns the state, the read address and ``psen_n``
flops, the release flop and both compares (see Sequence for the next-state
table).

=====================  ===  ===================  =========================================================
port                   dir  type                 meaning
=====================  ===  ===================  =========================================================
kat_last_i             in   1                    the known-answer source is at its last byte
crc_i                  in   ``crc_t``            the engine's register
expected_signature_i   in   ``crc_t``            block input
state_o                out  ``seq_state_e``      the state flop
kat_advance_o          out  1                    comb; ``SEQ_KAT`` and not ``kat_last_i``
kat_select_o           out  1                    comb; ``SEQ_KAT``: the engine takes the known-answer
                                                 byte, else the store's
engine_step_o          out  1                    comb; ``SEQ_KAT`` or ``SEQ_READ``
engine_init_o          out  1                    comb; ``SEQ_KAT_CHECK`` with the known answer right
check_bus_o            out  ``code_request_t``   the read address flop, zero-extended, and the
                                                 ``psen_n`` flop (low exactly in ``SEQ_READ``)
release_o              out  1                    the release flop: the solver's ``rst_ni``
verdict_o              out  ``verdict_e``        comb; see Sequence
=====================  ===  ===================  =========================================================

glint_signature_bus_mux
-----------------------

No parameters. Owns the select flop: set at the end of a cycle with
``hand_over_i``, held until reset.

==============  ===  ===================  ==============================================
port            dir  type                 meaning
==============  ===  ===================  ==============================================
hand_over_i     in   1                    the verdict is ``VERDICT_PASS``
check_bus_i     in   ``code_request_t``   the checker's read request (flops)
solver_bus_i    in   ``code_request_t``   the solver's ``address_o``, ``psen_n_o``
store_bus_o     out  ``code_request_t``   comb; ``solver_bus_i`` while the select is
                                          high, else ``check_bus_i``
select_o        out  1                    the select flop
==============  ===  ===================  ==============================================

glint_signature_status
----------------------

No parameters. Owns the five status outputs; loads them at the end of a
cycle whose verdict is not ``VERDICT_NONE`` (see Status outputs), then holds
them until reset.

=============  ===  =======================  ========================================
port           dir  type                     meaning
=============  ===  =======================  ========================================
verdict_i      in   ``verdict_e``            from the sequencer
crc_i          in   ``crc_t``                the engine's register, loaded into
                                             ``signature_o`` with the verdict
done_o         out  1                        flop
pass_o         out  1                        flop
fail_safe_o    out  1                        flop, sticky
cause_o        out  ``signature_cause_e``    flop, sticky
signature_o    out  ``crc_t``                flop
=============  ===  =======================  ========================================

glint_signature_checker
-----------------------

Instances and wiring, the range check, the observation nets, the top-level
assertions, and two pieces of glue: the engine's byte mux
(``kat_select`` ? ``kat_byte`` : ``store_code_i``) and the code-byte
feed-through ``solver_code_o = store_code_i``. ``hand_over`` is ``verdict``
= ``VERDICT_PASS``.

Observation points
==================

glint_signature_checker names these internal nets, which the benches read by
hierarchical reference or ``bind``; they are not ports.

=================  ===================  ===================================================
net                type                 meaning
=================  ===================  ===================================================
``state``          ``seq_state_e``      the sequence state
``kat_index``      [KAT_INDEX_W-1:0]    the known-answer index flop
``kat_byte``       ``code_byte_t``      the check-string byte at the index
``kat_select``     1                    the engine takes the known-answer byte this cycle
``engine_byte``    ``code_byte_t``      the byte the engine takes this cycle
``engine_step``    1                    the engine folds ``engine_byte`` in this cycle
``engine_init``    1                    the engine starts a new CRC-32 this cycle
``crc_value``      ``crc_t``            the engine's register ``crc_q``
``verdict``        ``verdict_e``        the verdict of this cycle
``check_bus``      ``code_request_t``   the checker's read address and ``psen_n`` flops
``bus_select``     1                    the select flop (high: the store's bus is the
                                        solver's)
=================  ===================  ===================================================

Fault injection: the CRC register itself is ``u_crc32.crc_q`` (a ``crc_t``
variable written only by the engine's ``always_ff``). A bench may ``force``
one of its bits to a level to model a stuck register bit: the engine's next
state, ``crc_value``, both compares and ``signature_o`` then all read the
forced value, as they would read a stuck flop output. Force it in cycle 0,
after ``rst_ni`` rises and before the first edge, and release it before the
next reset: the register then starts from 00000000h with the forced bit, as
a stuck flop would, and the engine's reset-value assertion, which would flag
a bit forced to 1 while ``rst_ni`` is low, stays quiet. Verilator takes a
``force`` on a constant bit index only. Every bit at either level but bit 29
at 0 fails the known-answer test (see Known-answer test); bit 3 forced to 1,
for example, leaves 7118EE6Eh in the register and in ``signature_o``.

Assertions
==========

Each module carries its own checks with the ``GLINT_ASSERT`` and
``GLINT_ASSERT_RESET`` macros, among them:

==========================  ==================================================================
module                      properties
==========================  ==================================================================
glint_signature_crc32       ``init_i`` and ``step_i`` never together; after ``init_i`` the
                            register is ``CRC_EMPTY``; it changes only after ``init_i`` or
                            ``step_i``; ``byte_i`` known when stepping; reset value
glint_signature_kat_source  index at most ``KAT_LENGTH`` - 1; it changes only after
                            ``advance_i``, by one; ``kat_last_o`` exactly at the last
                            index; reset value
glint_signature_sequencer   a legal state; ``psen_n`` low exactly in ``SEQ_READ``; read
                            address below STORE_BYTES; a store read only after a right known
                            answer (``SEQ_READ`` follows only ``SEQ_KAT_CHECK`` or
                            ``SEQ_READ``); release high exactly in ``SEQ_PASS``, and only
                            after ``VERDICT_PASS``; ``SEQ_PASS`` and ``SEQ_FAIL`` absorbing;
                            a verdict only in ``SEQ_KAT_CHECK`` and ``SEQ_COMPARE``;
                            ``engine_init_o`` and ``engine_step_o`` never together;
                            ``expected_signature_i`` stable from cycle 1 on and known in
                            the compare; reset values
glint_signature_bus_mux     the select sticky, rising only after ``hand_over_i``; the store
                            sees ``check_bus_i`` while the select is low and
                            ``solver_bus_i`` while high; reset value
glint_signature_status      ``done_o`` = ``pass_o`` or ``fail_safe_o``; ``pass_o`` and
                            ``fail_safe_o`` never both; every output stable once
                            ``done_o`` is high; ``cause_o`` NONE exactly while
                            ``fail_safe_o`` is low, never 11; reset values
glint_signature_checker     ``solver_rst_no`` equals the select flop; ``solver_rst_no`` high
                            only with ``pass_o``, never with ``fail_safe_o``;
                            ``store_psen_n_o`` low before a pass only in a read cycle;
                            ``solver_rst_no`` rises exactly in cycle 11 + STORE_BYTES
                            (a cycle count since reset, simulation only); ``store_code_i``
                            known in a read cycle; outputs at their reset values in reset
==========================  ==================================================================

Timing
======

50 MHz (20 ns) on sky130hd at the slow (ss, 100 C, 1.60 V) and the fast (ff,
-40 C, 1.95 V) corners, every port constrained
(``constraints/glint_signature_checker.sdc``), with the solver's budgets.

The code-bus chain
------------------

The checker sits in the solver's code-fetch path. The solver's
specification (section "Timing") gives that path 60 % of the period, 12 ns,
from the rising edge to ``code_i`` at the solver: the address flop, valid at
15 %, and 45 % for the wires and the store's access time. With the checker
in the path the 12 ns are split so:

=====  ==================================================  ===========  ==========================
step   from, to                                            budget       in the SDC
=====  ==================================================  ===========  ==========================
1      the solver's address flop to ``solver_address_i``   3 ns (15 %)  input delay 3 ns on
       and ``solver_psen_n_i``: clock-to-output and                     ``solver_address_i``,
       output stage, the solver's output time                           ``solver_psen_n_i``
2      through the checker's mux to ``store_address_o``,   2 ns (10 %)  output delay 15 ns on
       ``store_psen_n_o``: input buffer, one 2:1 mux,                   ``store_address_o``,
       output buffer                                                    ``store_psen_n_o``: out
                                                                        by 5 ns (25 %)
3      the store: wire, access time (address or            6 ns (30 %)  (between the two)
       ``psen_n`` to code byte), wire back
4      ``store_code_i`` to ``solver_code_o``: the          1 ns (5 %)   input delay 11 ns (55 %)
       feed-through (input and output buffer, no gate)                  on ``store_code_i``,
                                                                        output delay 8 ns on
                                                                        ``solver_code_o``: out by
                                                                        12 ns (60 %)
5      the wire to the solver's ``code_i``                 in step 4    the solver's input delay
                                                                        12 ns
=====  ==================================================  ===========  ==========================

Steps 1, 2 and 4 are the solver's and the checker's own constraints and
step 3 is what they leave the store, so the shares add up to the 60 %: each
block laid out alone against its own constraints keeps the chain within the
cycle.

So the delay the checker adds to the solver's address-to-code path is one
2:1 mux on the way out (step 2, budget 2 ns: one cell and the port
buffers) and a feed-through on the way back (step 4, budget 1 ns: the port
buffers only); the solver's own 8 ns after ``code_i`` are untouched. What the SDC
assumes of the store: its address and ``psen_n`` are at its pins 5 ns after
the edge, and its code byte must be at ``store_code_i`` 11 ns after the
edge: an access time of at most 6 ns including both wires, where a store
wired straight to the solver would get 9 ns (45 %). Step 1 is the solver's
own output budget: its ``address_o`` and ``psen_n_o`` are flops, valid at
15 % (the solver's specification, section "Timing"). The wire from its pins
to the checker's lies in neither block's budget; the integrator keeps it
short and checks it at system level.

The checker's own read requests take the same path from its address and
``psen_n`` flops: clock-to-output and the mux within 5 ns, the store as in
step 3, and ``store_code_i`` at 11 ns into the engine.

Every input's earliest arrival is 0 and every output's is the edge itself,
as in the solver's specification: the solver's flops may change just after
the edge, and so may the store's byte, which follows its address at once
(the address flop's minimum clock-to-output plus the store's output hold,
taken as 0 since the store states no figure). The solver, the store and the
partners time their own hold with an earliest arrival of 0, so an output
must only not change before the edge; the code-bus mux and feed-through
need no minimum delay.

Other ports
-----------

======================================  ============================  ========  ========================================
ports                                   latest                        earliest  reason
======================================  ============================  ========  ========================================
``store_code_i`` into the engine        input delay 55 % (11 ns),     0         the byte mux, the eight unrolled bit
                                        9 ns to the CRC register                steps (a few XOR levels) and the
                                                                                register's setup
``expected_signature_i``                input delay 20 % (4 ns)       0         a static strap or fuse value; timed as
                                                                                a synchronous input so that no endpoint
                                                                                is unconstrained and a strap driven by
                                                                                a flop on ``clk_i`` works too
``rst_ni`` (release)                    input delay 20 % (4 ns)       0         launched by the integrator's
                                                                                synchronizer flop; recovery and removal
                                                                                are timed
``solver_rst_no``                       valid at 15 % (3 ns)          0         a flop; the solver's specification
                                                                                times its ``rst_ni`` release as an
                                                                                input at 4 ns, and the 5 % between is
                                                                                the wire's
``done_o``, ``pass_o``,                 valid at 15 % (3 ns)          0         flops; the partner's input assumes
``fail_safe_o``, ``cause_o``,                                                   20 %
``signature_o``
======================================  ============================  ========  ========================================

Drive and load as in the solver's specification: every input but ``clk_i``
driven by ``sky130_fd_sc_hd__buf_2``, every output loaded with 0.05 pF, and
the clock propagated from ``clk_i``. No false path and no multicycle path.

Longest internal paths: ``store_code_i`` through the byte mux and the step
into ``crc_q`` (9 ns); the register through a 32-bit compare with
``expected_signature_i`` or the constant CBF43926h into the state, release,
select and status flops (16 ns); the register through the step back into
itself (20 ns). A long path found by synthesis is fixed in the RTL, never by
relaxing the clock.

Targets
=======

Each measured in test, to the cycle. The README gives the measured figures.

==============================  ==========================  ==========================  ======================
figure                          target                      design point                measured by
==============================  ==========================  ==========================  ======================
``rst_ni`` rising to the        at most 256 + 16 = 272      11 + STORE_BYTES: 267       the unit and system
solver's reset released         clocks at STORE_BYTES 256   clocks                      benches (test plan)
known-answer failure to         (none given)                cycle 10                    unit bench
``fail_safe_o``
mismatch to ``fail_safe_o``     (none given)                cycle 11 + STORE_BYTES      unit bench
solver fetch before a pass      never                       never                       system bench
solver released after a fail    never, until ``rst_ni``     never                       unit and system
                                                                                        benches
delay added to the solver's     one 2:1 mux on the address  mux budget 2 ns, feed-      ``make pnr``
address-to-code path            and ``psen_n``; none on     through budget 1 ns
                                the code byte
clock                           50 MHz, slow and fast       met                         ``make pnr``
                                corners
==============================  ==========================  ==========================  ======================

Limitations
===========

- CRC-32 is a check against faults, not against tampering: anyone who can
  write the store and the strap can make them agree.
- The known-answer test proves the engine, not the comparators, the
  sequencer or the mux. A signature comparator stuck at "equal" passes any
  store; a known-answer comparator stuck at "equal" hides a broken engine
  (which then still fails the store compare unless its errors cancel).
- The check string leaves register bit 29 stuck at 0 unseen by the
  known-answer test (see Known-answer test); such an engine normally fails
  the check as a mismatch, with the wrong cause.
- The store is checked once per reset. A store that changes after the pass
  is not seen; the solver's own illegal-opcode trap is the only guard then.
- ``expected_signature_i`` is taken as it is; a strap fault gives a mismatch
  (fail-safe), never a pass, unless it equals the corrupted store's CRC-32.
- The mux is one cell per bit; at the hand-over edge both of its
  ``psen_n`` inputs are high, but a mux cell with a static hazard could
  glitch ``store_psen_n_o``. The store is read-only and asynchronous, so a
  glitch starts at most a read whose byte nobody takes.
- The code byte reaches the solver unchecked in every phase; it is harmless
  only because the solver is held in reset until the pass.
- The store access budget is 6 ns (see Timing), shorter than the 9 ns the
  solver alone would allow.
