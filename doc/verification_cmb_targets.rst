Verification of the combining targets
=====================================

The measured targets of two-antenna combining are checked on the combiner
and its two front ends, where the rest of the chain adds nothing. The harness
in ``dv/cmb_targets`` holds ``bdg_cmb`` with ``fe_a`` and ``fe_b`` as
released, and a ``bdg_acq`` that searches the combined windows in the
acquisition case. Each target is a test that prints its figure and fails when the
figure misses the target as the requirements write it.

Harness
-------

One source is seen by two antennas. The source is QPSK (BPSK for the
acquisition preamble) with root-raised-cosine pulses of roll-off 0.35 at 4
input samples per symbol, so the front ends run at ``R = 1`` with the
halfband on (``decim`` = 2) and the matched filter of the top-level tests.
Each port adds its own white noise of 2,000 LSB per rail on the 16-bit
input, and the signal is scaled for the branch's Es/N0. Antenna B's copy of
sample ``b`` is the source at ``b - tau(b)`` turned by ``+theta(b)``, both
written as functions of B's own sample index, so the combiner has to read B
at A-index plus tau and turn it by minus theta.

A beats come in 8 of every 17 clocks (200 Msps at 425 MHz), B's beats follow
the same pattern with a random skew of up to 64 clocks either way, and both
ports carry a mark on samples 1,000 + 4,096 k. D_ref is 8,192, so tau can
take either sign, and the delay and fringe model is loaded from the true
channel with a model error drawn per case. The front ends' window events go
into the combiner, which passes them on ``CMB_LATENCY`` clocks later.

Every pair that leaves the line is checked exactly: A sample ``m - D_ref``
(zero for ``m < D_ref``) against ``fe_a_data``. A run first opens a training
window and waits until the combiner reports lock, then waits a few more
blocks, closes it and opens the measured window. That window's record must
say the sum was used, locked at open, with no fallback, alignment error or
delay error.

Payload SNR
~~~~~~~~~~~

The SNR is not the demapper's estimate. It is measured on the combined
stream that goes to the capture ring, against the known symbols: at the
symbol instants of the measured window one complex gain ``g`` is fitted to
the samples, and the SNR is ``|g|^2`` over the mean power of what is left.
The symbol instants follow from the front end's group delay (``D`` of the
front-end page) and the line's A path, which the harness checks, so no
timing is searched. The same estimator gives branch A's SNR on ``fe_a``'s
window samples and branch B's on ``fe_b``'s.

The optimum of a pair of branches is the sum of their SNRs. The harness
takes branch A's measured SNR and the branches' SNR ratio that the source
was given, so the optimum is ``SNR_A (1 + rho_B / rho_A)``. Any loss in B's
path (the Farrow, the rotator, a delay error) therefore counts against the
combiner. With the weights set by the rule (``w_A^2 + w_B^2 = 1``,
``w_B / w_A = sqrt(rho_B / rho_A)``) and each front end's AGC levelling its
own branch, this is also the best that weighted combining can reach, within
0.02 dB at the operating points below.

Loop settings
~~~~~~~~~~~~~

The phase loop gains come from a noise bandwidth per block with damping
0.707 (``kp = 2 zeta wn``, ``ki = wn^2``), written as ``mant x 2^-shift``.
Unless a case says otherwise, the loop runs at a noise bandwidth of 0.05
per block with ``K_s`` = 256 and ``K_b`` = 4, the frequency detector gain is
0.05 and the delay gain 0.1, a block carries signal at 4 times the noise
reference (``lock_mag`` = 1,024), and four good blocks lock and four bad
ones unlock with a phase limit of 1/8 cycle.

Note that the back end's noise reference assumes independent pairs. The
front ends' outputs at two samples per symbol are correlated by the matched
filter, so the noise power of a sub-block's mean is about 1.9 times what
independent pairs give (the jitter case measures a sub-block SNR of 14.7
where independent pairs would give 27.9). On noise alone ``nc`` should then
come out near 1.9 ``nref``, and ``lock_mag`` must stay well above
1.9 x 256.

Targets
-------

Every figure below was measured on the RTL of this branch by ``make test``'s
runner on this folder's list, under the simulator
(``python3 dv/run_tests.py --list dv/cmb_targets/tests.list --sim sim``, as
``make test`` runs them) and again under Verilator with the same arguments
(as ``make test-targets-other`` runs them). The two simulators gave the same
figures, digit for digit. The jitter check is a command test, run once, under
the simulator.

.. list-table::
   :header-rows: 1
   :widths: 16 34 30 20

   * - Check
     - Figure as written
     - Measured
     - Test, seed and trials
   * - Combining gain, equal branches
     - Both branches at Es/N0 = -3 dB, tau and fringe rate random over
       their ranges, combiner locked: payload SNR within 0.5 dB of the sum
       of the branch SNRs
     - Worst -0.16 dB. Per draw, combined against optimum: -0.16, -0.01 and -0.16 dB (combined SNR -0.25, -0.06 and -0.13 dB, branch A -3.10, -3.05 and -2.98 dB)
     - ``cmb_gain_equal_target``, seed 61, 3 draws of 20,000 symbols
   * - Combining gain, branches 6 dB apart
     - Weights by the rule: within 0.5 dB of the optimum
     - Worst -0.28 dB. Per draw: -0.28 and -0.08 dB (combined -2.24 and -1.99 dB against optima of -1.96 and -1.91 dB)
     - ``cmb_gain_6db_target``, seed 62, 2 draws of 20,000 symbols
   * - Loop jitter
     - RMS phase error of theta within 20% of the linear prediction from
       the cross-correlation's SNR per block, checked by NumPy
     - 0.0256 cycles RMS at block ends against a prediction of 0.0309 cycles, ratio 0.83 (781 blocks, measured sub-block SNR 14.7)
     - ``cmb_jitter_target``, seed 71, one run of 200,000 symbols
   * - Acquisition on the sum
     - P = 1,024, each branch at Es/N0 = -13 dB: detection at least 95%,
       RMS frequency error under a quarter bin, false alarms at most 1%, 200
       trials each
     - 200 of 200 located within one sample (100%), RMS frequency error 0.111 bin, 0 false alarms in 200 noise-only windows, every window combined
     - ``cmb_acq_target``, seed 65, 4 shards, 200 windows with a preamble
       and 200 without
   * - Low rate
     - 10 ksym/s with a fringe-rate error of 2 Hz: the combiner locks and
       meets the combining-gain figure
     - Locked after 25 blocks. Combined SNR -0.09 dB against an optimum of -0.04 dB, -0.05 dB, theta's RMS error 0.0076 cycles
     - ``cmb_low_rate_target``, seed 63, one run of 20,000 symbols
   * - Tracking
     - tau crossing zero at the largest delay rate and a fringe rate
       changing during a 1e5-symbol run: SNR held within the combining-gain
       figure, no cycle slip
     - Combined -0.17 dB from the optimum over the window, worst segment -0.37 dB, theta's error moved by at most 0.13 cycles (no slip), tau from -3.37 to +2.80 samples in the window
     - ``cmb_tracking_target``, seed 64, 100,000 symbols in 10 segments

``cmb_gain_smoke`` runs one short draw of the equal-branch case, a quick
check of the harness itself.

Combining gain
~~~~~~~~~~~~~~

Each draw takes tau uniformly over what the line serves around D_ref
(plus or minus 7,936 input samples), a delay rate of up to 1e-9 samples per
sample, the fringe rate uniformly over 90% of the fringe register's range
(plus or minus 2,900 Hz at 425 MHz) and the carrier phase uniformly. The
model carries the true delay with an error of up to half a front-end sample
(one input sample) either way, the fringe rate with an error of up to 2 Hz and the phase with an error of up to half a
cycle, which the loops must take out. The 6 dB case puts branch A at -3 dB
and branch B at -9 dB, with ``w_A`` = 29,295 and ``w_B`` = 14,682.

The combined SNR lost 0.1 to 0.3 dB against the optimum in these runs,
almost all of it from theta's jitter. With the frequency detector gain at
0.05 the trend of a block of four sub-blocks moves ``freq_corr`` by several
1e-6 cycles per sample from block to block, and theta's RMS error comes to
0.02 to 0.04 cycles. One draw run with that gain at 0 (seed 61, 8,000
symbols, on an earlier merge of the combiner) lost under 0.05 dB, which
suits a profile whose model fringe is good to 2 Hz. The targets are run with
the detector on, so the frequency loop is part of what they measure.

Loop jitter
~~~~~~~~~~~

``dv/cmb_targets/jitter_target.py`` runs the harness's jitter case through
the test runner, under the simulator, and hands its record to
``dv/theory/cmb_loop_jitter.py --measured``, which computes the linear
prediction and judges the figure. The run uses two equal branches at
-3 dB, ``K_s`` = 256, ``K_b`` = 2, a phase loop of noise bandwidth 0.1 per
block (``kp`` = 0.267, ``ki`` = 0.0356) and a frequency detector gain of
0.05, and records theta's error at every block end of the measured window.

The prediction needs the cross-correlation's SNR per sub-block, and the
harness measures it rather than computing it from the branch SNRs. The
front ends' noise is correlated from one output sample to the next by the
matched filter, so the SNR of a sub-block's mean of ``A conj(B)`` is about
half of what independent pairs would give (14.7 against 27.9 at -3 dB).
The harness sums the in-window pairs of ``fe_a`` and ``fe_b`` over
sub-blocks of ``K_s`` pairs, turns each sum back by theta's known residual,
and takes the mean's power over the variance. The record gives the NumPy
script the per-pair SNR of two equal branches that yields this sub-block SNR,
and the loop update's lag in blocks (the back end's 221 clocks, the input
side's 7 and the 135 clocks from the line through the front end back to
``win_a``, 0.17 of a 2,176-clock block).

The measured jitter is 17% under the prediction, inside the figure but near
its edge. Both the measurement and the prediction take theta's error at block
ends. The script's own check, run on this branch, puts a Monte Carlo of the
page's detector and loop with these gains (sub-block SNR 10.7, update 0.2
blocks late) within 1% of its prediction, so the difference lies between the
back end as built and the page's loop equations, or in the measured sub-block
SNR. A sub-block SNR 45% above the measured one would close it,
and any error left in turning the sub-block sums back by theta's residual
lowers the measured SNR. This is not traced further here.

Acquisition on the sum
~~~~~~~~~~~~~~~~~~~~~~

The acquisition case is the requirements' search (P = 1,024, L = 16,
N = 128, W = 64 symbols, 63 bins either side, CFAR for a design false-alarm
rate of 0.1%) on the combined stream. After reset the combiner locks on a
continuous signal at -13 dB per branch in a training window, with
``K_s`` = 4,096, ``K_b`` = 4 (16,384 pairs per block), ``lock_mag`` = 1,536
and a phase limit of a quarter cycle, and the window stays open for 10
blocks after lock. The training signal then stops and the trial windows
follow, 2,240 samples each and 4,800 samples apart. A trial window holds a
preamble and 64 data symbols starting at a random point of the first 2 W
hypotheses (at least 2 samples from either end) with a random frequency
within the bin limit, or noise alone. Because a partial block is dropped at
window close, no block completes in a trial window, so the loops stand still
and the lock holds through the trials.

That is why this case runs a first-order phase loop (noise bandwidth 0.05
per block, ``kp`` = 0.18, ``ki`` = 0) with the frequency detector off. A
frozen second-order loop keeps whatever error its frequency correction had at
the last block, and theta walks off by that error for as long as no block
completes. With ``ki`` from a noise bandwidth of 0.02, a frequency detector
gain of 0.05 and the training window closed at lock, ``cmb_acq_target``
located 174 of 200 preambles (87%). Its first shard, run again with theta's
error printed per window, showed theta walking 0.0036 cycles per trial
window, from -0.18 cycles after the training to -0.39 cycles 60 windows
later. With the frequency detector off but ``ki`` kept (noise bandwidth
0.05, 10 blocks of settling), theta still walked 0.0029 cycles per window.
The first-order loop held theta's error at -0.029, -0.017, 0.022 and 0.027
cycles in the four shards, unchanged over each shard's 100 windows. The
model's fringe is exact in this case. One off by 2 Hz would walk theta by
0.01 cycles over a shard.

The combined samples of each window go to ``bdg_acq`` from a store that
stands in for the capture ring, one sample per clock. A trial counts as
located when the unit detects and its index is within one sample of the
preamble's true start, which the harness takes from the window's actual
first sample. Every window's record must show the sum was used. The four
shards draw their own trials and the combining run adds their tallies.

Low rate and time compression
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At 10 ksym/s a block of 16,384 pairs lasts 0.8 s, far beyond simulation,
but the back end works per front-end output sample, so the case runs the
same discrete-time loop at a faster clock. The front-end output rate is
two samples per symbol, so a fringe-rate error of 2 Hz is
2 / (2 x 10,000) = 1e-4 cycles per front-end sample, and that is the error
the model is given. ``K_s`` = 1,024 and ``K_b`` = 16 are those of the
10 ksym/s profile (``K_s T`` = 51 ms, under 1 / (8 x 2 Hz) = 62.5 ms, and
16,384 pairs per block). The harness runs at ``decim`` = 2 with one input
beat every 10 clocks, so a front-end sample lasts 20 clocks and
``freq_scale`` is set for that (``e`` = 4, ``m`` = 3,277). The error is then
5e-6 cycles per clock. A real 10 ksym/s profile would take 4.7e-9 cycles per
clock, but 1e-4 cycles per front-end sample and per pair in either case,
which is all the back end and its loops see. The clock rate was chosen so
that the error stays within ``freq_corr``'s range (7.6e-6 cycles per
clock). The branches are at -3 dB, where the combining-gain figure is
defined, and the frequency detector gain is 0.25.

Tracking
~~~~~~~~

The largest delay rate that the model can hold is the range of
CMB_TAU_RATE, 2^31 / 2^48 input samples per clock. The case drives 95% of
it (1.5e-5 input samples per sample at 8 beats in 17 clocks) with tau
passing through zero inside the measured window, so the Farrow's fraction
and the read point cross from one side of D_ref to the other while the
window is open. The model carries the delay rate, and the loops follow the
rest. The fringe rate starts at a random value and changes linearly by half
of ``freq_corr``'s range over the run (1.8e-11 cycles per sample squared),
which the model does not carry. This runs at the top symbol rate in real
time, so no compression is needed: 1e5 symbols at 50 Msym/s are 2 ms.

The combined SNR is judged over the whole window and over each of 10
segments of 10,000 symbols against branch A's SNR in the same segment. A
cycle slip would show as theta's unwrapped error moving by more than half a
cycle from its value at the window's start, and the test fails on that, and
also when tau keeps its sign through the measured window.

Continuous integration
----------------------

Every test of ``dv/cmb_targets/tests.list`` carries ``@ci=sim``, so CI
runs them under the simulator alone and builds no Verilator model of the
harness. On the development machine, shared with other runs, they took
4.8 CPU-minutes (91 s with two jobs):

.. list-table::
   :header-rows: 1

   * - Test
     - CPU time, simulator
     - CPU time, Verilator
   * - ``cmb_acq_target``, 4 shards
     - 160 s
     - 462 s
   * - ``cmb_low_rate_target``
     - 56 s
     - 317 s
   * - ``cmb_jitter_target``
     - 20 s
     - 60 s
   * - ``cmb_tracking_target``
     - 17 s
     - 41 s
   * - ``cmb_gain_equal_target``
     - 17 s
     - 40 s
   * - ``cmb_gain_6db_target``
     - 12 s
     - 27 s
   * - ``cmb_gain_smoke``
     - 8 s
     - 7 s

``make test-targets-other`` runs the same tests under Verilator, which first
builds the harness with coverage and optimization (8.1 CPU-minutes here).

Limitations
-----------

* The payload SNR is measured on the combined stream against the known
  symbols, not by the demapper. The demapper's estimate includes the timing
  and carrier loops, which the combiner does not change.
* The branch SNR that the combining gain is judged against is branch A's
  measured SNR times the source's ratio, so a loss in B's path counts
  against the combiner. Losses in the front end are common to both and to
  the optimum.
* The acquisition trials run after a lock on a continuous signal and
  within the lock that holds while no block completes. A burst that has to
  be acquired while the combiner locks is not covered.
* The low-rate case is time-compressed as described above, and no real
  10 ksym/s clock ratio is simulated.
* Each target runs one seed, with the draws given above.
