Budgie-BDM interface specification
==================================

Budgie-BDM takes complex baseband samples from a digital downconverter,
captures scheduled windows into a ring, finds each burst's preamble, tracks
timing and carrier, decodes the LDPC codewords and writes one frame record per
codeword and one status record per burst into two rings in host memory.
Everything runs on one clock, ``clk``, at 425 MHz, and the sample rate is
carried by the input valid.

Each receive profile chooses a carrier mode. The PSK mode receives
suppressed-carrier BPSK and QPSK bursts. The PM mode receives
residual-carrier PCM/PSK/PM bursts, in which BPSK symbols ride on a
square-wave subcarrier of 1 to 16 cycles per symbol. In that mode the chain
runs on subcarrier half-cycles (chips) as if they were BPSK symbols through
the ring, acquisition and the timing loop, which is thereby the subcarrier
loop, and the carrier unit tracks the residual carrier and combines the chips
of each symbol. Bursts of both modes can be mixed on one schedule, and every
burst rule, record and error outcome is the same for both, except where a
page says otherwise. This document is what a verification engineer
needs to build a model of the block without reading its RTL: the ports, the
registers, the air format, the record formats, the ring protocol, the decoder
arithmetic and every error outcome.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 25 8 12 55

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - 425 MHz clock
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``s_axis_iq_tvalid``
     - in
     - 1
     - sample valid, at most one sample per clock
   * - ``s_axis_iq_tready``
     - out
     - 1
     - high whenever the receive path is out of reset; the block never
       stalls the DDC
   * - ``s_axis_iq_tdata``
     - in
     - 32
     - ``[15:0]`` I, ``[31:16]`` Q, two's complement
   * - ``s_axis_iq_tuser``
     - in
     - 1
     - mark, set on the sample taken at a common instant of both antennas
   * - ``s_axis_iq_b_tvalid``
     - in
     - 1
     - antenna B sample valid, at most one sample per clock
   * - ``s_axis_iq_b_tready``
     - out
     - 1
     - equal to ``s_axis_iq_tready``
   * - ``s_axis_iq_b_tdata``
     - in
     - 32
     - antenna B sample, ``[15:0]`` I, ``[31:16]`` Q, two's complement
   * - ``s_axis_iq_b_tuser``
     - in
     - 1
     - antenna B mark
   * - ``pps``
     - in
     - 1
     - pulse per second, asynchronous, rising edge
   * - ``s_axil_*``
     - AXI4-Lite slave
     - 16 / 32
     - register port: AW, W, B, AR and R channels with ``prot``
   * - ``m_axi_aw*``
     - AXI4 master
     - id 4, addr 40
     - write address: ``awid``, ``awaddr``, ``awlen``, ``awsize``,
       ``awburst``, ``awlock``, ``awcache``, ``awprot``, ``awqos``,
       ``awvalid``, ``awready``
   * - ``m_axi_w*``
     - AXI4 master
     - data 128
     - write data: ``wdata``, ``wstrb``, ``wlast``, ``wvalid``, ``wready``
   * - ``m_axi_b*``
     - AXI4 master
     - id 4
     - write response: ``bid``, ``bresp``, ``bvalid``, ``bready``
   * - ``irq``
     - out
     - 1
     - level interrupt, active high

The ``s_axis_iq`` port carries antenna A and ``s_axis_iq_b`` antenna B. The
two downconverters share one sampling clock, so both ports carry the same
sample rate, and each sets the mark bit (``tuser``) on the sample it took at
the same instant, for example at each PPS edge. The beats of one instant can
reach the two ports up to 64 clocks apart, in either order, and their
``tvalid`` patterns need not match. Neither port is ever stalled. Antenna A
feeds the chain whatever the combiner does. Antenna B is used only while the
combiner is enabled (``CMB_CTRL.enable``), and with the combiner disabled, as
after reset, port B and both mark bits have no effect on any output. The two
combiner sections below give the marks, the alignment of B and the combining.

The master has no read channels. The top-level parameters set the sizes of
the RAMs so that proofs and layout can run at reduced sizes:

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``RING_SAMPLES``
     - 131,072
     - capture ring depth in samples
   * - ``LINE_SAMPLES``
     - 16,384
     - combiner delay line depth per port in samples, a power of two, at
       least 256
   * - ``MAX_FFT``
     - 1,024
     - largest acquisition FFT
   * - ``MAX_Z``
     - 1,024
     - largest lifting factor
   * - ``MAX_ROWS``
     - 24
     - largest base matrix height
   * - ``MAX_COLS``
     - 48
     - largest base matrix width
   * - ``CODE_TABLE_DEPTH``
     - 2,048
     - circulants in the code table
   * - ``AXI_ADDR_WIDTH``
     - 40
     - DMA address width

.. include:: interface/burst.rst
.. include:: interface/registers.rst
.. include:: interface/control.rst
.. include:: interface/combiner.rst
.. include:: interface/frontend.rst
.. include:: interface/combiner_loops.rst
.. include:: interface/capture.rst
.. include:: interface/acquisition.rst
.. include:: interface/tracking.rst
.. include:: interface/demapper.rst
.. include:: interface/decoder.rst
.. include:: interface/records.rst
.. include:: interface/dma.rst
.. include:: interface/chain.rst
