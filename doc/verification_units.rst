Unit testbenches for acquisition, the decoder and the front end
===============================================================

Acquisition, the LDPC decoder and the front end have their own testbenches in
``dv/acq``, ``dv/ldp`` and ``dv/fe``. They are plain class-based
SystemVerilog. Every expected value comes from a bit-exact model written
from the specification, and every test runs under the simulator and under
Verilator. The tests are listed in each folder's ``tests.list`` and are run
by ``make test``.

Decoder (dv/ldp)
----------------

The testbench takes the place of the LLR unit, the output unit and control. It
writes the code table over ``code_wr`` and keeps three bank models behind the
bank port. A bank model returns read data exactly two clocks after the
request, returns the old word for a read in the same clock as a write to that
word, ignores accesses while the decoder owns no bank, and flags any write
outside the words of the code being decoded or any read past the bank. Tokens
go in as START, one CW per codeword and END, and the CW token offers
``iter_cap`` and ``norm`` while it waits and random values after it is taken,
so a decoder that samples them late is caught.

The model (``bdg_ldpc_model``) runs the layered schedule and the stopping rule
of the specification bit for bit. After every ``release_bank`` handshake all
posteriors of the code's column blocks are compared with the model, and the
CW token that follows must carry the model's iteration count and parity flag.
START and END must leave unchanged and in order. The encoder
(``bdg_ldpc_encoder``) solves the parity column blocks by back substitution,
one layer with a single unknown block at a time, and checks every parity
check of the result. Both classes are shared with the top-level testbench.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ldp_dr11
     - Two hand-made codes at Z = 64 and Z = 128, with and without a punctured
       column, where each degree 3 layer follows a degree 6 layer and starts on
       one of its columns. Random LLRs and noisy codewords.
   * - ldp_shipped
     - All nine shipped codes, random LLRs at a low cap and one noisy codeword
       each (encoder, BPSK over AWGN, 6-bit quantization at 8 steps per unit).
   * - ldp_early_term
     - A clean codeword, which must stop after one iteration, and a stored case
       with an iteration where every check holds but a hard decision changes,
       so decoding must run on.
   * - ldp_cap
     - Caps 0 (acts as 1), 1, 7 and 63, and normalization 0 and 15.
   * - ldp_back_to_back
     - Bursts of up to seven codewords through banks 0, 1, 2, 0 and so on,
       with random backpressure on ``out_tok``.
   * - ldp_random
     - Random block lower-triangular codes, settings, token gaps and
       backpressure.
   * - ldp_result_overlap
     - Codes whose layers take their columns in turn, with one long layer
       followed by runs of short ones, at Z = 64, 128 and 192, three
       codewords back to back, free-running and again with token gaps and
       backpressure. The core's result FIFO must be written and read in one
       clock at least once (counted by the testbench).
   * - ldp_past_bank
     - A code at Z = 1,024 over all 48 columns in which three layers each have
       one edge on a column from 48 to 60, past the bank. Three codewords at
       caps 2 to 4 must finish with every bank access below word 768. The
       specification leaves their posteriors open, so only the token fields
       and an iteration count from 1 to the cap are checked.
   * - ldp_reset
     - A reset in mid-decode. A code table write and a START and CW are
       offered in the first clock after it. The write must be taken in that
       clock, and the codeword must decode with the table written before the
       reset.
   * - ldp_table
     - Code table reads, with the response exactly one clock after the read
       is taken.
   * - ldp_cycles
     - Every shipped code decoded at caps 2 and 4. Half the difference in
       decode time is printed as the clocks per iteration.
   * - ldp_fer_smoke
     - The frame error harness on ten frames. The full measurement runs with
       ``+test=fer +code=N +frames=F +esn0=X``.
   * - ldp_fer_target
     - The frame error harness on 800 frames of r12_k1024 at Es/N0 -0.9 dB,
       where the 6-bit decoder reaches FER 1e-2, at cap 25 and
       normalization 12.

Frame error rate
----------------

The requirements ask that the frame error rate of 1,024-bit rate-1/2 blocks at
25 iterations comes within 0.25 dB of the floating-point model at FER 1e-2.
We take the floating-point model to be the decoder's own algorithm without
quantization: the same layered schedule, normalization 0.75, stopping rule
and cap of 25, run in single precision on unquantized channel LLRs
(4 Es/N0 times the received value), with no saturation, magnitude cap or
truncation. The gap then measures what the 6-bit LLRs and the integer
arithmetic cost, which is what the requirement is about. Belief propagation
would add the min-sum loss itself and was not run.

``dv/theory/ldpc_fer.py`` decodes r12_k1024 with BPSK over AWGN both ways on
the same random codewords and noise. The 6-bit LLRs are those of the
demapper's BPSK formula with ideal estimates (A = 1, N0 = 1 / (Es/N0)) and
``llr_scale`` = 40, which is 8.1 steps per unit amplitude at the operating
point, close to the 8 steps of the decoder harness. Its fixed-point decoder is
written from the specification in NumPy, and on every run 100 frames at four
Eb/N0 values are also decoded by the SystemVerilog model
(``bdg_ldpc_model``), which must agree on the iteration count, the parity
flag and every posterior. Each point runs until both decoders have a given
number of frame errors, Eb/N0 at FER 1e-2 is interpolated linearly in log FER
between the two points around it, and the script fails if the gap is over
0.25 dB.

The run with ``--full`` (100 frame errors per decoder and point, at most
40,000 frames) gave these curves. It took 238 s, so ``make test`` runs the
script with its default of 40 frame errors and at most 12,000 frames.

.. list-table::
   :header-rows: 1

   * - Eb/N0 (dB)
     - Es/N0 (dB)
     - Frames
     - FER, 6-bit
     - FER, floating point
     - Mean iterations, 6-bit
     - Mean iterations, floating point
   * - 1.50
     - -1.51
     - 2,000
     - 8.80e-2
     - 7.10e-2
     - 17.3
     - 15.2
   * - 1.75
     - -1.26
     - 5,000
     - 3.38e-2
     - 2.32e-2
     - 13.5
     - 11.8
   * - 2.00
     - -1.01
     - 12,000
     - 1.60e-2
     - 8.42e-3
     - 10.9
     - 9.6
   * - 2.25
     - -0.76
     - 28,000
     - 5.61e-3
     - 3.68e-3
     - 8.9
     - 8.0

FER 1e-2 is reached at Eb/N0 2.11 dB by the 6-bit decoder and at 1.96 dB by
the floating-point one, a gap of 0.16 dB against the required 0.25 dB. The
default run in ``make test`` (test ``theory_ldpc_fer``) gave 2.11 dB,
1.96 dB and a gap of 0.15 dB in 84 s on one core.

The hardware stands behind the 6-bit curve because ``ldp_fer_target`` runs
the RTL on 800 frames at the operating point and compares every codeword
with ``bdg_ldpc_model`` (posteriors, iteration count and parity flag), and the
script compares its own decoder with the same model. Run as in ``make test``,
``ldp_fer_target`` found no mismatch in either simulator (18 s under the
simulator, 50 s under Verilator), with 8 frame errors in 800 under the
simulator and 11 under Verilator (the two draw different frames). Both are
consistent with FER 1e-2. The frame count is held to 800 because the
harness's watchdog ends a run at 3,000,000 clocks and a frame takes about
2,700 clocks at this point (about ten iterations of 256 clocks).

The LLR scale matters. With ``llr_scale`` = 16 (one step per nat) most
messages are one or two steps, and the normalization truncates a message of
one step to zero, so the 6-bit decoder almost never converges near 2 dB.
A reduced run (``--llr-scale 16 --errors 20 --max-frames 3000 --step 0.5``)
put its FER 1e-2 point at 3.14 dB against 2.05 dB for floating point, a gap
of 1.1 dB, and the script failed as it should. The requirement is met at
``llr_scale`` = 40 and missed at 16, so software should not leave the scale at
16 for these codes. No other scale has been measured.

Acquisition (dv/acq)
--------------------

The testbench plays the capture ring. It offers START descriptors with random
contents outside the acquisition settings and changes the preamble LFSR
registers just after each job is taken, to show that they were latched. The
ring model checks each read request (start 64 p, count 2 P + 64), serves the
window's samples with ``rd_last`` on the last one and zeros past the stored
end, and can pace the first pass at the writer's rate (one sample every 4.25
clocks) or run at full rate with random ``rd_valid`` gaps and ``req_ready``
backpressure. Results are taken with random backpressure, and
``evt.detected`` is checked in every clock.

The windows are synthetic: a raised-cosine preamble at a chosen start,
carrier offset and phase, random symbols after it, and white noise of a given
variance, clipped to 12 bits. The target tests instead build every window as
the front end would deliver it, described below.

The model (``bdg_acq_model``) computes the segment sums, the specified
radix-2^2 transform, the detector, the interpolation, the CORDIC phase and
every result field. The whole result descriptor is compared bit for bit. The
segment sums are not visible at the ports. They are checked through the
result instead, because every sum feeds the noise field and the peak cell. An
error that leaves all of them unchanged is not seen. The model's transform is
also compared with a floating-point DFT divided by N on every 16th hypothesis,
and must stay within m LSB. The peak amplitude must be within m + 1 of the
floating-point value. For detected preambles the model's own estimate must be
within one sample and half a bin of the truth.

The acquisition time is checked with no tolerance, because the specification
gives it as exact with no other terms. From the job handshake to the first
``res_valid`` the scoreboard counts the clocks in which the ring holds the unit
back (``req_valid`` high with ``req_ready`` low, or ``rd_ready`` high with
``rd_valid`` low), adds them to the formula for the job's clamped settings and
expects ``res_valid`` in exactly that clock. Every job of acq_time,
acq_n1024_p8192 and acq_skip and the job after each reset in acq_reset is
checked this way.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - acq_seg_l8, acq_seg_l16, acq_seg_l64
     - Segment lengths 8, 16 and 64, noiseless and noisy, with a short last
       segment and a window shorter than the last pass reads.
   * - acq_bin_edge
     - Offsets half a bin off a bin centre, at plus and minus the bin limit,
       and beyond it.
   * - acq_hyp_edges
     - The preamble at the first and at the last hypothesis.
   * - acq_n1024_p8192
     - N = 1,024 with P = 8,192 at L = 8. P = 256 with N = 64 is in acq_seg_l8.
   * - acq_n512
     - N = 512, at P = 2,048 with L = 16 and L = 32.
   * - acq_noise_only
     - Windows with no preamble.
   * - acq_time
     - The time from job to result against the specified formula, exactly.
       The first pass at the writer's pace, full rate, read gaps, request
       backpressure with result backpressure, clamped settings (L = 70,
       ``win_sym`` 20 and 2,047), and noise-only windows over eight passes.
   * - acq_reset
     - A reset during set-up, the stream, the FFT and the final arithmetic,
       and while a detected result and a skipped job's result wait for
       ``res_ready``. No result and no ``evt.detected`` may come from the
       dropped job, and the outputs must be low while ``rst_n`` is low. Each
       reset is followed by a job in the first clock after it, which must be
       taken in that clock and give the exact result and time.
   * - acq_skip
     - Jobs with ``skip`` set and otherwise random contents, among normal
       jobs, back to back and under result backpressure. No read may be
       requested, the result must come in the clock after the job with
       ``acq`` all zero and everything else unchanged, and ``evt.detected``
       must stay low.
   * - acq_random
     - Random settings including clamped ones, ring gaps, result
       backpressure and short stored windows.
   * - acq_detect_smoke
     - The detection harness on four trials, judged on the model's result.
   * - acq_detect_target, acq_false_alarm_target
     - The requirement's acquisition target, 200 trials each, judged on the
       unit's own results (see below).

Acquisition target
------------------

The requirement asks for at least 95% detection with a 1,024-symbol preamble
at Es/N0 -10 dB and offsets uniform over the search range, an RMS frequency
error under a quarter bin, and at most 1% false alarms on noise-only windows,
over 200 trials each. acq_detect_target and acq_false_alarm_target measure it
with these settings.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - P, L, N
     - 1,024, 16, 128
     - Nseg = 64, so the FFT pads by two and a carrier between bins loses at
       most about 0.9 dB. This is the specification's own example profile,
       which is sustained at 50 Msym/s.
   * - W
     - 64 symbols
     - Two passes, 128 hypotheses, the timing window of the throughput case.
   * - B
     - 63
     - Every bin but -64, that is plus or minus 63 / 2,048 cycles per
       symbol. At the edge the segment sums lose 3.8 dB.
   * - alpha
     - 4,251
     - See below.
   * - Input level
     - 256 LSB at the symbol instants, noise 572.5 LSB per rail
     - Es/N0 = -10 dB at the front end's input, passed through its filters
       as described below. Clipping at 2,047 is 3.6 sigma.

The threshold was set once, before any run, from the detector's definition.
alpha / 256 is the threshold on the ratio of the peak to the mean cell, and
on noise alone a cell is exponential, so a window of C cells passes it with
probability at most C exp(-alpha / 256). We set this to a design rate of
0.1% with C = 128 x 127 = 16,256, which gives alpha = round(256 ln(C / 0.001))
= 4,251 (a ratio of 16.6). The testbench computes it from the settings and
the same formula.

Each trial draws the preamble start uniformly over [0, 127] samples, the
carrier uniformly over [-63, 63] bins and the phase uniformly. A trial counts
as detected when ``detect`` is set and ``index`` + ``index_frac`` / 256 is
within one sample (one hypothesis step) of the true start. The frequency
error is ``freq`` against the true offset in bins, over the detected trials.
The noise-only windows are built in the same way with the preamble left out,
so their noise passes the same filters, and every ``detect`` on one is a
false alarm. Every result is also compared bit for bit with the model.
The tests fail when a target is missed. The two simulators draw different
trials.

.. list-table::
   :header-rows: 1

   * - Figure (``make test``)
     - Target
     - Simulator
     - Verilator
   * - Detection, acq_detect_target
     - at least 95%
     - 200 of 200
     - 200 of 200
   * - RMS frequency error, acq_detect_target
     - under 0.25 bin
     - 0.107 bin
     - 0.104 bin
   * - False alarms, acq_false_alarm_target
     - at most 1%
     - 0 of 200
     - 1 of 200
   * - Run time of each test
     -
     - 8 to 22 s
     - 25 to 46 s, after a shared build of about 110 s

Es/N0 at the acquisition input
------------------------------

Es/N0 is the symbol energy over N0 at the block's input, ahead of the front
end's matched filter. The target tests generate exactly that and pass it
through the front end's filters as the specification gives them (Front end,
sections Compensation FIR and Halfband), with R = 1 and the halfband on.

At the input, unit BPSK symbols are shaped with root-raised-cosine pulses g
(roll-off 0.35, eight symbols each side) at 4 samples per symbol, the FIR's
rate, and complex white noise of variance sigma_in^2 per rail is added. The
carrier offset and phase are applied here too, as the channel would. On
sampled signals the symbol energy is the sum of g_k^2 over the pulse's
samples (3.9999) and N0 is the noise energy of one sample, 2 sigma_in^2, so::

    Es/N0 = (sum of g_k^2) / (2 sigma_in^2)

The FIR holds the matched filter, root-raised-cosine taps at 4 samples per
symbol rounded to the register's 2^-16 step at unity DC gain. With R = 1
there is no CIC droop to compensate. The specified 27-tap halfband follows
and keeps every second sample. Together they form one response r of 59 taps
at the input rate, and a symbol comes out as r * g, whose centre value we
call p. The output is scaled so that a symbol instant holds A = 256 LSB, then
rounded and clipped to 12 bits, as the AGC delivers it at a fixed gain. The
noise per rail at the output is then sigma = sigma_in (A / p) sqrt(sum of
r_k^2), which gives::

    A^2 / (2 sigma^2) = Es/N0 x p^2 / ((sum of r_k^2) (sum of g_k^2))

The last factor is at most 1, with equality for an exact matched filter. For
these filters it is -0.001 dB, so the customary Es/N0 is, to that accuracy,
the signal-to-noise ratio at a symbol instant of the acquisition input. At
-10 dB that puts the noise at 572.5 LSB per rail.

.. list-table:: Acquisition input at Es/N0 = -10 dB, printed by the target tests and
   computed again by ``theory_acq_detection`` (``make test``)
   :header-rows: 1

   * - Property
     - Value
   * - Symbol instants
     - +-A = +-256 LSB times the carrier, ISI at most 0.020 A (5.1 LSB)
   * - Pulse from symbol to output
     - raised cosine, roll-off 0.35, so a half-symbol sample holds 0.619 of
       each neighbouring symbol
   * - Noise per rail
     - 572.5 LSB, A / sqrt(2 Es/N0)
   * - Noise correlation of the two samples of a symbol
     - 0.619, the raised cosine at half a symbol
   * - Noise correlation one symbol apart
     - 0.0001
   * - Carrier at the bin limit (63 bins, 0.031 cycles per symbol)
     - the symbol instants lose 0.027 dB, and the half-symbol samples are
       distorted more

One hypothesis of the correlator adds only the samples h + 2n, one symbol
apart. Their noise is uncorrelated, because after the matched filter its
autocorrelation is the raised cosine, which is zero at whole symbols. Each
hypothesis therefore sees P independent noise samples of variance sigma^2
and a coherent sum of P A, exactly as white noise of the same variance would
give. This is the model of the theory check (``theory_acq_detection``), which
puts unit symbols on symbol-spaced samples with sigma^2 = 1 / (2 Es/N0). What
white noise gets wrong is the correlation of neighbouring hypotheses (0.619
instead of 0), which leaves fewer independent cells and changes the timing
interpolation, and it leaves out the small truncation and carrier losses.
Note that the same white noise, read as channel noise ahead of a matched
filter, would stand for an Es/N0 2.6 dB higher (a factor of
2 (1 - 0.35 / 4)). That reading does not apply here, because the acquisition
unit sees the front end's output.

Both target tests check their own stimulus before the trials. A noiseless
window without a carrier offset must be within 8 LSB of the ideal
raised-cosine window (the ISI bound plus rounding). Over eight noise-only
windows the noise per rail must be within 5% of the computed value, the
correlation at half a symbol within 0.05 of the computed 0.619, and the
correlation at one symbol within 0.05 of zero. The theory check computes the
same mapping from the specified taps on its own and requires a factor within
0.05 dB of 0 dB, a one-symbol correlation under 0.01, ISI under 0.03 A and a
loss under 0.1 dB at the bin limit.

Acquisition in PM mode
----------------------

In PM mode the same testbench runs the unit on chips. The descriptor carries
``carrier.mode`` and ``carrier.sc_cycles`` (Nsc), the ring model expects
requests of 2 Pc + 64 samples, and the model follows the specification's
section on residual-carrier PM mode: the chip pattern over Pc chips, pair
cells with the previous hypothesis held across passes, the CFAR test and
frequency fraction on pair cells, the chip timing by the CORDIC arctangent,
and the result fields in chip units. Every field of the result is compared
bit for bit, and the acquisition time is checked exactly with its PM terms.

The model is also checked against the bounds that the specification gives
for its own arithmetic. The timing correction r must be within one unit of
512 atan(y / x) / pi in floating point whenever (x >> k) + abs(y >> k) is at
least 64, and the phase must be within 24 units of the exact angle of the
centre cell whenever abs(Y.i) + abs(Y.q) is at least 64. The two target tests
leave these checks out, so that their figures stand alone. Neither bound
holds for small values. The specified CORDIC keeps within 24 units only from
abs(x) + abs(y) of about 2,048 and is up to about 570 units off at (-42, -40),
and (x, y) = (20, 53) gives r = 204 against 197.2. acq_pm_noise_only, whose
peaks are noise cells, fails the phase bound for that reason and is listed
as a known issue until the specification states a bound that holds.

PM stimulus
~~~~~~~~~~~

The generator builds a PM burst at the FIR's input rate of 4 samples per chip
as a unit envelope::

    x(t) = exp(j (2 pi f t + phi)) (cos m + j sin m D(t))

with t and f in chips. D is the chip stream (chip c of a symbol with bit d
is d (-1)^c) made of rectangular chips band-limited to the input's Nyquist
rate, 2 cycles per chip, with the sine integral. The carrier arm is gated by
the burst's own band-limited extent, so there is no carrier before the
preamble. White noise of sigma_in per rail is added there. The front end's
PM taps (Front end, Taps for PM bursts, divided by their DC gain of 4) and
the halfband follow, and the output at 2 samples per chip is scaled, rounded
and clipped to 12 bits. Because the chips are band-limited rather than
sampled, the preamble can start at any fraction of a chip.

A symbol holds 8 Nsc input samples of unit power, so Es/N0 = 8 Nsc /
(2 sigma_in^2), and the PM checks use Es_f/N0 = (8 / pi^2) sin^2(m) Es/N0.
Through the front end the data arm at an on-time sample of an alternating
chip run is (4 / pi) A sin m for an envelope of A LSB, and the carrier arm is
A cos m. The PM target tests check this before their trials: noiseless, the
data arm averaged over the preamble's on-time samples must lie between 0.97
and 1.01 of the fundamental's peak (the symbol boundaries cost about 1% at
Nsc = 4), the carrier arm within 1 LSB of A cos m, and the noise within 5% of
the computed value.

Estimates against the stimulus
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For a detected preamble the sweeps check the model's estimates against the
stimulus. The frequency must be within half a bin. The phase must be within
182 units (one degree) of the data arm's phase at the centre cell, which is
the carrier phase at that hypothesis plus a quarter turn, plus the phase that
the segment sums and the transform add for the offset from the bin. The
timing must be within 1/32 + 1/(8 Nsc) samples of the true start on
noiseless windows. At Es_f/N0 = 0 dB noise adds a standard deviation of
1 / (pi sqrt(P Es_f/N0)) samples to the arctangent, 0.035 samples with the
3.9 dB that a carrier at the bin limit costs, and the noisy jobs allow
0.15 samples more than the noiseless ones.

The arctangent is exact only for a pure fundamental. A data transition
flips the subcarrier's phase, so near symbol boundaries the filtered chip
stream is not a sinusoid and the estimate is biased. ``theory_acq_pm_timing``
computes this in floating point on its own (sine-integral chips, the PM taps,
the halfband, the pair selection and the arctangent) and finds a bias of up
to 0.105 samples at Nsc = 1, 0.024 at Nsc = 4 and 0.006 at Nsc = 16, largest
at a quarter-chip offset. It requires the bias to stay under 1/(8 Nsc)
samples, which is the tolerance above less 1/32 sample for rounding, and the
pair-cell energy to vary by less than 0.5 dB over the offsets.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - acq_pm_sweep_n1, acq_pm_sweep_n4, acq_pm_sweep_n16
     - Nsc = 1, 4 and 16, P = 256 (512 to 8,192 chips), W = 32 chips, with
       L chosen so that the FFT pads by two. The preamble start moves in
       sixteenths of a chip over a whole chip, noiseless, with the carrier on
       a bin and a random phase. Four noisy jobs at Es_f/N0 = 0 dB follow,
       with the carrier between bins.
   * - acq_pm_pass_boundary
     - Nsc = 4 with two and three passes. Starts around sample 63.5, so that
       the peak pair and the centre cell's neighbours lie in different
       passes, at the first hypothesis and at the last. At least three peak
       pairs must straddle two passes.
   * - acq_pm_noise_only
     - PM windows with no preamble at Nsc = 4 and 16.
   * - acq_pm_time
     - The PM acquisition time, exactly: the first pass at the writer's pace,
       read gaps with request and result backpressure, Nsc = 0, 17 and 31
       (clamped to 1 and 16), 2 Nsc P above 8,192 (Pc clamped), and PSK and
       PM jobs in turn.
   * - acq_pm_random
     - Random Nsc, P, L (one odd), FFT size, window and bin limit, ring gaps
       and result backpressure.
   * - acq_pm_reset
     - A reset in the second pass, whose first pair cell holds the first
       pass's last hypothesis, in the final arithmetic beside the chip timing,
       and while a detected PM result waits for ``res_ready``. Each is followed
       by a PM job in the first clock after the reset, with the exact result
       and time.
   * - acq_pm_detect_target, acq_pm_false_alarm_target
     - The feature's acquisition check, 200 trials each (see below).
   * - acq_pm_window_n1, acq_pm_window_n4, acq_pm_window_n16
     - Nsc = 1, 4 and 16, P = 256 and W from 32 to 256 chips, 200 bursts at
       Es_f/N0 = 6 dB and 200 noise-only windows per W on the model, and two
       of each on the unit (Verification of residual-carrier PM, section CFAR
       window).

Magnitude stage
~~~~~~~~~~~~~~~

``acq_mag_rails`` tests ``bdg_acq_mag`` on its own, because its port range
holds FFT words that the unit's FFT never produces, such as both rails at
-131,072. The testbench runs PSK and PM jobs, each started by ``clear``, at
FFT sizes from 64 to 1,024 and bin limits from 0 to 1,023, with a pause
after every few frames as between passes and, in some jobs, random gaps in
the stream. The words are random, small, or corners of the rail range (both
rails at -131,072 or at +131,071, zero, one rail at an extreme). Fixed jobs
pair every corner with every other in PM mode and repeat frames with every
rail at -131,072, where M2 is clamped. Eight random jobs follow.

The expected values come from the Acquisition specification. Cell t of a
frame has bin bitrev_m(t) and is searched when abs(bs) <= B. In PSK mode it
carries M and its own word. In PM mode the first frame after ``clear`` gives
no cell, and every later frame gives the pair cell of the previous and the
current hypothesis, with M2 and its clamp and the flag M(h) >= M(h + 1) that
picks the centre cell for the chip timing. The pair is kept across pauses.
The specification does not describe the stage's own ports, so the meaning
of some of them is taken from their names and their use in the unit.

.. list-table::
   :header-rows: 1

   * - Port
     - Expected
   * - ``cell_valid``
     - one cell for every expected cell, in order
   * - ``cell_data``
     - the word of hypothesis h (in PSK mode the cell's own word)
   * - ``cell_data_late``
     - the word of hypothesis h + 1, checked in PM mode only
   * - ``cell_early_larger``
     - M(h) >= M(h + 1), checked in PM mode only
   * - ``cell_end``
     - set on the last cell of every frame
   * - ``busy``
     - high in every clock in which a cell is still due, low once the stage
       is empty

A cell that is still due 4,000 clocks after the last one stops the test
with a watchdog error. A reset during a job is not tested at this level.

PM acquisition check
~~~~~~~~~~~~~~~~~~~~

The feature asks for at least 95% detection with Nsc = 4, P = 1,024 and
m = 1.2 rad at Es_f/N0 = -10 dB with offsets uniform over the search range,
an RMS frequency error under a quarter bin, and at most 1% false alarms on
noise-only windows, over 200 trials each. A detection counts only when the
chip grouping is right after the carrier unit's grouping search.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - Nsc, P, m
     - 4, 1,024, 1.2 rad
     - The feature's case, Pc = 8,192 chips.
   * - L, N
     - 32 chips, 512
     - Nseg = 256, so the FFT pads by two, as in the PSK target.
   * - W
     - 64 chips
     - Two passes, 128 hypotheses, 127 pair cells on the timing axis.
   * - B
     - 255
     - Every bin but -256, plus or minus 255 / 16,384 cycles per chip. At
       the edge the segment sums lose 3.9 dB.
   * - alpha
     - 2,699
     - See below.
   * - Input level
     - envelope 81.2 LSB, on-time data arm 96.4 LSB, carrier 29.4 LSB,
       noise 572.5 LSB per rail
     - Es_f/N0 = -10 dB (Es/N0 = -8.48 dB), with the noise at the level of
       the PSK target.

The threshold follows the PSK target's rule, set before any run. On noise
alone the two cells of a pair are close to independent exponential cells,
because hypotheses half a chip apart see the noise around the subcarrier in
quadrature, so a pair cell exceeds a times its mean with probability
(1 + 2a) exp(-2a). With C = 127 x 511 = 64,897 pair cells we solve
C (1 + 2a) exp(-2a) = 0.001 for a design false-alarm rate of 0.1% and take
alpha = round(256 a) = 2,699 (a ratio of 10.5). The testbench computes it
from the settings.

Each trial draws the start uniformly over [0, 127] samples, the carrier
uniformly over [-255, 255] bins and the phase uniformly. For a trial with
``detect`` set, the chip offset of the unit's timing is
round((index + index_frac / 256 - start) / 2), the chip on which the timing
loop's chip counter would start. The testbench then runs its model of the
carrier unit's preamble search (Tracking, Chip grouping): the data arm at
offsets 0, -1, +1, -2, +2 chips over preamble symbols 1 to P - 3, correlated
with the preamble bits, and the largest abs(Re) + abs(Im), ties to the earlier
offset. The model is floating point and takes the timing and carrier loops
as ideal. Its chips are the on-time samples of a second window built in the
same way with the same Es_f/N0 and fresh noise, so the pll's own noise is not
the acquisition window's. A trial counts as detected when the search ends on
the right grouping, which needs the offset within the search's plus or minus
two chips. Because the offsets of one chip differ from the right one only at
the symbol boundaries, the search itself picks a wrong grouping in about 1%
of bursts at this Es_f/N0 even when acquisition was right, and those count as
misses. The frequency error is taken over the counted trials.

``theory_acq_pm_detection`` backs these numbers. It recomputes alpha from
the same rule, runs the preamble search 4,000 times on ideal chips in white
noise at the check's Es_f/N0 and finds it wrong on 0.75% of correctly timed
bursts, and averages the noncentral chi-square detection probability of the
best pair cell (four degrees of freedom, with the segment and bin losses of
the carrier offset) over uniform offsets. Together they predict 99.2%
detection with the right grouping, and the script requires at least 95%.
The tests fail when a figure is missed, and every result is also compared
bit for bit with the model. The two simulators draw different trials.

.. list-table::
   :header-rows: 1

   * - Figure (``make test``)
     - Target
     - Simulator
     - Verilator
   * - Detection with the right grouping, acq_pm_detect_target
     - at least 95%
     - 198 of 200 (all 200 with ``detect`` set, two regrouped wrongly by the
       search at the right timing, two a chip off and regrouped right)
     - 200 of 200 (three a chip off and regrouped right)
   * - RMS frequency error, acq_pm_detect_target
     - under 0.25 bin
     - 0.107 bin
     - 0.110 bin
   * - False alarms, acq_pm_false_alarm_target
     - at most 1%
     - 1 of 200
     - 0 of 200
   * - Run time of each test
     -
     - 78 to 87 s, or 181 to 271 s on a machine loaded about three times
       over
     - 319 to 347 s on the loaded machine, after a shared build

Carrier unit in PM (dv/pll)
---------------------------

``tb_pll`` drives the carrier unit alone with chips as the timing unit
delivers them: a residual carrier of A cos(m) per chip and a data arm of
A sin(m) d (-1)^c in quadrature, a carrier frequency and phase, white noise,
and optionally a lead against acquisition's grid or one chip dropped or sent
twice. The START carries the seeds that acquisition would report (the data
arm's phase, half a turn off for an odd lead). Most PM tests check every
symbol from the header on against its bit (within 30 degrees and within 10%
of the model amplitude 2N A sin(m) / 2^s), the slip count, the lock flag at
threshold 160, the final frequency within 2e-5 cycles per chip, and the NCO
on the carrier from symbol 73 on, read from ``theta`` against the
generator's carrier at the middle chip of each symbol.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and check
   * - pll_pm_track
     - N = 1, 8 and 16, the last with input gaps and output stalls, and the
       throughput at N = 1.
   * - pll_pm_group, pll_pm_preamble_grouping, pll_pm_whole_preamble
     - Leads of one and two chips, early and late. The second half of the
       preamble must leave on its bits at full amplitude, and with random
       bits in that half the first half alone must keep the grouping.
   * - pll_pm_half_turn
     - Seeds 0.35 cycles out at even and odd leads, so the loop pulls in to
       the far point over the first 64 symbols.
   * - pll_pm_carrier_check
     - Seeds half a turn off and right. Symbols 8 to 63 on the seed's side,
       later ones on their bits, and the NCO half a turn off at symbol 71
       and on the carrier at symbol 72. An aborted burst reads locked.
   * - pll_pm_wrong_odd_pick
     - The state a wrong odd pick leaves at the end of the preamble. No
       header or codeword symbol inverted, the NCO on the carrier, one slip,
       locked.
   * - pll_pm_wrong_pick_noise
     - Wrong picks by noise at N = 16 over 200 bursts. No symbol inverted,
       the NCO on the carrier, and a slip only after a pick one chip off.
   * - pll_pm_slip, pll_pm_lock_after_chip_slip
     - A chip dropped or repeated in codeword 0 at N = 1 and 2. One slip, and
       locked at the level table's suggested threshold for the carrier arm.
   * - pll_pm_pull_in
     - The preamble loop's noiseless pull-in from a frequency error of
       3.5 mrad per symbol over 16 seed phases, against the tracking
       chapter's example.
   * - pll_pm_preamble_detector_slope
     - The preamble detector's mean output per radian over symbols 0 to 63
       and 64 to 511 at a carrier arm of -5.8 dB, against its specified
       gain.
   * - pll_pm_search_n16, _n8, _n4, _acq_point
     - Rates of wrong groupings at low SNR against the Gaussian law.
   * - pll_pm_uw_search_noise
     - Forty unique words at N = 16 and 3 dB per symbol on the data arm,
       with no regrouping.
   * - pll_pm_backpressure, pll_pm_reset, pll_pm_edges, pll_loop_delay
     - The same symbols with and without stalls, reset inside the preamble
       search, the longest preamble and symbol, a burst cut inside a symbol
       and one cut before its first lock window (unlocked), and the loop
       delay of 8 symbols.

The figures of the carrier check, the wrong odd pick, the detector slope and
the lock after a chip slip are given in Verification of residual-carrier PM,
section Carrier check, data sign and lock on the carrier unit, and the
search rates in its section Chip-grouping search at low SNR.

Carrier loop harness (dv/loop)
------------------------------

The harness puts the timing unit and the carrier unit in series, drives them
from a burst generator and plays the demapper's header result. It compares
the carrier NCO phase ``theta`` with the generator's carrier at every symbol
the derotator takes, folded to the BPSK ambiguity of half a turn, and
measures the RMS phase error after a settling time and the cycle slips. A
slip is a jump of more than a third of the ambiguity from one symbol to the
next, or a nonzero ``res.slips``.

The generator builds the burst as the front end delivers it: raised-cosine
pulses (the root-raised-cosine transmit pulse and matched filter, roll-off
0.35) at two samples per symbol, a symbol-rate error of 50 ppm, a carrier of
0.0021 cycles per symbol plus the Doppler rate, and noise. The noise is white
Gaussian noise passed through the root-raised-cosine matched filter (33 taps
at two samples per symbol, scaled to unit energy), so at a symbol instant its
variance per rail is N0 / 2 when the symbol amplitude A is sqrt(Es), and
noise one symbol apart is uncorrelated. The symbol amplitude is 500 LSB,
which leaves the 12-bit samples unclipped at 0 dB (noise 354 LSB per rail).

Note that white noise added to the samples, with Es/N0 set on the symbol
instants, is not a fair stimulus. The timing unit's cubic interpolator
averages such noise between samples, so the carrier loop sees Es/N0 about
1.1 dB above the nominal value (measured at its input), and read as channel
noise ahead of a matched filter it stands for 2.6 dB more. With that noise
and an amplitude of 1,000 LSB, which clips 3.3% of the rail values, the loop
gave 0.74 to 0.94 of the prediction, against 0.98 to 1.10 with the noise
above.

The tracking gains follow the usual third-order design. The loop delay of 8
symbols widens that loop from Bn = 0.001 to 0.001023, so the harness runs the
carrier unit's loop equations on an impulse (loaded gains, loop delay,
Costas BPSK gain A^2 / 2^14) and corrects wn until the noise bandwidth is
the requested one at the nominal amplitude of 3,000 on the rails. The timing
unit delivers a slightly smaller amplitude (interpolation loss and timing
jitter), so the prediction sqrt(Bn / (Es/N0) (1 + 1 / (2 Es/N0))) uses the
bandwidth recomputed with the amplitude measured at the carrier unit's input.

The harness prints and checks these figures:

.. list-table::
   :header-rows: 1

   * - Figure
     - Check
   * - Channel Es/N0, from the generated noise on every sample
     - within 0.1 dB of ``+ESN0``
   * - Clipped rail values
     - at most 1 in 10,000
   * - Amplitude, Es/N0 and noise correlation at the carrier unit's input,
       from its input symbols against the known symbols and carrier
     - reported
   * - Tracking Bn with the nominal and with the measured amplitude
     - reported
   * - Symbols measured after ``+SETTLE``
     - at least ``+MEASURE``, or half of the payload symbols without it
   * - Cycle slips, seen and counted
     - none
   * - RMS phase error against the prediction
     - within ``+LIMIT``

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - loop_short
     - 20,000 payload symbols at 0 dB, within 30% of the prediction.
   * - loop_jitter_target
     - The requirement's jitter target: 200,000 payload symbols in four
       codewords, BPSK with the Costas detector, 0 dB, Bn = 0.001, 6,000
       symbols of settling, within 20% of the prediction.
   * - loop_ramp_target
     - The requirement's Doppler ramp: 1e-7 cycles per symbol squared over
       31 codewords of ``r12_k16384`` in BPSK (32,768 payload symbols each)
       after a 1,024-symbol preamble, 1,018,944 symbols in all, at 0 dB and
       Bn = 0.001. At least 1e6 symbols are measured after 6,000 symbols
       of settling, with no slip, within 50% of the prediction.

The two simulators draw different noise from the same seed, because their
random number streams differ. The results do not depend on the initial
register state: a rerun with another initial-state seed gave the same
figures under each simulator. Seed 11 is the listed one.

.. list-table::
   :header-rows: 1

   * - Figure (``make test``)
     - Target
     - Simulator
     - Verilator
   * - RMS phase error over the prediction, loop_jitter_target (seed 11),
       and the same plusargs with seeds 12 and 13
     - 0.8 to 1.2
     - 1.023, 0.991, 0.984
     - 1.095, 1.041, 1.018
   * - Es/N0 at the carrier unit's input, same runs
     - reported
     - 0.02, -0.01, -0.04 dB
     - -0.02, -0.01, -0.05 dB
   * - Slips over 1,012,944 measured symbols, loop_ramp_target (seed 21)
     - none
     - none (ratio 1.098)
     - none (ratio 1.100)
   * - Wall time, loop_jitter_target and loop_ramp_target, on a shared
       machine
     -
     - 8.2 s and 19.7 s
     - 6.0 s and 29.7 s

The harness takes the burst layout from a shipped code (``+CODE``, in BPSK)
and a codeword count (``+CODEWORDS``, up to 63), so loop_ramp_target runs a
burst that a modcod entry produces. The other two tests still split
``+SYMBOLS`` into codewords of up to 65,535 payload symbols. In CI the ramp is
shown here, because a top-level burst of 1e6 symbols (about 2e6 samples)
takes well over the CI time in simulation. The same burst runs through the
whole block in ``make test-long`` (``top_burst_1e6_symbols``, Verilator only),
and the longest top-level burst in CI is ``top_long_burst_ring8k`` (43,904
symbols over ten laps of an 8,192-sample ring).

The theory check ``theory_pll_jitter`` runs the model's loop in the second
and third order and a floating-point copy of the carrier unit's loop
equations with the loop delay, each against the prediction at the noise
bandwidth computed from its own gains. It gave ratios of 1.032, 1.014 and
1.051, and over 1e6 symbols of the ramp a largest excursion of 0.239 rad
(model) and 0.262 rad (loop equations) against the 1.571 rad of a slip.

Residual-carrier PM in the loop harness
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tb_loop_pm`` (``dv/loop/tb_pm.f``) runs the timing and carrier units in
PM mode. The START descriptor carries ``carrier.mode`` = PM and
``carrier.sc_cycles`` = N, and its acquisition fields are in chip units, as
acquisition reports a PM burst: the first preamble chip at sample 8 +
100/256, the frequency in cycles per chip, and the phase of the data arm, a
quarter turn ahead of the carrier (plus 0.02 cycles of seed error).

The generator sends BPSK symbols of 2N chips, chip c of a symbol with bit d
carrying d (-1)^c, and modulates the carrier as cos(m) + j sin(m) d s(t).
The preamble is P symbols of the preamble LFSR (256 by default, so 2NP stays
within 8,192 chips), then 128 header symbols and per codeword a unique word
and the payload. The carrier has 0.0021 cycles per symbol of Doppler, an
optional Doppler rate (``+RATE``, cycles per symbol squared) and a
symbol-rate error of 50 ppm.

The generator models the front end's PM path. It builds the signal at 4
samples per chip, adds white Gaussian noise there, and passes it through the
PM compensation FIR (the 33 taps of the specification's table, scaled to unit
gain at DC) and the halfband, which decimates to 2 samples per chip. Ahead of
the FIR a Blackman-windowed sinc (cutoff 1.6 cycles per chip, 4 chips either
side) stands in for the downconverter's own filtering, so that the chips'
harmonics above the Nyquist rate of 4 samples per chip do not fold onto the
fundamental. It is flat from DC to beyond the third harmonic, so it changes
nothing that the FIR passes. The chips are rectangular pulses through this
filter (a table of 64 points per chip). With sigma the white noise per rail
at 4 samples per chip, N0 is sigma^2 / 2 in chip units, so Es/N0 = 4N A^2 /
sigma^2 for a symbol amplitude A of 100 LSB. At 0 dB and N = 8 the noise is
about 400 LSB per rail at the halfband's output, and no sample clips. The
filters run in floating point, and only the output is rounded to 12 bits.

The harness measures:

.. list-table::
   :header-rows: 1

   * - Figure
     - Check
   * - Channel Es/N0, from the white noise drawn
     - within 0.1 dB of ``+ESN0``
   * - Carrier and data arm at the carrier unit's input, against the
       generator's carrier and chips
     - reported
   * - NCO phase error at every chip the derotator takes after ``+SETTLE``
       symbols, folded to one turn
     - RMS within ``+LIMIT`` of sqrt(Bn T / (cos^2(m) Es/N0)) with
       ``+CHECK_JITTER``
   * - Cycle slips (a jump of a third of a turn between chips), slips
       counted in ``res.slips``, and blocks of 1,024 output symbols whose
       data-aided mean is not positive (a chip grouping that is off)
     - none with ``+CHECK_SLIPS``
   * - Payload SNR of the carrier unit's output symbols by the demapper's
       M2M4 estimator, and data-aided
     - M2M4 within ``+SNR_LIMIT`` of Es_f/N0 = (8/pi^2) sin^2(m) Es/N0 with
       ``+CHECK_SNR``

The tracking gains follow the third-order design corrected for the loop
delay, as for PSK. The residual-carrier detector's gain is abs(a), 2N chips of
6A cos(m) on the rails over 2^s (s = 4 at N = 8), and k2 and k3 are divided
by 2N because F is in cycles per chip. The prediction uses the bandwidth
recomputed with the carrier amplitude measured at the carrier unit's input.
The timing loop runs per chip with kp Kd = 2e-4 and ki Kd = 2e-8, where Kd
is pi a^2 / 2^12 per sample for the fundamental of amplitude a = 6A sin(m)
4/pi. With kp Kd = 1e-3 and ki Kd = 5e-7 the timing loop slipped a chip at
0 dB and N = 8, so its bandwidth was cut by five. The preamble gains are for
Bn T = 0.005 with k3 = 0. The harness has no demapper, so the payload SNR is
the demapper's estimator applied to the symbols the demapper would receive,
not ``res.snr_pay``.
The requirement's figure is measured at the top level by
``top_pm_snr_target``, which reads ``res.snr_pay`` from the status records
(Verification of residual-carrier PM, section Implementation loss), and
``loop_pm_snr_target`` stays as the harness's own check of the carrier
unit's output.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - loop_pm_short
     - 6,000 payload symbols, N = 4, m = 1.0 rad, 3 dB, no slip.
   * - loop_pm_jitter_target
     - 100,000 payload symbols, N = 8, m = 1.0 rad, 0 dB, Bn T = 0.001,
       6,000 symbols of settling, within 20% of 0.059 rad.
   * - loop_pm_hold_target
     - The same with a Doppler ramp of 1e-7 cycles per symbol squared, no
       cycle or chip slip.
   * - loop_pm_snr_target
     - 20,000 payload symbols, N = 8, m = 1.2 rad, 3 dB, payload SNR within
       0.5 dB of Es_f/N0 (1.48 dB).

The theory check ``theory_pm_loop`` builds the same stimulus in NumPy with
perfect chip timing and runs the carrier unit's loop equations on C in
floating point, updated once per symbol with the NCO stepping per chip. It
checks the prediction (0.0585 rad), the corrected gains and the gain words
that the harness loads (Bn 0.001000), the RMS phase error over 94,000
symbols (0.0666 rad, 1.137 of the prediction), the largest excursion under
the ramp over 1e5 symbols (0.392 rad against the 3.14 rad of a slip) and
the data arm's SNR with the carrier known (1.45 dB against 1.48 dB). Note that
the FIR (7.8 dB down) and the halfband together pass noise at 1 cycle per
chip about 14 dB down, and that noise folds onto the carrier when one sample
per chip is taken, from both +1 and -1 cycle per chip, which adds about 4%
to the RMS error.

Combiner (dv/cmb)
-----------------

``bdg_cmb_tb`` places the combiner between two sample ports and two front
ends, as the top does: ``fe_valid``, ``fe_a_data`` and ``fe_b_data`` feed two
instances of ``bdg_fe``, which take their window events from the combiner's
delayed link ``fe_ctl_fe``, and their ``win`` links come back as ``win_a``
and ``win_b``. The combiner's bound checkers are compiled in. The testbench
plays control: it drives the time counter, the window events (start with the
profile's combiner word, open, close and cut) and the combiner settings, and
it raises ``model_load`` as control does, at once between windows and in the
clock of its own close while a window is open. The line is reduced to 1,024
samples per port.

Both ports follow one grid of sample instants. Each port sends its sample of
an instant after a delay of its own (0 to 60 clocks, so B runs up to about
60 clocks behind or ahead of A, near the 64 that the marks allow) and holds
beats back at random by a few clocks, so the two valid patterns differ. Both ports mark the same instants. Faults
are put on port B: a mark moved by one sample, dropped samples, extra beats
and a pause. The loop and source tests send one instant every 5 clocks (3 in
``cmb_decim``), so the back end's queue never fills. Their samples are a sum
of eight tones within 0.12 cycles per sample, one in each eighth of the
band, with B late by 3.4 samples and turned by a phase that follows a fringe rate
of 3e-6 cycles per clock, and white noise on both ports. The other tests
send random words.

Every check runs in its clock against two references written from the
specification (Combiner input side and Combiner back end):

* The input side's arithmetic is followed bit for bit: the line and B's
  alignment, the reference delay in use, the six-clock model pipeline, the
  delay clamp, the A and B jumps, the Farrow interpolator and the rotator.
  Every pair on ``fe_valid`` is compared in its clock with ``CMB_LATENCY`` =
  16, and so are ``evt.align_err``, ``evt.delay_err``, ``status.aligned``
  and, while the loop gains are zero, ``status.tau``, ``status.theta`` and
  ``status.freq_corr``. With the loops running the B words are still
  compared, with the corrections learnt from the status (see Limits). ``fe_ctl_fe`` must carry control's events exactly
  ``CMB_LATENCY`` clocks later.
* The output link must be ``win_a`` three clocks later with the in-window
  samples of the window's source (A, B or the rounded and saturated weighted
  sum). ``evt.fallback`` must come in the clock after each open, and one
  record per window in the clock after its end, with every field exact.
* In the loop, source and throughput tests the blocks are followed too:
  which pairs count, when each enters the multipliers or is lost, the
  block lengths taken at each block's first pair, which blocks are dropped
  or cancelled, the exact sums and the lock test, with the phase in
  floating point. ``status.blocks``, the last block's ``r0``
  and powers, ``evt.lock`` and ``evt.unlock`` must change in the clock of
  each block's update. A block whose phase lies within the page's error
  bound of ``lock_phase`` fails the test, because its outcome cannot be
  predicted.
* In the same tests every update's three steps are computed from the
  page's formulas and the block's sums, with the gains of the clock the
  block stage took it and the profile's ``decim`` and ``freq_scale``. They
  are read back from the status port, ``freq_corr`` one clock after the
  update and ``tau`` and ``theta`` eight clocks after it, net of the
  models' own change. Each must lie within the error that the page's
  bounds on ``p``, ``f`` and ``d`` allow, and a block without signal must
  change nothing.

The reference's Farrow and rotator are checked in ``cmb_farrow`` against a
floating-point cubic and rotation, within 2 and 3 LSB (seed 4 gives 1.54
and 1.18 LSB).

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks
   * - cmb_a_path
     - The combiner disabled, D_ref 0, then 37 written between windows, then
       500 written while a window is open, which is taken at its close. Then
       windows that touch, an open that cuts an open window, and control's
       cut at a start (``close_cut`` alone) followed by the next open, each
       with a D_ref written ahead of it. A beats at 30 to 45% of clocks
       with gaps. Every pair and every A-source window exact.
   * - cmb_align
     - B about 58 clocks behind A, aligned at the first mark pair. Then a B mark
       one sample late, three dropped B samples, 70 extra B beats and a
       pause of 100 samples, each an alignment error followed by
       realignment. Then B about 60 clocks ahead of A, with a disable and an
       enable inside a B window. Every pair, pulse and record exact.
   * - cmb_drift
     - B aligned at one mark pair, then no marks. B pauses for 30 samples,
       which leaves it about 38 behind with no error, then for 40 more, so
       it drifts past 64 behind. After one more mark pair realigns it, 40
       extra B beats put it about 32 ahead with no error, then A pauses for
       150 clocks, so it drifts past 64 ahead. Each ``align_err`` in its
       clock and nowhere else, and a drift of exactly 64 is reached each
       way without one.
   * - cmb_model
     - Models with rates, read back on the status port in every clock,
       loaded between windows and while a window is open (taken at the
       close), and tau beyond both ends of the line, which is clamped with
       a delay error on each beat.
   * - cmb_farrow
     - Random B through eight model sets with random fractional tau, theta,
       delay rate and fringe rate; every B word exact.
   * - cmb_reset
     - A receive reset inside a B window, released with beats on both ports
       in its first clock, and a new D_ref and a model load in that clock.
       Then a full reset in traffic, with the settings and a model load in
       the first clock after it. Pairs, status and records exact throughout.
   * - cmb_loops
     - The model off by 0.6 samples, 0.03 cycles and 2e-6 cycles per clock.
       Over the last 5,000 of 25,000 clocks in a SUM window tau must be
       within 0.1 samples, theta within 0.02 cycles and the fringe within
       5e-7 cycles per clock of the truth on average, and the combiner
       locked. Then noise alone on B: at least 10 blocks without signal,
       each of which must leave the corrections unchanged, and the combiner
       unlocks. Then the signal returns and the combiner locks again with no
       model load.
   * - cmb_source
     - With the model right: SUM and B windows while unlocked (SUM falls
       back), then locked SUM, A and B windows, weights of 65,535 that
       saturate the sum, a zero weight, SUM and B with B unaligned, a model
       load at a window's close that cancels a waiting block, a window with
       the source value 3 (taken as A without fallback), and SUM, B and A
       with the combiner disabled.
   * - cmb_decim
     - The loops through front ends that decimate by 2 (``decim`` = 2,
       F = 1/6), with the model off by 0.8 samples, 0.02 cycles and 1e-6
       cycles per clock; tau within 0.1 samples and theta within 0.02
       cycles on average over the last 5,000 of 20,000 clocks, locked, and
       every step checked.
   * - cmb_throughput
     - Random pairs at 45% of clocks, where pairs are lost, then at 24% with
       ``kb`` = 0, where most blocks are dropped, then at 20% with ``kb`` =
       2. Every update, with its status fields, in its clock.
   * - cmb_model_load_burst
     - With the model right and ``lock_count`` = 1, each SUM window is
       closed so that a block ends just before it, and a burst of 1, 2, 3,
       4, 5, 8, 12, 16 or 32 model loads two clocks apart follows the
       block's last pair. The burst
       starts in the next clock, sits in the middle of the time to the block
       stage, ends in the clock before the block stage takes the block, or
       straddles that clock, and bursts of 4 and 8 also come after it. In
       some windows a faster tail of pairs fills the queue, so that 32 loads
       fit before the block stage. This runs with ``kb`` = 2 and again with
       ``kb`` = 0 and ``ks`` = 6. ``loop.update`` inside the combiner must
       come in the clock of every update that is not cancelled, with steps
       within the page's bounds, and in no other clock. The lock events and
       state are exact, and at least 44 blocks must be cancelled by 4 or
       more loads before their block stage.

The cover module ``bdg_cmb_cover`` counts, from the record and event ports,
the source used (A, B and SUM), a fallback, a lock, an unlock, an alignment
error and a delay clamp.

Results
~~~~~~~

The figures below are from the input side and back end as merged at the time
of writing, run with ``python3 dv/run_tests.py --unit cmb --sim both
--coverage`` (the tests of ``make test``). All nine tests passed under both
simulators, in 1.7 CPU-minutes in all, 1.0 of them in the Verilator build
(1.3 to 1.8 CPU-minutes over the last runs, with the machine shared).
Both simulators give the same figures. In ``cmb_loops`` the mean errors over
the last 5,000 clocks of the pull-in were 0.004 samples of tau, under 0.001
cycles of theta and 2.3e-7 cycles per clock of the fringe rate, from 0.6
samples, 0.03 cycles and 2e-6 cycles per clock. In ``cmb_decim`` they were
0.003 samples, under 0.001 cycles and 2.6e-8 cycles per clock. Every one of
the 121, 13 and 52 loop updates of ``cmb_loops``, ``cmb_source`` and
``cmb_decim`` had its steps within the page's bounds.

Earlier merges failed these tests on mismatches that have since been
corrected in the design or in the specification: CMB_TAU off by 2^29, the
block update later than the page's bound, a lock one block late, a checker
of the back end firing outside windows under the simulator, the receive
reset's first clock on the output link, and a block reading ``kb_log2``
in another clock than the page gave.

Line and branch coverage of ``rtl/cmb`` from these nine tests alone under
Verilator (``make coverage`` data, reported by ``scripts/coverage_report.py``)
is 99.0% of lines (1,201 of 1,213) and 98.6% of branches (579 of 587),
against the goal of 90%. All eight cover points were hit.

Limits
~~~~~~

In the three tests with loop gains (``cmb_loops``, ``cmb_source`` and
``cmb_decim``) the corrections come from the block stage's CORDIC, which the
page gives only within bounds, so the input side's reference learns them
from the status port: ``tau`` and ``theta`` of seven clocks back, and
``freq_corr``, whose sum gives the low bits of the phase correction. The B
words are then compared exactly, except for the beats of the clock seven
after an update and of the six clocks after a model load or a reset, which
read corrections the status has not yet shown. ``status.tau`` and
``status.theta`` are not compared in these tests, since they are the source
of what is learnt; the step checks and the pull-in stand in for them.

The line runs at 1,024 samples per port, not the default 16,384. A block whose phase is within the page's bound of
``lock_phase`` cannot be judged, so the tests keep every block's phase far
from the limit and fail on one that is not. The page gives no clock for the
``evt.unlock`` of a model load or a disable, and two clocks are allowed for
it.

Front end (dv/fe)
-----------------

``tb_fe`` drives ``bdg_fe`` alone and plays control. It gives the start with
the profile, the Doppler settings and the window events. In the filter runs
it changes ``ctl.prof`` after the start to show that the front end latched
the profile. The filter tests compare the 12-bit output bit for bit with an
integer model of the chain written from the specification, with the NCO at
phase 0 and the AGC held at unity, and check the pipeline latency ``L``.
fe_agc_floor and fe_agc_restart put a bit-exact AGC model behind the same
chain. It places each output ``L`` clocks after the input that completes it
and follows the update timing of the specification (Front end, AGC) clock by
clock.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks
   * - fe_filters
     - Random profiles at R of 1, 3, 5, 7 and 16 with the halfband on and
       off, random input words with valid gaps, a reset before one run and
       one in mid-stream. Every output against the model, and the latency.
   * - fe_filters_wide
     - As fe_filters at R = 2,048 with the halfband off and R = 100 with it
       on, at full rate.
   * - fe_nco
     - Three Doppler and rate settings. The mixer output is compared with a
       floating-point rotation of the specified phase recurrence (error power,
       largest error and phase).
   * - fe_agc
     - A constant-envelope input at three amplitude, target and shift
       settings. Settling time and final level against a floating-point loop.
   * - fe_agc_floor
     - R = 1, halfband off, FIR centre tap 1.0 and ``agc_hold`` clear, at
       ``agc_shift`` 0, 1 and 2 over eight runs, with one sample every 2 to 4
       clocks (mostly every 2 at shift 2, where the step lags enough only
       then). Each run twice gives zeros until the gain reaches 2^20 - 1 and
       then a square wave of +-30,000 on both rails with half periods of 20
       to 80 samples. ``agc_target`` is 400 to 1,800 (to 800 at shift 2).
       Every output and its clock against the model. The test fails unless
       the model clamps a negative sum to 256 at least 4 times at each shift
       and each wave meets the gain at 2^20 - 1.
   * - fe_agc_restart
     - 160 runs back to back on a continuous input of random words, one
       sample every 2 to 4 clocks. Every second run has R = 2, halfband off,
       ``cic_gain`` 16,384, FIR centre tap 1.0, ``agc_target`` 349 and
       ``agc_shift`` 3, and the others have the same profile or a random one.
       Every output and its clock against the model, in which each run starts
       from unity gain and moves only by its own updates. The front end
       applies a new profile to samples still in its pipeline, so where the
       two profiles differ, the old run's outputs that leave after the start
       are not compared. The test fails unless at least 20 restarts put the
       new run's first output less than 7 clocks after the old run's last
       (10 of them with the same profile), and at least 3 at 7 clocks and 3
       beyond.
   * - fe_windows
     - Random opens, closes, cuts and touching windows. ``sow``, ``eow``,
       ``in_win``, ``cut`` and ``burst_id`` are checked in every clock.
   * - fe_window_cut
     - Cuts by ``close_cut`` at a start, as control sends them, in
       mid-window, one clock before a close and together with an open.
   * - fe_saturation
     - Directed inputs that land every 18-bit rail clamp and the 12-bit
       output clamp on the limit and one past it, on both rails and both
       signs, and bursts that make the clamped value itself visible at the
       output. Every output against the model, and the clamp tallies below.

Rail clamps
~~~~~~~~~~~

The random words of fe_filters never drive a rail into its positive clamp,
so fe_saturation builds its inputs from segments of 128 CIC outputs. In a
landing segment every input but one holds a single level, and one fine input
sits where it reaches the chosen output only through a small tap, for
example the FIR's end tap. The testbench searches the level and then the
fine input with the model until the unclamped value at the chosen stage is
exactly the target. The targets are 131,071, 131,072, -131,072 and -131,073
at the CIC normalization ``a(n)``, the gain ``b(n)``, the FIR ``f(n)`` and
the halfband, and 2,047, 2,048 and -2,048 before the output clamp. A target
the search cannot reach fails the test. Segments at full scale and segments
of random words add deep clamps. Each segment goes to I while its mirror
goes to Q, so both rails see both signs.

.. list-table::
   :header-rows: 1

   * - R
     - Halfband
     - ``cic_shift``, ``cic_gain``
     - FIR taps (value / 2^16)
     - Limits landed
   * - 2
     - off
     - 1, 33,792
     - centre 65,536, next to it 8,192, ends 512
     - CIC, gain, FIR, output
   * - 1
     - on
     - 0, 65,535
     - centre 131,071
     - halfband, output
   * - 3
     - on
     - 5, 40,000
     - PM taps (Front end, Taps for PM bursts)
     - CIC, gain
   * - 1
     - off
     - 0, 65,535
     - centre 131,071, next to it 65,536, ends 512
     - FIR, output

A value at the last 18-bit stage cannot be told from one next to it at the
output, because at unity AGC 131,070 and 131,071 both give 2,047 and
-131,071 and -131,072 both give -2,048. The earlier clamps are therefore
also driven by a burst that clamps one CIC output at the FIR's centre tap
(halfband off, FIR centre tap 1.0) or three FIR outputs at the halfband's
centre taps (halfband on, FIR centre tap just under 2). The rest of the
segment lands the final value either one below an output rounding step or
exactly on it, so a clamp that is one too high or one too low moves the
output. This is done for the CIC clamp at unity gain, the gain clamp with
``cic_gain`` at 1.5 and the CIC output at 96,000, and the FIR clamp with the
halfband on, all at R = 2.

The model tallies, for every stage, rail and sign, the values it clamped,
those exactly on the limit and those exactly one past it, and the log prints
the tallies. The test fails unless each has 64 or more clamped values and at
least one value on the limit and one past it. At unity AGC the output cannot
fall below -2,048, so for the negative output clamp only a value on the
limit is required.

The clamp value of the last 18-bit stage (the FIR with the halfband off, the
halfband with it on) is seen only where a wrong value changes the output by
more than the rounding above hides, such as a wrap to the other sign.
Checking it to one LSB needs an AGC gain below one, and the model holds the
AGC at unity.
