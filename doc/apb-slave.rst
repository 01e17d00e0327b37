=======================================
glint_apb_slave: shared APB3 slave port
=======================================

.. contents::
   :local:
   :depth: 1

Overview
========

The diagnostic companions (the link monitor, and later the event recorder)
each have a register file of their own behind one shared adapter,
``rtl/glint_apb_slave.sv``. The adapter runs the APB3 access phases
(*AMBA APB Protocol Specification*, section "Transfers", in its APB3
form: PREADY and PSLVERR, no PPROT or PSTRB) and hands the register file one
request strobe per transfer. The bench side is one APB master BFM,
``tests/common/glint_apb_master_bfm.sv``, used by every bench of those
blocks. This page is the interface both sides are written from.

The adapter has no wait states: every transfer is a setup cycle and one
access cycle. It needs ``glint_assert.svh`` and nothing else.

Ports and parameters
====================

=================  ===  ==============  =============================================
port               dir  width           meaning
=================  ===  ==============  =============================================
``clk_i``          in   1               clock (the solver's clock)
``rst_ni``         in   1               asynchronous reset, active low
``psel_i``         in   1               APB select
``penable_i``      in   1               APB enable: high in the access cycle
``pwrite_i``       in   1               1 write, 0 read
``paddr_i``        in   ADDR_WIDTH      byte address; registers are 32-bit words
``pwdata_i``       in   32              write data
``prdata_o``       out  32              read data, from a flop
``pready_o``       out  1               from a flop: high in the access cycle
``pslverr_o``      out  1               from a flop: the access cycle's error
``req_o``          out  1               register file: one strobe per aligned transfer
``write_o``        out  1               register file: the transfer is a write
``addr_o``         out  ADDR_WIDTH - 2  register file: word index, ``paddr_i[ADDR_WIDTH-1:2]``
``wdata_o``        out  32              register file: write data
``rdata_i``        in   32              register file: read data of ``addr_o``
``error_i``        in   1               register file: ``addr_o`` with ``write_o`` is refused
=================  ===  ==============  =============================================

=================  =======  ========  ==========================================
parameter          default  range     meaning
=================  =======  ========  ==========================================
``ADDR_WIDTH``     8        3 to 16   PADDR width in bits (bytes of address space)
=================  =======  ========  ==========================================

An out-of-range ``ADDR_WIDTH`` stops elaboration with the range message of
``GLINT_STATIC_RANGE``.

Transfer
========

The setup cycle is the cycle with ``psel_i`` high and ``penable_i`` low. In
it the adapter decides the whole transfer:

- ``req_o`` is high in the setup cycle when ``paddr_i[1:0]`` is zero, with
  ``write_o``, ``addr_o`` and ``wdata_o`` taken straight from the APB
  inputs. It is combinational from the inputs: the register file acts at the
  clock edge that ends the setup cycle.
- The register file answers in the same cycle, combinationally from
  ``addr_o`` and ``write_o``: ``rdata_i`` is the register's value and
  ``error_i`` is high for an unmapped word, or for a write to a word that
  the block's register map marks read-only. On a request with ``error_i``
  high the register file changes nothing: no write, and no read side effect.
- At the end of the setup cycle the adapter loads its output flops:
  ``pready_o`` 1; ``pslverr_o`` 1 on a misaligned address or ``error_i``;
  ``prdata_o`` the value of ``rdata_i`` on a read without error, zero
  otherwise.

The access cycle follows (``psel_i`` and ``penable_i`` high). ``pready_o``
is high in it, so every transfer completes there; ``pready_o`` and
``pslverr_o`` are low in every other cycle, and ``prdata_o`` holds its
value until the next transfer's setup cycle ends. A read's side effect
(for example popping a queue) happens once per transfer, at the end of its
setup cycle, whatever the master does afterwards.

::

  cycle        0        1        2        3        4
  PSEL         1        1        1        1        0
  PENABLE      0        1        0        1        0
  PWRITE       0        0        1        1        x
  PADDR        A        A        B        B        x
  req_o        1        0        1        0        0
  PREADY       0        1        0        1        0
  PRDATA       -        reg[A]   reg[A]   0        0
  PSLVERR      0        err(A)   0        err(B)   0
  register     read A            write B
  file acts    at end of 0       at end of 2

Back-to-back transfers take two cycles each (cycles 0 to 3). A read returns
its data two clocks after the setup cycle's edge: the read latency is one
setup and one access cycle.

Error cases
===========

================================  ==============================================
case                              result
================================  ==============================================
``paddr_i[1:0]`` not zero         no ``req_o``; PSLVERR in the access cycle; PRDATA 0
unmapped word                     ``req_o`` with ``error_i``; nothing changes; PSLVERR
write to a read-only word         as unmapped (the register map says which words)
access cycle without a setup      ignored: no request, PREADY stays low; an assertion flags it
``penable_i`` without ``psel_i``  ignored; an assertion flags it
reset during a transfer           outputs return to 0; the transfer is lost
================================  ==============================================

The adapter's assertions: ``pready_o`` only in an access cycle that follows
a setup cycle; ``pslverr_o`` only with ``pready_o``; the master holds
``paddr_i`` and ``pwrite_i`` from setup to access, and ``pwdata_i`` too in a
write; ``req_o`` at most once per transfer.

The master BFM
==============

``glint_apb_master_bfm`` drives the APB inputs of a slave from flops on
``clk_i`` and offers two tasks, each one transfer:

- ``apb_write(addr, data, slverr)``: a setup and an access cycle, waiting in
  the access cycle for PREADY; ``slverr`` returns PSLVERR.
- ``apb_read(addr, data, slverr)``: likewise; ``data`` is PRDATA sampled in
  the cycle PREADY is high.

Between transfers PSEL is low, unless back-to-back transfers are asked for
(a ``back_to_back`` bit of the BFM). A PREADY that does not come within a
bound (a parameter, default 16 cycles) ends the test with an error. The BFM
checks the slave's side of the protocol: no PREADY outside an access cycle,
no PSLVERR without PREADY, and PRDATA and PSLVERR known whenever PREADY is
high.
