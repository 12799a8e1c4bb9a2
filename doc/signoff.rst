Sign-off checks
===============

Before a release, every unit of Budgie-BDM is laid out, and we check the
netlists in two more ways that the per-landing CI does not run. Each routed
unit must be proved equal to its RTL, and the synthesized top must pass a
top-level test and come out of a reset from X with every control output
known. ``make equiv`` runs the proofs and ``make gates`` runs the two
simulations. The page "Tools" names the tool behind each step, and "Synthesis
and timing" has the layout results.

Netlist simulation
------------------

``make gates`` synthesizes the full-size top with the same script and
settings as ``make synth`` and simulates its flat netlist with the PDK's cell
models (RVT, timing off). Nothing is given a start value, so every flip-flop
and RAM word starts at X. The RAM macros run on our own models in
``dv/gates/``, written from the pins of the macro libraries:

.. list-table::
   :header-rows: 1

   * - Macro
     - Pins
     - Model
   * - ``fakeram7_2048x39``, ``fakeram7_256x256``
     - ``clk``, ``ce_in``, ``we_in``, ``addr_in``, ``wd_in``, ``rd_out``
     - Reads in one clock when ``ce_in`` is high and ``we_in`` low. After a
       write ``rd_out`` is X, because the library gives no read data for a
       write cycle.
   * - ``fakeregfile_128x64``
     - ``rclk``, ``ren_in``, ``raddr_in``, ``rdata_out``, ``wclk``,
       ``wen_in``, ``waddr_in``, ``wdata_in``, ``wmask_in``
     - Writes the bits that ``wmask_in`` selects. A read of the word that
       is written at the same edge gives X.

In both models an unknown enable, write or address turns to X whatever it
could have touched, and the contents start at X. ``dv/gates/bdg_top.sv``
stands in for ``bdg_top`` and holds the netlist, so the top-level testbench
runs on it unchanged. It stops at time 0 if a testbench asks for other sizes
than the netlist was built with.

Two runs follow the synthesis, and each passes only as a test of ``make
test`` does (exit 0, a ``TEST PASSED`` line with checks, no error):

* The reset check (``bdg_gates_reset_tb``) holds every input idle and known,
  drives ``rst_n`` low for one clock from power-up and requires the ten
  control outputs (``s_axis_iq_tready``, ``s_axil_awready``,
  ``s_axil_wready``, ``s_axil_bvalid``, ``s_axil_arready``,
  ``s_axil_rvalid``, ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready``,
  ``irq``) to be 0 or 1 in the first clock after ``rst_n`` rises and in the
  63 clocks after it. The specification sets no minimum length for
  ``rst_n``, which is synchronous and resets everything, so one clock must be
  enough. ``GATES_RESET_CLOCKS`` sets another length.
* ``top_smoke`` runs with the seed and plusargs of the top-level test list.
  ``GATES_TEST`` names another test of that list.

``make gates-sim`` runs the two simulations again on the netlist that the
last ``make gates`` left, so a further test needs no second synthesis (for
example ``make gates-sim GATES_TEST=top_pm_n1``). It prints the commit the
netlist was built from beside the current one, and it fails where there is no
netlist.

Results of ``make gates JOBS=3`` at full size on commit ``b2b0f17``, on a
machine shared with other jobs:

.. list-table::
   :header-rows: 1

   * - Step
     - Result
     - Time
   * - Synthesis of ``bdg_top``
     - 501,747 cells, 111,259 registers, 510,933 um², path report slack
       +60.7 ps, estimate +332 ps
     - about 470 s
   * - Reset check, one clock of reset
     - passed, 640 checks, all ten outputs known in each of the 64 clocks
     - 14.7 s
   * - ``top_smoke``
     - passed, 75 checks
     - 19.0 s
   * - ``make gates`` in all
     - passed
     - 506 s

From ``b2b0f17`` to the sign-off commit the RTL changed only in the
formatting of ``rtl/top/bdg_top.sv`` and in two formal checker files of the
capture unit, which are not synthesized. ``make synth`` on ``4499b9c``
built a netlist with the same cells, registers, area and slack. An earlier run, on a commit before
the six-bit codeword count, with three threads on a quiet machine:

.. list-table::
   :header-rows: 1

   * - Step
     - Result
     - Time
   * - Synthesis of ``bdg_top``
     - 497,700 cells, 110,741 registers, 510,486 um², path report slack
       +8.8 ps, estimate +280 ps
     - about 85 s
   * - Reset check, one clock of reset
     - passed, 640 checks, all ten outputs known from the first clock
     - 3.7 s
   * - ``top_smoke``
     - passed, 73 checks
     - 5.1 s
   * - ``make gates`` in all
     - passed
     - 96 s
   * - ``top_main_path`` by ``make gates GATES_TEST=top_main_path``
     - passed, 124 checks, two bursts decoded end to end
     - 213 s (322 s in all)

The full netlist simulates in seconds, so the reduced sizes
(``GATES_SMALL=1``, which builds and runs at ``SMALL_PARAMS``) were not needed
and have not been run.

To show that both runs can fail, we ran them against faults on purpose,
with the commands and file lists of ``make gates`` but outside the target.
These are deliberate test bugs, applied to a copy of the netlist or given as
a plusarg, never to the design:

.. list-table::
   :header-rows: 1

   * - Deliberate test bug
     - Result
   * - Reset check with ``+reset_clocks=0`` (no reset at all)
     - failed, nine of the ten outputs X in every one of the 64 clocks
   * - Copy of the netlist with ``s_axil_rdata[5]`` tied to 0, under
       ``top_smoke``
     - failed, ``UW_LO`` read ``27289590`` against ``272895b0``

Equivalence of the routed units
-------------------------------

``make equiv`` proves every unit with a layout in the layout folder
(``build/syn/pnr_<unit>``), and always tim, pll, dmp and out, against its
RTL. ``make pnr`` records the sizes it laid the unit out at in
``sizes.txt`` of that folder, and the proof uses the same sizes, so a unit
laid out with ``PNR_SMALL=1`` is proved at ``SMALL_PARAMS``.
``EQUIV_PARAMS`` overrides the record for every unit of the run, and a
layout folder without a record fails.

For each unit the target synthesizes the unit again to write the inner
stages of synthesis, which guide the search but are not trusted. It then
writes a reference of the RTL with the RAM macros as boxes, compared at
their pins, and proves the routed netlist (``6_final.v``, with the clock
tree and the buffers of repair and routing) against it. A unit without a
routed netlist fails, as does a proof that ends with no answer or runs over
``EQUIV_BUDGET_S`` (1,800 s).

The claim is one-way. Every power-up state of the netlist acts as some
power-up state of the RTL, and registers are matched by behaviour rather
than one to one. Registers cannot be paired one to one, because synthesis
merges equal registers. A paired proof of ``bdg_tim`` ended with no answer,
with 1,119 registers left without a partner. The proof does not check clock
crossings. The design has one clock, and ``pps`` enters through the
synchronizer wrapper.

Where the reference writer reports no X, the proof keeps any X free, so
the netlist would have to agree with every value it could take. Where it
reports one, the proof treats that X as don't-care, as synthesis does, and
the netlist may give any value there. The result line of the unit then
says ``golden_x dont_care``.
Two kinds of X occur in our units:

* A read of a tiled RAM past its last row of macros. The DMA buffer holds
  768 beats in six rows of 128, so its held row number has three bits and
  reads X for rows 6 and 7, which the address never reaches but the
  register can hold at power-up. The acquisition detector's buffer is
  tiled the same way. The LLR banks hold their read row one-hot, so a
  row select that no address sets reads zero there, not X.
* A default of a case selection that the surrounding logic cannot reach,
  which the reference keeps as a constant X.

An earlier trial with every X free had ended with no answer on the
synthesized netlists of ``bdg_dma``, ``bdg_llr``, ``bdg_acq`` and
``bdg_ldp``. With X as don't-care, the synthesized ``bdg_dma`` was proved
in 28 s.

The sign-off commit is the last merge of the main line into this branch
(``8607bca``). Later commits change documents and layout settings only.
Results of ``make equiv`` on the sign-off commit, each unit against the
layout that ``make pnr`` made of it for sign-off (see *Synthesis and
timing*, section "Sign-off layouts"), with two or three threads on the
shared machine. The units were run in small groups as their layouts ended,
such as ``make equiv EQUIV_UNITS="dmp ctl" JOBS=3``, each on the branch as
it stood then, whose RTL of that unit is the RTL of the sign-off commit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Sizes
     - Cells in the routed netlist
     - X in the reference
     - Result
     - Proof
     - Unit in all
   * - bdg_ctl
     - reduced (``CODE_TABLE_DEPTH=256``)
     - 96,971
     - don't-care
     - equivalent
     - 297 s
     - 406 s
   * - bdg_fe
     - full
     - 87,558
     - free
     - equivalent
     - 180 s
     - 215 s
   * - bdg_cap
     - full
     - 73,831
     - don't-care
     - equivalent
     - 75 s
     - 93 s
   * - bdg_acq
     - reduced (``MAX_FFT=64``)
     - 58,768
     - don't-care
     - equivalent
     - 97 s
     - 137 s
   * - bdg_tim
     - full
     - 37,104
     - don't-care
     - equivalent
     - 142 s
     - 187 s
   * - bdg_pll
     - full
     - 33,682
     - don't-care
     - equivalent
     - 337 s
     - 363 s
   * - bdg_dmp
     - full
     - 33,363
     - don't-care
     - equivalent
     - 147 s
     - 194 s
   * - bdg_llr
     - full
     - 93,493
     - don't-care
     - equivalent
     - 27 s
     - 38 s
   * - bdg_ldp (first layout)
     - reduced (``MAX_Z=128``, ``CODE_TABLE_DEPTH=256``)
     - 151,228
     - don't-care
     - equivalent
     - 162 s
     - 219 s
   * - bdg_out
     - full
     - 26,559
     - don't-care
     - equivalent
     - 38 s
     - 58 s
   * - bdg_dma
     - full
     - 15,372
     - don't-care
     - equivalent
     - 19 s
     - 27 s

The routed ``bdg_llr`` proved here misses hold at BC (see *Synthesis and
timing*, section "Sign-off layouts"), so it is not a sign-off layout, and
the next layout of the unit has to be proved again. The second layout of
``bdg_llr`` at commit ``30ea5b6`` also misses hold and was not proved.

Results of ``make equiv`` on commit ``c178bfa``, on layouts of that commit
made by ``make pnr`` (``PNR_SMALL=1`` where the sizes column says reduced),
with two or three threads on a machine shared with other jobs, so the times
are long. The first five units ran under ``make equiv EQUIV_UNITS=<unit>``.
``bdg_cap`` and ``bdg_ctl`` ran the hook of ``make equiv`` with the
arguments that the target gives, in an export of the branch whose RTL is
that of ``c178bfa``, because the branch had taken later RTL by then.

.. list-table::
   :header-rows: 1

   * - Unit
     - Sizes
     - Cells in the routed netlist
     - X in the reference
     - Result
     - Proof
     - Unit in all
   * - bdg_dma
     - full
     - 15,372
     - don't-care
     - equivalent
     - 17 s
     - 24 s
   * - bdg_acq
     - reduced (``MAX_FFT=64``)
     - 58,668
     - don't-care
     - equivalent
     - 277 s
     - 391 s
   * - bdg_llr
     - full
     - 89,953
     - don't-care
     - equivalent
     - 263 s
     - 356 s
   * - bdg_ldp (first layout)
     - reduced (``MAX_Z=128``, ``CODE_TABLE_DEPTH=256``)
     - 155,619
     - don't-care
     - equivalent
     - 579 s
     - 773 s
   * - bdg_fe
     - full
     - 87,558
     - free
     - equivalent
     - 779 s
     - 978 s
   * - bdg_cap
     - full
     - 66,472
     - don't-care
     - equivalent
     - 218 s
     - 288 s
   * - bdg_ctl
     - reduced (``CODE_TABLE_DEPTH=256``)
     - 94,391
     - don't-care
     - equivalent
     - 501 s
     - 672 s

The cells are the instances of ``6_final.v``, which holds no fill or tap
cells.

Earlier results, on commits before ``c178bfa`` (three threads, layouts made
just before):

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells in the routed netlist
     - Result
     - Proof
     - Unit in all
   * - bdg_tim
     - 37,622
     - equivalent
     - 28 s
     - 35 s
   * - bdg_pll
     - 33,676
     - equivalent
     - 53 s
     - 60 s
   * - bdg_dmp
     - 32,761
     - equivalent
     - 38 s
     - 46 s
   * - bdg_out
     - 27,071
     - equivalent
     - 13 s
     - 17 s

After a change to the timing unit's midpoint rule, ``bdg_tim`` was laid out
and proved again (``make pnr PNR_UNIT=tim`` then ``make equiv
EQUIV_UNITS=tim``): equivalent, proof 17 s, 22 s in all.

The proof can fail, as these runs show. The first ran the hook of ``make
equiv`` on a stale netlist, and the others are deliberate test bugs on
copies of routed netlists, run with the job file of ``make equiv``:

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - Routed ``bdg_tim`` from before an RTL edit that clears the valid bits
       of the error pipeline in IDLE, against the edited RTL
     - not equivalent at ``out_link.desc[89]`` (exit 1, 140 s)
   * - Copy of the routed ``bdg_out`` with one AND2 cell changed to OR2
     - not equivalent (exit 1, 48 s)
   * - Copy of the routed ``bdg_dma`` (commit ``c178bfa``) with one AND2
       cell changed to OR2, X as don't-care
     - not equivalent at ``m_axi_awaddr[10]`` (exit 1, 170 s)
   * - ``make equiv EQUIV_UNITS=cap``, no layout of cap
     - failed, no routed netlist

Proofs of the layouts with the insertion delay
----------------------------------------------

After the port delays took the clock insertion delay (see *Synthesis and
timing*, section "Port delays with the clock insertion delay"), the units
below were laid out again by ``make pnr`` and proved by ``make equiv
EQUIV_UNITS=<unit> JOBS=2`` (``JOBS=3`` for the second ``bdg_fe``), each
while the next unit's layout ran. The layout results are in that section.
The second layout of ``bdg_ldp``, which misses hold, was not proved.

.. list-table::
   :header-rows: 1

   * - Unit
     - Sizes
     - Cells in the routed netlist
     - X in the reference
     - Result
     - Proof
     - Unit in all
   * - bdg_llr (second layout)
     - full
     - 65,038
     - don't-care
     - equivalent
     - 70 s
     - 88 s
   * - bdg_fe (first layout)
     - full
     - 84,252
     - free
     - equivalent
     - 213 s
     - 230 s
   * - bdg_fe (second layout)
     - full
     - 85,083
     - free
     - equivalent
     - 75 s
     - 88 s
   * - bdg_cap (first layout)
     - full
     - 69,839
     - don't-care
     - equivalent
     - 49 s
     - 61 s
   * - bdg_cap (second layout)
     - full
     - 64,789
     - don't-care
     - equivalent
     - 35 s
     - 46 s
   * - bdg_dma
     - full
     - 13,152
     - don't-care
     - equivalent
     - 18 s
     - 23 s
   * - bdg_ldp (first layout)
     - reduced (``MAX_Z=128``, ``CODE_TABLE_DEPTH=256``)
     - 156,179
     - don't-care
     - equivalent
     - 141 s
     - 187 s

Equivalence of a restructured unit
----------------------------------

When the RTL of a unit is reorganized without a change of behaviour, as when
``bdg_pll`` was split into its layout, detector, loop filter, correlator and
lock modules, ``make equiv-rtl UNIT=pll REF=<commit>`` proves the new RTL
equal to the RTL of the commit before the change. It synthesizes the unit
from both commits with the script and settings of ``make synth``, and runs
the proof of ``make equiv`` twice: the new RTL against the earlier netlist,
and the earlier RTL against the new netlist. Each proof is one-way, as
above, so both must pass. Before each proof the flip-flops of the netlist
are renamed to the instance names that the reference's synthesis gives the
same registers, because the split moved registers into instances and the
search follows the stages by these names. Only instance names change, never
a cell or a net.

Results of ``make equiv-rtl UNIT=pll REF=c178bfa JOBS=3``, where c178bfa is
the last commit before the split:

.. list-table::
   :header-rows: 1

   * - Reference
     - Netlist
     - Result
     - Proof
     - In all
   * - Split RTL
     - c178bfa, 26,015 cells
     - equivalent (exit 0)
     - 252 s
     - 264 s
   * - RTL of c178bfa
     - split RTL, 25,805 cells
     - equivalent (exit 0)
     - 336 s
     - 346 s

Both netlists have 5,959 flip-flops. The target ended with exit 0 after 636
seconds, on a machine shared with other jobs. An earlier run of it gave
proofs of 213 s and 269 s. A first proof of the split RTL against the
earlier netlist without the renaming ended with no answer (exit 2 after
1,807 s, 37,222 compare points undecided). The proof can fail here too: a
copy of the split RTL with the lock comparison's ``&&`` changed to ``||`` (a
deliberate test bug, the fault of row 32 of the mutant table), proved
against the netlist of c178bfa by the same script and renaming, was not
equivalent at ``out_link.desc[88]``, the ``res.locked`` bit (exit 1, 243 s).

Not run
-------

* The netlist simulation runs the synthesized netlist, not a routed one, and
  without timing. ``make gates`` runs ``top_smoke``. Besides it, only
  ``top_main_path`` (on a netlist from before the six-bit codeword count) and
  the PM tests listed in *Residual-carrier PM mode* have run on a netlist.
  The other top-level tests have not.
* The top was not laid out, and ``bdg_ctl``, ``bdg_acq`` and ``bdg_ldp``
  were laid out only at reduced sizes.

Release 1.0
-----------

The release's RTL is that of commit ``f01e754``. Later commits change only
documents, the known-issues list and the layout and equivalence targets of
the Makefile. For the release we ran:

* ``bash .ci/run`` on a clean clone of ``f01e754`` with an empty home folder
  (lint, elab, test, coverage, formal and mutants), which passed in 1,895 s.
* ``make synth`` of the full design and ``make gates`` (the reset check
  from X and ``top_smoke`` on the synthesized top).
* ``make pnr`` of all eleven units, ``bdg_ctl``, ``bdg_acq`` and ``bdg_ldp``
  at reduced sizes. Ten pass. ``bdg_llr`` misses hold in two attempts
  (then listed as ``pnr_llr_hold``, and closed by the layouts in "Layouts
  with the units' own insertion delays" below).
* ``make equiv`` of every routed unit, all eleven proved equal to the
  release's RTL, ``bdg_llr`` on its first layout of that RTL.
* ``make equiv-rtl UNIT=pll``, which proves the split carrier unit equal to
  the unit before the split.

We did not run the layout of the top, of ``bdg_ctl``, ``bdg_acq`` and
``bdg_ldp`` at full size, a simulation of a routed netlist or of any netlist
with timing, top-level tests other than ``top_smoke`` on the release's
netlist, or ``make model`` on the decoder pipeline model (the ring and bank
model was run after the change to the capture ring's release).

Residual-carrier PM mode
------------------------

The PM mode changed the RTL of ``bdg_ctl``, ``bdg_acq``, ``bdg_tim``,
``bdg_pll``, ``bdg_dmp`` and ``bdg_out``. ``make synth`` of the full design
ran on commit ``1a250b4``, whose synthesized RTL is that of the PM landing
(later commits add checker assertions and tests only), with three threads on
a machine shared with the tests:

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
   * - Cells, registers, area
     - 516,594 cells, 113,574 registers, 524,046 um² (release: 501,747,
       111,259, 510,933 um²)
   * - Synthesis estimate of the layout
     - +275 ps, latest path in the acquisition unit's chip timing
       (``u_acq/u_post.u_chip``, a 38-bit add)
   * - Synthesis path report
     - -27.8 ps (total -61.6 ps) on the timing unit's midpoint interpolator,
       ``u_tim/u_mid.mu_pipe`` to ``u_tim/u_mid.s4_low_i``, a path the PM
       mode did not change (release: +60.7 ps)
   * - OpenSTA on the synthesized netlist
     - +418.6 ps, no negative slack (release: +474 ps)

The path report's miss was in the timing unit, which has since been
pipelined further (below). The unit
runs before the landing gave ``make synth SYNTH_UNIT=acq`` +396.5 ps and
``make synth SYNTH_UNIT=pll`` +107.5 ps in the path report (+436 ps in
OpenSTA), both at the slow corner.

A path report of the full design before the change below showed the carrier
unit's NCO at -0.5 ps, at ``u_pll/u_nco.carry_theta[0]``, the carry out of
the low half of the phase add. That path started at the count of symbols taken, whose comparison
with the loop delay chose between the loop terms and zero ahead of the
three-input add. The choice is now a flag that is registered when the symbol
is taken, from the same count, so the NCO computes the same values in the
same clocks (commit ``8201006``). ``make synth SYNTH_UNIT=pll JOBS=2`` shows
no miss in the carrier unit before or after the change:

.. list-table::
   :header-rows: 1

   * - Figure
     - ``091a0eb``
     - ``8201006``
   * - Cells, registers
     - 36,112, 7,307
     - 36,028, 7,308
   * - Path report, worst path
     - +68.2 ps
     - +74.4 ps
   * - Path report, ``u_nco.carry_theta[0]``
     - +161.4 ps, from ``u_nco.accepted[2]``
     - +207.2 ps, from ``u_nco.need_error``
   * - OpenSTA on the netlist
     - +401.3 ps
     - +423.7 ps

``make synth JOBS=2`` of the full design on commit ``e0bdb93``, whose RTL is
that of ``8201006``, gave these figures:

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
   * - Cells, registers, area
     - 515,984 cells, 113,575 registers, 524,027 um²
   * - Synthesis estimate of the layout
     - +288 ps, latest path in ``u_acq/u_post.u_chip``
   * - Synthesis path report
     - +55.4 ps, no negative slack, worst path ``u_tim/u_mid.mu_pipe`` to
       ``u_tim/u_mid.s6_high_q``; ``u_pll/u_nco.carry_theta[0]`` is not among
       the 500 worst endpoints, the last of which has +251.6 ps
   * - OpenSTA on the synthesized netlist
     - +434.7 ps, no negative slack; +657.0 ps at
       ``u_pll/u_nco.carry_theta[0]``

Since ``1a250b4`` the synthesized RTL has changed only in the carrier unit's
NCO (the checkers are not synthesized). The timing unit's midpoint path, which
missed by 27.8 ps in the path report of ``1a250b4``, met the clock in this run.

To show that the change keeps the unit's behaviour, ``scripts/pll_trace.py
run`` records, under the simulator, every clock in which the carrier unit's
outputs (input and descriptor ready, header ready, output valid, symbol,
burst id and descriptor) or the NCO's phase, frequency, rate and quarter
turns change, from the first reset on. ``scripts/pll_trace.py compare``
compares two such runs line by line. The same testbenches were run on a tree
of ``091a0eb`` and on one of ``8201006``, which differ only in the NCO file:
the 19 carrier-unit tests and ``top_smoke``, ``top_pm_n1``, ``top_pm_n8`` and
``top_pm_chip_slip``. All 23 traces were identical, 1,027,442 lines over
1,711,755 clocks. Note that ``top_smoke`` sends no burst data through the
carrier unit (one entry is missed and the other is a configuration error, so
both pass as skipped bursts), and its trace holds only the reset and two
START and END pairs.

The comparison can fail. A copy of the new NCO whose flag is set one symbol
early (a deliberate test bug, a loop delay of 7) changed every carrier-unit
trace of an earlier run of 18 tests, although all 18 tests passed on it.
``pll_loop_delay`` was added for that reason. It sends a noise-free burst
with a phase error and only the phase term of the loop, in PSK and in PM at
N = 2, and checks that symbols 0 to 7 leave at the seed's phase and that
symbol 8 is the first one turned. It fails on that copy and on a copy that
counts chips in place of symbols toward the loop delay (both deliberate test
bugs), and passes on the design.

``make equiv-rtl UNIT=pll REF=091a0eb JOBS=2`` gives no result for this
change. Both proofs ended with no answer (exit 2), the new RTL against the
earlier netlist after 923 s and the earlier RTL against the new netlist after
835 s. The checker found no run in which the two designs differ, but it also
found no relation between the registers, and 380 registers had no partner.
The new flag is the one register of the new netlist without a partner of the
same name. A first run of the target, stopped after 11 minutes of its first
proof, gave no answer either.

``make pnr`` on commit ``1a250b4``, with three threads a unit, took the default
port figure of the constraints (80 ps at BC, 140 ps at WC) for these units,
each below the unit's own tree, whose first flip-flops see the clock from the
latency given in the table:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Clock latency BC / WC
     - Setup WC / BC
     - Hold WC / BC
     - Router
     - ``make equiv``
   * - ``bdg_tim`` (pipelined, below)
     - 36,516
     - 95.3 / 156.4 ps
     - +401.2 / +685.2 ps
     - +25.3 / +21.7 ps
     - no violation, every net routed
     - equivalent, proof 40 s
   * - ``bdg_pll`` (``8201006``)
     - 43,618
     - 101.9 / 174.0 ps
     - +445.7 / +734.3 ps
     - +20.6 / +24.4 ps
     - no violation, every net routed
     - equivalent, proof 97 s
   * - ``bdg_dmp``
     - 30,963
     - 88.5 / 148.6 ps
     - +368.1 / +685.9 ps
     - +18.6 / +17.3 ps
     - no violation, every net routed
     - equivalent, proof 38 s
   * - ``bdg_out``
     - 25,845
     - 85.8 / 145.1 ps
     - +553.6 / +768.1 ps
     - +21.1 / +21.6 ps
     - no violation, every net routed
     - equivalent, proof 13 s
   * - ``bdg_acq`` (``MAX_FFT=64``)
     - 74,747
     - 145.2 / 242.5 ps
     - +420.1 / +732.8 ps
     - +58.9 / +9.4 ps
     - no violation, every net routed
     - equivalent, proof 33 s
   * - ``bdg_ctl`` (``CODE_TABLE_DEPTH=256``)
     - 99,544
     - 154.7 / 263.6 ps
     - +420.9 / +722.8 ps
     - +54.4 / +21.7 ps
     - no violation, every net routed
     - equivalent, proof 59 s

The proofs take the reference's x as don't-care, as for the release.

The ``bdg_tim`` row is a later layout, on commit ``1baef3e``. The first
layout of the PM mode (34,829 cells, setup +354.2 / +733.5 ps, hold +22.6 /
+20.1 ps, proof 54 s) came from a netlist whose full-design path report
missed the clock in the midpoint interpolator and in the loop gain. In that
commit every multiply by mu in the interpolator, and every loop gain product,
was split into four short products (two halves of the operand against the
two bytes of mu or of the gain mantissa), which the following add stage sums
with the next term, and the gain mantissas were given registers of their own,
loaded one clock after START. The stage count, the 7-clock engine latency and
the 15-clock path from an on-time instant to its period did not change. The
figures of that commit:

.. list-table::
   :header-rows: 1

   * - Figure
     - Before
     - After
     - Target
   * - ``make synth SYNTH_UNIT=tim JOBS=2``: cells, path report
     - 28,342 cells, +32.7 ps
     - 29,628 cells, +31.3 ps (``u_ontime.s2_part``)
     - no negative slack
   * - ``make synth JOBS=2``: path report
     - -27.8 ps (total -61.6 ps), five timing unit endpoints and one of the
       carrier unit (-0.5 ps) below zero
     - +121.2 ps (``u_dmp/u_hdr.walsh``), no endpoint below zero, the timing
       unit's worst +132.4 ps (``u_tim/u_mid.s6_part``)
     - no negative slack
   * - ``make synth JOBS=2``: OpenSTA, cells
     - +418.6 ps, 516,594 cells
     - +491.7 ps, 516,548 cells
     - no negative slack
   * - ``make pnr PNR_UNIT=tim JOBS=2`` and ``make equiv EQUIV_UNITS=tim
       JOBS=2``
     - see above
     - the ``bdg_tim`` row
     - as for every unit

The worst endpoint of the unit's own synthesis is in the first product
stage, before and after. After the change its path starts at a coefficient
register that synthesis merged between the two engines, so it drives the
products of both. Both runs before the change were on commit ``091a0eb``,
whose RTL differs from ``1a250b4`` only in checker files of the carrier
unit, and the full design gave the same figures as in the first table. The
five timing unit endpoints below zero were ``u_mid.s4_low_i`` (-27.8 ps),
``g5_ki_high`` (-20.7 ps, from the START descriptor), ``u_mid.s4_high_q``
(-6.2 ps), ``u_mid.s6_low_q`` (-5.8 ps) and ``u_mid.s4_high_i`` (-0.5 ps).

The assertion ``a_gain_current`` of the unit's checker requires the gain
registers to match the START descriptor whenever a loop error reaches them.
On a copy of the RTL with ``kp_mant`` never loaded, a deliberate test bug,
tim_track failed on that assertion under both simulators.

The change must not move any output by a value or a clock. We traced the
unit cycle by cycle with ``scripts/tim_trace.py`` (accepted samples and
descriptors, both engines' outputs, loop errors, periods taken, output
symbols and descriptors with ``res.tim_rate``), on ``091a0eb`` and on
``1baef3e``, in every test of ``dv/tim/tests.list`` and
``dv/loop/tests.list`` and in top_smoke, top_main_path, top_pm_n1,
top_pm_n8, top_pm_mixed and top_random_1. Under each simulator all 25 pairs
of traces were identical, 35.0 million lines under Verilator and 34.9
million under the simulator. Between the two simulators the script reports
24 of the 25 pairs as different. In the two pairs we looked at (tim_track
and loop_jitter_target), the first difference is in the values of the first
symbol at the same clock, so the stimulus differs between the simulators.
The same tests pass under both simulators on ``1baef3e``.

The carrier unit's row comes from ``make pnr PNR_UNIT=pll JOBS=2`` and
``make equiv EQUIV_UNITS=pll JOBS=2`` on commit ``8201006``, with the NCO
change above. On ``1a250b4`` the same unit gave 44,656 cells, first clock
arrivals of 107.1 / 174.9 ps, setup +458.1 / +733.5 ps, hold +44.0 / +23.6 ps
and a proof of 52 s.

Full design after the timing and carrier changes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The path report of the full design moves by tens of picoseconds from one
synthesis run to the next whenever some unit's RTL changes, because
synthesis trades the spare time of every path for area. A path that sits
near zero in one run can miss in the next although its own logic is the
same. These are the full-design runs (``make synth JOBS=2``, slow corner,
425 MHz) since the PM landing:

.. list-table::
   :header-rows: 1

   * - RTL
     - Path report
     - OpenSTA
   * - PM landing (``1a250b4``)
     - -27.8 ps, timing unit midpoint interpolator
     - +418.6 ps
   * - carrier NCO change only (``e0bdb93``)
     - +55.4 ps
     - +434.7 ps
   * - timing unit change only (``1baef3e``)
     - +121.2 ps
     - +491.7 ps
   * - both changes, the RTL of this release (``e8956ea``)
     - -15.8 ps (total -31.5 ps) at ``u_cap/u_writer.dropped[30]`` and
       ``dropped[190]`` from ``u_cap/pending_tail[0]``, a capture unit path
       that no change touched
     - +463.7 ps, no negative slack

The last run gave 516,900 cells, 113,831 registers and 524,157 um², and a
synthesis estimate of the layout of +256 ps. A second attempt pipelined the
capture writer on a separate branch. It registered the pending count and
kept the open window's drop count in a register of its own, with the unit's
port traces unchanged over the capture tests and four top-level tests. The
unit's own path report went from -19.5 ps to +2.1 ps, but the full design's
path report then missed by 36.2 ps (total -70.9 ps) in the carrier unit's
grouping search (``u_pll/u_group.abs_i[28]`` from ``scan_index[2]``) and by
0.3 ps in the demapper, paths that change had not touched, and the capture
unit's layout missed hold at BC by 18.7 ps on its outputs. That change was
not taken. The miss of -15.8 ps stood after two attempts and was listed as
``synth_cap_writer_path`` (for the change that followed, see "Capture writer
drop count" below). OpenSTA on the same netlist meets the clock in
every run.

``make gates JOBS=2`` on the release's RTL (``966ad1b``, whose RTL is that
of ``e8956ea``) built the same netlist, and the reset check (640 checks) and
``top_smoke`` passed on it. ``make gates-sim GATES_TEST=top_pm_n1 JOBS=2``
then passed on that netlist too (72 checks, 902 s on a loaded machine).

``bash .ci/run`` on a clean clone of ``d778b4a``, the last commit of the
PM landing with RTL, tests or scripts, passed in 1,397 s with an empty home
folder on eight cores with nothing else running: 370 test runs passed with
none failing, 98.9% of lines and 98.4% of branches, 81 of 81 cover points,
every formal task and planted fault, and 46 mutant rows with two survivors
listed as known issues.

``make gates JOBS=2`` ran at full size on commit ``091a0eb``, whose
synthesized RTL is that of ``1a250b4``, with two threads on a machine shared
with other jobs. Synthesis gave the same figures as ``make synth`` above.
PM tests then ran on the same netlist by ``make gates-sim
GATES_TEST=<test> JOBS=2``, each after the reset check again:

.. list-table::
   :header-rows: 1

   * - Step
     - Result
     - Time
   * - Synthesis of ``bdg_top``
     - 516,594 cells, 113,574 registers, 524,046 um², path report slack
       -27.8 ps (``synth_tim_midpoint_path``), estimate +275 ps
     - about 209 s
   * - Reset check, one clock of reset
     - passed, 640 checks, all ten outputs known in each of the 64 clocks
     - 7.5 s
   * - ``top_smoke``
     - passed, 79 checks
     - 7.5 s
   * - ``make gates`` in all
     - passed
     - 226 s
   * - ``top_pm_n1``
     - passed, 72 checks, both codewords of the N = 1 burst decoded
     - 331 s (342 s with the reset check)
   * - ``top_pm_qpsk_header``
     - passed, 91 checks, the burst with a QPSK entry ended with no frames
       and its status flag set, the next burst decoded with two frames
     - 1,399 s (1,409 s with the reset check)
   * - ``top_pm_mixed``
     - passed, 256 checks, PSK, PM at N = 2, PSK and PM at N = 16 back to
       back, each burst decoded with two frames
     - 1,896 s (1,904 s with the reset check)

The simulator's RTL runs of the same tests (``dv/run_tests.py --test <test>
--sim sim``, 12.2 s for ``top_pm_n1``, 26.1 s for ``top_pm_qpsk_header``
and 26.6 s for ``top_pm_mixed``) printed the same lines as the netlist runs,
with the same checks and the same status records, field for field.

Once ``make gates-sim`` had been split out of it, ``make gates JOBS=2`` ran
again on commit ``2ffc0e4``, whose synthesized RTL is the same. It built a
netlist with the same figures, and the reset check (640 checks) and
``top_smoke`` (79 checks) passed, in 176 s in all.

``make model JOBS=2`` ran on the models of commit ``6a638e6`` and passed in
219 s (see *Protocol models*, section "Results"). Its ring and bank model now
has bursts that are replayed and then end with no codeword, which is what the
demapper does with a PM burst whose header names a QPSK entry, and bursts of
two codewords. ``make model-faults`` found each of its five deliberate test
bugs in copies of that model (*Protocol models*, section "Planted faults").

Not run for the PM mode: the other PM tests and the other top-level tests on
the netlist.

Capture writer drop count
-------------------------

The full design's path report missed by 15.8 ps at the capture writer's drop
counts (see "Full design after the timing and carrier changes"). Each entry
of the window queue has a count of the samples its window dropped, and the
writer incremented it in the same clock as the ring's room decision, through
the select of the opening entry from the queue of waiting windows. The count
is read only once, when the replay stops the window and writes it into the
END descriptor. The writer therefore registers each drop with its entry and
adds it one clock later. The replay's stop can come in the clock right after
the window's last drop, so the read forwards a pending add to the entry it
reads. The checker asserts that a pending add never meets the opening of its
entry (``a_drop_add_open``) and covers the forwarded read
(``c_drop_forward``).

The records must stay bit-exact. These runs were made on the change
(commit ``4e3f6e2``):

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - ``dv/run_tests.py --unit cap --sim both --jobs 2``
     - 28 of 28 passed (14 tests, both simulators)
   * - ``dv/run_tests.py --test top_gaps_overrun --test top_cap_min_guard
       --test top_ring_wrap --jobs 2``, once with ``--sim verilator`` and
       once with ``--sim sim``
     - 6 of 6 passed (272, 181 and 192 checks under each simulator). In
       ``top_gaps_overrun`` three records report an overrun, with 11,744
       dropped samples under Verilator and 11,756 under the simulator, each
       equal to the overrun counter of the register map
   * - ``make -C formal`` with ``cap_replay/bmc``, ``cap_replay/reads``,
       ``cap_replay/cover`` and the three capture faults
     - passed (1,267 s, 203 s and 90 s on a loaded machine), every fault
       caught
   * - ``make equiv-rtl UNIT=cap REF=1eb34ef JOBS=2``
     - no answer in either direction (exit 2 after 1,156 s and 431 s), which
       is not a pass. The checker found no relation between the registers.
       The new counts lag the old ones by a clock, so they have no partner

The capture testbench compares the drop counts of all END descriptors,
summed, with the overrun events, which the writer reports on its own path. The forwarded
read happens once in ``cap_margin_start_outside`` and once in
``cap_margin_mid_word_end``, as a probe bound on the design outside the
testbench counted. On a copy of the writer without the forward (a deliberate
test bug), both tests fail by one sample (523 dropped samples in the END
against 524 events, and 482 against 483). Apart from ``top_gaps_overrun``,
the top-level tests require a drop count of zero in every status record.

Synthesis
~~~~~~~~~

The unit alone, by ``make synth SYNTH_UNIT=cap JOBS=2``, on a tree of
``1eb34ef`` and on ``4e3f6e2``:

.. list-table::
   :header-rows: 1

   * - Figure
     - ``1eb34ef``
     - ``4e3f6e2``
   * - Cells, registers
     - 29,364, 7,349
     - 29,145, 7,350
   * - Path report
     - -19.5 ps at ``u_writer.dropped[223]`` from ``pending_head[2]``
     - +135.1 ps at ``u_replay_reader.index[32]``
   * - Synthesis estimate of the layout
     - +249 ps
     - +235 ps
   * - OpenSTA on the netlist
     - +493.5 ps
     - +466.8 ps

The full design, by ``make synth JOBS=4``. The first column repeats the run
on ``e8956ea`` above, whose RTL is that of ``1eb34ef``:

.. list-table::
   :header-rows: 1

   * - Figure
     - ``e8956ea`` (``JOBS=2``)
     - ``4e3f6e2``
   * - Cells, registers, area
     - 516,900, 113,831, 524,157 um²
     - 517,049, 113,832, 524,155 um²
   * - Path report
     - -15.8 ps (total -31.5 ps) at ``u_cap/u_writer.dropped[30]`` and
       ``dropped[190]``
     - -32.4 ps (total -43.3 ps) at ``u_dmp/u_snr.s3_power_sq[39]`` and
       ``s3_power_sq[38]`` (-10.9 ps), both from ``u_dmp/u_snr.s2_power[13]``.
       No capture unit endpoint is among the 500 worst, the last of which has
       +182.8 ps
   * - Synthesis estimate of the layout
     - +256 ps
     - +252 ps
   * - OpenSTA on the synthesized netlist
     - +463.7 ps
     - +408.1 ps, from ``u_dmp.u_snr.blk_s4[0]`` to ``snap_s4[39]``

On the main line of that time the new miss was the demapper's SNR squarer,
which formed the square of the scaled power (21 by 21 bits) in one clock.
The change did not touch that unit.

The change was then merged with the main line and the full design
synthesized again by ``make synth JOBS=4``. The first two runs were on trees
of a trial merge with the main line at the commit named, and the last on
the merge commit ``11c421a`` (main line ``972458c``), whose RTL is that of
the second run. That run gave the same netlist, so its figures are the
final ones. Between them the demapper's SNR estimate was rebuilt, and the
carrier unit changed.

.. list-table::
   :header-rows: 1

   * - Figure
     - with ``b308c7b``
     - with ``315798e``, and ``11c421a``
   * - Cells, registers, area
     - 519,108, 113,951, 524,320 um²
     - 520,227, 114,021, 524,412 um²
   * - Path report
     - +99.7 ps at ``u_tim/period_queue[1][33]``, no negative slack
     - -13.6 ps (one endpoint) at ``u_pll/u_detector.d9_high[2][24]`` from
       ``u_pll/u_detector.d8_error[4]``, the next at +24.8 ps
   * - Worst capture unit endpoint in the path report
     - +180.4 ps at ``u_cap/u_writer.stored_len[254]``
     - +215.4 ps at ``u_cap/u_replay_reader.index[25]``
   * - Synthesis estimate of the layout
     - +318 ps
     - +279 ps
   * - OpenSTA on the synthesized netlist
     - +479.1 ps, from ``u_pll.u_group.corr_known`` to
       ``metric_i[3][29]``
     - +439.2 ps, from ``u_acq.u_post.u_chip.square_re[0]`` to ``x[36]``

The final miss is in the carrier unit's loop gain products. The register
``d8_error`` drives the products of every gain with a fan-out of 40 and
then 54, so the multiply starts 642 ps after the edge. The change did not
touch that unit, whose grouping search has +95.4 ps in the same report. As
with the earlier misses, the path report moves by tens of picoseconds with
any change elsewhere in the design, and the capture writer's path now
lies far from it.

Layout
~~~~~~

``bdg_cap`` was laid out at full size by ``make pnr PNR_UNIT=cap JOBS=3`` on
``4e3f6e2``, first with the unit's hold repair aimed at 20 ps as the layout
settings give it, then twice more with the aim raised on the command line
(``HOLD_SLACK_MARGIN=40`` and ``60``). ``make pnr-arrival PNR_UNIT=cap`` ran
on each layout. Up to ``11c421a`` the unit's sources changed only by a
package constant that it does not use. Cells are standard cells after
layout, fill excluded, and slacks are the worst by OpenSTA on the routed
netlist with its parasitics. Every layout routed with no violation and no
unrouted net.

.. list-table::
   :header-rows: 1

   * - Hold repair aim
     - Cells
     - Setup WC / BC
     - Hold WC / BC
     - Hold total at BC
     - Flip-flop clock at BC, early / late
     - Worst hold from an input
     - Result
   * - 20 ps
     - 141,191
     - +270.7 / +703.9 ps
     - +70.0 / -3.9 ps
     - -27.7 ps
     - 282.6 / 292.5 ps
     - +171.7 ps
     - failed
   * - 40 ps
     - 139,281
     - +246.8 / +672.2 ps
     - +87.0 / -2.8 ps
     - -24.3 ps
     - 282.7 / 292.6 ps
     - +179.5 ps
     - failed
   * - 60 ps
     - 151,426
     - +207.0 / +621.2 ps
     - +121.6 / -5.1 ps
     - -65.1 ps
     - 281.6 / 291.9 ps
     - +149.1 ps
     - failed

In all three the worst hold paths at BC run from the replay descriptor
register to the output ``replay.desc`` (bits 360, 315 and 447 the worst),
through an inverter and the output buffer and no hold buffer. The output's
minimum delay asks the data to stay until 350 ps after the edge (50 ps plus
the unit's figure of 300 ps at BC), but these registers see the clock at
288 to 289 ps, and the launch adds only some 57 ps. The repair after global
routing ended with every endpoint at or above its aim in each run, and it
did not buffer these outputs at any aim, so its estimate of them before
detailed routing lies more than 60 ps above the routed figure. Raising the
aim therefore only adds buffers elsewhere (hold repair after the clock tree
12,261, 13,113 and 21,810 buffers) and costs setup.

The unit's tree came out about 30 ps shorter at BC than in its last passing
layout (flip-flops from 322.8 ps), and its earliest flip-flop now sees the
clock 17 ps before the figure in the constraints. This is the drift that
``pnr_insertion_delay_drift`` describes. After two attempts the miss is
listed as ``pnr_cap_hold_outputs``, with -2.8 ps at BC as the best figure.
A lower figure for this unit in the constraints would give these outputs
the same amount of hold slack and take it from the inputs, which have at
least +149.1 ps. That is a change of the constraints and was not made
here.

``make equiv EQUIV_UNITS=cap JOBS=2`` proved the routed netlist of the third
layout (aim 60 ps) equal to the RTL of ``4e3f6e2``: equivalent, proof 35 s
(42 s in all), with the reference's x as don't-care. The other two layouts
were not proved.

Not run for this change: ``make gates``, the mutant table (``make
mutants``), ``make coverage`` and the other top-level tests.

Carrier detector gain products
------------------------------

The full design's last miss after the capture change was in the carrier
unit's detector (see "Capture writer drop count"). Each bit of the detector
output ``d8_error`` fed the high and low halves of all three gain products,
a fan-out of about 54, and the path from ``d8_error[4]`` to
``d9_high[2][24]`` missed by 13.6 ps. The detector now registers its output
once per gain, and each copy feeds only the two halves of its own gain. The
stages and the latency are unchanged. Synthesis joins equal registers, so
the copies carry the ``keep`` attribute. All three survive in the
synthesized netlist as 54 flip-flops (``u_pll/u_detector.d8_error[0]`` to
``d8_error[2]``).

The unit's outputs must stay bit-exact. ``scripts/pll_trace.py run`` traced
all 29 carrier-unit tests and ``top_smoke``, ``top_pm_n1``, ``top_pm_n8``
and ``top_pm_chip_slip`` under the simulator, once on a tree of the main
line (``a0e3ef0``) and once on the change (``cbc188e``). All 33 traces
were identical, 62,193,137 lines over 63,197,711 clocks, by
``scripts/pll_trace.py compare`` and, for ``pll_pm_search_n16`` and
``pll_pm_search_n8``, by ``cmp``. The four statistical ``pll_pm_search_*``
tests account for most of that.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - ``dv/run_tests.py --unit pll --sim both --jobs 3``
     - 58 of 58 passed (29 tests, both simulators)
   * - ``make lint``
     - passed

The full design was synthesized by ``make synth JOBS=4`` on ``cbc188e``.
The first column repeats the run on ``11c421a`` above, whose RTL is that of
``a0e3ef0``.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``11c421a``
     - ``cbc188e``
   * - Cells, registers, area
     - 520,227, 114,021, 524,412 um²
     - 519,322, 114,057, 524,400 um²
   * - Path report
     - -13.6 ps (one endpoint) at ``u_pll/u_detector.d9_high[2][24]`` from
       ``u_pll/u_detector.d8_error[4]``
     - +69.0 ps, no negative slack, worst path
       ``u_tim/u_ontime.mu_pipe[4][10]`` to ``s6_part[1][2][19]``. No
       detector endpoint is among the 500 worst, the last of which has
       +239.3 ps
   * - Synthesis estimate of the layout
     - +279 ps
     - +284 ps
   * - OpenSTA on the synthesized netlist
     - +439.2 ps
     - +436.5 ps, from ``u_acq.u_mag.square_im[0]`` to
       ``square_sum[35]``, and +715.4 ps at ``u_detector.d9_high[2][24]``

With this run the full design's path report has no negative slack, and
``synth_cap_writer_path`` is no longer a known issue. The unit was not laid
out again, and neither ``make equiv`` nor ``make gates`` was run for this
change.

Layouts with the units' own insertion delays
--------------------------------------------

The decoder, the LLR unit, the front end and the DMA unit were laid out on
commit ``091a0eb`` with the figures that the constraints hold for them (see
*Synthesis and timing*, section "Port delays with the clock insertion
delay"), by ``make pnr PNR_UNIT=<unit> JOBS=2``, and ``bdg_ldp`` with
``PNR_SMALL=1`` (``MAX_Z=128``, ``CODE_TABLE_DEPTH=256``). Two layouts ran at
a time, on three cores of a machine shared with other jobs. Cells are
standard cells after layout, fill excluded. Slacks are by OpenSTA on the
routed netlist with its parasitics. Each unit was then proved by ``make
equiv EQUIV_UNITS=<unit> JOBS=2`` at the sizes of its layout. The LLR unit
was laid out twice, first with its hold repair aimed at zero slack and then,
on the same RTL and SDC, at 5 ps (the layout settings' hold margin).

.. list-table::
   :header-rows: 1

   * - Unit
     - L in the SDC (BC / WC)
     - Cells
     - Setup WC / BC
     - Hold WC / BC
     - Total negative slack
     - Router
     - ``make pnr``
     - ``make equiv``
   * - ``bdg_ldp`` (reduced)
     - 295 / 510 ps
     - 174,254
     - +389.0 / +719.5 ps
     - +39.5 / +11.0 ps
     - none
     - no violation, every net routed, no antenna violation
     - passed
     - equivalent, proof 108 s (192 s in all)
   * - ``bdg_llr``, repair at 0 ps
     - 230 / 385 ps
     - 121,337
     - +338.7 / +638.8 ps
     - +49.4 / -0.2 ps
     - hold at BC -0.2 ps, one endpoint
     - no violation, every net routed, no antenna violation
     - failed
     - equivalent, proof 73 s (97 s in all)
   * - ``bdg_llr``, repair at 5 ps
     - 230 / 385 ps
     - 121,004
     - +283.1 / +627.4 ps
     - +57.5 / +3.0 ps
     - none
     - no violation, every net routed, no antenna violation
     - passed
     - equivalent, proof 26 s (35 s in all)
   * - ``bdg_fe``
     - 115 / 205 ps
     - 88,510
     - +774.3 / +883.0 ps
     - +48.2 / +15.5 ps
     - none
     - no violation, every net routed, no antenna violation
     - passed
     - equivalent, proof 106 s (124 s in all)
   * - ``bdg_dma``
     - 80 / 140 ps
     - 17,813
     - +473.5 / +723.8 ps
     - +49.2 / +18.6 ps
     - none
     - no violation, every net routed, no antenna violation
     - passed
     - equivalent, proof 6 s (10 s in all)

The proofs of ``bdg_ldp``, ``bdg_llr`` and ``bdg_dma`` take the reference's
x as don't-care, and that of ``bdg_fe`` leaves it free, as ``make equiv``
chooses from the reference's findings.

The clock trees of the same runs, as the clock latency lines of ``make pnr``
give them (each clock pin's late arrival), are below. Every figure in the
SDC lies below the earliest flip-flop of its unit's new tree, by the margin
in the last column.

.. list-table::
   :header-rows: 1

   * - Unit
     - Flip-flops at BC
     - Flip-flops at WC
     - RAM macros at BC
     - RAM macros at WC
     - Figure below the tree (BC / WC)
   * - ``bdg_ldp`` (reduced)
     - 306.5 to 343.6 ps
     - 516.6 to 569.5 ps
     - 157.4 to 333.7 ps
     - 260.1 to 553.3 ps
     - 11.5 / 6.6 ps
   * - ``bdg_llr``, repair at 0 ps
     - 234.0 to 266.5 ps
     - 399.8 to 439.3 ps
     - 237.4 to 266.4 ps
     - 400.0 to 445.6 ps
     - 4.0 / 14.8 ps
   * - ``bdg_llr``, repair at 5 ps
     - 233.0 to 263.0 ps
     - 395.5 to 431.3 ps
     - 236.3 to 265.6 ps
     - 399.8 to 438.8 ps
     - 3.0 / 10.5 ps
   * - ``bdg_fe``
     - 128.5 to 140.6 ps
     - 214.9 to 227.8 ps
     - none
     - none
     - 13.5 / 9.9 ps
   * - ``bdg_dma``
     - 133.1 to 143.5 ps
     - 236.1 to 245.0 ps
     - 74.5 to 112.8 ps
     - 115.7 to 193.5 ps
     - 53.1 / 96.1 ps

The decoder, the front end and the DMA unit pass at both corners, and so
does the LLR unit with its repair aimed at 5 ps. The decoder's worst hold
at BC is on an output, from
``u_core.u_pass2.u_rotate.data_out[463]`` to the port ``bank.wr_data[463]``,
and its worst setup at WC runs from the input ``in_tok.kind[0]`` to
``iter_cap[0]``. Its hold repair needed 12,399 buffers after the clock tree
and 5,770 after global routing. The worst hold paths at BC of the front end
(``u_halfband.bypass_q``) and of the DMA unit (``u_issue.size_slot_q[44]``
to ``u_issue.ring_size_slot[12]``) run between registers. The DMA unit's
tree came out 49 ps longer at BC than in its last layout (flip-flops from
84.1 ps), so its figure of 80 ps now lies 53 ps below it.

With its repair aimed at zero, the LLR unit missed hold at BC by 0.2 ps at
one endpoint, on a path inside the unit that the port delays do not touch,
from the register
``u_banks.ram_wr_data[1303]`` to the write data pin ``wdata_in[23]`` of the
bank RAM macro ``u_banks.g_bank[2].u_ram.g_macro.u_tiled.g_row[5].g_col[0].u_macro``.
The macro's clock arrives 45.5 ps after the register's (265.1 ps against
219.6 ps) and the macro asks for 50 ps of hold. The next nine endpoints of
the report were pins of the same bank's macros, with +0.4 to +2.7 ps. The
ports passed with +9.1 ps on the worst output (``dec_tok.desc[149]``),
where the layout before missed by 12.8 ps, and +107.4 ps from the worst
input, as ``make pnr-arrival`` gives them below. The hold repair needed
15,709 buffers after the clock tree and 4,165 after global routing, within
its limit. Setup was met and WC hold passed.

The LLR unit was therefore laid out again with its hold repair aimed at
5 ps, which the layout settings now hold for it. The margin sets only what
the repair aims at, and every check still times against zero. The repair
needed 14,873 buffers after the clock tree and 4,485 after global routing,
within its limit. The same path is now the worst at BC, with +3.0 ps, and
the worst output has +5.3 ps (``dec_tok.desc[305]``). Its worst setup at WC
runs from the input ``in_link.desc_valid`` to the output ``in_link.ready``
through the unit. This is the LLR unit's passing layout.

The tree figures above, like those the SDC was read from, take each clock
pin's late arrival. A register that launches data sees its early arrival,
which is lower, so we also ran ``make pnr-arrival PNR_UNIT=<unit>`` on each
layout. It times the same netlist, parasitics and SDC at BC, and gives the
early arrivals and the worst hold to an output and from an input:

.. list-table::
   :header-rows: 1

   * - Unit
     - L(BC) in the SDC
     - Early arrival at BC
     - Worst hold to an output
     - Worst hold from an input
   * - ``bdg_ldp`` (reduced)
     - 295 ps
     - 294.8 to 330.1 ps
     - +11.0 ps (``bank.wr_data[463]``)
     - +52.6 ps (``rst_n`` to ``in_tok.ready``)
   * - ``bdg_llr``, repair at 0 ps
     - 230 ps
     - 215.8 to 245.6 ps
     - +9.1 ps (``dec_tok.desc[149]`` from ``end_desc[149]``)
     - +107.4 ps (``in_link.desc[917]`` to ``in_link.ready``)
   * - ``bdg_llr``, repair at 5 ps
     - 230 ps
     - 214.7 to 242.1 ps
     - +5.3 ps (``dec_tok.desc[305]`` from ``end_desc[305]``)
     - +128.1 ps (``ldp_bank.wr_data[531]`` to ``u_banks.ram_wr_data[531]``)
   * - ``bdg_fe``
     - 115 ps
     - 114.9 to 127.2 ps
     - +54.8 ps (``rst_n`` to ``s_axis_iq_tready``)
     - +54.8 ps (the same path)
   * - ``bdg_dma``
     - 80 ps
     - 120.6 to 131.9 ps
     - +54.2 ps (``ctl.err_addr[23]``)
     - +41.4 ps (``rec.data[97]`` to a write data pin of a RAM macro)

In the chip the register on the far side of an input launches at its own
early arrival. For the LLR unit that can be up to 15.3 ps before its figure,
and for the decoder and the front end 0.2 ps and 0.1 ps before, if the
neighbour's tree is like the unit's own. The minimum input delays are then
optimistic by that much. Every input still has at least +41.4 ps of hold
slack at BC, well above it, but the margin is not part of the figures (see
``pnr_insertion_delay_drift``).

Layouts of the PM closure changes
---------------------------------

The PM closure changed the RTL of three units. In the demapper the preamble
SNR estimate now works on the complex amplitude, the fourth-moment square is
split over two clocks and every codeword that lost LLRs is flagged as
truncated. The control unit's profile check takes the PM window rule. The
carrier unit takes its half turn from the carrier check, sets a data sign
from the grouping searches and moves its PM lock windows.

The demapper and the control unit were laid out on commit ``b308c7b`` and
the carrier unit on commit ``c7ade42``, which merges its final RTL, by
``make pnr PNR_UNIT=<unit> JOBS=3`` (``bdg_ctl`` with ``PNR_SMALL=1``, as
before). All three take the default port figure of the constraints (80 ps
at BC, 140 ps at WC). The first two layouts ran side by side on a machine
shared with other jobs. From synthesis to the timing check they took 2.5
minutes (``bdg_dmp``), 4.5 minutes (``bdg_ctl``) and 4 minutes
(``bdg_pll``). Each unit was then proved by ``make equiv EQUIV_UNITS=<unit>
JOBS=3`` at the sizes of its layout.

Cells are standard cells after layout, fill excluded. Slacks are by OpenSTA
on the routed netlist with its parasitics, as ``make pnr`` reports them.

.. list-table::
   :header-rows: 1

   * - Unit
     - Sizes
     - Cells (``make pnr``)
     - Setup WC / BC (``make pnr``)
     - Hold WC / BC (``make pnr``)
     - Router (``make pnr``)
     - ``make equiv``
   * - ``bdg_dmp``
     - full
     - 31,930
     - +420.4 / +733.1 ps
     - +30.1 / +15.6 ps
     - no violation, every net routed
     - equivalent, proof 65 s (78 s in all)
   * - ``bdg_ctl``
     - reduced (``CODE_TABLE_DEPTH=256``)
     - 98,707
     - +643.8 / +813.7 ps
     - +59.5 / +24.8 ps
     - no violation, every net routed
     - equivalent, proof 94 s (118 s in all)
   * - ``bdg_pll``
     - full
     - 43,756
     - +441.2 / +737.1 ps
     - +32.4 / +22.7 ps
     - no violation, every net routed
     - equivalent, proof 78 s (89 s in all)

No negative slack was left at either corner, and ``make pnr`` passed all
three layouts. The proofs take the reference's x as don't-care. The worst
setup paths at WC lie in the demapper's SNR estimate (``u_snr.s4_power`` to
``u_snr.snap_s4``), from the control unit's input ``evt.overrun_samples[0]``
to its overrun counter, and in the carrier unit's detector
(``u_detector.d8_pre_gain`` to ``u_detector.d9_low``). The worst hold at BC
is on the demapper's output ``out_link.data[3]`` and between registers in
the other two units (``u_seq.close_parts`` to ``u_seq.win_close_target`` and
``u_derot.s2_valid`` to ``u_derot.s3_valid``).

``make pnr-arrival PNR_UNIT=<unit>`` on the same layouts gives the clock
arrivals at BC and the worst port hold:

.. list-table::
   :header-rows: 1

   * - Unit
     - Early arrival at BC
     - Late arrival at BC / WC (``make pnr``)
     - Worst hold to an output
     - Worst hold from an input
   * - ``bdg_dmp``
     - 77.8 to 86.0 ps
     - 89.8 to 97.9 / 147.9 to 156.0 ps
     - +15.6 ps (``c_llr[3]`` to ``out_link.data[3]``)
     - +42.6 ps (``rst_n`` to ``in_link.desc_ready``)
   * - ``bdg_ctl``
     - 119.3 to 131.1 ps
     - 134.3 to 146.3 / 221.9 to 239.0 ps
     - +45.3 ps (``u_seq.fe_ctl.close_cut`` to ``fe_ctl.close_cut``)
     - +73.2 ps (``s_axil_awvalid`` to ``u_axil.aw_full``)
   * - ``bdg_pll``
     - 87.0 to 95.4 ps
     - 99.5 to 108.6 / 162.6 to 170.3 ps
     - +26.3 ps (``fifo[2][14]`` to ``out_link.data[14]``)
     - +54.7 ps (``hdr.qpsk`` to ``u_layout.burst_qpsk``)

Note that the demapper's earliest flip-flop now sees the clock at 77.8 ps at
BC, 2.2 ps before the default figure of 80 ps. If a neighbour's tree is like
the demapper's own, its minimum input delays are optimistic by that much.
The worst input still has +42.6 ps of hold slack, well above it, but the
margin is not part of the figures (see ``pnr_insertion_delay_drift``).

The carrier unit was laid out again after its detector output was registered
once per gain (section "Carrier detector gain products"), on commit
``2e12f18``, by ``make pnr PNR_UNIT=pll JOBS=3`` on a machine shared with
other jobs. The layout has 43,703 cells, no router violation and every net
routed, worst setup +438.9 ps at WC and +745.9 ps at BC, and worst hold
+32.2 ps at WC and +25.0 ps at BC. ``make pnr-arrival PNR_UNIT=pll`` gives
an early arrival at BC of 86.3 to 94.6 ps, +25.0 ps of hold to an output
(``fifo[2][6]`` to ``out_link.data[6]``) and +56.7 ps from an input
(``in_link.desc[426]``). ``make equiv EQUIV_UNITS=pll JOBS=3`` proved the
routed netlist equal to the RTL (proof 31 s, 37 s in all). The table above
gives the layout of the RTL before that change.

Two-antenna combining
---------------------

Combining adds the combiner unit and changes the control and output units.
The front ends are the same unit, now instantiated twice. These runs were
made on the integrated RTL with the machine shared with other jobs.

.. list-table::
   :header-rows: 1
   :widths: 34 20 46

   * - Run
     - RTL
     - Result
   * - ``make synth JOBS=3``, first attempt
     - ``b2c1a08``
     - 684,353 cells, 146,554 registers, 636,762 um². Path report -97.4 ps
       (total -1,211.9 ps), worst at ``u_pll/u_group.arm_q[4][21]`` from
       ``side_hist[1][14]`` through a fan-out of 114, then the combiner's
       model products (``u_cmb.u_in.u_model.low_middle[1][30]`` -81.6 ps
       from ``rate[1][11]``, fan-out 41) and its rotator (-33.8 ps).
       OpenSTA +363.5 ps, no negative slack
   * - ``make synth JOBS=3``, second attempt
     - ``ddca7d6``
     - The combiner's model and rotator products now take copies of their
       operands. 684,872 cells, 146,664 registers, 636,797 um². Path report
       -34.7 ps (total -272.2 ps, 15 endpoints), worst at
       ``u_cmb.u_be.u_sub.u_wmul.high_low[24]``, then
       ``u_pll/u_detector.d4_iq_low[22]`` -34.2 ps, the input side's Farrow
       (-30.2 ps) and the demapper's SNR power (-17.3 ps). OpenSTA +373.7 ps,
       no negative slack
   * - ``make pnr PNR_UNIT=cmb PNR_SMALL=1 JOBS=3`` (``LINE_SAMPLES`` =
       1,024)
     - ``ddca7d6``
     - 87,759 cells, two macros (the delay lines), every net routed, no
       router violation. Setup +165.7 ps at WC and +746.2 ps at BC, hold
       +43.3 ps at WC and +14.0 ps at BC
   * - ``make pnr PNR_UNIT=ctl PNR_SMALL=1 JOBS=2``
     - ``d4ba237`` (the control unit's RTL is unchanged since)
     - 103,344 cells, every net routed, no router violation. Setup
       +507.5 ps at WC and +767.7 ps at BC, hold +63.1 ps at WC and
       +28.0 ps at BC
   * - ``make pnr PNR_UNIT=out JOBS=2``
     - ``d4ba237`` (the output unit's RTL is unchanged since)
     - 35,695 cells, every net routed, no router violation. Setup +591.7 ps
       at WC and +831.3 ps at BC, hold +22.8 ps at WC and +21.2 ps at BC
   * - ``make equiv EQUIV_UNITS="ctl out" JOBS=2``
     - the two layouts above
     - both routed netlists proved equal to their RTL (ctl at
       ``CODE_TABLE_DEPTH`` = 256, proof 75 s; out, proof 13 s)
   * - ``make equiv EQUIV_UNITS=cmb JOBS=2``
     - the combiner's layout above
     - the routed netlist proved equal to the RTL at ``LINE_SAMPLES`` = 1,024 (proof 66 s, 81 s in all)
   * - ``make gates GATES_TEST=top_cmb_two_rates_r2 JOBS=2``
     - ``ddca7d6``
     - the reset check from X passed (640 checks), and ``top_cmb_two_rates_r2`` (two combined windows at 50 and 25 Msym/s with the loops running) passed on the synthesized netlist (163 checks, 227 s)

The path report moves by tens of picoseconds from one synthesis run to the
next, as the section on the full design after the timing and carrier changes
explains. The first run's worst paths were fixed in the RTL: the combiner's
model and rotator products got their own operand registers. Synthesis merges
registers that hold the same value, so each copy holds the negated operand
and the product that reads it is subtracted instead of added. The second
run then met the clock in those paths, and its misses lie in paths that sat
near zero and moved, two of them in units that combining did not change.
After these two attempts the miss is listed as ``synth_full_path_report``
with its best figure, -34.7 ps. The constraint was not changed.

The full design was not laid out, and the combiner was laid out at a reduced
line length only.

The combining targets were run again on ``ddca7d6`` under the simulator
(``python3 dv/run_tests.py --unit cmb_targets --sim sim``, the runs of
``make test``), and the README gives these figures: combining gain worst
-0.18 dB with equal branches and -0.31 dB with branches 6 dB apart, loop
jitter 1.014 of the prediction, acquisition on the sum 200 of 200 with an RMS
frequency error of 0.096 bin and no false alarm in 200, the low-rate case
locked after 25 blocks at -0.05 dB, and the 1e5-symbol tracking run at
-0.37 dB in its worst segment. The page on the combining targets gives the
earlier runs on its own branch, which differ by up to 0.2 in the jitter
ratio and by hundredths of a dB elsewhere.

Descriptor outputs of the timing, carrier and demapper units
-------------------------------------------------------------

With the port budgets of the constraints (Synthesis and timing, "Port
budgets") each of ``bdg_tim``, ``bdg_pll`` and ``bdg_dmp`` had ``rst_n``
in the select of its 918-bit ``out_link.desc``, so all 918 bits were
feedthroughs, and the select was decoded from the state in the same clock.
Each unit now has a next-state function, and registers decoded from it
give ``desc_valid``, the descriptor select and, in the timing and carrier
units, a flag for a filled output FIFO that drives ``valid`` (the carrier
unit also registers ``hdr.ready``). ``rst_n`` still gates every valid and
ready, but not the descriptor. No handshake gained a clock.

The ports keep their values in every clock in which ``rst_n`` is high. The
descriptor can differ only in a clock in which ``rst_n`` is low, where no
descriptor is presented (``desc_valid`` is low), and then only in the first
clock of a reset, while the select registers still hold the state before
it.
``make equiv-rtl`` cannot pass on such a change, because it compares the
outputs in every clock, and it was not run. The evidence is the cycle
traces, taken on ``f0a8a32`` (before) and on the change, and compared:

.. list-table::
   :header-rows: 1

   * - Traces
     - Tests
     - Result
   * - ``scripts/tim_trace.py run --sim verilator`` and ``compare``
     - the 11 tests of the timing list but ``tim_farrow``, with
       ``loop_short`` and ``loop_pm_short``
     - 13 of 13 identical
   * - value-change trace of the demapper's outputs (``dv/dmp/trace.f``,
       ``+DMP_TRACE=FILE``), ``scripts/trace_compare.py --reset-mask 5``
     - the 11 tests of the demapper list
     - 11 of 11 the same, 225,154 clocks
   * - value-change trace of the carrier unit's outputs (``dv/pll/trace.f``),
       ``scripts/trace_compare.py --reset-mask 3``
     - the 25 tests of the carrier list but the four ``pll_pm_search_*``,
       and ``top_smoke`` with all three traces
     - 25 of 25 the same, 13,181,676 clocks. ``top_smoke`` the same in all
       three traces, but it runs only 827 clocks and passes four
       descriptors and no data through the timing unit

The traces of the demapper and the carrier unit hold every output in every
clock from the first reset on. ``--reset-mask`` leaves the descriptor field
out only in clocks in which ``rst_n`` is low. Without it the demapper
traces differ in 7 of 11 tests, each in the descriptor in reset clocks, as
the registers start from random values. The timing trace holds the
transfers of both links and the loop values, and only while ``rst_n`` is
high.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - ``dv/run_tests.py --unit tim --unit dmp --sim sim``
     - 23 of 23 passed
   * - ``dv/run_tests.py --unit pll --sim sim``
     - 29 of 29 passed
   * - the traced runs above under Verilator, with ``tim_farrow`` and
       ``loop_pm_seed_error``
     - all passed
   * - ``loop_short``, ``loop_pm_short`` and ``loop_pm_seed_error`` under
       the simulator
     - 3 of 3 passed
   * - ``make lint``
     - passed

The four ``pll_pm_search_*`` tests run under the simulator only (their
``@ci`` tag), and the loop targets were not run for this change.

The units were synthesized by ``make synth SYNTH_UNIT=<unit> JOBS=2`` on
both trees. The figures are OpenSTA's port paths after synthesis
(``sta_ports.rpt``) and synthesis's own estimate of the layout.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``bdg_tim``
     - ``bdg_pll``
     - ``bdg_dmp``
   * - Register to output, before
     - +207.1 ps, ``in_link.ready``
     - +211.8 ps, ``in_link.ready``
     - +154.3 ps, ``in_link.ready``
   * - Register to output, after
     - +415.9 ps, ``out_link.data[10]``
     - +322.6 ps, ``in_link.ready``
     - +278.2 ps, ``in_link.ready``
   * - Worst ``out_link.desc`` bit, before
     - +49.6 ps, from ``rst_n``
     - +42.7 ps, from ``rst_n``
     - +59.5 ps, from ``rst_n``
   * - Worst ``out_link.desc`` bit, after
     - +462.2 ps, from a register
     - +470.0 ps, from a register
     - +430.8 ps, from a register
   * - Input to output endpoints, before
     - 922
     - 923
     - 925
   * - Input to output endpoints, after
     - 4, worst +211.9 ps
     - 5, worst +214.0 ps
     - 7, worst +176.6 ps
   * - Estimate of the layout, before
     - missed by 18 ps
     - missed by 20 ps
     - met with 0 ps
   * - Estimate of the layout, after
     - met with 149 ps
     - met with 155 ps
     - met with 92 ps
   * - Cells and registers, before
     - 31,216 and 5,989
     - 35,687 and 7,414
     - 27,824 and 4,494
   * - Cells and registers, after
     - 29,714 and 5,992
     - 35,809 and 7,418
     - 26,160 and 4,497

The register-to-output paths met the output share before the change too,
with at least +154 ps. The descriptor bits were limited by the feedthrough
share from ``rst_n``, and in synthesis's estimate of the layout, which adds
a clock tree and port buffers, those paths were the latest of each unit.
The remaining feedthroughs are ``rst_n`` to the valids and readies and the
demapper's ``out_link.ready`` to ``in_link.ready``. The units were not laid
out again for this change.

Layouts under the period-sum port budgets
-----------------------------------------

The port budgets of the constraints now add up to one period on a path
between two units: the driving unit's output share is 0.25 T, the wire
allowance 0.20 T and the receiving unit's input share 0.55 T, and every path
from an input port to an output port of a unit gets a feedthrough share of
0.10 T (*Synthesis and timing*, section "Port budgets"). The clock insertion
figures are unchanged. Under the earlier budgets each port took 0.30 T, so a
unit had 0.70 T from a register to an output. It now has 0.25 T, plus the
amount by which its own clock tree at WC lies below its figure.

The RTL changed in the same round. A window of the front end and of the
combiner's back end ends at ``close_cut``. Control gives out its receive
reset register ``rx_rst_reg_n``, which the top joins with ``rst_n``, and
takes an entry whose start plus window delay lies below the compare lead as
missed. The DMA unit runs a reset request that is kept at the edge of
``reset_done`` as a second reset. The timing, carrier and demapper units
take their descriptor selects from registers (section "Descriptor outputs
of the timing, carrier and demapper units"). Three later changes were laid
out again. Control decides a missed entry on the head clock's counter, the
DMA reports a bus error once across a DMA reset that ends a halt, and the
LLR unit registers its bank and row selects a clock early.

Every unit was laid out by ``make pnr PNR_UNIT=<unit> JOBS=3``, with
``PNR_SMALL=1`` for ``bdg_ctl``, ``bdg_acq``, ``bdg_ldp`` and ``bdg_cmb``,
then timed at BC by ``make pnr-arrival PNR_UNIT=<unit>`` and proved by
``make equiv EQUIV_UNITS=<unit> JOBS=3`` at the sizes of its layout. Two
layouts ran at a time, at low priority, on a machine shared with other jobs,
so the wall times say little about the units. ``bdg_ctl``, ``bdg_fe``,
``bdg_cmb``, ``bdg_cap``, ``bdg_acq``, ``bdg_llr`` and ``bdg_out`` were laid
out on commit ``f0a8a32``, and the other five on ``b42047b``, which adds the
descriptor output change. Only the timing, carrier and demapper units differ
between the two. ``bdg_ctl`` was laid out again on ``870aa9c``, ``bdg_dma``
on ``aa10299`` and ``bdg_llr`` on ``6131536``, which hold those three
changes. ``bdg_fe`` was laid out again on ``c901618``, ``bdg_cmb`` on
``4aadc9c`` and ``bdg_tim`` on ``f7d2ff8``, which hold the AGC's clamp of a
negative sum and its restart rule, the combiner's seven-bit count of model
loads, and the timing unit's period floor of one sample. The RTL of every
unit on main is that of its last row below.
The capture unit's second layout ran on RTL that main does not hold
(described below).

The layouts in the earlier sections of this page and in *Synthesis and
timing* were made under the earlier port budgets, each at its own commit.
Each of those commits holds the constraints it was laid out with, and the
layout scripts have not changed since, so no patch is needed to run them
again.

Cells are standard cells after layout, fill excluded. Slacks are the worst
by OpenSTA on the routed netlist with its parasitics. The cell counts,
slacks and router figures come from ``make pnr``, the proofs from ``make
equiv``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Sizes
     - Cells
     - Setup WC / BC
     - Hold WC / BC
     - Router
     - ``make pnr``
     - ``make equiv``
   * - ``bdg_ctl``, on ``f0a8a32``
     - reduced (``CODE_TABLE_DEPTH=256``)
     - 101,906
     - +20.1 / +161.1 ps
     - +59.4 / +26.2 ps
     - no violation, every net routed
     - passed
     - equivalent, proof 85 s (107 s in all)
   * - ``bdg_ctl``, on ``870aa9c``
     - reduced (``CODE_TABLE_DEPTH=256``)
     - 101,267
     - +42.1 / +143.1 ps
     - +55.8 / +24.7 ps
     - no violation, every net routed
     - passed
     - equivalent, proof 157 s (200 s in all)
   * - ``bdg_fe``, on ``c901618``
     - full
     - 88,261
     - +192.3 / +214.4 ps
     - +35.8 / +16.9 ps
     - no violation, every net routed
     - passed
     - equivalent, proof 137 s (150 s in all)
   * - ``bdg_cmb``, on ``4aadc9c``
     - reduced (``LINE_SAMPLES=1024``)
     - 87,915
     - +82.9 / +176.7 ps
     - +48.4 / +15.9 ps
     - no violation, every net routed
     - passed
     - equivalent, proof 46 s (56 s in all)
   * - ``bdg_cap``, first layout
     - full
     - 130,387
     - -3.1 / +184.0 ps
     - +59.2 / -24.1 ps
     - no violation, every net routed
     - failed
     - equivalent, proof 18 s (28 s in all)
   * - ``bdg_cap``, second layout (RTL not on main)
     - full
     - not recorded
     - -346.7 / +120.4 ps
     - +135.0 / -1.6 ps
     - no violation, every net routed
     - failed
     - equivalent, proof 32 s (41 s in all)
   * - ``bdg_acq``
     - reduced (``MAX_FFT=64``)
     - 75,278
     - +84.0 / +163.3 ps
     - +59.2 / +10.3 ps
     - no violation, every net routed
     - passed
     - equivalent, proof 34 s (52 s in all)
   * - ``bdg_llr``, on ``f0a8a32``
     - full
     - 127,303
     - -292.9 / +125.1 ps
     - +54.5 / +8.3 ps
     - no violation, every net routed
     - failed
     - equivalent, proof 14 s (20 s in all)
   * - ``bdg_llr``, on ``6131536``
     - full
     - 131,295
     - -285.2 / +71.4 ps
     - +70.6 / +16.5 ps
     - no violation, every net routed
     - failed
     - equivalent, proof 24 s (36 s in all)
   * - ``bdg_ldp``, hold repair aimed at 10 ps
     - reduced (``MAX_Z=128``, ``CODE_TABLE_DEPTH=256``)
     - 172,706
     - +81.9 / +176.6 ps
     - +45.0 / -1.2 ps
     - no violation, every net routed
     - failed
     - not run
   * - ``bdg_ldp``, hold repair aimed at 25 ps
     - reduced (``MAX_Z=128``, ``CODE_TABLE_DEPTH=256``)
     - 172,467
     - +69.2 / +177.5 ps
     - +56.6 / +1.2 ps
     - no violation, every net routed
     - passed
     - equivalent, proof 114 s (160 s in all)
   * - ``bdg_out``
     - full
     - 35,170
     - +160.3 / +199.2 ps
     - +21.3 / +24.1 ps
     - no violation, every net routed
     - passed
     - equivalent, proof 18 s (25 s in all)
   * - ``bdg_dma``, on ``b42047b``
     - full
     - 17,259
     - +50.0 / +144.5 ps
     - +45.0 / +23.4 ps
     - no violation, every net routed
     - passed
     - equivalent, proof 4 s (6 s in all)
   * - ``bdg_dma``, on ``aa10299``
     - full
     - 17,183
     - +31.0 / +135.2 ps
     - +50.5 / +22.3 ps
     - no violation, every net routed
     - passed
     - equivalent, proof 12 s (17 s in all)
   * - ``bdg_tim``, on ``f7d2ff8``
     - full
     - 37,066
     - +130.7 / +185.8 ps
     - +36.2 / +23.3 ps
     - no violation, every net routed
     - passed
     - equivalent, proof 19 s (23 s in all)
   * - ``bdg_pll``
     - full
     - 43,721
     - +67.9 / +157.1 ps
     - +35.3 / +27.0 ps
     - no violation, every net routed
     - passed
     - equivalent, proof 200 s (242 s in all)
   * - ``bdg_dmp``
     - full
     - 32,985
     - +30.7 / +162.3 ps
     - +25.9 / +29.6 ps
     - no violation, every net routed
     - passed
     - equivalent, proof 14 s (21 s in all)

Every proof exited 0. The proofs take the reference's x as don't-care,
except that of ``bdg_fe``, which leaves it free, as ``make equiv`` chooses
from the reference's findings. The macros are the delay lines of
``bdg_cmb`` (2), the ring of ``bdg_cap`` (48), the buffers of ``bdg_acq``
(10), the banks of ``bdg_llr`` (180), the RAMs of ``bdg_ldp`` (52) and the
retain buffer of ``bdg_dma`` (12).

Under these budgets the worst setup path at WC of a passing unit is a port
path. In ``bdg_ctl``, ``bdg_fe``, ``bdg_acq``, ``bdg_out``, ``bdg_dma``,
``bdg_tim`` and ``bdg_pll`` it is a feedthrough, and it meets its share of
0.10 T. The table gives the latest layout of each unit:

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst setup path at WC (``make pnr``)
     - Slack
   * - ``bdg_ctl``
     - feedthrough ``win_desc.ready`` to ``win_desc.desc[835]``
     - +42.1 ps
   * - ``bdg_fe``
     - feedthrough ``rst_n`` to ``s_axis_iq_tready``
     - +192.3 ps
   * - ``bdg_cmb``
     - input ``win_b.sample[12]`` to ``u_be.weighted_b_q[27]``
     - +82.9 ps
   * - ``bdg_cap``, first layout
     - register ``job_head[2]`` to the output ``acq.job_desc[673]``
     - -3.1 ps
   * - ``bdg_cap``, second layout
     - register ``job_entry[0]`` to the output ``acq.job_desc[584]``
     - -346.7 ps
   * - ``bdg_acq``
     - feedthrough ``ring.res_ready`` to ``evt.detected``
     - +84.0 ps
   * - ``bdg_llr``
     - RAM macro ``g_row[5].g_col[3]`` of a bank, from its ``rdata_out[5]``,
       to the output ``out_bank.rd_data[197]``
     - -285.2 ps
   * - ``bdg_ldp``, aimed at 25 ps
     - input ``in_tok.valid`` to ``tok_desc[873]``
     - +69.2 ps
   * - ``bdg_out``
     - feedthrough ``rst_n`` to ``rec.valid``
     - +160.3 ps
   * - ``bdg_dma``
     - feedthrough ``rec.beats[3]`` to ``rec.ready``
     - +31.0 ps
   * - ``bdg_tim``
     - feedthrough ``rst_n`` to ``out_link.desc_valid``
     - +130.7 ps
   * - ``bdg_pll``
     - feedthrough ``rst_n`` to ``out_link.valid``
     - +67.9 ps
   * - ``bdg_dmp``
     - register ``u_snr.blk_index[0]`` to the output ``in_link.ready``
     - +30.7 ps

The worst hold path at BC runs between registers, or from a register into a
RAM macro, in every unit but ``bdg_cap`` and ``bdg_ldp``, whose worst are
outputs (below).

The decoder's first layout, with its hold repair aimed at 10 ps as the
layout settings then gave it, missed hold at BC by 1.2 ps (total -1.5 ps)
on its token descriptor output, from ``tok_desc[38]`` to
``out_tok.desc[38]``. Its flip-flops see the clock from 278.8 ps at BC, 16.2
ps before its figure of 295 ps, and the repair after global routing ended
with every endpoint at +12.8 ps or above by its own estimate. The second
layout, on the same RTL and constraints, aimed the repair at 25 ps
(``HOLD_SLACK_MARGIN=25`` on the command line, which the layout settings
now hold for the decoder) and passed, with +1.2 ps on the same outputs
(``tok_desc[782]`` to ``out_tok.desc[782]``). The repair needed 12,803 hold
buffers after the clock tree and 4,843 after global routing. The margin sets
only what the repair aims at, and every check still times against zero. The
first layout was not proved, because the second one reused its folder.
The routed netlist of the second layout was lost before its proof ran, so
that layout was run again on the same RTL and settings. Every cell count
and slack came out the same, and the proof in the table is that of the
repeated run.

Two units fail, both on paths from a register to an output, which under the
earlier budgets had 0.70 T and now have 0.25 T plus the amount by which the
unit's tree lies below its figure at WC. Synthesis's own estimate of the
layout met the clock on both first layouts (168 ps to spare on ``bdg_cap``
and 171 ps on ``bdg_llr``), so the misses show only after layout. Each got
a second attempt, and each is listed as a miss after two attempts.

The LLR unit's first layout missed setup at WC by 292.9 ps (total
-307,079.8 ps), on outputs only. OpenSTA on the same routed netlist and
parasitics, asked for every failing endpoint outside the make targets,
listed 1,771: the bank read data ``out_bank.rd_data`` and
``ldp_bank.rd_data`` (640 bits each, worst -292.9 ps), the token descriptor
``dec_tok.desc`` (490 bits, worst -68.1 ps from ``state[2]``) and
``in_link.ready`` (-199.5 ps from ``col[1]``). The worst read path started
at the held row select of a tiled bank RAM and went through the row select
and the bank select (``data_of``) to the output buffer, 834 ps from the
register's clock pin where the output must leave 541 ps after it.

For the second attempt the bank and row selects are decoded a clock early
into one-hot registers, the token descriptor is copied from registers, and
``in_link.ready`` comes from registered flags. The traces of the unit's
outputs over its tests are the same before and after (known issue
``llr_port_selects_equiv`` says why the RTL equivalence is not proved). The
descriptor now keeps +80.6 ps and ``in_link.ready`` +261.3 ps, but the read
data still misses by 285.2 ps (total -182,219.8 ps) on all 1,280 bits. The
worst path now starts at a bank macro (``g_row[5].g_col[3]``, 218 ps from
clock to ``rdata_out``) and crosses the scattered row tiles of its column to
``out_bank.rd_data[197]``. Only a register between the macros and the port,
which adds a clock to the bank read that the decoder and the output unit
expect, or moving the bank select into the readers would meet it. This is
listed as ``pnr_llr_setup_outputs``. Hold passed at both corners in both
layouts.

The capture unit's first layout missed twice. Setup at WC missed by 3.1 ps
(total -8.4 ps) on the job descriptor ``acq.job_desc``, which is read out
as ``entry_desc[job_list[job_head]]``: from ``job_head[2]`` through both
selects to the port took 655 ps, and the output must leave 652 ps after the
register's clock (1,103 ps after the edge, clock at 451 ps). Hold at BC
missed by 24.1 ps (total -16,857.9 ps) on the replay descriptor outputs
``replay.desc``. The unit's flip-flops saw the clock from 247.3 ps at BC,
52.7 ps before its figure of 300 ps, so the outputs must hold until 350 ps,
and the worst changed at 325.9 ps. The hold repair after global routing
ended with every endpoint at its aim of 20 ps or above, so its estimate of
these outputs lay some 44 ps above the routed figures.

The second attempt held the job entry in a register, so that a single
select lies before ``acq.job_desc``, and aimed the hold repair at 70 ps. It
mended hold at WC (+135.0 ps) and nearly at BC (-1.6 ps, total -5.9 ps,
``replay_desc[320]`` to ``replay.desc[320]``), but the repair added 23,307
hold buffers after the clock tree and 25,625 after global routing, the
tree came out at 514.6 to 573.5 ps at WC, and setup at WC missed by
346.7 ps (total -71,139.9 ps) from ``job_entry[0]`` to
``acq.job_desc[584]``. Its routed netlist was proved equal to its RTL. That
layout is worse, so main keeps the first attempt's RTL and hold aim. The
best figures are setup -3.1 ps (first layout) and hold -1.6 ps (second
layout, at the cost of setup), listed as ``pnr_cap_job_desc_setup`` and
``pnr_cap_hold_outputs``.

``make pnr-arrival PNR_UNIT=<unit>`` gives the early clock arrivals at BC
and the worst port hold, against the unit's figure in the constraints:

.. list-table::
   :header-rows: 1

   * - Unit
     - L(BC) in the SDC
     - Early arrival at BC
     - Late arrival at BC / WC (``make pnr``)
     - Worst hold to an output
     - Worst hold from an input
   * - ``bdg_ctl``
     - 80 ps
     - 117.7 to 137.2 ps
     - 130.3 to 151.8 / 224.3 to 242.6 ps
     - +46.4 ps (``rst_n`` to ``win_desc.valid``)
     - +46.4 ps (the same path)
   * - ``bdg_fe``
     - 115 ps
     - 107.3 to 121.9 ps
     - 118.5 to 134.7 / 208.0 to 223.4 ps
     - +19.5 ps (``rst_n`` to ``s_axis_iq_tready``)
     - +19.5 ps (the same path)
   * - ``bdg_cmb``
     - 80 ps
     - 123.7 to 139.4 ps
     - 136.5 to 155.2 / 231.8 to 242.3 ps
     - +43.4 ps (``rx_rst_n`` to ``s_axis_iq_tready``)
     - +43.4 ps (the same path)
   * - ``bdg_cap``, first layout
     - 300 ps
     - 247.3 to 269.0 ps
     - 256.9 to 282.0 / 421.9 to 453.7 ps
     - -24.1 ps (``replay_desc[98]`` to ``replay.desc[98]``)
     - +29.7 ps (``rst_n`` to ``done.ready``)
   * - ``bdg_cap``, second layout
     - 300 ps
     - 274.2 to 319.0 ps
     - 283.8 to 333.0 / 514.6 to 573.5 ps
     - -1.6 ps (``replay_desc[320]`` to ``replay.desc[320]``)
     - not recorded
   * - ``bdg_acq``
     - 80 ps
     - 134.5 to 151.0 ps
     - 148.1 to 166.6 / 253.7 to 266.9 ps
     - +64.8 ps (``rst_n`` to ``evt.detected``)
     - +63.1 ps (``rst_n`` to ``u_post.u_div_noise.done``)
   * - ``bdg_llr``
     - 230 ps
     - 248.0 to 281.6 ps
     - 268.0 to 303.2 / 456.4 to 505.5 ps
     - +43.9 ps (``end_desc[541]`` to ``dec_tok.desc[541]``)
     - +86.8 ps (``rst_n`` to ``ldp_release.ready``)
   * - ``bdg_ldp``, aimed at 25 ps
     - 295 ps
     - 278.1 to 336.3 ps
     - 288.5 to 351.9 / 512.7 to 572.5 ps
     - +1.2 ps (``tok_desc[782]`` to ``out_tok.desc[782]``)
     - +43.2 ps (``rst_n`` to ``code_wr.req_ready``)
   * - ``bdg_out``
     - 80 ps
     - 79.2 to 87.7 ps
     - 89.3 to 99.4 / 153.2 to 160.6 ps
     - +33.8 ps (``rst_n`` to ``release_bank.valid``)
     - +33.8 ps (the same path)
   * - ``bdg_dma``
     - 80 ps
     - 108.2 to 119.6 ps
     - 120.2 to 132.1 / 211.6 to 228.0 ps
     - +51.9 ps (``u_resp.head[43]`` to ``ctl.head[43]``)
     - +44.6 ps (``rec.data[56]`` to a write data pin of a RAM macro)
   * - ``bdg_tim``
     - 80 ps
     - 86.0 to 93.9 ps
     - 98.7 to 108.3 / 160.4 to 167.2 ps
     - +26.3 ps (``start_desc[436]`` to ``out_link.desc[436]``)
     - +45.4 ps (``rst_n`` to ``out_link.valid``)
   * - ``bdg_pll``
     - 80 ps
     - 91.5 to 96.9 ps
     - 101.3 to 107.3 / 172.6 to 180.5 ps
     - +30.4 ps (``end_desc[551]`` to ``out_link.desc[551]``)
     - +59.3 ps (``rst_n`` to ``hdr.ready``)
   * - ``bdg_dmp``
     - 80 ps
     - 92.0 to 98.1 ps
     - 102.0 to 108.2 / 173.8 to 180.8 ps
     - +31.6 ps (``start_desc[31]`` to ``out_link.desc[31]``)
     - +53.4 ps (``rst_n`` to ``in_link.ready``)

The rows of ``bdg_ctl``, ``bdg_llr`` and ``bdg_dma`` are those of their
latest layouts, and those of ``bdg_fe``, ``bdg_cmb`` and ``bdg_tim`` are
those of their layouts on ``c901618``, ``4aadc9c`` and ``f7d2ff8``. The
earliest flip-flop of ``bdg_cap`` lies 52.7 ps below its figure in the first layout
and 25.8 ps in the second, that of ``bdg_ldp`` 16.9 ps, that of ``bdg_fe``
7.7 ps, and that of ``bdg_out`` 0.8 ps below the default of 80 ps. If a
neighbour's tree is like the unit's own, its minimum input delays are
optimistic by that much. The worst inputs of the decoder, the front end and
the output unit keep +43.2 ps, +19.5 ps and +33.8 ps of hold slack at BC,
well above it, but the worst input of the capture unit's first layout keeps
only +29.7 ps. The margin is not part of the figures (see
``pnr_insertion_delay_drift``). In the other units the figure lies below the
earliest flip-flop, by 6.0 ps in ``bdg_tim``, 18.0 ps in ``bdg_llr`` and up
to 54.5 ps in ``bdg_acq``.

From synthesis to the timing check the layouts took from 1 min 39 s
(``bdg_dma``) to 35 min (the decoder's first layout), while the machine ran
at a load of up to 27 on eight cores.

Full synthesis and netlist checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The full design was synthesized, and its netlist simulated, on ``f7d2ff8``,
whose RTL is that of main with every change above:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Result
   * - ``make synth``
     - 685,972 cells, 147,254 registers, 637,057 um². Path report -85.4 ps
       (total -1,051.8 ps), on 38 endpoints, 37 of them in the combiner:
       the back end's correlator products
       (``u_cmb/u_be.u_corr.products[3][22]`` from ``slot[1]``), the input
       side's rotator (``u_rotator.fine_sin[35]`` -83.8 ps), its model
       products (``negated_low_middle[0][31]`` -59.9 ps), its Farrow filters
       and the sub-block CORDIC (``u_be.u_sub.u_cordic_a.y[30]`` -41.1 ps).
       The other is in the carrier unit (``u_pll/u_group.metric_i[3][28]``,
       -4.0 ps). The synthesis estimate of the layout meets the clock with
       60 ps to spare. OpenSTA +364.3 ps, no negative slack, with the worst
       port paths +377.3 ps from ``rst_n`` to the combiner's
       ``u_in.tau_clamped[31]``, +690.6 ps from a register to an output and
       +364.3 ps from ``rst_n`` to ``s_axis_iq_b_tready`` through the top
   * - ``make gates``
     - passed. The same netlist as ``make synth`` (685,972 cells). The
       reset check from X passed (640 checks, all ten control outputs
       known), and ``top_smoke`` passed on the netlist (81 checks)
   * - ``make gates-sim GATES_TEST=<test>`` on that netlist
     - ``top_fe_agc_floor`` (72 checks), ``top_fe_agc_restart`` (48 checks)
       and ``top_tim_midpoint_three`` (349 checks) passed

The combiner is kept as a module of its own in full-design synthesis, as
the other units are. The path report stays a miss
(``synth_full_path_report``), among paths that sit near zero and move by
tens of picoseconds between runs (-58.7 ps on nine endpoints on
``b42047b``, -46.1 ps on 14 on ``b261f42``, and -75.4 ps on 86 endpoints
of the combiner's block stage and input side on ``f35ceb7``, whose RTL
differs from ``f7d2ff8`` in the timing unit alone). Of the combiner's RTL
only the width of its count of model loads changed since ``b261f42``, and
the worst paths lie elsewhere. OpenSTA meets the clock, and so does the
combiner's own layout.

Not run in this round:

* A third layout of ``bdg_cap`` or ``bdg_llr``. Both are listed as misses
  after two attempts.
* The proof of the decoder's first layout.
* ``make equiv-rtl`` to an answer for the LLR unit's registered selects
  (``llr_port_selects_equiv``).
* ``make gates`` with any test but those above, and ``make gates
  GATES_SMALL=1``.
* A layout of the top.

Open points
-----------

The known-issues list (``dv/known_issues.list``) gives each open point a
line. The measurements behind the lines that no other page explains are
given here.

PM interpolator gain on the subcarrier
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the PM mode the timing unit's cubic interpolator sees the subcarrier's
fundamental at a quarter of the sample rate. Its gain there falls from 1 at
mu = 0 to 0.884 (-1.07 dB) at mu = 0.5, which is 0.65 dB of amplitude
squared on average over mu, worked out from the interpolator's formula. The
residual carrier at 0 Hz passes with gain 1, so the data arm's amplitude
ripples with the fractional timing. The implementation-loss checks include
this loss and stay inside their 0.5 dB (``loop_pm_snr_target`` on the
carrier unit's output and ``top_pm_snr_target`` on the demapper's payload
SNR), but the share that it causes has not been measured on its own.
``tim_pm_n1`` and ``tim_pm_n8`` report RMS chip error vectors of 0.079 to
0.093 at Es/N0 25 dB against a noise floor of about 0.056, and so judge the
lock on the sampling instants instead.

END frequency bound of the PM carrier tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The carrier unit's PM tests pass a burst when its END frequency is within
2e-5 of a cycle per chip of the truth. At N = 1 and Es/N0 20 dB per chip the
final frequency scattered by about 1.5e-5 over six seeds of a 4,096-symbol
preamble burst, and one seed under Verilator gave 2.07e-5 and failed. The N
= 1 burst of ``pll_pm_track`` (errors of 0.3e-5 to 1.5e-5 over three seeds)
therefore passes with little margin. The bound has not been derived from the
loop's noise bandwidth, and ``pll_pm_edges`` sends its N = 1 burst at 30 dB
for this reason.

Results in detail
-----------------

The README's results table keeps each row to its requirement, figure and
make target. The conditions and history of the rows are these.

* Throughput at the iteration cap. The payloads are no codewords, so every
  frame fails parity and CRC after 25 iterations, as the model predicts. The
  last record left 29,402 clocks (69.2 us) after the last sample under the
  simulator and 29,407 under Verilator.
* Carrier loop jitter. The figures are of seed 11. Earlier runs by hand of
  seeds 12 and 13 gave 0.984 to 1.041 of the prediction.
* Doppler ramp. The loop harness measured an RMS phase error of 1.098 and
  1.100 of the prediction over 1,012,944 symbols of a 1,018,944-symbol burst
  (31 codewords of r12_k16384, BPSK). At the top level the residual carrier
  ramps from 0.0014 to 0.103 cycles per symbol over the burst, which runs at
  Es/N0 0 dB with ``llr_scale`` 40 and 1,024-symbol M2M4 blocks. Its status
  record came at clock 17,382,302 after 1,019 s on a shared machine. With
  128-symbol M2M4 blocks the same seed left four codewords with parity unmet
  and CRC ok, because the payload gain from such short blocks is noisy at
  0 dB. The test ran at 2 dB until the cause was found (Verification, "The
  1e6-symbol burst").
* PM acquisition. A detection whose chip grouping is still wrong after the
  carrier unit's search counts as a miss.
* PM residual-carrier loop. The figure is over 1,512,192 chips, and
  ``theory_pm_loop`` checks the prediction and the loop gains in NumPy.
* PM hold. 100,512 symbols with an RMS phase error of 1.062 and 1.068 of the
  prediction.
* PM implementation loss. The status records' payload SNR is averaged as
  linear ratios over two bursts of 16,384 payload symbols, each one M2M4
  block, against the Es_f/N0 realized over the same symbols (1.51 and
  1.47 dB, 1.48 dB set). The test's preamble checks pass as well, since the
  carrier check and the preamble estimate on the complex amplitude. The
  first figure is the simulator's in CI, the second Verilator's in ``make
  test-targets-other``.
* PM preamble estimate. ``loop_pm_pre_snr_target`` runs the timing, carrier
  and demapper units on 24 bursts with seeds up to 0.3 bin and 1/8 turn off,
  and compares the status value with the Es_f/N0 realized over symbols 256
  to 511. With the true carrier phase the same estimate reads -0.13 and
  -0.21 dB. ``top_pm_pre_snr_model`` gives the model's own figure over 12
  bursts, -0.15 dB (spread 0.39 dB). ``loop_pm_seed_error`` sends 4 bursts of
  three r12_k1024 codewords at 0.3 bin, two with the phase seed 0.3 turn off.
* PM end to end. ``top_pm_n1``, ``top_pm_n2``, ``top_pm_n8``,
  ``top_pm_n16``, ``top_pm_mixed`` (PM and PSK back to back),
  ``top_pm_off_grid``, ``top_pm_chip_slip``, ``top_pm_qpsk_header``,
  ``top_pm_rx_reset`` and ``top_pm_random`` check every frame and status
  record against the model.
* Coverage. The release had 99.0% of lines, 98.6% of branches and 71 of 73
  cover points.
* Clock. At the release's RTL OpenSTA gave +474 ps and the synthesis path
  report +60.7 ps. The PM landing's path report missed by 27.8 ps in the
  timing unit, which was then pipelined, and later by 15.8 ps in the capture
  writer and by 13.6 ps in the carrier detector, both since fixed (sections
  "Capture writer drop count" and "Carrier detector gain products").
* Layout. Each unit's port delays include the neighbouring unit's clock
  insertion delay (the SDC). ``bdg_fe``, ``bdg_dma``, ``bdg_llr`` and
  ``bdg_ldp`` (reduced size) pass with their own figures, with worst setup at
  WC of +774.3, +473.5, +283.1 and +389.0 ps and worst hold at BC of +15.5,
  +18.6, +3.0 and +11.0 ps. ``bdg_cap`` passes with +257.7 ps and +20.3 ps.
  The LLR unit's hold repair is aimed at 5 ps. With the PM mode ``bdg_tim``,
  ``bdg_pll``, ``bdg_dmp`` and ``bdg_out`` pass with the default figure, and
  so do ``bdg_acq`` and ``bdg_ctl`` at reduced sizes (worst setup +354.2 ps at
  WC, worst hold +9.4 ps at BC).
* Netlist checks. With the PM mode the reset check, ``top_smoke``,
  ``top_pm_n1``, ``top_pm_qpsk_header`` and ``top_pm_mixed`` pass on the
  full-size synthesized netlist. At the release every one of the eleven
  routed units was proved equal to its RTL.
* Formal. Bank ownership and two DMA bus rules are proved unbounded. Ring
  replay (windows of two ring laps, release checked against the replay),
  record order and the tail pointer are bounded at 18, 27 and 22 clocks, and
  exact ring reads at 16.
* Mutants. Of the 46 rows, 14 are drawn over the PM lines. Two of the three
  equivalences are proved by eqy and one by a SymbiYosys miter whose last
  step to the unit's ports rests on checker assertions (known issue
  ``m045_unit_ports``). Two rows do not build and three lines are gone.
