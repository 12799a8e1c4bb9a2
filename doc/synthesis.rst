Synthesis and timing
====================

We synthesize the whole design at the slow ASAP7 corner (SS libraries, RVT
cells) against one 425 MHz clock (2,353 ps). RAM arrays over 4,096 bits map
onto the PDK's fake SRAM and register-file macros through the RAM wrappers,
and smaller arrays stay flops. The constraints are in ``syn/bdg_top.sdc`` and
the settings of the flow in ``syn/``; ``tools/README.rst`` names the tool that
runs each step.

Every figure below was measured on the tree as it stood when this page was
written. The timing loop (``bdg_tim``) was still a placeholder that drives
constants and the carrier loop (``bdg_pll``) built to 138 cells, so synthesis
removed most of the demapper logic that only their outputs feed, and the full
design will be larger than shown.

Size
----

Measured by ``make synth``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um²)
     - Macros
   * - bdg_ctl
     - 90,318
     - 12,489
     -
   * - bdg_fe
     - 59,179
     - 8,971
     -
   * - bdg_cap
     - 8,195
     - 162,186
     - 48
   * - bdg_acq
     - 59,700
     - 124,500
     - 63
   * - bdg_pll
     - 138
     - 21
     -
   * - bdg_dmp
     - 6,086
     - 824
     -
   * - bdg_llr
     - 16,525
     - 51,866
     - 180
   * - bdg_ldp
     - 107,062
     - 123,564
     - 83
   * - bdg_out
     - 22,036
     - 3,092
     -
   * - bdg_dma
     - 9,168
     - 4,646
     - 12
   * - bdg_top
     - 378,504 (83,483 registers)
     - 492,164
     - 386

Of the top's area, 436,724 um² is macros: 80 ``fakeram7_2048x39``
(268,309 um²), 34 ``fakeram7_256x256`` (93,564 um²) and 272
``fakeregfile_128x64`` (74,851 um²). The control unit holds its modulation
and code table in flops (15 lanes of 128 by 8 bits, each under the flop
limit).

RAM tiling
----------

Each wrapper instance of the top with its macros, as rows (address) by
columns (data bits) of tiles. Single-port arrays use ``fakeram7_2048x39``
when narrow and ``fakeram7_256x256`` when 128 bits or wider; two-port arrays
use ``fakeregfile_128x64``. Measured by ``make synth``.

.. list-table::
   :header-rows: 1

   * - Instance
     - Macro
     - Tiles
   * - ``u_cap.u_ring``
     - fakeram7_2048x39
     - 16 x 3 (48)
   * - ``u_acq.u_turn.g_bank[0..3].u_ram``
     - fakeram7_2048x39
     - 8 x 1 each (32)
   * - ``u_acq.u_det.u_buffer``
     - fakeregfile_128x64
     - 24 x 1 (24)
   * - ``u_acq.u_fft.g_stage[0].u_stage.u_delay.g_ram.u_ram``
     - fakeregfile_128x64
     - 4 x 1 (4)
   * - ``u_acq.u_fft.g_stage[1].u_stage.u_delay.g_ram.u_ram``
     - fakeregfile_128x64
     - 2 x 1 (2)
   * - ``u_acq.u_fft.g_stage[2].u_stage.u_delay.g_ram.u_ram``
     - fakeregfile_128x64
     - 1 x 1 (1)
   * - ``u_llr.u_banks.g_bank[0..2].u_ram``
     - fakeregfile_128x64
     - 6 x 10 each (180)
   * - ``u_ldp.u_core.u_chk_ram``
     - fakeram7_256x256
     - 2 x 17 (34)
   * - ``u_ldp.u_core.u_q_fifo``
     - fakeregfile_128x64
     - 1 x 12 (12)
   * - ``u_ldp.u_core.u_res_fifo``
     - fakeregfile_128x64
     - 1 x 21 (21)
   * - ``u_ldp.u_table``
     - fakeregfile_128x64
     - 16 x 1 (16)
   * - ``u_dma.u_buffer``
     - fakeregfile_128x64
     - 6 x 2 (12)

The three LLR banks are built from register-file macros, 60 tiles each.

Setup timing at the slow corner
-------------------------------

The three figures below time one netlist in three ways, all measured by
``make synth``. None of them is a sign-off figure, which needs the routed
layout.

.. list-table::
   :header-rows: 1

   * - Timing
     - Wires
     - Worst setup slack
   * - Synthesis estimate after layout (last lines of ``synth.log``)
     - estimated placement, clock tree and port buffers
     - +62 ps
   * - Synthesis path report (``results.rpt``, ``endpoints.rpt``)
     - from fan-out, ideal clock, before repair
     - -214 ps (261 endpoints, total -17,089 ps)
   * - OpenSTA on the flat netlist (``sta_wns.rpt``)
     - none, ideal clock
     - +241 ps

We act on the path report, the only one of the three that both counts wire
load and lists every endpoint that misses. It is pessimistic: the one unit
laid out so far (``bdg_out``) had +133 ps in this report when built alone
(``make synth SYNTH_UNIT=out``) and +471 ps after layout and repair. A path that misses here is still at risk, and the ones
that hold more than the house budget of one 16 by 16 product or two short
sums in a stage are to be pipelined in the RTL, never fixed by a looser clock.

.. list-table::
   :header-rows: 1

   * - Unit
     - Register groups that miss
     - Endpoints
     - Worst
   * - bdg_fe
     - ``u_agc.product_i``, ``product_q``, ``step_product``;
       ``u_mixer.product_ic``, ``product_is``, ``product_qc``, ``product_qs``,
       ``sin_correction``, ``cos_correction``; ``u_fir.product``,
       ``level_1`` to ``level_4``; ``u_halfband.product``, ``level_2``;
       ``u_cic.comb``
     - 194
     - -214 ps
   * - bdg_acq
     - twiddle products ``prod_rr``, ``prod_ii``, ``prod_ri``, ``prod_ir``;
       ``u_post.den_t``, ``num_t``, ``part_t``, ``hood``, ``e_a``,
       ``u_div_time.remainder``; ``u_det.square_re``, ``square_im``,
       ``sum_lo``
     - 58
     - -186 ps
   * - bdg_dma
     - ``used``, ``u_issue.free_space``
     - 5
     - -93 ps
   * - bdg_ctl
     - ``u_seq.open_hi``, ``close_hi``
     - 4
     - -90 ps

The 20 worst endpoints are 17 in ``bdg_fe`` (AGC, mixer, FIR and halfband
products and FIR sums, -214 to -141 ps) and 3 in ``bdg_acq`` (twiddle
products of FFT stage 7, -186 to -153 ps). They are listed in full in
``build/syn/bdg_top/paths.rpt``.

Layout
------

``make pnr PNR_UNIT=out`` takes the frame and record unit through the whole
flow to a GDS in about two minutes on two cores.

.. list-table::
   :header-rows: 1

   * - bdg_out (``make pnr PNR_UNIT=out``)
     - Result
   * - Cells after layout (without fill and taps)
     - 27,099
   * - Die
     - 8,510 um² at 40% core utilization
   * - Router violations
     - 0 (after 6 rounds), no antenna violation
   * - Worst setup slack, slow corner (WC)
     - +470.9 ps
   * - Worst hold slack, fast corner (BC)
     - +20.9 ps

``make pnr PNR_UNIT=dma`` ran synthesis and the whole flow to a GDS, but the
router left 1,451 violations on M4 and M5 next to the pins of the twelve
``fakeregfile_128x64`` macros, so the final timing report stopped at
extraction. Runs with a lower utilization (25%) and a wider macro halo
(8 um), set on the command line, did not clear them (1,507 and 1,216 left).
The register-file pins sit on M4 at a pitch of 144 nm, and each of the 64
write-mask pins of every macro is tied to its own tie cell. We suspect the
crowding at these pin edges, but the cause is not confirmed.

The layout check of the release (all nets routed, no router violation, no
negative setup or hold slack at the slow and fast corners) therefore passes
for ``bdg_out``, by the flow's own route and timing reports, and fails for
``bdg_dma``. The other units have not been laid out.

Gate-level reset check
----------------------

The flat top netlist of ``make synth`` was simulated from unknown register
state with the ASAP7 cell models (no timing) and behavioural models of the
three macros whose contents start unknown. Reset was held for 32 clocks with
every input idle, then we checked for 200 clocks that ``s_axis_iq_tready``,
the AXI4-Lite ready and valid outputs, ``m_axi_awvalid``, ``m_axi_wvalid``,
``m_axi_bready`` and ``irq`` were known. All 2,000 checks passed. Before the
first clock edge at least one of them was unknown, so the check starts from
X. The data outputs ``m_axi_awaddr``, ``m_axi_awlen`` and ``m_axi_wlast``
stay unknown while no write is issued. This testbench is not in ``dv/`` yet,
and the run covers the current tree only, with ``bdg_tim`` a placeholder.

Not run
-------

* Layout of a unit with macros that closes, and layout of ``bdg_ctl``,
  ``bdg_fe``, ``bdg_cap``, ``bdg_acq``, ``bdg_pll``, ``bdg_dmp``,
  ``bdg_llr`` and ``bdg_ldp``.
* Layout of the top at reduced sizes.
* Equivalence of a routed netlist to its RTL.
* A top-level test on the synthesized netlist (it needs the whole chain).
* Synthesis of ``bdg_tim``, which is a placeholder, and of a complete
  ``bdg_pll``.
