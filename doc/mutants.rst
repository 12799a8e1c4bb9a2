Mutation testing
================

We check that the unit tests can see a broken design by planting one-line
faults in copies of the RTL and running the unit's tests against each copy.
These are deliberate test faults. They are never applied to the design
itself, and no switch in the RTL turns them on.

Drawing faults
--------------

``scripts/mutants.py draw`` lists every RTL line of the chosen units that one
of its fixed operators can change (``==`` to ``!=``, ``&&`` to ``||``, ``<``
to ``<=``, ``+ 1`` to ``- 1``, ``1'b0`` to ``1'b1`` and so on, first match
wins). It sorts them into control and data lines, shuffles each pool with
``shuf`` from a seeded random source and takes half of the rows from each.
The rows go into the table ``dv/mutants/mutants.tsv`` with the old text, the
new text and the tests that must catch the fault. The table was committed
before the first run. Later draws only add rows, and a row leaves the count
only when its copy does not build or its line is gone. For example, rows 31
and 32 were added by::

    python3 scripts/mutants.py draw --count 2 --seed 20261221

They replace row 21, whose copy does not build, and row 28, whose line was
removed from the detector.

The residual-carrier PM mode added about 1,440 lines of logic to ctl, acq,
tim, pll, dmp and out, so it got 14 rows of its own, half of them control,
drawn only from the RTL lines that the mode added or changed since release
1.0::

    python3 scripts/mutants.py draw --units ctl acq tim pll dmp out --count 14 \
      --seed 18 --since 6b66b40 --test acq=<the acq list without its target tests>

The option ``--since`` keeps a line only if ``git diff`` against that commit
shows it added or changed. The shuffle put every control row in pll and every
data row in acq, so the PM lines of ctl, tim, dmp and out have no row. Rows 2
and 3 lost their lines when the timing unit's preamble logic moved into its
own module, and row 28 is gone as before.

Two-antenna combining added about 1,800 lines of logic to the new combiner
unit and to ctl and out, so it got 18 rows, half of them control, drawn the
same way from the lines added or changed since the PM mode's last landing::

    python3 scripts/mutants.py draw --units cmb ctl out --count 18 --seed 21 \
      --since 77be6cd

Each combiner row runs the combiner's unit tests. The shuffle put 15 rows in
the combiner, two in ctl and one in out. Every row but one was killed at the
first run. Row 62 turns off the input side's drift rule (B more than 64 beats
ahead of or behind A), which survived because every test that made B drift
also broke a mark rule first. The unit test ``cmb_drift``, which drifts B both
ways with no marks, was added to its list and kills it.

Rows 65 and 66 are written into the table by hand, with the same columns as
a drawn row. The draw can never pick their line, because it skips every line
that begins with ``localparam``, ``parameter``, ``typedef``, ``import``, a
port declaration or a compiler directive. That leaves nothing in a package
such as ``bdg_fe_pkg.sv`` for an operator to change. Even if the line were
drawn, the first operator that fits (``- 1`` to ``+ 1``) would change the
``RAIL_W - 1`` inside the power and not the final ``- 1``.

Both rows make the front end's positive rail limit ``RAIL_MAX`` equal to
2^17. The clamps of the CIC normalization, the FIR and the halfband cast
the limit to 18 bits, where 2^17 becomes -131,072, so every positive
overflow comes out at the most negative value. The two rows differ only in
their tests. Row 65 runs the front end's ``fe_saturation`` first, and row 66
runs ``top_fe_saturation`` alone, to show the fault at the ports of
``bdg_top``. There the clipped bursts fail their frame parity and preamble
SNR checks against the model.

Running the table
-----------------

``make mutants`` runs ``scripts/mutants.py run``. The script first copies the
clean tree once and runs every test that a row names under the simulator. A
row whose list fails on the clean tree is "not judged" and fails the target,
because a failure then says nothing about the fault. Then, for each row, it
copies the tree, finds the old line by its text, replaces it, lints the row's
unit with Verilator to see that the copy builds and runs the row's tests in
turn until one kills it. The test that killed the row at the last recorded
run goes first, so a row that is still caught usually takes one test. Lines
move as the RTL is edited. A text that occurs more than once in its file
(``if (!rst_n) begin``) is followed from the newest committed version that
still holds it at the drawn line number through every later edit, so that
another line with the same text is never taken for it. The equivalence
proofs of ``formal/mutants/`` run in the same pool as the rows.

The result column of the table is the record of the last full run. Every
run compares each row's outcome with it and fails the target on any
difference, so a changed verdict (a new killer, a line that is gone after an
RTL edit) cannot pass unnoticed. After an RTL change the column is written
afresh from a full run with::

    make mutants MUTANT_RECORD=1

and the table, the counts under Results and the Mutants row of the README are
then updated together in one commit.

A row is killed only when a test fails with the testbench's own verdict in
its log: ``TEST FAILED``, an error or fatal message raised while the
simulation runs (the cycle watchdog is one) or a failed assertion. A compile
error, a crash without such a verdict and the runner's wall-clock limit give
"no verdict" instead, which fails the target.

The copies go to ``build/mutants/`` and the script runs half as many jobs as
the machine has cores. Every job is one simulator run or one proof. The
options below can also be set for ``make mutants`` through the environment.

.. list-table:: Options of ``scripts/mutants.py run``
   :header-rows: 1

   * - Option
     - Environment
     - Use
   * - ``--build DIR``
     - ``MUTANT_BUILD``
     - folder for the copies and proofs
   * - ``--jobs N``
     - ``MUTANT_JOBS``
     - jobs at once
   * - ``--record``
     - ``MUTANT_RECORD=1``
     - write the results back into the table
   * - ``--unit U``
     -
     - only the rows of unit U (repeatable)
   * - ``--row N``
     -
     - only row N of the table (repeatable)

.. list-table:: Results of a row
   :header-rows: 1
   :widths: 30 50 20

   * - Result
     - Meaning
     - ``make mutants``
   * - killed by *test*
     - *test* failed with a testbench verdict
     - passes
   * - survived, proved equivalent by *job*
     - every test passed, and the proof job shows the copy equal to the design
     - passes
   * - survived, waived
     - every test passed, and the row carries a written reason
     - passes, for at most two rows
   * - does not build, line gone
     - the row leaves the count
     - passes
   * - survived
     - every test passed
     - fails
   * - no verdict, not judged
     - the row could not be decided
     - fails

The target also fails when a proof job does not end with the designs proved
equivalent, when a job proves a killed row equivalent (one of the two is
then wrong), when more than two rows of the table carry a waiver, or, unless
the run records its results, when a row's outcome differs from its result in
the table.

Equivalent faults
-----------------

A survivor gets a new test written from the specification, or a proof that
the fault cannot change anything seen at the unit's ports. The proofs are
jobs in ``formal/mutants/``, one per row, either for eqy (``m019.eqy``) or,
where the two sides do not keep matching registers, for SymbiYosys
(``m045.sby``). ``formal/mutants/run.py`` writes the row's file as it is
(``gold.sv``) and with the row applied (``gate.sv``) and runs the job.

For an eqy job the script also lists the unit's other sources. Each eqy job
runs both sides through the same script, and eqy proves every partition
between matched registers and memories by induction with the ``sat``
strategy. A job passes only when eqy exits cleanly and reports the designs
equivalent.

A SymbiYosys job is a miter that holds both copies in one design, so the
script adds ``_gate`` to the module names of ``gate.sv``. The job passes only
when SymbiYosys exits cleanly with the proof passed. With ``--fault OLD NEW``
the script applies that line change instead of the row and passes only when
the job finds a counterexample, which is how a control fault is run.

Row 19 (``bdg_acq_fft_stage``)
  The stage halves each butterfly output with ``R(x) = sat18((x + 1) >> 1)``
  from the FFT section of the Acquisition specification. The fault
  turns the upper clamp from ``rounded > RAIL_MAX`` into
  ``rounded >= RAIL_MAX``. It changes only the case ``rounded == RAIL_MAX``,
  where the clamp returns ``RAIL_MAX``, which is the value the unclamped path
  would have returned, so no output can differ. ``m019.eqy`` proves this on
  the stage itself, through the harness ``m019_stages.sv``, which holds the
  ten stages of the shipped FFT (``STAGE`` 0 to 9, ``MAX_LOG2`` 10,
  ``RAIL_W`` 18) side by side with every input free. The boundary holds for
  the unit because ``bdg_acq_fft_stage`` is used only in ``bdg_acq_fft``,
  which the unit instantiates once with those parameters, and nothing
  outside the stage refers to its internals. Because every stage behaves as
  before for any input sequence, so does the FFT, and the rest of the unit
  sees the FFT only at its ports.

Row 30 (``bdg_acq``)
  The unit clamps ``acq.fft_log2`` to 6 to ``log2(MAX_FFT)``, as the
  Settings section of the Acquisition specification gives. The fault
  turns ``fft_log2 < MIN_LOG2`` into ``fft_log2 <= MIN_LOG2``. At 6 it then
  overwrites the value with 6, which changes nothing. ``m030.eqy`` proves it
  on the unit's own logic (``bdg_acq`` at the shipped ``MAX_FFT`` of 1,024,
  ring and configuration interfaces flattened into ports) with every
  ``bdg_acq_*`` submodule kept as a black box. The fault lies in the unit's
  own file, the submodules and their parameters are the same on both sides,
  and eqy pairs the black-box instances by name, so their outputs are the
  same free signals on both sides. Equal logic around equal black boxes
  gives equal submodule inputs and equal ports for any sequence, which is
  the whole unit's equivalence.

The proofs of rows 19 and 30 hold at the shipped sizes only. The reduced
sizes of the formal and layout builds (``MAX_FFT`` of 64) were not proved,
although the argument above does not depend on the size.

A proof that cannot fail would prove nothing, so each job was also run,
outside the target, on a fault that does change the output. For row 19 the
clamp was moved to ``rounded >= RAIL_MAX - 1``, and eqy found 21 partitions
not equivalent and exited with code 2 after 4.7 minutes. For row 30 the
test became ``fft_log2 <= MIN_LOG2 + 1``, which turns a size of 128 points
into 64, and eqy found the partition ``fft_log2`` not equivalent and exited
with code 2 after 2.8 minutes. ``run.py`` reports both as not proved. Row 19
was also proved, outside the target, on the FFT in place (``bdg_acq_fft``
with its delay lines and twiddles, 4,990 partitions, 13 minutes), and row 30
on the whole unit without black boxes (11,966 partitions, about 38 minutes
in two parts on one work folder).

A few wide partitions of the whole unit without black boxes (the lanes' segment select) keep
Yosys's SAT solver busy for many minutes although both sides hold the same
logic. Both eqy jobs therefore stop the SAT strategy after 20 seconds and hand
such a partition to ABC's PDR engine through SymbiYosys, which proves it
for every depth. A partition that either engine finds different fails the
job.

Row 45, the early flag of a PM pair
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In PM mode the magnitude stage (``bdg_acq_mag``) tells the detector which
cell of a pair is the larger (``cell_early_larger``). Outside PM mode the flag
means nothing and the stage drives it to 1. Row 45 drives it to 0 there. The
detector copies the flag into its frame maximum, its waiting candidate and
its peak, and reads it only in ``centre_late = pm_mode && !peak.early_larger``,
which picks the peak value and the chip timing cells. A PSK result cannot
change, but after a PSK job the register ``peak.early_larger`` differs
between the two copies. An eqy job matches that register and finds its
partition not equivalent, because the reason the old flag never reaches a PM
result lies in the job sequence.

``m045.sby`` is a miter of the magnitude stage and the detector, wired as in
``bdg_acq`` at the shipped sizes (``MAX_LOG2`` 10, ``RAIL_W`` 18), once with
``gold.sv`` and once with ``gate.sv`` (harness ``m045_side.sv`` and
``m045_miter.sv``). Both sides share every input, which is free in every
clock: the clear, ``pm_mode``, ``fft_log2``, ``bin_limit``, the FFT output and
``finish``. The RAMs (the stage's hold buffer and the detector's magnitude
buffer) are the formal stand-in with free read data, and the job's script
ties the gate side's read data to the gold side's. The miter asserts that the
two sides' RAMs see the same read and write ports in every clock, so the
shared data stands for two real RAMs with the same contents.

We call the clocks since the last clear or reset in which ``pm_mode`` has
been high in every clock a PM run. A PM run is the only place where the
detector reads the flag. The miter asserts the following.

.. list-table:: Assertions of ``m045.sby``
   :header-rows: 1
   :widths: 35 65

   * - Group
     - Assertion
   * - same state
     - every register of both units is equal on the two sides, except the
       three early flags of the detector
   * - RAM ports
     - both RAMs of each side see the same ports as on the other side
   * - frame order
     - in a PM run, the first cell that reaches the detector after the clear
       and after every frame end is bin 0, which every FFT size searches, so
       the detector's frame maximum is written before it is used
   * - early flags
     - in a PM run, each early flag is equal while its holder is valid
       (``frame_max_valid``, ``wait_valid``, ``peak_valid``)
   * - stage outputs
     - every output is equal, ``cell_early_larger`` only in PM mode
   * - detector outputs
     - every output is equal, and ``peak_re``, ``peak_im``, ``chip_hyp``,
       ``chip_centre``, ``chip_early`` and ``chip_late`` only outside PM mode
       or in a PM run once ``peak_valid`` is set

The frame order takes nine assertions on the stage's pipeline registers,
the detector's ``frame_max_valid`` and two flags of the harness, which
record whether the last cell that left stage 3, or reached the detector,
ended a frame. SymbiYosys proves every assertion by k-induction at depth 1
with smtbmc and Yices, so each holds in every reachable state of the miter.
It took 84 s in the run of rows 19, 30 and 45 given under Results. The job
makes these assumptions.

.. list-table:: Assumptions of ``m045.sby``
   :header-rows: 1
   :widths: 40 60

   * - Assumption
     - Why it holds
   * - ``fft_log2`` is never 0
     - ``bdg_acq`` clamps the size to 64 to 1,024 points (Acquisition
       specification, Settings), and the checker assertion ``a_fft_size``
       states it
   * - both sides start in the same state, RAM contents included
     - the two copies are the same hardware apart from the row
   * - the gate side's RAM read data is the gold side's
     - the RAM ports are asserted equal, and the contents start equal

The miter stops at the detector's outputs, and the step to the unit's ports
rests on the RTL and on checker assertions, not on the formal job. In
``bdg_acq`` the peak value and the chip timing cells go only to
``bdg_acq_post``, which reads them in the state ``ACQ_POST`` (the CORDIC's
start and the chip timing unit's first two states) and keeps its results in
registers. Two more assertions of the unit's checker, ``a_job_steady`` and
``a_pm_peak_final``, state that ``pm_mode`` and ``fft_log2`` do not change
while a job is held (from its latch past the detector's clear to its
result), and that in PM mode the unit is in ``ACQ_POST`` only while the
detector is done and holds a peak. At every such read the unit is therefore
either in PSK mode or in a PM run with a peak, where the miter shows the
read values equal. Every simulation of the unit runs these assertions. The
22 tests of the row's list passed with them under the simulator and under
Verilator.

The control fault changes the PM branch of the same ``always_comb``
(``cell_early_larger = early_larger4;`` to ``cell_early_larger = 1'b0;``)::

    python3 formal/mutants/run.py --build build/formal_controls \
      --fault "cell_early_larger = early_larger4;" "cell_early_larger = 1'b0;" m045.sby

The base case fails at step 0 on the stage's output assertion, after 4 s,
and the script prints "control fault rejected". As a check that the miter sees the
old flag at all, the job was also run once, outside the target, with the
condition dropped from the assertions on the peak value and chip timing
cells and SymbiYosys in BMC mode at depth 20. It found a counterexample at
step 2, a PSK peak that is still held when ``pm_mode`` rises.

Faults caught by the checker
----------------------------

A fault that cannot reach the unit's ports can still break a rule that the
unit's bound checker states. A failed assertion is a testbench verdict, so
such a row is killed by the test that runs into it. Rows 34, 36 and 39 of
the carrier unit are killed this way.

In PM mode the carrier unit's arms (``bdg_pll_arms``) close a symbol one
clock after its last derotated chip (``closed``), scale it in the next clock
(``scaled_valid``) and hand it out one clock later (``arm_valid``). Their
``busy`` flag is set while any of the three stages holds a symbol, and the
unit waits for it before it sends END.

.. list-table:: Rows of the PM arms
   :header-rows: 1

   * - Row
     - Fault
     - Effect inside the arms
   * - 34
     - ``closed`` resets to 1
     - a symbol without chips passes through the arms after reset
   * - 36
     - ``arm_valid`` resets to 1
     - a symbol without chips leaves the arms in the first clock after reset
   * - 39
     - ``busy`` becomes ``closed && scaled_valid || arm_valid``
     - the flag drops while a symbol is in the first two stages

We found no way for these faults to reach the ports. Reset clears the
burst settings, which selects PSK, and in PSK the output buffer takes the
derotated symbol and ignores ``arm_valid``. The stray symbol of rows 34 and
36 leaves the arms within three clocks of reset, and a START in that time
clears the stages before PM is selected. In row 39 the drain also waits
until every symbol taken in has reached the output buffer, which covers
every symbol in the arms. This rests on reading the RTL, and no eqy job was
written for these rows. The faults are hidden by state elsewhere in the unit
(the cleared burst settings and the count of symbols taken in), which a
partition between matched registers treats as free, and we did not try
such a proof.

The checker counts the PM symbols whose last chip has been derotated and
that have not yet left the arms. The count is cleared at reset and at
START. Two assertions follow from the rule that one symbol leaves per
symbol (Symbol timing and carrier tracking, section Residual-carrier PM
mode).

.. list-table:: Checker assertions on the PM arms
   :header-rows: 1

   * - Assertion
     - Rule
     - Rows
   * - ``a_pm_one_symbol_out``
     - a symbol leaves the arms only while the count is not zero
     - 36
   * - ``a_pm_arms_busy``
     - the arms are busy exactly while the count is not zero
     - 34, 36, 39

Rows 34 and 36 fail in the first clock after reset, so every test of the
unit catches them. Row 39 fails in the clock after the first PM symbol
closes. ``python3 scripts/mutants.py run --unit pll --jobs 2`` reported rows
34 and 36 killed by ``pll_track`` and row 39 by ``pll_pm_track``, and no
survivor among the unit's 8 rows. The test column of the three rows is
unchanged, because no test was added.

Faults at the edge of a module's range
--------------------------------------

A fault can be out of reach through the unit and still change a module's
output for an input that the module's ports allow. Such a row is killed by a
test of the module on its own, driven over its whole input range.

Row 41 (``bdg_acq_mag``)
  The fault narrows the earlier cell's magnitude to 35 bits in the pair sum
  M2 (Acquisition, Residual-carrier PM mode, Pair cells). The magnitude
  reaches 2^35 only when both rails of the earlier cell are at -131,072, and
  the narrowed sum then drops that 2^35. ``acq_mag_rails`` drives the
  magnitude stage alone with FFT words from its port range and checks every
  output against a reference written from the specification (the cell
  magnitude, M2 with its clamp, the larger cell of the pair, both data
  words, bins, bin limit and frame ends, and that no cell is lost or
  added). In its first PM job one frame cycles through eight corner words
  (both rails at -131,072 or at +131,071, zero, one rail at an extreme) in
  delivery order and the next frame holds each corner for eight cells in a
  row, so at N = 64 every corner meets every other as the earlier and as the
  later cell. Pairs of frames with every rail at -131,072 follow, also
  across a pass boundary, where the clamp gives 2^36 - 1.
  ``python3 scripts/mutants.py run --row 41 --record --jobs 2`` reported the
  row killed by ``acq_mag_rails``, after the clean tree had passed the row's
  23 tests. The other 22 tests, which run the whole unit, also pass on the
  fault under the simulator.

  Note that the corner is not reached through the unit's FFT. With an even
  L a PM segment holds as many chips of each sign, so each rail of a segment
  sum lies within L/2 x 4,095, at most 131,040 (an odd L gives less), and a
  segment sum is at most 185,319 long. The FFT stages lengthen a value only
  through rounding (at most 0.71 per stage) and through the twiddle table,
  whose rounded pairs are at most 1 + 4.2e-5 long (four twiddle stages at
  N = 1,024). That bounds every FFT output at 185,360 against the 185,364
  (131,072 x sqrt(2)) that both rails at -131,072 need. The hold buffer is
  written in PM mode only, so the -131,072 segment sums of PSK mode never
  reach it. By this argument, which was worked out on paper and not proved,
  no test of the whole unit can kill the row.

  As a check that the test sees the clamp at all, the same line was also
  changed, on a copy and outside the table, to wrap the sum at 36 bits,
  which drops the clamp. This is a deliberate test fault like the rows.
  ``acq_mag_rails`` failed on that copy under the simulator and under
  Verilator, at the first pair of cells with every rail at -131,072.

Results
-------

The table records the last full run, ``make mutants MUTANT_JOBS=2
MUTANT_RECORD=1`` on the RTL of ``b261f42``. It covered rows 1 to 64 and the
three proofs with two jobs on a shared eight-core machine, took 4.1
minutes, and exited with 0. The run changed no verdict of the table.
Rows 65 and 66 came later and ran on their own, ``python3 scripts/mutants.py
run --row 65 --record`` and the same for row 66, on the RTL of ``b261f42``
with the tests of ``e3987d1``. Each took 0.2 minutes.
Of the 66 rows, 58 count, because rows 21 and 42
do not build (row 21's narrowed coefficient no longer matches the array it
is connected to, and row 42 gives the hold buffer a depth of 0) and the
lines of rows 1, 2, 3, 28, 37 and 47 are gone. Row 1's sum now adds two more
terms, so its drawn text no longer occurs. Row 37's counter update in the
carrier unit and row 47's window end in the combiner back end were rewritten
by later fixes.

.. list-table:: Outcome of the 66 rows
   :header-rows: 1

   * - Outcome
     - Rows
     - Count
   * - killed
     - 4 to 8, 10 to 18, 22 to 27, 29, 31 to 36, 38 to 41, 43, 44, 46,
       48 to 66
     - 53
   * - survived, proved equivalent
     - 19, 30 (eqy), 45 (SymbiYosys miter)
     - 3
   * - survived, waived
     - 9, 20
     - 2
   * - does not build
     - 21, 42
     - 2
   * - line gone
     - 1, 2, 3, 28, 37, 47
     - 6

No row survives without a proof or a waiver. ``make mutants`` without
options runs half as many jobs as the machine has cores.
