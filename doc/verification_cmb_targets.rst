Verification of the combining targets
=====================================

The measured targets of two-antenna combining are checked on the combiner
and its two front ends, where the rest of the chain adds nothing: a harness
of ``bdg_cmb`` with ``fe_a`` and ``fe_b`` as released, and for acquisition
the same harness with ``bdg_acq`` behind it. Both live in ``dv/cmb_targets``
and share one stimulus, one set of monitors and one way of setting up the
combiner. Each target is a test that prints its figure and fails when the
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
filter, so on noise alone ``nc`` comes out about 1.8 times ``nref``, not 1.
``lock_mag`` must stay well above 1.8 x 256.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 16 34 30 20

   * - Check
     - Figure as written
     - Measured
     - Test, seed and trials
