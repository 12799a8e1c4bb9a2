Synthesis and timing
====================

We synthesize the whole design at the slow ASAP7 corner (SS libraries, RVT
cells) against one 425 MHz clock (2,353 ps). RAM arrays over 4,096 bits map
onto the PDK's fake SRAM and register-file macros through the RAM wrappers,
and smaller arrays stay flops. The constraints are in ``syn/bdg_top.sdc`` and
the settings of the flow in ``syn/``; ``tools/README.rst`` names the tool that
runs each step and lists the synthesis settings that were tried.

Every figure below was measured on the tree as it stood when this page was
written, with the acquisition and DMA units in the middle of edits, so the
figures of those two units will move.

Synthesis settings
------------------

Synthesis trades any time that its own estimate of the layout leaves over for
area. Built for the full period, every late path therefore ended a few
picoseconds inside the clock by that estimate, while the path report showed
misses of up to 154 ps (``bdg_tim``) that moved from run to run with
unrelated edits.
We now build for 90% of the period. The SDC is unchanged, and every report
below still times against the full 2,353 ps clock, so the spare time shows
as slack. Synthesis has no option that picks an adder architecture. Adders
and products get their carry networks from the time left on their paths, so
the aim is also how faster adders are asked for.
Register copies for fan-out, keeping equal registers and high effort were
measured too and left out, because none of them added slack that the 90% aim
did not already give, and the copies cost up to 18% of area.

The four units that missed in the path report, before and after the change,
each measured by ``make synth SYNTH_UNIT=<unit>``:

.. list-table::
   :header-rows: 1

   * - Unit
     - Area before (um²)
     - Area after (um²)
     - Path report before
     - Path report after
     - OpenSTA before
     - OpenSTA after
   * - bdg_tim
     - 4,051
     - 4,066
     - -154 ps
     - +72 ps
     - +227 ps
     - +378 ps
   * - bdg_pll
     - 3,987
     - 3,997
     - -141 ps
     - +112 ps
     - +290 ps
     - +439 ps
   * - bdg_dmp
     - 3,581
     - 3,597
     - -112 ps
     - +149 ps
     - +204 ps
     - +365 ps
   * - bdg_acq
     - 126,245
     - 126,492
     - -13 ps
     - +74 ps
     - +354 ps
     - +418 ps

The timing reports
------------------

Each synthesis run gives three setup figures at the slow corner for the same
netlist.

.. list-table::
   :header-rows: 1

   * - Report
     - Wires and clock
   * - Path report (``results.rpt``, ``paths.rpt``, ``endpoints.rpt``)
     - wire load from fan-out, ideal clock, before any repair
   * - Synthesis estimate (the ``FLOW-040`` line of ``synth.log``)
     - estimated placement, clock tree and port buffers, worst path only
   * - OpenSTA cross-check (``sta_wns.rpt``, ``sta_endpoints.rpt``)
     - no wire load, ideal clock

To learn which of them foretells the layout, we laid out macro-free units
and compared the worst setup slack after routing (slow corner WC, by the
flow's final report) with the three figures of the same netlist. The first
two rows used the earlier settings (full period) and the third high effort
beside the 90% aim. Their netlists came from ``make synth SYNTH_UNIT=<unit>``
and went through the same flow as ``make pnr``. The other rows are ``make
pnr PNR_UNIT=<unit>`` with the current settings.

.. list-table::
   :header-rows: 1

   * - Layout
     - Path report
     - Estimate
     - OpenSTA
     - After layout
   * - bdg_tim, full period
     - -154 ps
     - +29 ps
     - +227 ps
     - +260 ps
   * - bdg_pll, full period
     - -141 ps
     - +15 ps
     - +290 ps
     - +395 ps
   * - bdg_tim, high effort
     - +35 ps
     - +236 ps
     - +397 ps
     - +364 ps
   * - bdg_tim
     - +72 ps
     - +244 ps
     - +378 ps
     - +371 ps
   * - bdg_pll
     - +112 ps
     - +246 ps
     - +439 ps
     - +523 ps
   * - bdg_dmp
     - +149 ps
     - +244 ps
     - +365 ps
     - +348 ps
   * - bdg_out
     - +382 ps
     - +275 ps
     - +541 ps
     - +545 ps

The OpenSTA cross-check foretells the layout: its worst slack lay between
32 ps above and 105 ps below the routed figure in all seven layouts. In
three of the four current ones its worst register group was also the worst
after layout; in ``bdg_dmp`` the header decoder led before layout and the SNR
estimator after it. The path report was
163 to 414 ps too pessimistic and the estimate 104 to 380 ps, because the
layout sizes and buffers the late paths that both of them count as built.
Endpoint by endpoint, on ``bdg_tim`` and ``bdg_pll``, every routed slack
was at least 74 ps above the path report, while OpenSTA was up to 172 ps
optimistic on single endpoints, all of them with more than 570 ps to spare.
We therefore judge timing by the OpenSTA cross-check and treat a path with
less than about 150 ps there as at risk. The path report is still the place
to read the structure of a path (cells, fan-out, chains), and it is a bound
that no layout has fallen below.

Synthesis does not time hold. The layout repairs hold at the fast corner
(BC) with buffers, 3,222 to 6,593 of them per unit above, which adds 14 to
21% to the cell count.

Size and setup timing
---------------------

Each unit alone by ``make synth SYNTH_UNIT=<unit>`` and the whole design by
``make synth``. Slacks are the worst setup slack at the slow corner.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Registers
     - Area (um²)
     - Path report
     - Estimate
     - OpenSTA
   * - bdg_ctl
     - 86,601
     - 20,443
     - 12,316
     - +210 ps
     - +259 ps
     - +432 ps
   * - bdg_fe
     - 79,294
     - 15,714
     - 12,004
     - +162 ps
     - +309 ps
     - +571 ps
   * - bdg_cap
     - 27,509
     - 7,060
     - 165,082
     - -152 ps
     - +235 ps
     - +272 ps
   * - bdg_acq
     - 70,371
     - 15,562
     - 126,492
     - +74 ps
     - +258 ps
     - +418 ps
   * - bdg_tim
     - 27,664
     - 5,591
     - 4,066
     - +72 ps
     - +244 ps
     - +378 ps
   * - bdg_pll
     - 26,015
     - 5,959
     - 3,997
     - +112 ps
     - +246 ps
     - +439 ps
   * - bdg_dmp
     - 25,209
     - 4,363
     - 3,597
     - +149 ps
     - +244 ps
     - +365 ps
   * - bdg_llr
     - 24,340
     - 5,148
     - 53,164
     - +507 ps
     - +363 ps
     - +766 ps
   * - bdg_ldp
     - 108,818
     - 28,729
     - 123,777
     - +155 ps
     - +237 ps
     - +634 ps
   * - bdg_out
     - 22,046
     - 4,069
     - 3,140
     - +382 ps
     - +275 ps
     - +541 ps
   * - bdg_dma
     - 9,442
     - 2,479
     - 4,697
     - +238 ps
     - +243 ps
     - +439 ps
   * - bdg_top
     - 495,685
     - 110,648
     - 510,389
     - +61 ps
     - +304 ps
     - +471 ps

Of the top's area, 436,724 um² is macros: 80 ``fakeram7_2048x39``
(268,309 um²), 34 ``fakeram7_256x256`` (93,564 um²) and 272
``fakeregfile_128x64`` (74,851 um²). The control unit holds its modulation
and code table in flops (15 lanes of 128 by 8 bits, each under the flop
limit).

No unit misses the clock in the OpenSTA cross-check, and none in the path
report of the whole design. Alone, ``bdg_cap`` misses by 152 ps in the path
report on 48 endpoints, all bits of ``u_writer.dropped`` reached from the
input ``win.eow``. The path enters at 30% of the period (the port budget),
selects the entry and increments a 32-bit count through a chain of some 30
gates. OpenSTA gives it +272 ps, and in the whole design, where ``win.eow`` comes from a register,
the path is not among the 500 worst endpoints of the path report. It is a
risk for the unit's own layout rather than a miss. Registering ``win.eow`` or the entry select before the count
would remove it.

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

Layout
------

Each unit below was taken to GDS by ``make pnr PNR_UNIT=<unit>``, which now
fails unless every signal net is routed, the router leaves no violation, and
setup and hold slack are not negative at the slow (WC) and fast (BC)
corners, both by the flow's final report and by OpenSTA on the routed
netlist with its parasitics. Each run took about five minutes, two at a
time on eight cores.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells after layout
     - Cell area (um²)
     - Router violations
     - Setup slack (WC)
     - Hold slack (BC)
     - Result
   * - bdg_tim
     - 38,789
     - 4,938
     - 0
     - +371 ps
     - +22 ps
     - passed
   * - bdg_pll
     - 34,970
     - 4,718
     - 0
     - +523 ps
     - +26 ps
     - passed
   * - bdg_dmp
     - 33,989
     - 4,281
     - 0
     - +348 ps
     - +24 ps
     - passed
   * - bdg_out
     - 28,218
     - 3,572
     - 0
     - +545 ps
     - +20 ps
     - passed

Layout of the DMA unit
----------------------

``make pnr PNR_UNIT=dma`` fails. The router leaves 1,628 violations, most
of them on M4 (1,299) and M5 (201) and nearly all within 1.5 um of the pin
edges of the twelve ``fakeregfile_128x64`` macros, and extraction then
refuses the layout, so no timing is reported. Each macro has its 210 signal
pins on M4 along one 33.6 um edge at a pitch of 144 nm, and its M4 supply
straps begin 24 nm past the end of those pins. The flow gives every tied pin
a tie cell of its own, so the 64 write-mask pins of each macro get 64 cells
against the same edge (788 tie cells in all).

.. list-table::
   :header-rows: 1

   * - Layout settings (``make pnr PNR_UNIT=dma`` with)
     - Router violations
   * - ``syn/config.mk`` as it stands
     - 1,628
   * - one shared tie net per constant (``SKIP_REPAIR_TIE_FANOUT=1``)
     - 532
   * - the same, with ``MACRO_PLACE_HALO="5 5"`` and ``PLACE_DENSITY=0.45``
     - 892
   * - shared tie net, and the macros placed by a file
       (``MACRO_PLACEMENT_TCL``) as the placer had them, with the two
       failing macros moved 24 nm to the right
     - 6
   * - the same, with the third macro also moved 24 nm
     - 399

Keeping the synthesis tie net removes two thirds of the violations. The
rest sit at the pin edges of two macros (three with the wider halo), 220 to
300 at each, while the other macros route clean, and which macros fail
changes with the placement. A wider halo and a lower density moved them but
did not clear them. Moving
only the two failing macros by 24 nm, a fraction of a routing pitch, left 6
violations, all at a third macro. Moving that one as well brought 399 back,
at the pin edge of a macro that had not moved. Pin access at these edges is
therefore marginal, and whether a given edge routes clean follows small
changes anywhere in the placement, so a hand placement that passes once
would not be a fix. Neither setting is in ``config.mk``, because the layout
still fails with them. Placing the macros with every pin edge facing open
core rather than another macro is the next thing to try.

Gate-level reset check
----------------------

An earlier top netlist of ``make synth`` (with ``bdg_tim`` still a
placeholder) was simulated from unknown register state with the ASAP7 cell
models and behavioural models of the macros. Every control output
(``s_axis_iq_tready``, the AXI4-Lite ready and valid outputs,
``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready`` and ``irq``) was known
for 200 clocks after 32 clocks of reset. That testbench is not in ``dv/``,
and the check has not been run on the current netlist.

Not run
-------

* Layout of ``bdg_ctl`` and ``bdg_fe`` (each near 80,000 cells alone) and of
  the units with macros (``bdg_cap``, ``bdg_acq``, ``bdg_llr``,
  ``bdg_ldp``), and a passing layout of ``bdg_dma``.
* Layout of the top at reduced sizes.
* Equivalence of a routed netlist to its RTL.
* A top-level test on the synthesized netlist, and the gate-level reset check
  on the current netlist.
