Verification of residual-carrier PM
===================================

PM bursts are checked at the top level by the same testbench, host model and
scoreboard as PSK bursts. The generator puts PM bursts on the DDC model's
input, the reference model receives them in floating point, and the
scoreboard checks every frame and status record exactly as for PSK, with the
status record's QPSK-in-PM flag and carrier-mode bit added. This page covers
what is particular to PM.

Burst generator
---------------

``bdg_pm_burst`` extends the PSK burst with the subcarrier cycles per symbol
N (1 to 16), the modulation index m (0.2 to 1.4 rad, randomized in
milliradians) and an optional chip slip. ``bdg_pm_burst_gen`` builds the
bits exactly as for PSK, sends every field as BPSK (the bits of a QPSK entry
go one per symbol), and forms::

    s(t) = A exp(j theta(t)) (cos(m) g(t) + j sin(m) v(t))

where v(t) is the chip stream d (-1)^c, g(t) gates the carrier to the burst
and theta(t) carries the phase, the Doppler and the Doppler rate of the PSK
channel. Because the chip stream is plus or minus one, this is
``exp(j (theta(t) + m d(t) s(t)))``. A chip is a PSK symbol of the air
settings, so the symbol-rate error stretches the chips and the subcarrier
with them. Every chip transition is band-limited to 0.45 of the input sample
rate (a sine-integral step), as the downconverter's anti-alias filter would
leave it. Without this a square wave sampled at 4 samples per chip moves its
edges only in whole samples, and the arrival fraction is lost. The arrival
time is the centre of the first preamble chip.

``esn0_centi_db`` sets Es/N0 of the whole signal per symbol. The inherited
``esn0_db`` then holds ``Es_f/N0 = (8/pi^2) sin^2(m) Es/N0``, the figure that
the model's and the block's SNR estimates are compared with. A chip slip
drops one chip (the stream runs one chip early from there) or sends one chip
twice.

Reference model
---------------

The PM chain in ``bdg_tb_pm_model.svh`` follows the acquisition and carrier
unit chapters of the specification in floating point. It runs on the output
of the front-end model, which loads the PM taps of the front-end chapter.

.. list-table::
   :header-rows: 1

   * - Stage
     - Model
   * - Acquisition
     - Its own search in chips (not the generator's truth): sign-add segment
       sums against the chip pattern, the FFT, pair cells of hypotheses h and
       h + 1, the CFAR test on pair cells, the frequency parabola on pair
       cells, and the arctangent timing from the signed neighbours of the
       larger cell.
   * - Chip timing
     - The shared timing loop class on chips at two samples each, data-aided
       over the preamble's chip pattern, with the detector gain pi per sample
       and a delay of 8 chips. Its gains follow the data arm's share of the
       on-time power.
   * - Carrier unit
     - Per-chip derotation, carrier arm C and data arm D per symbol, the
       specified detectors (sgn(C_i) C_q over preamble symbols 0 to 63 and
       C_q from symbol 64 on, divided by the abs(a) that the profile's gains
       were computed for), the carrier check over symbols 0 to 63 and its
       half turn, the loop delay of 8 symbols, the preamble and tracking
       gains of the profile, both preamble searches (the first half
       regrouping symbol P2 - 1, then the whole preamble with W_r regrouping
       symbol P - 1, offsets up to 2 chips, 1 at N = 1, metric
       ``|Re M| + |Im M|``, on the chips as derotated without the check's
       half turn), the unique-word search (-1 to +1, metric ``Re M``, a move
       counted as a slip) with the specified tie order, the data sign of
       every search, the lock test over the first 64 header symbols and the
       first 64 payload symbols of every codeword, and D turned by -90
       degrees as the output symbol.
   * - Demapper and decoder
     - The PM preamble estimate on the complex amplitude over the second
       half of the preamble, LLRs with ``4 A / N0``, and the bit-exact header
       and LDPC decoders.

The model turns its NCO by the carrier check's half turn at symbol 64 at
once. The carrier unit flags symbols 64 to 71 instead, until the turn reaches
its NCO through the loop delay. Both leave the same symbols and the same
detector outputs, and the searches see the same chips.

The carrier detectors must be those of the specification, because at low
carrier SNR their slopes differ widely. At a carrier arm of -5.8 dB per
symbol the mean slope of sgn(C_i) C_q is erf(sqrt(Es_c/N0)), 0.53 of
abs(a), that of atan(C_q / C_i) 0.22 and that of atan2(C) 0.64, while C_q
keeps a slope of 1 (``theory_pm_carrier_detector``, by Monte Carlo over
2 x 10^6 symbols). A model with the two arctangents ran its preamble loop at
less than half the carrier unit's gain, and its third-order tracking loop at
0.64 of its gain, near the 0.38 where that loop becomes unstable (in the
continuous-time approximation), so its carrier wandered by 0.3 to 0.45 rad
over the payload at seed 41. The same slope of sgn(C_i) C_q is why the
carrier unit now runs it over the first 64 symbols only. Likewise a
unique-word search scored by magnitude lets an odd offset, which negates the
data arm, win by noise alone (the margin is 1/2N), and the model then
inverted whole codewords.

Before its predictions are used the model must recover what the generator
sent: detection, the first chip within half a sample of the truth once the
grouping search has moved it, the header, its preamble SNR within 1.5 dB of
Es_f/N0, a passed lock test at the profile's threshold, and every codeword
that the test needs. The scoreboard holds the block's preamble SNR to
Es_f/N0 as set, within its 2 dB, because the realized value over the
preamble's own symbols is worked out for PSK pulses only.

Tests
-----

Every PM test uses the PSK reference rates (100 Msps, R = 1, halfband on), so
a chip lasts as long as a PSK symbol, a preamble of 256 symbols, and a small
code of its own (Z = 64, 128 information bits, 320 bits sent, rate 2/5) at
header index 6. W follows the acquisition chapter's rule for PM windows
(32 chips up to N = 4, 128 at N = 16). At N of
9 and above the bursts are sent 3 dB higher, because the unique-word search
regroups falsely in a few percent of unique words at 6 dB (a known issue).

.. list-table::
   :header-rows: 1

   * - Test
     - Bursts
     - N, m
     - Es_f/N0, Es/N0
   * - ``top_pm_n1``, ``top_pm_n2``, ``top_pm_n8``
     - one PM burst of two codewords with Doppler
     - 1, 2 or 8, 1.0 rad
     - 6.0 dB, 8.41 dB
   * - ``top_pm_n16``
     - the same at N = 16
     - 16, 1.0 rad
     - 9.0 dB, 11.41 dB
   * - ``top_pm_mixed``
     - PSK, PM, PSK, PM with touching windows
     - 2 at 1.0 rad, then 16 at 0.8 rad
     - 6.0 and 8.41 dB, then 9.0 and 12.80 dB (PSK at Es/N0 6 dB)
   * - ``top_pm_off_grid``
     - two bursts whose first chip lies one and then two chips past the last
       hypothesis, so acquisition can only pick a cell one or two chips early
     - 16, 1.0 rad
     - 9.0 dB, 11.41 dB
   * - ``top_pm_chip_slip``
     - three codewords, one chip dropped (N = 1) or sent twice (N = 2) in the
       middle of the first payload; the first codeword fails as the model
       predicts, the later ones decode and the slip count is 1
     - 1 and 2, 1.0 rad
     - 7.0 dB, 9.41 dB
   * - ``top_pm_qpsk_header``
     - a burst whose header names a QPSK entry (status with QPSK in PM, no
       frames), then a normal burst
     - 4, 1.0 rad
     - 6.0 dB, 8.41 dB
   * - ``top_pm_rx_reset``
     - a receive reset in the second payload of a PM burst, with samples in
       every clock through it, then a PM burst whose window starts as the
       reset ends
     - 8, 1.0 rad
     - 6.0 dB, 8.41 dB
   * - ``top_pm_random``
     - six bursts, PSK or PM at random, three PM profiles with N drawn from
       1 to 4, 5 to 8 and 9 to 16 and m from 0.4 to 1.1 rad, random guards,
       host readiness and poll interval
     - random
     - 0.5 dB below to 2 dB above the directed value
   * - ``top_pm_snr_target``
     - two PM bursts of two r12_k4096 codewords (16,384 payload symbols)
       with Doppler, P = 512, payload SNR against Es_f/N0 (see below)
     - 8, 1.2 rad
     - 1.48 dB, 3.00 dB
   * - ``top_pm_pre_snr_model``
     - the model of ``top_pm_snr_target`` alone on 12 bursts, its preamble
       SNR against the realized Es_f/N0 (see below)
     - 8, 1.2 rad
     - 1.48 dB, 3.00 dB

Implementation loss
-------------------

The requirements hold the demapper's payload SNR within 0.5 dB of Es_f/N0 at
Es/N0 3 dB, m = 1.2 rad and N = 8. ``top_pm_snr_target`` reads that SNR
(``res.snr_pay``) from the status records, so the figure comes from the
whole chain and the demapper's own estimator. Because ``res.snr_pay`` is the
M2M4 estimate of the last complete block only, the profile sets m2m4_log2 to
14 and each burst carries exactly one block: two codewords of r12_k4096 in
BPSK, 16,384 payload symbols. The LLR gain then comes from the preamble
estimate for the whole payload.

The test averages the two records as linear ratios (the Q8.8 value over
256), averages the realized Es_f/N0 of the same two blocks the same way, and
checks that the two means are within 0.5 dB of each other. The realized
value works on the generator's own samples:

* the fundamental's energy per symbol is (8/pi^2) sin^2(m) A^2 times the
  symbol's input samples, from the burst's amplitude A and m;
* N0 is the mean squared magnitude of the input noise of each payload
  symbol, derotated by the channel phase and projected on that symbol's
  fundamental (cos(pi t) over its 2N chips, t in chips from the first chip's
  centre, scaled to unit energy).

The same projection of the burst's noise-free samples must come within
0.05 dB of the energy above, which shows that the signal term is what went
on the air. Over 16,384 symbols at 1.48 dB the noise term moves by about
0.03 dB from block to block, while one M2M4 block spreads by about 0.14 dB
(one standard deviation, worked out from the estimator's statistics for BPSK
in Gaussian noise, not measured on the unit), so the mean of two blocks
spreads by about 0.1 dB.

At this point the carrier arm is at -5.8 dB per symbol, and the settings of
the other PM tests do not hold the carrier. The test therefore uses the
longest preamble that N = 8 allows (P = 512, 8,192 chips), the carrier loop
of the loop harness (Bn T of 0.005 over the preamble and 0.001 after it), a
lock threshold of 28 (the mean of the lock ratio less five deviations at
-5.8 dB, worked out as for the tracking chapter's level table), and loop
gains computed for Es/N0 3 dB. With the preamble at 256 symbols and the
preamble loop at Bn T 0.02 (the other PM tests' settings), one of the two
bursts of ``top_pm_snr_target`` slipped twice and lost the carrier under the
simulator.

The check was run against two deliberate test bugs, each on a copy of the
testbench (never a switch in the testbench itself), where the generator
sends something other than what the check assumes. On both copies
``top_pm_snr_target`` fails its payload SNR check under the simulator:

.. list-table::
   :header-rows: 1

   * - Deliberate test bug
     - Payload SNR against realized Es_f/N0
   * - The generator's data arm at m - 0.2 rad (1.0 rad), the carrier arm
       and the check at 1.2 rad
     - 0.60 dB against 1.51 dB, 0.91 dB apart (the fundamental sent also
       misses its setting by -0.89 dB)
   * - The generator's noise 1.1 times the level the check recomputes
     - 0.66 dB against 1.51 dB, 0.85 dB apart

The table gives ``top_pm_snr_target`` at its seed under both simulators.
The preamble SNR is that of the status record and of the model, against the
realized Es_f/N0 over symbols 256 to 511 of the same burst. Every codeword
decodes in the model and in the block.

.. list-table::
   :header-rows: 1

   * - Run
     - Realized over symbols 256 to 511
     - Preamble SNR, model
     - Preamble SNR, block
     - Payload SNR from realized
   * - Simulator
     - 1.70 and 1.30 dB
     - 2.09 and 0.92 dB
     - 2.14 and 0.96 dB
     - -0.02 dB (1.49 against 1.51 dB)
   * - Verilator
     - 1.69 and 1.99 dB
     - 0.88 and 1.61 dB
     - 0.89 and 1.65 dB
     - +0.31 dB (1.78 against 1.47 dB)

Preamble SNR at this point
~~~~~~~~~~~~~~~~~~~~~~~~~~

The preamble estimate is taken over symbols 256 to 511, and at this point it
sets the LLR gain of the whole payload. With the earlier carrier unit it came
out 1.4 dB below the realized Es_f/N0 on average and up to 3.7 dB below, so
that a codeword which the channel supports failed. Acquisition hands over a
frequency that is off by up to 0.3 of an FFT bin (3.5 mrad per symbol), and
the preamble detector sgn(C_i) C_q keeps only 0.53 of its slope at a carrier
arm of -5.8 dB. The preamble loop therefore still carried that error over the
window, and the estimate on the in-phase rail lost cos^2 of the nearly
steady phase error. The carrier unit now runs sgn(C_i) C_q over the first
64 symbols only and C_q after them (tracking chapter, section Carrier
check), and the
demapper's PM estimate uses the complex amplitude, which a phase error steady
over the window does not lower (demapper chapter, section SNR estimates).

The bias below is the preamble estimate less the realized Es_f/N0 over
symbols 256 to 511, in dB. The model's rows come from
``top_pm_pre_snr_model``, which runs the model of ``top_pm_snr_target``
alone on 12 bursts with its own acquisition and holds the mean bias within
0.5 dB. The earlier model's row was taken the same way on seeds 41 to 46
under the simulator. The block's rows come from ``loop_pm_pre_snr_target``
(next section).

.. list-table::
   :header-rows: 1

   * - Chain
     - Bursts
     - Mean
     - Standard deviation
     - Range
   * - Model before the carrier check, in-phase estimate
     - 12
     - -1.43 dB
     - not kept
     - -3.65 to -0.44 dB
   * - Model, simulator
     - 12
     - -0.15 dB
     - 0.39 dB
     - -0.92 to +0.39 dB
   * - Model, Verilator
     - 12
     - -0.04 dB
     - 0.35 dB
     - -0.82 to +0.54 dB
   * - Block, simulator
     - 24
     - -0.27 dB
     - 0.37 dB
     - -0.96 to +0.46 dB
   * - Block, Verilator
     - 24
     - -0.38 dB
     - 0.41 dB
     - -1.20 to +0.43 dB

All 24 codewords of the model's 12 bursts decode under both simulators. Most of the spread is the
estimate's own noise over 256 symbols. The same estimate formed on the
carrier unit's chips with the generator's carrier phase taken out reads
-0.13 dB (simulator) and -0.21 dB (Verilator) on average over the same
bursts, so the carrier loop costs about 0.15 dB of the mean.

Note that M2M4 uses only the magnitude of each symbol, so a carrier phase
error does not lower the payload SNR. The payload figure shows what the
front end, the interpolator and the chip combining take from the data arm
and the noise they add, and carrier phase errors show in the decoded frames
only.

Carrier and demapper harness
----------------------------

The timing, carrier and demapper units run in series in ``tb_loop_pm_dmp``,
fed by the PM burst generator of the loop harness at two samples per chip.
The START descriptor carries acquisition's seeds, which the harness sets
itself, and a modcod port answers every header with one entry of r12_k1024
in BPSK. Every burst has a noise-free twin with the same symbols, so the
noise of each received sample is known. The realized Es_f/N0 of a window
projects the twin's samples and the noise on each symbol's fundamental
(cos(pi t) over its 2N chips). This is done on the samples that the timing
unit receives, after the generator's stand-in for the front end, where
``top_pm_snr_target`` projects the input samples. The front end filters the
signal and the noise alike at the fundamental, so we leave it out, which
keeps a burst well under a second of simulated time. That it changes
nothing in the bias is reasoned, not measured.

Both tests run at Es/N0 3 dB, m = 1.2 rad, N = 8 and P = 512, with the
carrier loop of ``top_pm_snr_target`` (Bn T of 0.005 over the preamble and
0.001 after it, lock threshold 28).

.. list-table::
   :header-rows: 1

   * - Test
     - What it measures
     - Pass
   * - ``loop_pm_pre_snr_target``
     - 24 bursts ending after the header, the frequency seed spread evenly
       from -0.3 to +0.3 bin and the phase seed up to an eighth of a turn
       off. The demapper's preamble SNR of each burst against the realized
       Es_f/N0 over symbols 256 to 511, its mean and spread, and the same
       estimate with the true carrier phase.
     - mean within 0.5 dB, and every status value within 1% or 2 LSB of
       the demapper's formula on the carrier unit's symbols
   * - ``loop_pm_seed_error``
     - four bursts of three r12_k1024 codewords, the frequency seed 0.3 bin
       high or low. In the first two the phase seed is off as acquisition
       leaves it when its estimate sits on the bin centre (0.15 of a turn
       the other way), and in the last two it is 0.3 of a turn off, so that
       the carrier check must turn the NCO. The demapper's LLRs are decoded
       by the model's bit-exact decoder, and so are LLRs formed by the
       demapper's rule on the same chips with the generator's carrier phase
       taken out.
     - every codeword that decodes with the true carrier phase decodes
       through the chain, and at least one does

The second test's figures:

.. list-table::
   :header-rows: 1

   * - Run
     - Seeds
     - Preamble SNR, chain and true carrier
     - Realized
     - Codewords decoded, chain and true carrier
   * - Simulator
     - +0.3 bin, -0.15 turn
     - 2.03 and 2.12 dB
     - 1.52 dB
     - 3 and 3 of 3
   * - Simulator
     - -0.3 bin, +0.15 turn
     - 0.72 and 0.86 dB
     - 1.56 dB
     - 3 and 3 of 3
   * - Simulator
     - +0.3 bin, +0.3 turn
     - 1.27 and 1.42 dB
     - 1.78 dB
     - 3 and 3 of 3
   * - Simulator
     - -0.3 bin, -0.3 turn
     - 1.31 and 1.41 dB
     - 1.47 dB
     - 3 and 3 of 3
   * - Verilator
     - +0.3 bin, -0.15 turn
     - 1.47 and 1.51 dB
     - 1.66 dB
     - 3 and 3 of 3
   * - Verilator
     - -0.3 bin, +0.15 turn
     - 0.90 and 1.36 dB
     - 1.72 dB
     - 3 and 3 of 3
   * - Verilator
     - +0.3 bin, +0.3 turn
     - 1.32 and 1.44 dB
     - 1.47 dB
     - 3 and 3 of 3
   * - Verilator
     - -0.3 bin, -0.3 turn
     - 0.93 and 1.15 dB
     - 1.40 dB
     - 3 and 3 of 3

Both tests fail on the carrier unit and demapper before the carrier check.
Under the simulator the first gave a mean of -0.67 dB over 12 bursts (down
to -3.24 dB), and in the second the burst 0.3 bin low read -3.59 dB against
1.56 dB realized and decoded none of its three codewords, while all three
decoded with the true carrier phase (that run had only the first two bursts). The figures come from ``make test``
with the tests named.

Chip-grouping search at low SNR
-------------------------------

The carrier unit's two preamble searches (tracking chapter, section Chip
grouping) tell a grouping one chip off from the right one only by the two
boundary chips of each symbol. At large N and low SNR they therefore leave a
correctly timed burst on a wrong grouping quite often. We predict how often
in ``dv/theory/pm_search.py`` and measure it on the carrier unit.

The prediction applies both searches as the tracking chapter states them
(the score, the tie order, the second search's sums over both halves and its
reach around the first choice) to the correlations M_r of each half. These
are drawn from their exact joint Gaussian law for the testbench's preamble
LFSR, with a perfect derotation and no rounding, 400,000 times per point. A
plain simulation of the same searches on 4,000 noisy preambles agrees with
the Gaussian law within its binomial spread wherever the rate is above 1%
(``theory_pm_search``, which also holds the rates in the pll test list to
the prediction).

The tests ``pll_pm_search_*`` send bursts on acquisition's own grid (no lead)
that end after the header. Only the preamble carries noise, so the header's
symbol magnitudes show exactly which grouping the final search chose. We fit
the magnitudes of header symbols P + 4 to P + 126 with those of the data arm
at each offset from -2 to +2 chips, and a trial whose best fit is not four
times better than the next fails. The modulation index is 0.5 rad and the
preamble loop bandwidth 0.002 per symbol, with exact acquisition seeds,
because the prediction assumes a clean derotation. A test passes when the
count of wrong groupings, and the counts one chip early and one chip late,
each lie in the two-sided 3-sigma range of the predicted binomial law (both
tails at least 0.00135). A search that never regroups, or regroups at random,
fails this.

Es/N0 below is the data arm's per symbol. The carrier unit sums whole chips,
so its data arm collects pi^2 / 8 times the fundamental's energy (0.91 dB
more), and Es_f/N0 = -10 dB is a data arm of -9.09 dB.

.. list-table::
   :header-rows: 1

   * - N, P
     - Es/N0
     - Predicted wrong (-2, -1, +1, +2)
     - Simulator
     - Verilator
     - Test
   * - 16, 256
     - -10.00 dB
     - 0.480 (0.087, 0.154, 0.152, 0.086)
     - 287 of 600 (51, 83, 94, 59)
     - 316 of 600 (53, 104, 98, 61)
     - ``pll_pm_search_n16``
   * - 8, 512
     - -10.00 dB
     - 0.183 (0.016, 0.076, 0.076, 0.015)
     - 106 of 600 (8, 43, 43, 12)
     - 108 of 600 (9, 53, 36, 10)
     - ``pll_pm_search_n8``
   * - 4, 1,024
     - -10.00 dB
     - 0.0076 (0.00002, 0.0039, 0.0036, 0.00004)
     - 9 of 600 (0, 6, 3, 0)
     - 5 of 600 (0, 2, 3, 0)
     - ``pll_pm_search_n4``
   * - 4, 1,024
     - -9.09 dB
     - 0.0031 (0, 0.0016, 0.0016, 0.00001)
     - 0 of 600
     - 2 of 600 (0, 2, 0, 0)
     - ``pll_pm_search_acq_point``
   * - 16, 256
     - -9.09 dB
     - 0.445 (0.076, 0.147, 0.147, 0.075)
     - not run
     - not run
     -

The figures come from ``make test`` with the tests named, on the unit with
the carrier check. Every checked count lies within its 3-sigma range. The
largest departures are 316 of 600 at N = 16 under Verilator (2.3 sigma above
the prediction) and 9 of 600 at N = 4 and -10 dB under the simulator
(2.1 sigma above). Before the carrier check the same tests gave 264 and 313
of 600 at N = 16, 90 and 105 at N = 8, 8 and 6 at N = 4 and 1 and 2 at the
acquisition point, under the simulator and Verilator. The one-chip-late
count at N = 8, 69 of 1,200 over both simulators then (2.4 sigma low), is
now 79 of 1,200 against 91 predicted (1.4 sigma low).

The unit's rates agree with those of the stated rule, so the weakness lies
in the rule and not in the RTL. The rate goes with P Es/N0 / N, and
Pc = 2 N P is at most 8,192 chips, so at large N only a higher SNR helps.
The tracking chapter (section Search performance) gives the region of N, P
and Es_f/N0 in which the searches meet the PM acquisition figure. Outside it
a wrong pick is no longer inverted data or a carrier loop on its unstable
point, as the next section shows, but the header leaves on a wrong grouping
until the first unique word.

Carrier check, data sign and lock on the carrier unit
-----------------------------------------------------

Six carrier-unit tests follow the tracking chapter's sections on the
residual-carrier detector, the carrier check, the data sign and the lock
detector. They were first run on the unit as it stood before those sections
took their present form, when the preamble detector was sgn(a_i) a_q
throughout, the whole-preamble search turned the NCO, and the PM lock
windows were the last 64 preamble symbols and every unique word. Where both
sets of figures are given below, they come from ``make test`` with the tests
named.

The testbench reads the NCO phase ``theta`` at every chip the unit takes and
compares it with the generator's carrier. A symbol counts as half a turn off
when that error at its middle chip exceeds a quarter turn.

Wrong odd grouping
~~~~~~~~~~~~~~~~~~

``pll_pm_wrong_odd_pick`` puts the unit where a wrong odd pick of the
whole-preamble search leaves it. A pick by noise cannot be forced, so the
preamble is sent with its data arm negated and one chip is dropped or sent
twice at symbol P. The searches then keep acquisition's grouping, which is
right for the preamble, their correlation comes out negative, and from the
header on the chips lie one chip off the unit's grouping. Seeds right and
half a turn off (as acquisition reports an odd offset) are both sent, at
N = 1, 2 and 8 and Es/N0 20 dB per chip, two codewords of 192 symbols each.
The test fits the grouping of each stretch between regroupings from its
symbol magnitudes. It requires no symbol from the header on to leave on the
wrong side of its bit by more than a quarter of the model amplitude (so the
weak symbols of an odd grouping at N = 1 do not count), each stretch's mean
level within 0.1 of 1 - abs(r) / 2N of the model amplitude for its grouping
offset r, every stretch after unique word 0 on the right grouping, the NCO
on the carrier from symbol 73 on, one slip (at unique word 0) and the burst
locked. The header came out at 0.517 to 0.527 of the model amplitude at
N = 1, 0.752 to 0.758 at N = 2 and 0.935 to 0.947 at N = 8, against 0.5,
0.75 and 0.9375.

.. list-table::
   :header-rows: 1

   * - Figure, 6 bursts
     - Before, simulator
     - Before, Verilator
     - Now, both
   * - Symbols from the header on with the NCO half a turn off
     - 182 to 336
     - 172 to 479
     - 0
   * - Last of them
     - symbol 437 to 598
     - symbol 427 to 734
     - none
   * - Header symbols inverted
     - 0
     - 0 to 5
     - 0
   * - Codeword 0's payload and unique word 1 inverted, of 255
     - 89 to 191
     - 0 to 186
     - 0
   * - Bursts with codeword 1 inverted as well
     - 0
     - 1 (147 symbols, no slip counted)
     - 0
   * - Bursts read locked
     - 1
     - 0
     - 6

Before the change the header left with the right sign, because the odd
grouping and the NCO's half turn cancel, and the carrier loop sat on its
unstable point through the header and unique word 0. Unique word 0's signed
search saw every score negated and kept the grouping, and codeword 0 came
out inverted once the loop had left that point. Now the carrier check puts
the NCO on the carrier at symbol 72, the data sign rights the header, and
unique word 0 regroups.

``pll_pm_wrong_pick_noise`` leaves the picks to noise instead, with the
settings of ``pll_pm_search_n16`` (N = 16, P = 256, data arm -10 dB per
symbol, noise on the preamble only) and one codeword after the header, over
200 bursts. The header's grouping comes from its magnitudes. No symbol from
P + 1 on may leave inverted (the regrouped last symbol of unique word 0
apart), the NCO must stay on the carrier from symbol 73 on, and the slip
count must be 1 after a pick one chip off and 0 otherwise, because unique
word 0 keeps an even grouping two chips off. The header's first symbol is
left out, because on a grouping off acquisition's it takes up to two of the
preamble's noisy chips (one burst under Verilator, two chips early, had it
wrong). Picks of -2 to +2 chips came in 12, 37, 94, 40 and 17 bursts under
the simulator and 19, 29, 94, 39 and 19 under Verilator, and every burst
passed.

Carrier check
~~~~~~~~~~~~~

``pll_pm_carrier_check`` sends seeds half a turn off at N = 1, 2 and 8 and a
right seed at N = 8, with no lead. Symbols 8 to 63 must leave on the seed's
side of their bits, every preamble symbol from 64 on on its bit (the half-turn
flag covers symbols 64 to 71), and the NCO must be half a turn off at symbol
71 and on the carrier at symbol 72. An aborted burst must read locked from
its header window. Every PM burst of the other unit tests that go through the
common check must also keep the NCO on the carrier from symbol 73 on, and a
burst cut 40 symbols into its header must read unlocked.

The NCO was 0.494 to 0.499 cycles off at symbol 71 and 0.001 to 0.007 cycles
at symbol 72 under both simulators, and the right seed stayed within
0.001 cycles. The first chip of symbol 64 was taken 8 clocks after the last
chip of symbol 63 at every N, against 2 clocks between other chips (reported,
not checked). On the unit before the change the test fails under the
simulator, because the NCO was still 0.493 to 0.499 cycles off at symbol 72.

Preamble detector slope
~~~~~~~~~~~~~~~~~~~~~~~

``pll_pm_preamble_detector_slope`` measures the detector at the
implementation-loss point (Es/N0 3 dB per symbol, m = 1.2 rad, N = 8,
P = 512, carrier arm -5.82 dB). The loop runs with g1, g3 and the tracking
gains at 0 and a small g2, so ``res.pll_freq`` less ``acq.freq`` gives the
sum of e over the symbols ahead of END less 8. Bursts cut after symbol 71
give symbols 0 to 63, whole preambles give 0 to 511, and the two together
give 64 to 511. The NCO error alternates between +0.25 and -0.25 rad over
160 bursts of each kind, which takes the arms' rounding bias out. Each
window must lie within four standard errors of its specified gain. For
sgn(a_i) a_q that is 1 - 2 Q(abs(a) cos(phi) / sigma) of abs(a), 0.517 at
0.25 rad (0.531 at zero error, as the tracking chapter states), and for a_q
it is 1.

.. list-table::
   :header-rows: 1

   * - Slope of abs(a)
     - Specified
     - Before, simulator
     - Before, Verilator
     - Now, simulator
     - Now, Verilator
   * - Symbols 0 to 63
     - 0.517
     - 0.498 +- 0.055
     - 0.616 +- 0.054
     - 0.509 +- 0.055
     - 0.619 +- 0.054
   * - Symbols 64 to 511
     - 1
     - 0.532 +- 0.024
     - 0.533 +- 0.023
     - 1.031 +- 0.024
     - 1.020 +- 0.025

The figures before the change agree with the 0.53 that
``theory_pm_carrier_detector`` predicts for sgn(a_i) a_q, which shows that the
measurement reads the detector and not the loop.

Preamble pull-in
~~~~~~~~~~~~~~~~

``pll_pm_pull_in`` runs the tracking chapter's pull-in example on the unit:
m = 1.2 rad, N = 8, P = 512, G1 = 0.0153 and G2 = 4.46e-5 per symbol with
``pre_k3`` = 0, acquisition's frequency 3.5 mrad per symbol high and low, no
noise, and 16 seed phases a sixteenth of a turn apart. The NCO error is read
at the middle chip of every symbol. The chapter's bounds are given to
0.01 rad, so the test holds them to half of that. With the seed right the
error was 0.1447 and 0.1467 rad at symbol 256 and 0.0582 and 0.0602 rad at
symbol 511 (chapter 0.146 and 0.059). Over every seed phase it stayed within
0.336 rad over symbols 256 to 511 (chapter 0.34) and moved by at most
0.170 rad across them (chapter 0.17). Both simulators gave the same figures.
On the unit before the change the test fails under the simulator: seeds
more than a quarter turn out left the NCO half a turn off (2.85 to 3.14 rad)
over the whole window, because the turn came only at symbol P - 1.

Lock after a chip slip
~~~~~~~~~~~~~~~~~~~~~~

``pll_pm_lock_after_chip_slip`` drops or repeats one chip in the middle of
codeword 0's payload at N = 1 and 2 (m = 0.9 rad), so unique word 1 regroups
and counts a slip. Each burst is sent with the carrier arm at 19, 10 and
6 dB per symbol and read at the level table's suggested threshold for that
level (200, 200 and 176). Every burst must read locked, with one slip, and
its hard decisions outside the slipped stretch must stay within 1.5 times
the noise's error count plus 20. ``pll_pm_slip`` now reads lock at 200 as
well, where it used 120 before.

.. list-table::
   :header-rows: 1

   * - Figure, 12 bursts
     - Before, simulator
     - Before, Verilator
     - Now, both
   * - Bursts read locked
     - 1 (N = 2, 6 dB)
     - 1 (N = 2, 6 dB)
     - 12
   * - Symbol errors outside the slipped stretch
     - 0
     - 0
     - 0

The theory check ``theory_pll_lock_ratio`` draws the lock ratio of 64-symbol
windows 100,000 times per point. It reproduces the level table (130.3 +-
12.3 at -3 dB to 217.3 +- 3.2 at 10 dB, each suggested threshold at or below
the mean less five deviations) and predicts the figures of the table. A window on
its grouping at 6 to 19 dB fails its threshold in none of the draws. A
window one chip off, as the slipped unique word was, comes out at 145 to
154 at N = 1 and fails every time. At N = 2 it comes out at 175 to 190
and fails 97 to 100% of the draws at 10 and 19 dB but only 56% at 6 dB
(threshold 176), which is why one burst at N = 2 and 6 dB read locked
before the change.

CFAR window
-----------

The tests ``acq_pm_window_n1``, ``acq_pm_window_n4`` and
``acq_pm_window_n16`` run the acquisition model over windows of 32 to 256
chips, with 200 bursts and 200 noise-only windows for each, and run the first
two of each kind on the unit as well, whose results the scoreboard compares
with the model bit for bit. They check detection (a detection counts when
the first chip lies within two chips of the truth, the reach of the carrier
unit's preamble search) of at least 95% and false alarms of at most 1% for
every window of at least 8 Nsc chips, and only report the narrower ones. The
acquisition chapter gives the results and the rule for W that they support.

Cover points
------------

The covergroup ``bdg_pm_status_cg`` is sampled on every status record. It
has a bin for each class of N (1, 2 to 4, 5 to 8, 9 to 16) of a PM burst with
a frame whose parity passed, a chip regrouping (a slip in a PM burst), the
QPSK-in-PM flag, and the carrier-mode bit at 0 and at 1.
